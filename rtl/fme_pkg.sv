package fme_pkg;

  // memory port
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int BURST_BEATS_MAX = 16;
  localparam int BURST_LEN_W = 4;
  localparam int READS_OUTSTANDING_MAX = 16;

  // register port
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  // read clients, one AXI ID each
  localparam int RD_CLIENT_COUNT = 4;
  localparam int RD_CLIENT_JOB = 0;
  localparam int RD_CLIENT_SOURCE = 1;
  localparam int RD_CLIENT_WINDOW_FULL = 2;
  localparam int RD_CLIENT_WINDOW_DEC = 3;

  // picture geometry
  localparam int SAMPLE_W = 10;
  localparam int CTU_SIZE = 64;
  localparam int BEAT_SAMPLES = AXI_DATA_W / 16;
  localparam int PIC_DIM_W = 12;
  localparam int CTU_COORD_W = 6;
  localparam int CTU_INDEX_W = 11;
  localparam int CTU_COUNT_W = CTU_INDEX_W + 1;
  localparam int IN_CTU_W = 7;
  localparam int DEC_TILE = 16;
  localparam int DEC_FACTOR = 4;

  // contexts and pictures
  localparam int CONTEXT_COUNT_MAX = 8;
  localparam int CTX_W = 3;
  localparam int SLOT_COUNT = 4;
  localparam int SLOT_W = 2;
  localparam int EPOCH_W = 16;
  localparam int POC_W = 32;
  localparam int QP_W = 6;
  localparam int QP_COUNT = 52;
  localparam int SRC_ENTRY_COUNT = 3;
  localparam int SRC_ENTRY_W = 2;

  // configuration fields
  localparam int RANGE_X_W = 8;
  localparam int RANGE_Y_W = 7;
  localparam int RANGE_X_MAX = 128;
  localparam int RANGE_Y_MAX = 64;
  localparam int REFS_W = 2;
  localparam int TEMPORAL_THR_W = 8;
  localparam int DC_THR_W = 16;
  localparam int LAMBDA_W = 16;

  // search and results
  localparam int REF_COUNT = 2;
  localparam int MV_W = 10;
  localparam int SAD_W = 22;
  localparam int BLOCK_SAD_W = 16;
  localparam int BLOCK_COUNT = 64;
  localparam int NODE_COUNT = 85;
  localparam int PART_COUNT = 169;
  localparam int REFINE_RADIUS = 3;
  localparam int REFINE_OFFSETS = 49;
  localparam int FULL_ROW_SAMPLES = 70;
  localparam int DEC_COLUMN_SAMPLES = 23;
  localparam int MODE_W = 6;
  localparam int INTRA_LIST = 4;
  localparam int ANGULAR_BINS = 33;

  // node and partition numbering
  localparam int NODE_BASE_64 = 0;
  localparam int NODE_BASE_32 = 1;
  localparam int NODE_BASE_16 = 5;
  localparam int NODE_BASE_8 = 21;
  localparam int PART_BASE_64 = 0;
  localparam int PART_BASE_32 = 5;
  localparam int PART_BASE_16 = 25;
  localparam int PART_BASE_8 = 105;

  // output buffer
  localparam int MFIELD_CTU_BYTES = 512;
  localparam int DESCRIPTOR_BYTES = 64;
  localparam int MFIELD_BEATS = 16;
  localparam int DEC_BEATS = 16;

  // window read latencies, request cycle to data cycle
  localparam int WIN_FULL_LATENCY = 9;
  localparam int WIN_DEC_LATENCY = 8;
  localparam int SRC_READ_LATENCY = 2;

  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic signed [MV_W-1:0] mv_component_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  typedef enum logic [1:0] {
    SPATIAL_TEXTURED    = 2'd0,
    SPATIAL_HOMOGENEOUS = 2'd1,
    SPATIAL_FLAT        = 2'd2
  } spatial_class_e;

  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_ABORTED     = 4'd1,
    STATUS_EPOCH_ERROR = 4'd2,
    STATUS_DESC_ERROR  = 4'd3,
    STATUS_DESC_READ   = 4'd4,
    STATUS_READ_ERROR  = 4'd5,
    STATUS_WRITE_ERROR = 4'd6,
    STATUS_DEPENDENCY  = 4'd7
  } status_e;

  typedef enum logic [1:0] {
    BEAT_MFIELD = 2'd0,
    BEAT_DEC    = 2'd1,
    BEAT_RECORD = 2'd2
  } beat_kind_e;

  // configuration of one context, as committed
  typedef struct packed {
    logic [PIC_DIM_W-1:0]      width;
    logic [PIC_DIM_W-1:0]      height;
    logic [REFS_W-1:0]         refs;
    logic [RANGE_X_W-1:0]      range_x;
    logic [RANGE_Y_W-1:0]      range_y;
    logic [TEMPORAL_THR_W-1:0] temporal_thr_h;
    logic [TEMPORAL_THR_W-1:0] temporal_thr_v;
  } cfg_t;

  // one row of the per-QP table
  typedef struct packed {
    logic [LAMBDA_W-1:0] lambda;
    logic [DC_THR_W-1:0] thr_flat;
    logic [DC_THR_W-1:0] thr_homogeneous;
  } qp_row_t;

  // picture slot, filled at dispatch and fixed while the picture is in flight
  typedef struct packed {
    logic [CTX_W-1:0]                     ctx;
    logic [POC_W-1:0]                     poc;
    logic [EPOCH_W-1:0]                   epoch;
    logic [QP_W-1:0]                      qp;
    cfg_t                                 cfg;
    qp_row_t                              qp_row;
    logic [REF_COUNT-1:0]                 ref_use;
    logic                                 colmv_use;
    axi_addr_t                            src_addr;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_luma_addr;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_dec_addr;
    axi_addr_t                            colmv_addr;
    axi_addr_t                            record_addr;
    axi_addr_t                            mfield_addr;
    axi_addr_t                            dec_addr;
    logic [CTU_COORD_W-1:0]               ctu_cols;
    logic [CTU_COORD_W-1:0]               ctu_rows;
    logic [CTU_COUNT_W-1:0]               ctu_count;
    logic                                 dep_valid;
    logic [SLOT_W-1:0]                    dep_slot;
    logic [REF_COUNT-1:0]                 dep_ref_dec;
    logic                                 dep_colmv;
  } slot_t;

  // picture slot progress, changing while the picture is in flight
  typedef struct packed {
    logic                   busy;
    logic [CTU_COUNT_W-1:0] ctu_limit;
    logic [CTU_COUNT_W-1:0] ctus_acked;
    logic                   ended;
    logic                   failed;
  } slot_state_t;

  // identity of one CTU as it travels down the pipeline
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [CTU_INDEX_W-1:0] index;
    logic [CTU_COORD_W-1:0] cx;
    logic [CTU_COORD_W-1:0] cy;
    logic [IN_CTU_W-1:0]    width_in;
    logic [IN_CTU_W-1:0]    height_in;
  } ctu_tag_t;

  // one source row to the analyzers, rows already clamped to the picture
  typedef struct packed {
    ctu_tag_t                          tag;
    logic [5:0]                        row;
    logic [CTU_SIZE-1:0][SAMPLE_W-1:0] samples;
  } src_row_t;

  typedef logic [DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] dec_tile_t;

  // one CTU handed to the motion search
  typedef struct packed {
    ctu_tag_t               tag;
    logic [SRC_ENTRY_W-1:0] entry;
    dec_tile_t              dec_tile;
  } me_token_t;

  typedef struct packed {
    logic          valid;
    mv_component_t mvx;
    mv_component_t mvy;
  } mv_t;

  typedef struct packed {
    logic             valid;
    mv_component_t    mvx;
    mv_component_t    mvy;
    logic [SAD_W-1:0] sad;
  } part_result_t;

  // neighbour vectors read from the line buffer before it is overwritten
  typedef struct packed {
    mv_t [REF_COUNT-1:0][7:0] left;
    mv_t [REF_COUNT-1:0][7:0] above;
    mv_t [REF_COUNT-1:0]      above_left;
    mv_t [REF_COUNT-1:0]      above_right;
  } nbr_snapshot_t;

  // window read requests
  typedef struct packed {
    logic                      ref_sel;
    logic signed [PIC_DIM_W:0] x;
    logic signed [PIC_DIM_W:0] y;
  } win_full_req_t;

  typedef struct packed {
    logic                        ref_sel;
    logic signed [PIC_DIM_W-2:0] x;
    logic signed [PIC_DIM_W-2:0] y;
  } win_dec_req_t;

  typedef logic [FULL_ROW_SAMPLES-1:0][SAMPLE_W-1:0] win_full_row_t;
  typedef logic [DEC_COLUMN_SAMPLES-1:0][SAMPLE_W-1:0] win_dec_column_t;

  // motion search results of one CTU, as the models see them
  typedef struct packed {
    ctu_tag_t                                     tag;
    logic [REF_COUNT-1:0]                         searched;
    mv_t [REF_COUNT-1:0]                          anchor;
    part_result_t [REF_COUNT-1:0][PART_COUNT-1:0] part;
    nbr_snapshot_t                                nbr;
    mv_t [BLOCK_COUNT-1:0]                        colmv0;
    dec_tile_t                                    dec_tile;
  } motion_result_t;

  typedef struct packed {
    logic homogeneous;
    logic skip_candidate;
    logic early_termination;
  } temporal_class_t;

  // fields of a motion result that stay beside the result store
  typedef struct packed {
    ctu_tag_t             tag;
    logic [REF_COUNT-1:0] searched;
    mv_t [REF_COUNT-1:0]  anchor;
  } motion_head_t;

  typedef struct packed {
    motion_head_t                     motion;
    temporal_class_t [NODE_COUNT-1:0] temporal;
  } classified_t;

  // one word of the classifier's result store
  localparam int RESULT_SLOTS = 10;
  localparam int RESULT_WORDS = 45;
  localparam int RESULT_WORD_ADDR_W = 6;

  typedef part_result_t [RESULT_SLOTS-1:0] result_word_t;
  typedef logic [RESULT_WORD_ADDR_W-1:0] result_addr_t;

  // store words as the motion search writes them, one half a reference
  localparam int RESULT_HALF_SLOTS = RESULT_SLOTS / REF_COUNT;
  localparam int RESULT_PART_WORDS = 37;

  typedef part_result_t [RESULT_HALF_SLOTS-1:0] result_half_t;

  typedef struct packed {
    logic                         last;
    logic                         view;
    logic [REF_COUNT-1:0]         half;
    result_addr_t                 word;
    result_half_t [REF_COUNT-1:0] data;
  } result_write_t;

  // fields of a CTU handed over when the motion search opens it at the classifier
  typedef struct packed {
    motion_head_t          head;
    nbr_snapshot_t         nbr;
    mv_t [BLOCK_COUNT-1:0] colmv0;
  } motion_open_t;

  // analysis of one CTU
  typedef struct packed {
    ctu_tag_t                                          tag;
    spatial_class_e [NODE_COUNT-1:0]                   spatial;
    logic [NODE_COUNT-1:0][INTRA_LIST-1:0][MODE_W-1:0] intra;
  } analysis_t;

  typedef struct packed {
    ctu_tag_t                   tag;
    logic [NODE_COUNT-1:0][1:0] spatial;
  } spatial_result_t;

  typedef struct packed {
    ctu_tag_t                                          tag;
    logic [NODE_COUNT-1:0][INTRA_LIST-1:0][MODE_W-1:0] intra;
  } direction_result_t;

  // write stream from the decision unit to the record writer
  typedef struct packed {
    ctu_tag_t              tag;
    beat_kind_e            kind;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } wr_beat_t;

  // read client request and returned beat
  typedef struct packed {
    axi_addr_t              addr;
    logic [BURST_LEN_W-1:0] len;
  } rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } rd_beat_t;

  // completion entry
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    status_e                status;
    logic [CTU_COUNT_W-1:0] ctus_done;
    logic [POC_W-1:0]       poc;
    logic [31:0]            cycles;
  } completion_t;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [POC_W-1:0]       poc;
    logic [CTU_INDEX_W-1:0] index;
  } notify_t;

endpackage
