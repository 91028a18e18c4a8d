module fme_job_dispatch
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic reg_job_enable_i,

    // contexts
    input  logic    [CONTEXTS-1:0]      ctx_sched_ready_i,
    input  logic    [CONTEXTS-1:0]      ctx_sched_epoch_ok_i,
    input  desc_t   [CONTEXTS-1:0]      ctx_sched_desc_i,
    input  cfg_t    [CONTEXTS-1:0]      ctx_sched_cfg_i,
    input  logic    [CONTEXTS-1:0]      ctx_sched_new_geometry_i,
    input  qp_row_t [CONTEXTS-1:0]      ctx_sched_qp_row_i,
    output logic    [CONTEXTS-1:0]      sched_ctx_check_o,
    output logic    [CONTEXTS-1:0]      sched_ctx_fire_o,
    output logic    [CONTEXTS-1:0][1:0] sched_ctx_inflight_o,
    output logic    [CONTEXTS-1:0]      sched_ctx_colmv_usable_o,
    output logic    [CONTEXTS-1:0]      sched_cpl_hold_o,

    // slot table
    input  slot_t [SLOT_COUNT-1:0] slot_cfg_i,
    input  logic  [SLOT_COUNT-1:0] slot_busy_i,
    input  logic  [SLOT_COUNT-1:0] slot_release_i,
    input  logic  [SLOT_COUNT-1:0] slot_fail_i,
    output logic                   sched_slot_alloc_o,
    output logic  [    SLOT_W-1:0] sched_slot_alloc_slot_o,
    output slot_t                  sched_slot_alloc_cfg_o,
    output logic                   sched_slot_pred_failed_o,

    // picture queues
    input  logic              sf_job_pic_started_valid,
    input  logic [SLOT_W-1:0] sf_job_pic_started_slot,
    output logic              job_sf_pic_valid,
    input  logic              job_sf_pic_ready,
    output logic [SLOT_W-1:0] job_sf_pic_slot,
    output logic              job_win_pic_valid,
    input  logic              job_win_pic_ready,
    output logic [SLOT_W-1:0] job_win_pic_slot
);

  localparam int CtxIndexW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int SlotCountW = $clog2(SLOT_COUNT + 1);
  localparam int CtuRound = CTU_SIZE - 1;

  // per-context picture tracking
  logic [CONTEXTS-1:0][1:0] inflight_q;
  logic [CONTEXTS-1:0][SLOT_W-1:0] last_slot_q;
  logic [CONTEXTS-1:0] last_started_q;
  logic [CONTEXTS-1:0] last_failed_q;
  logic [CONTEXTS-1:0] last_searched_q;
  logic [CONTEXTS-1:0] last_live;
  axi_addr_t [CONTEXTS-1:0] last_dec_addr_q;
  logic [CONTEXTS-1:0][SLOT_W-1:0] older_slot_q;
  logic [CONTEXTS-1:0] older_failed_q;
  logic [CONTEXTS-1:0] older_live_q;
  axi_addr_t [CONTEXTS-1:0] older_dec_addr_q;
  logic [CONTEXTS-1:0] searches;

  // select stage
  logic [SLOT_COUNT-1:0] slot_free;
  logic slot_free_any;
  logic [SLOT_W-1:0] slot_pick;
  logic [CONTEXTS-1:0] eligible;
  logic [CONTEXTS-1:0] candidate;
  logic pick_valid;
  logic [CtxIndexW-1:0] pick_ctx;
  logic [CtxIndexW-1:0] rr_next_q;

  // stage 1
  logic s1_valid_q;
  logic [CtxIndexW-1:0] s1_ctx_q;
  logic [SLOT_W-1:0] s1_slot_q;
  desc_t s1_desc_q;
  cfg_t s1_cfg_q;
  logic s1_first_q;
  logic s1_prev_failed_q;
  logic s1_prev_searched_q;
  logic s1_older_failed_q;
  logic s1_dep_valid_q;
  logic [SLOT_W-1:0] s1_dep_slot_q;
  logic [CTU_COORD_W:0] s1_cols;
  logic [CTU_COORD_W:0] s1_rows;

  // stage 2
  logic s2_valid_q;
  logic [CtxIndexW-1:0] s2_ctx_q;
  logic [SLOT_W-1:0] s2_slot_q;
  axi_addr_t s2_out_addr_q;
  slot_t s2_slot_cfg_q;
  logic s2_prev_failed_q;
  logic s2_older_failed_q;
  logic [REF_COUNT-1:0] s2_pred_dec_match;
  logic [REF_COUNT-1:0] s2_older_dec_match;
  axi_addr_t s2_mfield_addr;
  axi_addr_t s2_dec_addr;
  axi_addr_t s2_count_2048;
  axi_addr_t pred_mfield_addr;

  // The queue counts and input readies are watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotCountW-1:0] sf_fifo_count;
  logic [SlotCountW-1:0] win_fifo_count;
  logic sf_fifo_in_ready;
  logic win_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // free slots, excluding those being filled
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      slot_free[s] = !slot_busy_i[s] && !(s1_valid_q && (s1_slot_q == SLOT_W'(s))) &&
          !(s2_valid_q && (s2_slot_q == SLOT_W'(s)));
    end
    slot_free_any = |slot_free;
    slot_pick = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        slot_pick = SLOT_W'(s);
      end
    end
  end

  // A predecessor granted its completion in the cycle before the pick is no longer named,
  // because the grant that would release its successor has already passed.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      last_live[c] = (inflight_q[c] != 2'd0) && !slot_release_i[last_slot_q[c]];
    end
  end

  // dispatch check and round-robin pick
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      eligible[c] = reg_job_enable_i && ctx_sched_ready_i[c] && slot_free_any &&
          ((inflight_q[c] == 2'd0) || ((inflight_q[c] == 2'd1) && last_started_q[c]));
      candidate[c] = eligible[c] && ctx_sched_epoch_ok_i[c];
    end
    pick_valid = 1'b0;
    pick_ctx   = '0;
    for (int k = CONTEXTS - 1; k >= 0; k--) begin
      logic [CtxIndexW:0] index;
      index = {1'b0, rr_next_q} + (CtxIndexW + 1)'(k);
      if (index >= (CtxIndexW + 1)'(CONTEXTS)) begin
        index = index - (CtxIndexW + 1)'(CONTEXTS);
      end
      if (candidate[index[CtxIndexW-1:0]]) begin
        pick_valid = 1'b1;
        pick_ctx   = index[CtxIndexW-1:0];
      end
    end
  end

  assign sched_ctx_check_o = eligible;

  always_comb begin
    sched_ctx_fire_o = '0;
    if (pick_valid) begin
      sched_ctx_fire_o[pick_ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next_q <= '0;
    end else if (pick_valid) begin
      rr_next_q <= (32'(pick_ctx) == CONTEXTS - 1) ? '0 : pick_ctx + 1'b1;
    end
  end

  // whether the held picture of each context searches a reference, as s2 will find it
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      searches[c] = 1'b0;
      for (int r = 0; r < REF_COUNT; r++) begin
        if (ctx_sched_desc_i[c].ref_supplied[r] && (32'(ctx_sched_cfg_i[c].refs) > r)) begin
          searches[c] = 1'b1;
        end
      end
      searches[c] = searches[c] && !ctx_sched_new_geometry_i[c];
    end
  end

  // per-context tracking of the last two pictures dispatched
  // The older one has ended by the next pick, but a failure may still reach it while the
  // last one is in flight, so both follow the fail reports. The older one follows them only
  // until its slot is released, because the last one can take that slot again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= '0;
      last_slot_q     <= '0;
      last_started_q  <= '0;
      last_failed_q   <= '0;
      last_searched_q <= '0;
      older_slot_q    <= '0;
      older_failed_q  <= '0;
      older_live_q    <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic up;
        logic down;
        logic last_fail;
        logic older_fail;
        up         = sched_ctx_fire_o[c];
        down       = 1'b0;
        last_fail  = 1'b0;
        older_fail = 1'b0;
        for (int s = 0; s < SLOT_COUNT; s++) begin
          if (slot_release_i[s] && (32'(slot_cfg_i[s].ctx) == c)) begin
            down = 1'b1;
          end
          if (slot_fail_i[s] && (32'(slot_cfg_i[s].ctx) == c)) begin
            if (last_slot_q[c] == SLOT_W'(s)) begin
              last_fail = 1'b1;
            end
            if (older_live_q[c] && (older_slot_q[c] == SLOT_W'(s))) begin
              older_fail = 1'b1;
            end
          end
        end
        if (up != down) begin
          inflight_q[c] <= up ? inflight_q[c] + 1'b1 : inflight_q[c] - 1'b1;
        end
        if (sf_job_pic_started_valid && (32'(slot_cfg_i[sf_job_pic_started_slot].ctx) == c) &&
            (last_slot_q[c] == sf_job_pic_started_slot)) begin
          last_started_q[c] <= 1'b1;
        end
        if (up) begin
          last_slot_q[c]     <= slot_pick;
          last_started_q[c]  <= 1'b0;
          last_failed_q[c]   <= 1'b0;
          last_searched_q[c] <= searches[c];
          older_slot_q[c]    <= last_slot_q[c];
          older_failed_q[c]  <= last_failed_q[c] || last_fail;
          older_live_q[c]    <= last_live[c];
        end else begin
          if (slot_release_i[older_slot_q[c]]) begin
            older_live_q[c] <= 1'b0;
          end
          if (last_fail) begin
            last_failed_q[c] <= 1'b1;
          end
          if (older_fail) begin
            older_failed_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign sched_ctx_inflight_o = inflight_q;
  assign sched_ctx_colmv_usable_o = last_searched_q & ~last_failed_q;

  // Completions of a context wait while one of its pictures is between selection and
  // the slot write, so the new picture's predecessor stays in the table meanwhile.
  always_comb begin
    sched_cpl_hold_o = sched_ctx_fire_o;
    if (s1_valid_q) begin
      sched_cpl_hold_o[s1_ctx_q] = 1'b1;
    end
    if (s2_valid_q) begin
      sched_cpl_hold_o[s2_ctx_q] = 1'b1;
    end
  end

  // stage 1: table row arrives, CTU grid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
      s1_slot_q  <= '0;
    end else begin
      s1_valid_q <= pick_valid;
      if (pick_valid) begin
        s1_ctx_q  <= pick_ctx;
        s1_slot_q <= slot_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      s1_desc_q          <= ctx_sched_desc_i[pick_ctx];
      s1_cfg_q           <= ctx_sched_cfg_i[pick_ctx];
      s1_first_q         <= ctx_sched_new_geometry_i[pick_ctx];
      s1_prev_failed_q   <= last_failed_q[pick_ctx];
      s1_prev_searched_q <= last_searched_q[pick_ctx];
      s1_older_failed_q  <= older_failed_q[pick_ctx];
      s1_dep_valid_q     <= last_live[pick_ctx];
      s1_dep_slot_q      <= last_slot_q[pick_ctx];
    end
  end

  assign s1_cols = (CTU_COORD_W + 1)'((s1_cfg_q.width + PIC_DIM_W'(CtuRound)) >> CTU_COORD_W);
  assign s1_rows = (CTU_COORD_W + 1)'((s1_cfg_q.height + PIC_DIM_W'(CtuRound)) >> CTU_COORD_W);

  // stage 2: output regions and dependencies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q   <= '0;
      s2_slot_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_ctx_q  <= s1_ctx_q;
        s2_slot_q <= s1_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_prev_failed_q            <= s1_prev_failed_q;
      s2_older_failed_q           <= s1_older_failed_q;
      s2_out_addr_q               <= s1_desc_q.out_addr;
      s2_slot_cfg_q.ctx           <= CTX_W'(s1_ctx_q);
      s2_slot_cfg_q.poc           <= s1_desc_q.poc;
      s2_slot_cfg_q.epoch         <= s1_desc_q.epoch;
      s2_slot_cfg_q.qp            <= s1_desc_q.qp;
      s2_slot_cfg_q.cfg           <= s1_cfg_q;
      s2_slot_cfg_q.qp_row        <= ctx_sched_qp_row_i[s1_ctx_q];
      s2_slot_cfg_q.src_addr      <= s1_desc_q.src_addr;
      s2_slot_cfg_q.ref_luma_addr <= s1_desc_q.ref_luma_addr;
      s2_slot_cfg_q.ref_dec_addr  <= s1_desc_q.ref_dec_addr;
      s2_slot_cfg_q.colmv_addr    <= s1_desc_q.colmv_addr;
      s2_slot_cfg_q.record_addr   <= s1_desc_q.out_addr;
      s2_slot_cfg_q.mfield_addr   <= '0;
      s2_slot_cfg_q.dec_addr      <= '0;
      s2_slot_cfg_q.ctu_cols      <= CTU_COORD_W'(s1_cols);
      s2_slot_cfg_q.ctu_rows      <= CTU_COORD_W'(s1_rows);
      s2_slot_cfg_q.ctu_count     <= CTU_COUNT_W'(s1_cols * s1_rows);
      s2_slot_cfg_q.dep_valid     <= s1_dep_valid_q;
      s2_slot_cfg_q.dep_slot      <= s1_dep_slot_q;
      s2_slot_cfg_q.dep_ref_dec   <= '0;
      s2_slot_cfg_q.dep_colmv     <= 1'b0;
      for (int r = 0; r < REF_COUNT; r++) begin
        s2_slot_cfg_q.ref_use[r] <= s1_desc_q.ref_supplied[r] && (32'(s1_cfg_q.refs) > r) &&
            !s1_first_q;
      end
      s2_slot_cfg_q.colmv_use <= s1_desc_q.colmv_supplied && !s1_first_q && !s1_prev_failed_q &&
          s1_prev_searched_q;
    end
  end

  // 2560 n and 3072 n as shifts and adds
  assign s2_count_2048 = AXI_ADDR_W'({s2_slot_cfg_q.ctu_count, 11'b0});
  assign s2_mfield_addr = s2_out_addr_q + s2_count_2048 +
      AXI_ADDR_W'({s2_slot_cfg_q.ctu_count, 9'b0});
  assign s2_dec_addr = s2_out_addr_q + s2_count_2048 +
      AXI_ADDR_W'({s2_slot_cfg_q.ctu_count, 10'b0});
  assign pred_mfield_addr = slot_cfg_i[s2_slot_cfg_q.dep_slot].mfield_addr;

  // decimated outputs of the context's last two pictures, kept past their completion
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      last_dec_addr_q[s2_ctx_q]  <= s2_dec_addr;
      older_dec_addr_q[s2_ctx_q] <= last_dec_addr_q[s2_ctx_q];
    end
  end

  always_comb begin
    for (int r = 0; r < REF_COUNT; r++) begin
      s2_pred_dec_match[r] = s2_slot_cfg_q.ref_use[r] &&
          (s2_slot_cfg_q.ref_dec_addr[r] == last_dec_addr_q[s2_ctx_q]);
      s2_older_dec_match[r] = s2_slot_cfg_q.ref_use[r] &&
          (s2_slot_cfg_q.ref_dec_addr[r] == older_dec_addr_q[s2_ctx_q]);
    end
  end

  always_comb begin
    sched_slot_alloc_cfg_o = s2_slot_cfg_q;
    sched_slot_alloc_cfg_o.mfield_addr = s2_mfield_addr;
    sched_slot_alloc_cfg_o.dec_addr = s2_dec_addr;
    sched_slot_alloc_cfg_o.dep_ref_dec = s2_slot_cfg_q.dep_valid ? s2_pred_dec_match : '0;
    sched_slot_alloc_cfg_o.dep_colmv = s2_slot_cfg_q.dep_valid && s2_slot_cfg_q.colmv_use &&
        (s2_slot_cfg_q.colmv_addr == pred_mfield_addr);
  end

  // A reference to the output of a previous picture that has already failed fails the new
  // picture at once, whether or not that picture is still in flight. The picture before
  // the predecessor has always ended by the pick, so its failure is final there.
  assign sched_slot_pred_failed_o = (s2_prev_failed_q && (|s2_pred_dec_match)) ||
      (s2_older_failed_q && (|s2_older_dec_match));

  assign sched_slot_alloc_o = s2_valid_q;
  assign sched_slot_alloc_slot_o = s2_slot_q;

  // picture queues, never full because a slot is queued once
  fme_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOT_COUNT)
  ) u_sf_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (s2_valid_q),
      .fifo_in_ready_o (sf_fifo_in_ready),
      .fifo_in_data_i  (s2_slot_q),
      .fifo_out_valid_o(job_sf_pic_valid),
      .fifo_out_ready_i(job_sf_pic_ready),
      .fifo_out_data_o (job_sf_pic_slot),
      .fifo_count_o    (sf_fifo_count)
  );

  fme_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOT_COUNT)
  ) u_win_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (s2_valid_q),
      .fifo_in_ready_o (win_fifo_in_ready),
      .fifo_in_data_i  (s2_slot_q),
      .fifo_out_valid_o(job_win_pic_valid),
      .fifo_out_ready_i(job_win_pic_ready),
      .fifo_out_data_o (job_win_pic_slot),
      .fifo_count_o    (win_fifo_count)
  );

endmodule
