module fme_top
  import fme_pkg::*;
#(
    parameter int CONTEXTS = 8,
    parameter int ENGINES = 4,
    parameter int MAX_WIDTH = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic clk,
    input logic rst_n,

    // register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // memory port
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // record notify stream
    output logic                   notify_valid,
    input  logic                   notify_ready,
    output logic [      CTX_W-1:0] notify_ctx,
    output logic [      POC_W-1:0] notify_poc,
    output logic [CTU_INDEX_W-1:0] notify_ctu,

    output logic irq
);

  logic core_rst_n;

  // reset release
  fme_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(core_rst_n)
  );

  // slot table
  slot_t           [     SLOT_COUNT-1:0]                  job_slot_cfg;
  slot_state_t     [     SLOT_COUNT-1:0]                  job_slot_state;

  // picture queues
  logic                                                   job_sf_pic_valid;
  logic                                                   job_sf_pic_ready;
  logic            [         SLOT_W-1:0]                  job_sf_pic_slot;
  logic                                                   job_win_pic_valid;
  logic                                                   job_win_pic_ready;
  logic            [         SLOT_W-1:0]                  job_win_pic_slot;

  // source progress and errors
  logic                                                   sf_job_ctu_start_valid;
  logic            [         SLOT_W-1:0]                  sf_job_ctu_start_slot;
  logic            [    CTU_INDEX_W-1:0]                  sf_job_ctu_start_index;
  logic                                                   sf_job_pic_started_valid;
  logic            [         SLOT_W-1:0]                  sf_job_pic_started_slot;
  logic                                                   sf_job_err_valid;
  logic            [         SLOT_W-1:0]                  sf_job_err_slot;
  logic                                                   win_job_err_valid;
  logic            [         SLOT_W-1:0]                  win_job_err_slot;
  logic            [     SLOT_COUNT-1:0]                  sf_job_slot_reading;
  logic            [     SLOT_COUNT-1:0]                  win_job_slot_reading;
  logic            [     SLOT_COUNT-1:0]                  unit_job_slot_reading;

  // record writer progress
  logic                                                   rw_job_ctu_done_valid;
  logic            [         SLOT_W-1:0]                  rw_job_ctu_done_slot;
  logic                                                   rw_job_ctu_done_error;

  // read clients
  logic            [RD_CLIENT_COUNT-1:0]                  rd_req_valid;
  logic            [RD_CLIENT_COUNT-1:0]                  rd_req_ready;
  rd_req_t         [RD_CLIENT_COUNT-1:0]                  rd_req;
  logic            [RD_CLIENT_COUNT-1:0]                  rd_beat_valid;
  rd_beat_t        [RD_CLIENT_COUNT-1:0]                  rd_beat;

  // write client
  logic                                                   wr_aw_valid;
  logic                                                   wr_aw_ready;
  logic            [       AXI_ID_W-1:0]                  wr_aw_id;
  logic            [     AXI_ADDR_W-1:0]                  wr_aw_addr;
  logic            [    BURST_LEN_W-1:0]                  wr_aw_len;
  logic                                                   wr_w_valid;
  logic                                                   wr_w_ready;
  logic            [     AXI_DATA_W-1:0]                  wr_w_data;
  logic                                                   wr_w_last;
  logic                                                   wr_b_valid;
  logic            [       AXI_ID_W-1:0]                  wr_b_id;
  logic                                                   wr_b_err;
  logic                                                   axi_cnt_rd_beat;
  logic                                                   axi_cnt_wr_beat;

  // source streams
  logic                                                   sf_ana_row_valid;
  logic                                                   sf_ana_row_ready;
  src_row_t                                               sf_ana_row;
  logic                                                   sf_me_token_valid;
  logic                                                   sf_me_token_ready;
  me_token_t                                              sf_me_token;
  logic                                                   me_sf_rd_en;
  logic            [    SRC_ENTRY_W-1:0]                  me_sf_rd_entry;
  logic            [                5:0]                  me_sf_rd_row;
  logic            [       CTU_SIZE-1:0][   SAMPLE_W-1:0] sf_me_rd_samples;
  logic                                                   me_sf_release;

  // window
  logic            [      REF_COUNT-1:0]                  win_me_coarse_ready;
  logic            [      REF_COUNT-1:0]                  win_me_fine_ready;
  logic                                                   win_me_colmv_ready;
  mv_t             [      REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv;
  logic                                                   me_win_ctu_done;
  logic                                                   me_win_full_req_valid;
  logic                                                   win_me_full_req_ready;
  win_full_req_t                                          me_win_full_req;
  win_full_row_t                                          win_me_full_row;
  logic                                                   me_win_dec_req_valid;
  logic                                                   win_me_dec_req_ready;
  win_dec_req_t                                           me_win_dec_req;
  win_dec_column_t                                        win_me_dec_column;

  // results
  logic                                                   me_tc_open_valid;
  logic                                                   tc_me_open_ready;
  motion_open_t                                           me_tc_open;
  logic                                                   me_tc_write_valid;
  result_write_t                                          me_tc_write;
  logic                                                   ana_dec_result_valid;
  logic                                                   ana_dec_result_ready;
  analysis_t                                              ana_dec_result;
  logic                                                   dec_rw_beat_valid;
  logic                                                   dec_rw_beat_ready;
  wr_beat_t                                               dec_rw_beat;

  assign unit_job_slot_reading = sf_job_slot_reading | win_job_slot_reading;

  // register bus
  logic                                              reg_job_req_valid;
  logic                                              reg_job_req_write;
  logic        [                    AXIL_ADDR_W-1:0] reg_job_req_addr;
  logic        [                    AXIL_DATA_W-1:0] reg_job_req_wdata;
  logic        [                  AXIL_DATA_W/8-1:0] reg_job_req_wstrb;
  logic                                              job_reg_req_ready;
  logic                                              job_reg_rsp_valid;
  logic        [                    AXIL_DATA_W-1:0] job_reg_rsp_rdata;
  logic                                              reg_job_enable;
  logic                                              reg_job_cpl_pop;
  logic                                              job_reg_cpl_valid;
  completion_t                                       job_reg_cpl_entry;
  logic        [fme_job_pkg::COMPLETION_COUNT_W-1:0] job_reg_cpl_count;
  logic                                              job_reg_cpl_error;
  logic                                              job_reg_abort_done;
  logic                                              job_reg_commit_reject;
  logic                                              job_busy;
  logic                                              job_ctu_done;

  // external handshakes before the reset gate
  logic                                              regfile_awready;
  logic                                              regfile_wready;
  logic                                              regfile_bvalid;
  logic                                              regfile_arready;
  logic                                              regfile_rvalid;
  logic                                              regfile_irq;
  logic                                              axi_awvalid;
  logic                                              axi_wvalid;
  logic                                              axi_bready;
  logic                                              axi_arvalid;
  logic                                              axi_rready;
  logic                                              writer_notify_valid;
  logic                                              notify_writer_ready;

  // Handshake outputs are gated with the synchronized reset, so no port takes a transfer
  // until every unit behind it has left reset.
  assign s_axil_awready      = regfile_awready & core_rst_n;
  assign s_axil_wready       = regfile_wready & core_rst_n;
  assign s_axil_bvalid       = regfile_bvalid & core_rst_n;
  assign s_axil_arready      = regfile_arready & core_rst_n;
  assign s_axil_rvalid       = regfile_rvalid & core_rst_n;
  assign irq                 = regfile_irq & core_rst_n;
  assign m_axi_awvalid       = axi_awvalid & core_rst_n;
  assign m_axi_wvalid        = axi_wvalid & core_rst_n;
  assign m_axi_bready        = axi_bready & core_rst_n;
  assign m_axi_arvalid       = axi_arvalid & core_rst_n;
  assign m_axi_rready        = axi_rready & core_rst_n;
  assign notify_valid        = writer_notify_valid & core_rst_n;
  assign notify_writer_ready = notify_ready & core_rst_n;

  // register file
  fme_regfile #(
      .CONTEXTS  (CONTEXTS),
      .ENGINES   (ENGINES),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_regfile (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (regfile_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (regfile_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (regfile_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (regfile_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (regfile_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .reg_job_req_valid    (reg_job_req_valid),
      .reg_job_req_write    (reg_job_req_write),
      .reg_job_req_addr     (reg_job_req_addr),
      .reg_job_req_wdata    (reg_job_req_wdata),
      .reg_job_req_wstrb    (reg_job_req_wstrb),
      .job_reg_req_ready    (job_reg_req_ready),
      .job_reg_rsp_valid    (job_reg_rsp_valid),
      .job_reg_rsp_rdata    (job_reg_rsp_rdata),
      .reg_job_enable       (reg_job_enable),
      .reg_job_cpl_pop      (reg_job_cpl_pop),
      .job_reg_cpl_valid    (job_reg_cpl_valid),
      .job_reg_cpl_entry    (job_reg_cpl_entry),
      .job_reg_cpl_count    (job_reg_cpl_count),
      .job_reg_cpl_error    (job_reg_cpl_error),
      .job_reg_abort_done   (job_reg_abort_done),
      .job_reg_commit_reject(job_reg_commit_reject),
      .job_busy             (job_busy),
      .job_ctu_done         (job_ctu_done),
      .axi_cnt_rd_beat      (axi_cnt_rd_beat),
      .axi_cnt_wr_beat      (axi_cnt_wr_beat),
      .irq                  (regfile_irq)
  );

  // job and context unit
  fme_job #(
      .CONTEXTS  (CONTEXTS),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_job (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .reg_job_req_valid       (reg_job_req_valid),
      .reg_job_req_write       (reg_job_req_write),
      .reg_job_req_addr        (reg_job_req_addr),
      .reg_job_req_wdata       (reg_job_req_wdata),
      .reg_job_req_wstrb       (reg_job_req_wstrb),
      .job_reg_req_ready       (job_reg_req_ready),
      .job_reg_rsp_valid       (job_reg_rsp_valid),
      .job_reg_rsp_rdata       (job_reg_rsp_rdata),
      .reg_job_enable          (reg_job_enable),
      .reg_job_cpl_pop         (reg_job_cpl_pop),
      .job_reg_cpl_valid       (job_reg_cpl_valid),
      .job_reg_cpl_entry       (job_reg_cpl_entry),
      .job_reg_cpl_count       (job_reg_cpl_count),
      .job_reg_cpl_error       (job_reg_cpl_error),
      .job_reg_abort_done      (job_reg_abort_done),
      .job_reg_commit_reject   (job_reg_commit_reject),
      .job_rd_req_valid        (rd_req_valid[RD_CLIENT_JOB]),
      .job_rd_req_ready        (rd_req_ready[RD_CLIENT_JOB]),
      .job_rd_req              (rd_req[RD_CLIENT_JOB]),
      .job_rd_beat_valid       (rd_beat_valid[RD_CLIENT_JOB]),
      .job_rd_beat             (rd_beat[RD_CLIENT_JOB]),
      .job_slot_cfg            (job_slot_cfg),
      .job_slot_state          (job_slot_state),
      .job_sf_pic_valid        (job_sf_pic_valid),
      .job_sf_pic_ready        (job_sf_pic_ready),
      .job_sf_pic_slot         (job_sf_pic_slot),
      .job_win_pic_valid       (job_win_pic_valid),
      .job_win_pic_ready       (job_win_pic_ready),
      .job_win_pic_slot        (job_win_pic_slot),
      .sf_job_ctu_start_valid  (sf_job_ctu_start_valid),
      .sf_job_ctu_start_slot   (sf_job_ctu_start_slot),
      .sf_job_ctu_start_index  (sf_job_ctu_start_index),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot (sf_job_pic_started_slot),
      .sf_job_err_valid        (sf_job_err_valid),
      .sf_job_err_slot         (sf_job_err_slot),
      .win_job_err_valid       (win_job_err_valid),
      .win_job_err_slot        (win_job_err_slot),
      .rw_job_ctu_done_valid   (rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot    (rw_job_ctu_done_slot),
      .rw_job_ctu_done_error   (rw_job_ctu_done_error),
      .unit_job_slot_reading   (unit_job_slot_reading),
      .job_busy                (job_busy),
      .job_ctu_done            (job_ctu_done)
  );

  // memory port
  fme_axi_manager u_axi_manager (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .m_axi_awvalid  (axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_wvalid   (axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req         (rd_req),
      .rd_beat_valid  (rd_beat_valid),
      .rd_beat        (rd_beat),
      .wr_aw_valid    (wr_aw_valid),
      .wr_aw_ready    (wr_aw_ready),
      .wr_aw_id       (wr_aw_id),
      .wr_aw_addr     (wr_aw_addr),
      .wr_aw_len      (wr_aw_len),
      .wr_w_valid     (wr_w_valid),
      .wr_w_ready     (wr_w_ready),
      .wr_w_data      (wr_w_data),
      .wr_w_last      (wr_w_last),
      .wr_b_valid     (wr_b_valid),
      .wr_b_id        (wr_b_id),
      .wr_b_err       (wr_b_err),
      .axi_cnt_rd_beat(axi_cnt_rd_beat),
      .axi_cnt_wr_beat(axi_cnt_wr_beat)
  );

  // source fetch
  fme_source_fetch #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_source_fetch (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .job_slot_cfg            (job_slot_cfg),
      .job_slot_state          (job_slot_state),
      .job_sf_pic_valid        (job_sf_pic_valid),
      .job_sf_pic_ready        (job_sf_pic_ready),
      .job_sf_pic_slot         (job_sf_pic_slot),
      .sf_job_ctu_start_valid  (sf_job_ctu_start_valid),
      .sf_job_ctu_start_slot   (sf_job_ctu_start_slot),
      .sf_job_ctu_start_index  (sf_job_ctu_start_index),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot (sf_job_pic_started_slot),
      .sf_job_err_valid        (sf_job_err_valid),
      .sf_job_err_slot         (sf_job_err_slot),
      .sf_job_slot_reading     (sf_job_slot_reading),
      .sf_rd_req_valid         (rd_req_valid[RD_CLIENT_SOURCE]),
      .sf_rd_req_ready         (rd_req_ready[RD_CLIENT_SOURCE]),
      .sf_rd_req               (rd_req[RD_CLIENT_SOURCE]),
      .sf_rd_beat_valid        (rd_beat_valid[RD_CLIENT_SOURCE]),
      .sf_rd_beat              (rd_beat[RD_CLIENT_SOURCE]),
      .sf_ana_row_valid        (sf_ana_row_valid),
      .sf_ana_row_ready        (sf_ana_row_ready),
      .sf_ana_row              (sf_ana_row),
      .sf_me_token_valid       (sf_me_token_valid),
      .sf_me_token_ready       (sf_me_token_ready),
      .sf_me_token             (sf_me_token),
      .me_sf_rd_en             (me_sf_rd_en),
      .me_sf_rd_entry          (me_sf_rd_entry),
      .me_sf_rd_row            (me_sf_rd_row),
      .sf_me_rd_samples        (sf_me_rd_samples),
      .me_sf_release           (me_sf_release)
  );

  // window cache
  fme_window #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_window (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .job_slot_cfg          (job_slot_cfg),
      .job_slot_state        (job_slot_state),
      .job_win_pic_valid     (job_win_pic_valid),
      .job_win_pic_ready     (job_win_pic_ready),
      .job_win_pic_slot      (job_win_pic_slot),
      .win_me_coarse_ready   (win_me_coarse_ready),
      .win_me_fine_ready     (win_me_fine_ready),
      .win_me_colmv_ready    (win_me_colmv_ready),
      .win_me_colmv          (win_me_colmv),
      .me_win_ctu_done       (me_win_ctu_done),
      .me_win_full_req_valid (me_win_full_req_valid),
      .win_me_full_req_ready (win_me_full_req_ready),
      .me_win_full_req       (me_win_full_req),
      .win_me_full_row       (win_me_full_row),
      .me_win_dec_req_valid  (me_win_dec_req_valid),
      .win_me_dec_req_ready  (win_me_dec_req_ready),
      .me_win_dec_req        (me_win_dec_req),
      .win_me_dec_column     (win_me_dec_column),
      .win_rd_full_req_valid (rd_req_valid[RD_CLIENT_WINDOW_FULL]),
      .win_rd_full_req_ready (rd_req_ready[RD_CLIENT_WINDOW_FULL]),
      .win_rd_full_req       (rd_req[RD_CLIENT_WINDOW_FULL]),
      .win_rd_full_beat_valid(rd_beat_valid[RD_CLIENT_WINDOW_FULL]),
      .win_rd_full_beat      (rd_beat[RD_CLIENT_WINDOW_FULL]),
      .win_rd_dec_req_valid  (rd_req_valid[RD_CLIENT_WINDOW_DEC]),
      .win_rd_dec_req_ready  (rd_req_ready[RD_CLIENT_WINDOW_DEC]),
      .win_rd_dec_req        (rd_req[RD_CLIENT_WINDOW_DEC]),
      .win_rd_dec_beat_valid (rd_beat_valid[RD_CLIENT_WINDOW_DEC]),
      .win_rd_dec_beat       (rd_beat[RD_CLIENT_WINDOW_DEC]),
      .win_job_err_valid     (win_job_err_valid),
      .win_job_err_slot      (win_job_err_slot),
      .win_job_slot_reading  (win_job_slot_reading)
  );

  // spatial and direction analysis
  fme_analysis u_analysis (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .job_slot_cfg        (job_slot_cfg),
      .sf_ana_row_valid    (sf_ana_row_valid),
      .sf_ana_row_ready    (sf_ana_row_ready),
      .sf_ana_row          (sf_ana_row),
      .ana_dec_result_valid(ana_dec_result_valid),
      .ana_dec_result_ready(ana_dec_result_ready),
      .ana_dec_result      (ana_dec_result)
  );

  // motion search
  fme_motion #(
      .ENGINES   (ENGINES),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_motion (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .job_slot_cfg         (job_slot_cfg),
      .job_slot_state       (job_slot_state),
      .sf_me_token_valid    (sf_me_token_valid),
      .sf_me_token_ready    (sf_me_token_ready),
      .sf_me_token          (sf_me_token),
      .me_sf_rd_en          (me_sf_rd_en),
      .me_sf_rd_entry       (me_sf_rd_entry),
      .me_sf_rd_row         (me_sf_rd_row),
      .sf_me_rd_samples     (sf_me_rd_samples),
      .me_sf_release        (me_sf_release),
      .win_me_coarse_ready  (win_me_coarse_ready),
      .win_me_fine_ready    (win_me_fine_ready),
      .win_me_colmv_ready   (win_me_colmv_ready),
      .win_me_colmv         (win_me_colmv),
      .me_win_ctu_done      (me_win_ctu_done),
      .me_win_full_req_valid(me_win_full_req_valid),
      .win_me_full_req_ready(win_me_full_req_ready),
      .me_win_full_req      (me_win_full_req),
      .win_me_full_row      (win_me_full_row),
      .me_win_dec_req_valid (me_win_dec_req_valid),
      .win_me_dec_req_ready (win_me_dec_req_ready),
      .me_win_dec_req       (me_win_dec_req),
      .win_me_dec_column    (win_me_dec_column),
      .me_tc_open_valid     (me_tc_open_valid),
      .tc_me_open_ready     (tc_me_open_ready),
      .me_tc_open           (me_tc_open),
      .me_tc_write_valid    (me_tc_write_valid),
      .me_tc_write          (me_tc_write)
  );

  // temporal classifier and decision
  fme_mode_decision u_mode_decision (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .job_slot_cfg        (job_slot_cfg),
      .me_tc_open_valid    (me_tc_open_valid),
      .tc_me_open_ready    (tc_me_open_ready),
      .me_tc_open          (me_tc_open),
      .me_tc_write_valid   (me_tc_write_valid),
      .me_tc_write         (me_tc_write),
      .ana_dec_result_valid(ana_dec_result_valid),
      .ana_dec_result_ready(ana_dec_result_ready),
      .ana_dec_result      (ana_dec_result),
      .dec_rw_beat_valid   (dec_rw_beat_valid),
      .dec_rw_beat_ready   (dec_rw_beat_ready),
      .dec_rw_beat         (dec_rw_beat)
  );

  // record writer
  fme_record_writer u_record_writer (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .job_slot_cfg         (job_slot_cfg),
      .dec_rw_beat_valid    (dec_rw_beat_valid),
      .dec_rw_beat_ready    (dec_rw_beat_ready),
      .dec_rw_beat          (dec_rw_beat),
      .wr_aw_valid          (wr_aw_valid),
      .wr_aw_ready          (wr_aw_ready),
      .wr_aw_id             (wr_aw_id),
      .wr_aw_addr           (wr_aw_addr),
      .wr_aw_len            (wr_aw_len),
      .wr_w_valid           (wr_w_valid),
      .wr_w_ready           (wr_w_ready),
      .wr_w_data            (wr_w_data),
      .wr_w_last            (wr_w_last),
      .wr_b_valid           (wr_b_valid),
      .wr_b_id              (wr_b_id),
      .wr_b_err             (wr_b_err),
      .rw_job_ctu_done_valid(rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot (rw_job_ctu_done_slot),
      .rw_job_ctu_done_error(rw_job_ctu_done_error),
      .notify_valid         (writer_notify_valid),
      .notify_ready         (notify_writer_ready),
      .notify_ctx           (notify_ctx),
      .notify_poc           (notify_poc),
      .notify_ctu           (notify_ctu)
  );

endmodule
