#ifndef FME_REGS_H
#define FME_REGS_H

/* global registers */
#define FME_ID                    0x000u
#define FME_BUILD                 0x004u
#define FME_MAX_SIZE              0x008u
#define FME_CTRL                  0x010u
#define FME_STATUS                0x014u
#define FME_IRQ_STATUS            0x018u
#define FME_IRQ_ENABLE            0x01Cu
#define FME_CPL_COUNT             0x020u
#define FME_CPL_WORD              0x024u
#define FME_CPL_POC               0x028u
#define FME_CPL_CYCLES            0x02Cu
#define FME_CPL_POP               0x030u
#define FME_CNT_RD_BEATS          0x040u
#define FME_CNT_WR_BEATS          0x044u
#define FME_CNT_CYCLES            0x048u
#define FME_CNT_BUSY              0x04Cu
#define FME_CNT_CTUS              0x050u
#define FME_CNT_CLEAR             0x05Cu

#define FME_ID_VALUE              0x464D4531u

#define FME_BUILD_CONTEXTS_SHIFT  0
#define FME_BUILD_CONTEXTS_MASK   0x000000FFu
#define FME_BUILD_ENGINES_SHIFT   8
#define FME_BUILD_ENGINES_MASK    0x0000FF00u

#define FME_MAX_SIZE_WIDTH_SHIFT  0
#define FME_MAX_SIZE_WIDTH_MASK   0x0000FFFFu
#define FME_MAX_SIZE_HEIGHT_SHIFT 16
#define FME_MAX_SIZE_HEIGHT_MASK  0xFFFF0000u

#define FME_CTRL_ENABLE           0x00000001u

#define FME_STATUS_BUSY           0x00000001u
#define FME_STATUS_CPL_PENDING    0x00000002u

/* IRQ_STATUS and IRQ_ENABLE */
#define FME_IRQ_CPL_PENDING       0x00000001u
/* completion with a status other than OK posted */
#define FME_IRQ_CPL_ERROR         0x00000002u
#define FME_IRQ_ABORT_DONE        0x00000004u
#define FME_IRQ_COMMIT_REJECT     0x00000008u
#define FME_IRQ_MASK              0x0000000Fu

#define FME_CPL_COUNT_MASK        0x0000003Fu
#define FME_CPL_WORD_CTX_SHIFT    0
#define FME_CPL_WORD_CTX_MASK     0x00000007u
#define FME_CPL_WORD_STATUS_SHIFT 4
#define FME_CPL_WORD_STATUS_MASK  0x000000F0u
#define FME_CPL_WORD_CTUS_SHIFT   16
#define FME_CPL_WORD_CTUS_MASK    0x0FFF0000u
#define FME_CPL_WORD_VALID        0x80000000u
#define FME_CPL_DEPTH             32u

/* context registers, at FME_CTX_BASE(c) plus the offset */
#define FME_CTX_BASE(c)           (0x1000u + 0x400u * (unsigned)(c))
#define FME_CTX_SPAN              0x400u
#define FME_RING_BASE_LO          0x000u
#define FME_RING_BASE_HI          0x004u
#define FME_RING_SIZE             0x008u
#define FME_RING_HEAD             0x00Cu
#define FME_RING_TAIL             0x010u
#define FME_CFG_SIZE              0x020u
#define FME_CFG_SEARCH            0x024u
#define FME_CFG_TEMPORAL          0x028u
#define FME_COMMIT                0x030u
#define FME_EPOCH                 0x034u
#define FME_ABORT                 0x038u
#define FME_CTX_STATUS            0x03Cu
#define FME_SUBMIT_EPOCH          0x040u
#define FME_QP_THR(qp)            (0x200u + 8u * (unsigned)(qp))
#define FME_QP_LAMBDA(qp)         (0x204u + 8u * (unsigned)(qp))
#define FME_QP_COUNT              52u

#define FME_RING_BASE_LO_MASK     0xFFFFFFC0u
#define FME_RING_BASE_HI_MASK     0x000000FFu
#define FME_RING_INDEX_MASK       0x00001FFFu
#define FME_RING_ENTRIES_MAX      4096u

#define FME_CFG_WIDTH_SHIFT       0
#define FME_CFG_WIDTH_MASK        0x00000FFFu
#define FME_CFG_HEIGHT_SHIFT      16
#define FME_CFG_HEIGHT_MASK       0x0FFF0000u
#define FME_CFG_RANGE_X_SHIFT     0
#define FME_CFG_RANGE_X_MASK      0x000000FFu
#define FME_CFG_RANGE_Y_SHIFT     16
#define FME_CFG_RANGE_Y_MASK      0x007F0000u
#define FME_CFG_REFS_SHIFT        24
#define FME_CFG_REFS_MASK         0x03000000u
#define FME_CFG_THR_H_SHIFT       0
#define FME_CFG_THR_H_MASK        0x000000FFu
#define FME_CFG_THR_V_SHIFT       8
#define FME_CFG_THR_V_MASK        0x0000FF00u

#define FME_EPOCH_ACTIVE_SHIFT    0
#define FME_EPOCH_ACTIVE_MASK     0x0000FFFFu
#define FME_EPOCH_STAGED_SHIFT    16
#define FME_EPOCH_STAGED_MASK     0xFFFF0000u
#define FME_EPOCH_COUNT           65536u

#define FME_SUBMIT_EPOCH_SHIFT    0
#define FME_SUBMIT_EPOCH_MASK     0x0000FFFFu
#define FME_SUBMIT_EPOCH_VALID    0x00010000u

#define FME_CTX_STATUS_ABORT_PENDING   0x00000001u
#define FME_CTX_STATUS_ABORT_DONE      0x00000002u
#define FME_CTX_STATUS_COMMIT_REJECT   0x00000004u
#define FME_CTX_STATUS_DOORBELL_REJECT 0x00000008u
#define FME_CTX_STATUS_W1C_MASK        0x0000000Eu
#define FME_CTX_STATUS_INFLIGHT_SHIFT  8
#define FME_CTX_STATUS_INFLIGHT_MASK   0x00000300u
#define FME_CTX_STATUS_COLMV_USABLE    0x00000400u
#define FME_CTX_STATUS_COPY_RUNNING    0x00000800u
#define FME_CTX_STATUS_STAGED_VALID    0x00010000u
#define FME_CTX_STATUS_ACTIVE_VALID    0x00020000u

#define FME_QP_THR_HOMOGENEOUS_SHIFT 0
#define FME_QP_THR_HOMOGENEOUS_MASK  0x0000FFFFu
#define FME_QP_THR_FLAT_SHIFT        16
#define FME_QP_THR_FLAT_MASK         0xFFFF0000u
#define FME_QP_LAMBDA_MASK           0x0000FFFFu

/* completion status codes */
#define FME_STATUS_OK             0u
#define FME_STATUS_ABORTED        1u
#define FME_STATUS_EPOCH_ERROR    2u
#define FME_STATUS_DESC_ERROR     3u
#define FME_STATUS_DESC_READ      4u
#define FME_STATUS_READ_ERROR     5u
#define FME_STATUS_WRITE_ERROR    6u
#define FME_STATUS_DEPENDENCY     7u

/* descriptor, eight little-endian 64-bit words */
#define FME_DESC_BYTES            64u
#define FME_DESC_WORDS            8u
#define FME_DESC_HEADER           0u
#define FME_DESC_SRC              1u
#define FME_DESC_REF0             2u
#define FME_DESC_REF1             3u
#define FME_DESC_REF0_DEC         4u
#define FME_DESC_REF1_DEC         5u
#define FME_DESC_COLMV            6u
#define FME_DESC_OUT              7u

#define FME_DESC_CTX_SHIFT        0
#define FME_DESC_CTX_MASK         0x0000000000000007ull
#define FME_DESC_REF0_SUPPLIED    0x0000000000000008ull
#define FME_DESC_REF1_SUPPLIED    0x0000000000000010ull
#define FME_DESC_COLMV_SUPPLIED   0x0000000000000020ull
#define FME_DESC_QP_SHIFT         8
#define FME_DESC_QP_MASK          0x0000000000003F00ull
#define FME_DESC_EPOCH_SHIFT      16
#define FME_DESC_EPOCH_MASK       0x00000000FFFF0000ull
#define FME_DESC_POC_SHIFT        32
#define FME_DESC_POC_MASK         0xFFFFFFFF00000000ull
#define FME_DESC_ADDR_BAD_MASK    0xFFFFFF00000001FFull
#define FME_QP_MAX                51u

/* output buffer regions, bytes per CTU */
#define FME_OUT_RECORD_BYTES      2560u
#define FME_OUT_MFIELD_BYTES      512u
#define FME_OUT_DEC_BYTES         512u

#endif
