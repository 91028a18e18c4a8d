module fme_job
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS   = 8,
    parameter int MAX_WIDTH  = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic clk,
    input logic rst_n,

    // register bus
    input  logic                  reg_job_req_valid,
    input  logic                  reg_job_req_write,
    input  logic [REG_ADDR_W-1:0] reg_job_req_addr,
    input  logic [REG_DATA_W-1:0] reg_job_req_wdata,
    input  logic [REG_STRB_W-1:0] reg_job_req_wstrb,
    output logic                  job_reg_req_ready,
    output logic                  job_reg_rsp_valid,
    output logic [REG_DATA_W-1:0] job_reg_rsp_rdata,

    // global controls and completion queue
    input  logic                                 reg_job_enable,
    input  logic                                 reg_job_cpl_pop,
    output logic                                 job_reg_cpl_valid,
    output completion_t                          job_reg_cpl_entry,
    output logic        [COMPLETION_COUNT_W-1:0] job_reg_cpl_count,
    output logic                                 job_reg_cpl_error,
    output logic                                 job_reg_abort_done,
    output logic                                 job_reg_commit_reject,

    // descriptor read client
    output logic     job_rd_req_valid,
    input  logic     job_rd_req_ready,
    output rd_req_t  job_rd_req,
    input  logic     job_rd_beat_valid,
    input  rd_beat_t job_rd_beat,

    // slot table
    output slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    output slot_state_t [SLOT_COUNT-1:0] job_slot_state,

    // picture queues
    output logic              job_sf_pic_valid,
    input  logic              job_sf_pic_ready,
    output logic [SLOT_W-1:0] job_sf_pic_slot,
    output logic              job_win_pic_valid,
    input  logic              job_win_pic_ready,
    output logic [SLOT_W-1:0] job_win_pic_slot,

    // progress and errors
    input logic                   sf_job_ctu_start_valid,
    input logic [     SLOT_W-1:0] sf_job_ctu_start_slot,
    input logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index,
    input logic                   sf_job_pic_started_valid,
    input logic [     SLOT_W-1:0] sf_job_pic_started_slot,
    input logic                   sf_job_err_valid,
    input logic [     SLOT_W-1:0] sf_job_err_slot,
    input logic                   win_job_err_valid,
    input logic [     SLOT_W-1:0] win_job_err_slot,
    input logic                   rw_job_ctu_done_valid,
    input logic [     SLOT_W-1:0] rw_job_ctu_done_slot,
    input logic                   rw_job_ctu_done_error,
    input logic [ SLOT_COUNT-1:0] unit_job_slot_reading,

    // counters
    output logic job_busy,
    output logic job_ctu_done
);

  localparam int CtxIndexW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int CreditW = COMPLETION_COUNT_W;
  localparam int RegionW = REG_ADDR_W - CTX_REGION_SHIFT;
  localparam logic [RegionW-1:0] RegionFirst = RegionW'(CTX_REGION_BASE >> CTX_REGION_SHIFT);

  // register bus request, held for the contexts
  logic req_held_q;
  logic req_write_q;
  logic [REG_ADDR_W-1:0] req_addr_q;
  logic [REG_DATA_W-1:0] req_wdata_q;
  logic [REG_STRB_W-1:0] req_wstrb_q;
  logic req_accept;

  // register bus decode
  logic [RegionW-1:0] req_region;
  logic [RegionW-1:0] req_ctx_wide;
  logic req_in_range;
  logic [CtxIndexW-1:0] req_ctx;
  logic [CONTEXTS-1:0] ctx_req_valid;
  logic [CONTEXTS-1:0] ctx_rsp_valid;
  logic [CONTEXTS-1:0][REG_DATA_W-1:0] ctx_rsp_rdata;

  // contexts
  logic [CONTEXTS-1:0] ctx_fetch_need;
  axi_addr_t [CONTEXTS-1:0] ctx_fetch_addr;
  logic [CONTEXTS-1:0] fetch_ctx_grant;
  logic [CONTEXTS-1:0] fetch_ctx_beat_valid;
  logic fetch_ctx_beat_second;
  logic [AXI_DATA_W-1:0] fetch_ctx_beat_data;
  logic fetch_ctx_beat_err;
  logic [CONTEXTS-1:0] ctx_sched_ready;
  logic [CONTEXTS-1:0] ctx_sched_epoch_ok;
  desc_t [CONTEXTS-1:0] ctx_sched_desc;
  cfg_t [CONTEXTS-1:0] ctx_sched_cfg;
  logic [CONTEXTS-1:0] ctx_sched_new_geometry;
  qp_row_t [CONTEXTS-1:0] ctx_sched_qp_row;
  logic [CONTEXTS-1:0] sched_ctx_check;
  logic [CONTEXTS-1:0] sched_ctx_fire;
  logic [CONTEXTS-1:0][1:0] sched_ctx_inflight;
  logic [CONTEXTS-1:0] sched_ctx_colmv_usable;
  logic [CONTEXTS-1:0] sched_cpl_hold;
  logic [CONTEXTS-1:0] ctx_retire_valid;
  status_e [CONTEXTS-1:0] ctx_retire_status;
  logic [CONTEXTS-1:0][POC_W-1:0] ctx_retire_poc;
  logic [CONTEXTS-1:0] cpl_ctx_retire_ready;
  logic [CONTEXTS-1:0] ctx_abort_pending;
  logic [CONTEXTS-1:0] ctx_abort_done;
  logic [CONTEXTS-1:0] ctx_commit_reject;

  // slots
  logic sched_slot_alloc;
  logic [SLOT_W-1:0] sched_slot_alloc_slot;
  slot_t sched_slot_alloc_cfg;
  logic sched_slot_pred_failed;
  logic [SLOT_COUNT-1:0] slot_busy;
  logic [SLOT_COUNT-1:0] slot_release;
  logic [SLOT_COUNT-1:0] slot_fail;
  logic [SLOT_COUNT-1:0] slot_cpl_valid;
  completion_t [SLOT_COUNT-1:0] slot_cpl_entry;
  logic [SLOT_COUNT-1:0] cpl_slot_grant;

  // completion queue
  logic cpl_push;
  completion_t cpl_push_entry;
  logic cpl_pop;
  logic cpl_in_ready;
  logic [CreditW-1:0] cpl_credit_q;
  logic fetch_cpl_reserve;

  // events
  logic cpl_error_q;
  logic ctu_done_q;

  // A request is taken into a register before it is decoded, so the ready seen by the
  // register file is a flop and holds no path from its valid. Every context takes its
  // request in the cycle after, so the register is free again one cycle later.
  assign job_reg_req_ready = !req_held_q;
  assign req_accept = reg_job_req_valid && !req_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= req_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_write_q <= reg_job_req_write;
      req_addr_q  <= reg_job_req_addr;
      req_wdata_q <= reg_job_req_wdata;
      req_wstrb_q <= reg_job_req_wstrb;
    end
  end

  // held request to the context regions
  assign req_region = req_addr_q[REG_ADDR_W-1:CTX_REGION_SHIFT];
  assign req_ctx_wide = req_region - RegionFirst;
  assign req_in_range = (req_region >= RegionFirst) && (32'(req_ctx_wide) < CONTEXTS);
  assign req_ctx = CtxIndexW'(req_ctx_wide);

  always_comb begin
    ctx_req_valid = '0;
    if (req_held_q && req_in_range) begin
      ctx_req_valid[req_ctx] = 1'b1;
    end
  end

  // Requests outside every context are acknowledged at once and read as 0.
  logic stray_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_rsp_q <= 1'b0;
    end else begin
      stray_rsp_q <= req_held_q && !req_in_range;
    end
  end

  always_comb begin
    job_reg_rsp_valid = stray_rsp_q;
    job_reg_rsp_rdata = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_rsp_valid[c]) begin
        job_reg_rsp_valid = 1'b1;
        job_reg_rsp_rdata = ctx_rsp_rdata[c];
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    fme_job_context #(
        .CONTEXT_INDEX(c),
        .MAX_WIDTH    (MAX_WIDTH),
        .MAX_HEIGHT   (MAX_HEIGHT)
    ) u_context (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .reg_ctx_req_valid_i     (ctx_req_valid[c]),
        .reg_ctx_req_write_i     (req_write_q),
        .reg_ctx_req_offset_i    (req_addr_q[CTX_OFFSET_W-1:0]),
        .reg_ctx_req_wdata_i     (req_wdata_q),
        .reg_ctx_req_wstrb_i     (req_wstrb_q),
        .ctx_reg_rsp_valid_o     (ctx_rsp_valid[c]),
        .ctx_reg_rsp_rdata_o     (ctx_rsp_rdata[c]),
        .ctx_fetch_need_o        (ctx_fetch_need[c]),
        .ctx_fetch_addr_o        (ctx_fetch_addr[c]),
        .fetch_ctx_grant_i       (fetch_ctx_grant[c]),
        .fetch_ctx_beat_valid_i  (fetch_ctx_beat_valid[c]),
        .fetch_ctx_beat_second_i (fetch_ctx_beat_second),
        .fetch_ctx_beat_data_i   (fetch_ctx_beat_data),
        .fetch_ctx_beat_err_i    (fetch_ctx_beat_err),
        .ctx_sched_ready_o       (ctx_sched_ready[c]),
        .ctx_sched_epoch_ok_o    (ctx_sched_epoch_ok[c]),
        .ctx_sched_desc_o        (ctx_sched_desc[c]),
        .ctx_sched_cfg_o         (ctx_sched_cfg[c]),
        .ctx_sched_new_geometry_o(ctx_sched_new_geometry[c]),
        .sched_ctx_check_i       (sched_ctx_check[c]),
        .sched_ctx_fire_i        (sched_ctx_fire[c]),
        .ctx_sched_qp_row_o      (ctx_sched_qp_row[c]),
        .sched_ctx_inflight_i    (sched_ctx_inflight[c]),
        .sched_ctx_colmv_usable_i(sched_ctx_colmv_usable[c]),
        .ctx_cpl_retire_valid_o  (ctx_retire_valid[c]),
        .ctx_cpl_retire_status_o (ctx_retire_status[c]),
        .ctx_cpl_retire_poc_o    (ctx_retire_poc[c]),
        .cpl_ctx_retire_ready_i  (cpl_ctx_retire_ready[c]),
        .ctx_job_abort_pending_o (ctx_abort_pending[c]),
        .ctx_job_abort_done_o    (ctx_abort_done[c]),
        .ctx_job_commit_reject_o (ctx_commit_reject[c])
    );
  end

  fme_job_fetch #(
      .CONTEXTS(CONTEXTS)
  ) u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx_fetch_need_i       (ctx_fetch_need),
      .ctx_fetch_addr_i       (ctx_fetch_addr),
      .fetch_ctx_grant_o      (fetch_ctx_grant),
      .fetch_ctx_beat_valid_o (fetch_ctx_beat_valid),
      .fetch_ctx_beat_second_o(fetch_ctx_beat_second),
      .fetch_ctx_beat_data_o  (fetch_ctx_beat_data),
      .fetch_ctx_beat_err_o   (fetch_ctx_beat_err),
      .fetch_cpl_credit_i     (cpl_credit_q != '0),
      .fetch_cpl_reserve_o    (fetch_cpl_reserve),
      .job_rd_req_valid       (job_rd_req_valid),
      .job_rd_req_ready       (job_rd_req_ready),
      .job_rd_req             (job_rd_req),
      .job_rd_beat_valid      (job_rd_beat_valid),
      .job_rd_beat            (job_rd_beat)
  );

  fme_job_dispatch #(
      .CONTEXTS(CONTEXTS)
  ) u_dispatch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_job_enable_i        (reg_job_enable),
      .ctx_sched_ready_i       (ctx_sched_ready),
      .ctx_sched_epoch_ok_i    (ctx_sched_epoch_ok),
      .ctx_sched_desc_i        (ctx_sched_desc),
      .ctx_sched_cfg_i         (ctx_sched_cfg),
      .ctx_sched_new_geometry_i(ctx_sched_new_geometry),
      .ctx_sched_qp_row_i      (ctx_sched_qp_row),
      .sched_ctx_check_o       (sched_ctx_check),
      .sched_ctx_fire_o        (sched_ctx_fire),
      .sched_ctx_inflight_o    (sched_ctx_inflight),
      .sched_ctx_colmv_usable_o(sched_ctx_colmv_usable),
      .sched_cpl_hold_o        (sched_cpl_hold),
      .slot_cfg_i              (job_slot_cfg),
      .slot_busy_i             (slot_busy),
      .slot_release_i          (slot_release),
      .slot_fail_i             (slot_fail),
      .sched_slot_alloc_o      (sched_slot_alloc),
      .sched_slot_alloc_slot_o (sched_slot_alloc_slot),
      .sched_slot_alloc_cfg_o  (sched_slot_alloc_cfg),
      .sched_slot_pred_failed_o(sched_slot_pred_failed),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot (sf_job_pic_started_slot),
      .job_sf_pic_valid        (job_sf_pic_valid),
      .job_sf_pic_ready        (job_sf_pic_ready),
      .job_sf_pic_slot         (job_sf_pic_slot),
      .job_win_pic_valid       (job_win_pic_valid),
      .job_win_pic_ready       (job_win_pic_ready),
      .job_win_pic_slot        (job_win_pic_slot)
  );

  fme_job_slots #(
      .CONTEXTS(CONTEXTS)
  ) u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_slot_alloc_i      (sched_slot_alloc),
      .sched_slot_alloc_slot_i (sched_slot_alloc_slot),
      .sched_slot_alloc_cfg_i  (sched_slot_alloc_cfg),
      .sched_slot_pred_failed_i(sched_slot_pred_failed),
      .sched_cpl_hold_i        (sched_cpl_hold),
      .ctx_job_abort_pending_i (ctx_abort_pending),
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
      .slot_cpl_valid_o        (slot_cpl_valid),
      .slot_cpl_entry_o        (slot_cpl_entry),
      .cpl_slot_grant_i        (cpl_slot_grant),
      .job_slot_cfg            (job_slot_cfg),
      .job_slot_state          (job_slot_state),
      .slot_busy_o             (slot_busy),
      .slot_release_o          (slot_release),
      .slot_fail_o             (slot_fail)
  );

  // completion push, slots ahead of retired descriptors
  always_comb begin
    cpl_push             = 1'b0;
    cpl_push_entry       = '0;
    cpl_slot_grant       = '0;
    cpl_ctx_retire_ready = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      if (slot_cpl_valid[s]) begin
        cpl_slot_grant = '0;
        cpl_slot_grant[s] = 1'b1;
        cpl_push = 1'b1;
        cpl_push_entry = slot_cpl_entry[s];
      end
    end
    if (!cpl_push) begin
      for (int c = CONTEXTS - 1; c >= 0; c--) begin
        if (ctx_retire_valid[c]) begin
          cpl_ctx_retire_ready = '0;
          cpl_ctx_retire_ready[c] = 1'b1;
          cpl_push = 1'b1;
          cpl_push_entry.ctx = CTX_W'(c);
          cpl_push_entry.status = ctx_retire_status[c];
          cpl_push_entry.ctus_done = '0;
          cpl_push_entry.poc = ctx_retire_poc[c];
          cpl_push_entry.cycles = '0;
        end
      end
    end
  end

  // Every entry was reserved when its descriptor was read, so the queue cannot be full
  // here. The checker holds this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_in_ready_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cpl_in_ready_unused = cpl_in_ready;

  assign cpl_pop = reg_job_cpl_pop && job_reg_cpl_valid;

  fme_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(COMPLETION_DEPTH)
  ) u_cpl_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (cpl_push),
      .fifo_in_ready_o (cpl_in_ready),
      .fifo_in_data_i  (cpl_push_entry),
      .fifo_out_valid_o(job_reg_cpl_valid),
      .fifo_out_ready_i(cpl_pop),
      .fifo_out_data_o (job_reg_cpl_entry),
      .fifo_count_o    (job_reg_cpl_count)
  );

  // completion entries not yet reserved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_credit_q <= CreditW'(COMPLETION_DEPTH);
    end else if (fetch_cpl_reserve != cpl_pop) begin
      cpl_credit_q <= fetch_cpl_reserve ? cpl_credit_q - 1'b1 : cpl_credit_q + 1'b1;
    end
  end

  // events
  // The error and CTU pulses leave through flops, one cycle late, because they follow
  // unit inputs through logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_error_q <= 1'b0;
      ctu_done_q  <= 1'b0;
    end else begin
      cpl_error_q <= cpl_push && (cpl_push_entry.status != STATUS_OK);
      ctu_done_q  <= rw_job_ctu_done_valid && !rw_job_ctu_done_error;
    end
  end

  assign job_reg_cpl_error = cpl_error_q;
  assign job_reg_abort_done = |ctx_abort_done;
  assign job_reg_commit_reject = |ctx_commit_reject;
  assign job_busy = |slot_busy;
  assign job_ctu_done = ctu_done_q;

endmodule
