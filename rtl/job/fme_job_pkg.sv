package fme_job_pkg;

  import fme_pkg::*;

  // register bus between the register file and the job unit
  localparam int REG_ADDR_W = AXIL_ADDR_W;
  localparam int REG_DATA_W = AXIL_DATA_W;
  localparam int REG_STRB_W = AXIL_DATA_W / 8;
  localparam int CTX_OFFSET_W = 10;
  localparam logic [REG_ADDR_W-1:0] CTX_REGION_BASE = 16'h1000;
  localparam int CTX_REGION_SHIFT = 10;

  // context registers, offsets inside the context region
  localparam logic [CTX_OFFSET_W-1:0] CTX_RING_BASE_LO = 10'h000;
  localparam logic [CTX_OFFSET_W-1:0] CTX_RING_BASE_HI = 10'h004;
  localparam logic [CTX_OFFSET_W-1:0] CTX_RING_SIZE = 10'h008;
  localparam logic [CTX_OFFSET_W-1:0] CTX_RING_HEAD = 10'h00C;
  localparam logic [CTX_OFFSET_W-1:0] CTX_RING_TAIL = 10'h010;
  localparam logic [CTX_OFFSET_W-1:0] CTX_CFG_SIZE = 10'h020;
  localparam logic [CTX_OFFSET_W-1:0] CTX_CFG_SEARCH = 10'h024;
  localparam logic [CTX_OFFSET_W-1:0] CTX_CFG_TEMPORAL = 10'h028;
  localparam logic [CTX_OFFSET_W-1:0] CTX_COMMIT = 10'h030;
  localparam logic [CTX_OFFSET_W-1:0] CTX_EPOCH = 10'h034;
  localparam logic [CTX_OFFSET_W-1:0] CTX_ABORT = 10'h038;
  localparam logic [CTX_OFFSET_W-1:0] CTX_STATUS = 10'h03C;
  localparam logic [CTX_OFFSET_W-1:0] CTX_SUBMIT_EPOCH = 10'h040;

  // ring
  localparam int RING_INDEX_W = 13;

  // descriptor header word
  localparam int DESC_REF_SUPPLIED_LSB = 3;
  localparam int DESC_COLMV_SUPPLIED_BIT = 5;
  localparam int DESC_QP_LSB = 8;
  localparam int DESC_EPOCH_LSB = 16;

  // per-QP table: the edit bank in flops, the staged and active banks in one RAM, 64 rows
  // a bank
  localparam int TABLE_SLOTS = 2;
  localparam int TABLE_ADDR_W = QP_W + 1;
  localparam int TABLE_DEPTH = TABLE_SLOTS << QP_W;
  localparam int TABLE_LANES = 6;
  localparam int QP_MAX = QP_COUNT - 1;

  localparam int COMPLETION_DEPTH = 32;
  localparam int COMPLETION_COUNT_W = 6;
  localparam int CYCLE_W = 32;

  // descriptor as held ahead of dispatch
  typedef struct packed {
    logic [EPOCH_W-1:0]                   epoch;
    logic [QP_W-1:0]                      qp;
    logic [REF_COUNT-1:0]                 ref_supplied;
    logic                                 colmv_supplied;
    logic [POC_W-1:0]                     poc;
    axi_addr_t                            src_addr;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_luma_addr;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_dec_addr;
    axi_addr_t                            colmv_addr;
    axi_addr_t                            out_addr;
  } desc_t;

endpackage
