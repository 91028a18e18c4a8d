module fme_job_context_props
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int MAX_WIDTH     = 128,
    parameter int MAX_HEIGHT    = 128,
    parameter bit CHECK_EPOCHS  = 1'b1,
    parameter bit CHECK_BINDING = 1'b1,
    parameter bit NARROW_FIELDS = 1'b1
) (
    input logic clk,

    // register access
    input logic                    reg_ctx_req_valid_i,
    input logic                    reg_ctx_req_write_i,
    input logic [CTX_OFFSET_W-1:0] reg_ctx_req_offset_i,
    input logic [  REG_DATA_W-1:0] reg_ctx_req_wdata_i,
    input logic [  REG_STRB_W-1:0] reg_ctx_req_wstrb_i,

    // ring fetch
    input logic                  fetch_ctx_grant_i,
    input logic                  fetch_ctx_beat_valid_i,
    input logic [AXI_DATA_W-1:0] fetch_ctx_beat_data_i,
    input logic                  fetch_ctx_beat_err_i,

    // dispatch and retirement
    input logic       sched_ctx_check_i,
    input logic       sched_ctx_fire_i,
    input logic [1:0] sched_ctx_inflight_i,
    input logic       sched_ctx_colmv_usable_i,
    input logic       cpl_ctx_retire_ready_i,

    // the epoch followed
    input logic [EPOCH_W-1:0] track_epoch_i
);

  logic                       rst_n;
  logic                       ctx_reg_rsp_valid_o;
  logic      [REG_DATA_W-1:0] ctx_reg_rsp_rdata_o;
  logic                       ctx_fetch_need_o;
  axi_addr_t                  ctx_fetch_addr_o;
  logic                       ctx_sched_ready_o;
  logic                       ctx_sched_epoch_ok_o;
  desc_t                      ctx_sched_desc_o;
  cfg_t                       ctx_sched_cfg_o;
  logic                       ctx_sched_new_geometry_o;
  qp_row_t                    ctx_sched_qp_row_o;
  logic                       ctx_cpl_retire_valid_o;
  status_e                    ctx_cpl_retire_status_o;
  logic      [     POC_W-1:0] ctx_cpl_retire_poc_o;
  logic                       ctx_job_abort_pending_o;
  logic                       ctx_job_abort_done_o;
  logic                       ctx_job_commit_reject_o;

  // fetch model
  logic                       beat_second_q;
  logic                       read_open_q;

  // register model
  logic                       req_fire;
  logic                       write_fire;
  logic      [REG_DATA_W-1:0] size_word;
  logic      [REG_DATA_W-1:0] search_word;
  logic      [REG_DATA_W-1:0] temporal_word;
  cfg_t                       edit_q;
  logic                       table_write;
  logic                       row_unsaved;
  logic                       req_fire_q;
  logic                       commit_write;
  logic                       commit_valid;
  logic                       copy_running;
  logic                       abort_write;
  logic                       read_epoch_q;
  logic                       read_status_q;
  logic                       read_submit_q;
  logic      [REG_DATA_W-1:0] epoch_word_q;
  logic      [REG_DATA_W-1:0] submit_word_q;
  logic      [           2:0] status_bits_q;

  // epoch model
  logic      [   EPOCH_W-1:0] next_epoch_q;
  logic                       bind_staged;
  logic                       commit_skip_bound;
  logic                       commit_skip;
  logic      [   EPOCH_W-1:0] commit_epoch;
  logic                       staged_valid_q;
  logic      [   EPOCH_W-1:0] staged_epoch_q;
  logic                       active_valid_q;
  logic      [   EPOCH_W-1:0] active_epoch_q;
  logic      [   EPOCH_W-1:0] track_epoch_q;
  logic                       tracked_valid_q;
  cfg_t                       tracked_cfg_q;
  logic      [   EPOCH_W-1:0] beat_epoch_q;
  logic                       match_active;
  logic                       match_staged;

  // descriptor model
  logic                       desc_held_q;
  logic                       beat_seen_q;
  logic                       desc_refused_q;
  logic                       desc_in_abort_q;
  logic                       abort_pending_q;
  logic                       retire_fire;

  // reset in the first cycle only
  logic                       reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  fme_job_context #(
      .CONTEXT_INDEX(0),
      .MAX_WIDTH    (MAX_WIDTH),
      .MAX_HEIGHT   (MAX_HEIGHT)
  ) u_context (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_ctx_req_valid_i     (reg_ctx_req_valid_i),
      .reg_ctx_req_write_i     (reg_ctx_req_write_i),
      .reg_ctx_req_offset_i    (reg_ctx_req_offset_i),
      .reg_ctx_req_wdata_i     (reg_ctx_req_wdata_i),
      .reg_ctx_req_wstrb_i     (reg_ctx_req_wstrb_i),
      .ctx_reg_rsp_valid_o     (ctx_reg_rsp_valid_o),
      .ctx_reg_rsp_rdata_o     (ctx_reg_rsp_rdata_o),
      .ctx_fetch_need_o        (ctx_fetch_need_o),
      .ctx_fetch_addr_o        (ctx_fetch_addr_o),
      .fetch_ctx_grant_i       (fetch_ctx_grant_i),
      .fetch_ctx_beat_valid_i  (fetch_ctx_beat_valid_i),
      .fetch_ctx_beat_second_i (beat_second_q),
      .fetch_ctx_beat_data_i   (fetch_ctx_beat_data_i),
      .fetch_ctx_beat_err_i    (fetch_ctx_beat_err_i),
      .ctx_sched_ready_o       (ctx_sched_ready_o),
      .ctx_sched_epoch_ok_o    (ctx_sched_epoch_ok_o),
      .ctx_sched_desc_o        (ctx_sched_desc_o),
      .ctx_sched_cfg_o         (ctx_sched_cfg_o),
      .ctx_sched_new_geometry_o(ctx_sched_new_geometry_o),
      .sched_ctx_check_i       (sched_ctx_check_i),
      .sched_ctx_fire_i        (sched_ctx_fire_i),
      .ctx_sched_qp_row_o      (ctx_sched_qp_row_o),
      .sched_ctx_inflight_i    (sched_ctx_inflight_i),
      .sched_ctx_colmv_usable_i(sched_ctx_colmv_usable_i),
      .ctx_cpl_retire_valid_o  (ctx_cpl_retire_valid_o),
      .ctx_cpl_retire_status_o (ctx_cpl_retire_status_o),
      .ctx_cpl_retire_poc_o    (ctx_cpl_retire_poc_o),
      .cpl_ctx_retire_ready_i  (cpl_ctx_retire_ready_i),
      .ctx_job_abort_pending_o (ctx_job_abort_pending_o),
      .ctx_job_abort_done_o    (ctx_job_abort_done_o),
      .ctx_job_commit_reject_o (ctx_job_commit_reject_o)
  );

  // fetch unit and dispatch as the context sees them
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_second_q <= 1'b0;
      read_open_q   <= 1'b0;
    end else begin
      if (fetch_ctx_beat_valid_i) begin
        beat_second_q <= !beat_second_q;
      end
      if (fetch_ctx_grant_i) begin
        read_open_q <= 1'b1;
      end else if (fetch_ctx_beat_valid_i && beat_second_q) begin
        read_open_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assume (!reg_ctx_req_valid_i);
      assume (!fetch_ctx_grant_i && !fetch_ctx_beat_valid_i);
      assume (!sched_ctx_check_i && !sched_ctx_fire_i);
    end else begin
      if (fetch_ctx_grant_i) begin
        assume (ctx_fetch_need_o);
      end
      if (fetch_ctx_beat_valid_i) begin
        assume (read_open_q && !fetch_ctx_grant_i);
      end
      if (sched_ctx_check_i) begin
        assume (ctx_sched_ready_o);
      end
      if (sched_ctx_fire_i) begin
        assume (sched_ctx_check_i && ctx_sched_epoch_ok_o);
      end
      if (sched_ctx_inflight_i != '0) begin
        assume (sched_ctx_inflight_i != 2'd3);
      end
      // a few bits of every field vary, enough for valid and invalid commits
      if (reg_ctx_req_valid_i && reg_ctx_req_write_i && NARROW_FIELDS) begin
        if (reg_ctx_req_offset_i == CTX_CFG_SIZE) begin
          assume ((reg_ctx_req_wdata_i & 32'h0f07_0f07) == '0);
        end
        if (reg_ctx_req_offset_i == CTX_CFG_SEARCH) begin
          assume ((reg_ctx_req_wdata_i & 32'h0073_0073) == '0);
        end
        if (reg_ctx_req_offset_i == CTX_CFG_TEMPORAL) begin
          assume ((reg_ctx_req_wdata_i & 32'h0000_fefe) == '0);
        end
      end
    end
  end

  // edit fields, merged by byte strobes
  function automatic logic [REG_DATA_W-1:0] merge(input logic [REG_DATA_W-1:0] old_value);
    logic [REG_DATA_W-1:0] merged;
    for (int b = 0; b < REG_STRB_W; b++) begin
      merged[8*b+:8] = reg_ctx_req_wstrb_i[b] ? reg_ctx_req_wdata_i[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  assign req_fire = reg_ctx_req_valid_i;
  assign write_fire = req_fire && reg_ctx_req_write_i;
  assign size_word = merge({4'b0, edit_q.height, 4'b0, edit_q.width});
  assign search_word = merge({6'b0, edit_q.refs, 1'b0, edit_q.range_y, 8'b0, edit_q.range_x});
  assign temporal_word = merge({16'b0, edit_q.temporal_thr_v, edit_q.temporal_thr_h});

  // A commit is taken when the edit fields are valid and the context's copy is not
  // running. The copy's state is what CTX_STATUS bit 11 reads.
  function automatic logic fields_valid(input cfg_t cfg);
    return (cfg.width[2:0] == '0) && (cfg.width >= PIC_DIM_W'(CTU_SIZE)) &&
        (cfg.width <= PIC_DIM_W'(MAX_WIDTH)) && (cfg.height[2:0] == '0) &&
        (cfg.height >= PIC_DIM_W'(CTU_SIZE)) && (cfg.height <= PIC_DIM_W'(MAX_HEIGHT)) &&
        (cfg.range_x[1:0] == '0) && (cfg.range_x <= RANGE_X_W'(RANGE_X_MAX)) &&
        (cfg.range_y[1:0] == '0) && (cfg.range_y <= RANGE_Y_W'(RANGE_Y_MAX)) &&
        (cfg.refs <= REFS_W'(REF_COUNT));
  endfunction

  assign copy_running = u_context.copy_busy_q;
  assign table_write = write_fire && reg_ctx_req_offset_i[9] &&
      (reg_ctx_req_offset_i[8:3] <= 6'(QP_COUNT - 1));
  assign row_unsaved = !u_context.copied_wide[reg_ctx_req_offset_i[8:3]];
  assign commit_write = write_fire && (reg_ctx_req_offset_i == CTX_COMMIT);
  assign commit_valid = commit_write && fields_valid(edit_q) && !copy_running;
  assign abort_write = write_fire && (reg_ctx_req_offset_i == CTX_ABORT);

  // EPOCH, SUBMIT_EPOCH and CTX_STATUS as the specification lays them out, answered one
  // cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      read_epoch_q  <= 1'b0;
      read_status_q <= 1'b0;
      read_submit_q <= 1'b0;
      req_fire_q    <= 1'b0;
    end else begin
      req_fire_q <= req_fire;
      read_epoch_q <= req_fire && !reg_ctx_req_write_i && (reg_ctx_req_offset_i == CTX_EPOCH);
      read_status_q <= req_fire && !reg_ctx_req_write_i && (reg_ctx_req_offset_i == CTX_STATUS);
      read_submit_q <= req_fire && !reg_ctx_req_write_i &&
          (reg_ctx_req_offset_i == CTX_SUBMIT_EPOCH);
      epoch_word_q <= {(staged_valid_q ? staged_epoch_q : EPOCH_W'(0)), active_epoch_q};
      submit_word_q <= {
        15'b0, staged_valid_q || active_valid_q, staged_valid_q ? staged_epoch_q : active_epoch_q
      };
      status_bits_q <= {active_valid_q, staged_valid_q, copy_running};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edit_q <= '0;
    end else if (write_fire) begin
      unique case (reg_ctx_req_offset_i)
        CTX_CFG_SIZE: begin
          edit_q.width  <= size_word[PIC_DIM_W-1:0];
          edit_q.height <= size_word[16+:PIC_DIM_W];
        end
        CTX_CFG_SEARCH: begin
          edit_q.range_x <= search_word[RANGE_X_W-1:0];
          edit_q.range_y <= search_word[16+:RANGE_Y_W];
          edit_q.refs    <= search_word[24+:REFS_W];
        end
        CTX_CFG_TEMPORAL: begin
          edit_q.temporal_thr_h <= temporal_word[TEMPORAL_THR_W-1:0];
          edit_q.temporal_thr_v <= temporal_word[8+:TEMPORAL_THR_W];
        end
        default: ;
      endcase
    end
  end

  // Epochs as the specification gives them. A commit in the cycle of a dispatch is not
  // seen by that dispatch, and it wins the staged role. It skips the epoch that is active
  // once that dispatch has bound. The shadow matches the epoch offered at dispatch, which
  // the first assertion ties to the epoch of the descriptor's beat.
  assign match_active = active_valid_q && (ctx_sched_desc_o.epoch == active_epoch_q);
  assign match_staged = staged_valid_q && (ctx_sched_desc_o.epoch == staged_epoch_q);
  assign bind_staged = sched_ctx_fire_i && !match_active && match_staged;
  assign commit_skip_bound = bind_staged ? (next_epoch_q == staged_epoch_q) :
      (active_valid_q && next_epoch_q == active_epoch_q);

  // The shadow drops the skip test in the cycle of a binding, where the next epoch always
  // follows the staged one, and the binding task proves the two tests agree. In this form
  // the epoch registers of shadow and context correspond one to one.
  assign commit_skip = !bind_staged && active_valid_q && (next_epoch_q == active_epoch_q);
  assign commit_epoch = commit_skip ? next_epoch_q + 1'b1 : next_epoch_q;

  // the followed epoch is chosen in the reset cycle and kept
  always @(posedge clk) begin
    if (!rst_n) begin
      track_epoch_q <= track_epoch_i;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_epoch_q    <= '0;
      staged_valid_q  <= 1'b0;
      staged_epoch_q  <= '0;
      active_valid_q  <= 1'b0;
      active_epoch_q  <= '0;
      tracked_valid_q <= 1'b0;
    end else begin
      if (bind_staged) begin
        active_valid_q <= 1'b1;
        active_epoch_q <= staged_epoch_q;
        staged_valid_q <= 1'b0;
      end
      if (commit_valid) begin
        next_epoch_q   <= commit_epoch + 1'b1;
        staged_valid_q <= 1'b1;
        staged_epoch_q <= commit_epoch;
        if (commit_epoch == track_epoch_q) begin
          tracked_valid_q <= 1'b1;
          tracked_cfg_q   <= edit_q;
        end
      end
    end
  end

  // descriptors, each read once and then run or retired once
  assign retire_fire = ctx_cpl_retire_valid_o && cpl_ctx_retire_ready_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_held_q     <= 1'b0;
      beat_seen_q     <= 1'b0;
      desc_refused_q  <= 1'b0;
      desc_in_abort_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      if (fetch_ctx_beat_valid_i && !beat_second_q) begin
        beat_epoch_q <= fetch_ctx_beat_data_i[DESC_EPOCH_LSB+:EPOCH_W];
        beat_seen_q  <= 1'b1;
      end
      if (fetch_ctx_beat_valid_i && beat_second_q) begin
        desc_held_q     <= 1'b1;
        desc_refused_q  <= 1'b0;
        desc_in_abort_q <= abort_pending_q;
      end
      if (sched_ctx_check_i && !ctx_sched_epoch_ok_o) begin
        desc_refused_q <= 1'b1;
      end
      if (sched_ctx_fire_i || retire_fire) begin
        desc_held_q <= 1'b0;
      end
      if (abort_write && !abort_pending_q) begin
        abort_pending_q <= 1'b1;
      end else if (ctx_job_abort_done_o) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // the epoch check follows the specification
      if (desc_held_q && CHECK_EPOCHS) begin
        assert (ctx_sched_desc_o.epoch == beat_epoch_q);
        assert (ctx_sched_epoch_ok_o == (match_active || match_staged));
      end

      // a picture runs under the configuration committed with its descriptor's epoch
      // Lemmas for the induction, on the context's bank roles. They name its registers,
      // so they change with it.
      if (CHECK_BINDING) begin
        assert (u_context.next_epoch_q == next_epoch_q);
        assert (u_context.staged_valid_q == staged_valid_q);
        assert (u_context.active_valid_q == active_valid_q);
        assert (u_context.staged_epoch_q == staged_epoch_q);
        assert (u_context.active_epoch_q == active_epoch_q);
        assert (u_context.edit_cfg_q == edit_q);
        if (staged_valid_q) begin
          assert (staged_epoch_q + 1'b1 == next_epoch_q);
        end
        if (active_valid_q && staged_valid_q) begin
          assert (active_epoch_q != staged_epoch_q);
        end
        if (staged_valid_q && staged_epoch_q == track_epoch_q) begin
          assert (tracked_valid_q);
          assert (u_context.slot_cfg_q[u_context.staged_slot] == tracked_cfg_q);
        end
        if (active_valid_q && active_epoch_q == track_epoch_q) begin
          assert (tracked_valid_q);
          assert (u_context.slot_cfg_q[u_context.active_slot_q] == tracked_cfg_q);
        end
        if (beat_seen_q) begin
          assert (u_context.desc_q.epoch == beat_epoch_q);
        end
        assert (u_context.desc_valid_q == desc_held_q);
        if (desc_held_q || beat_second_q) begin
          assert (beat_seen_q);
        end
      end

      // the shadow's skip test is the specification's, and the staged epoch never equals
      // the active one
      if (CHECK_BINDING) begin
        assert (commit_skip == commit_skip_bound);
        if (u_context.staged_valid_q && u_context.active_valid_q) begin
          assert (u_context.staged_epoch_q != u_context.active_epoch_q);
        end
      end

      if (sched_ctx_fire_i && ctx_sched_desc_o.epoch == track_epoch_q && CHECK_BINDING) begin
        assert (tracked_valid_q);
        assert (ctx_sched_cfg_o == tracked_cfg_q);
      end

      // registers read as laid out
      if (CHECK_BINDING && read_epoch_q) begin
        assert (ctx_reg_rsp_valid_o && ctx_reg_rsp_rdata_o == epoch_word_q);
      end
      if (CHECK_BINDING && read_submit_q) begin
        assert (ctx_reg_rsp_valid_o && ctx_reg_rsp_rdata_o == submit_word_q);
      end
      if (CHECK_BINDING && read_status_q) begin
        assert (ctx_reg_rsp_valid_o);
        assert ({ctx_reg_rsp_rdata_o[17:16], ctx_reg_rsp_rdata_o[11]} == status_bits_q);
      end

      if (CHECK_EPOCHS) begin
        // every request is answered in the next cycle, and a table write during the copy
        // keeps its context out of dispatch for that cycle
        assert (ctx_reg_rsp_valid_o == req_fire_q);
        if (table_write && copy_running && row_unsaved) begin
          assert (!ctx_sched_ready_o);
        end

        // a COMMIT is rejected when the fields are invalid or the copy runs
        assert (ctx_job_commit_reject_o == (commit_write && !commit_valid));

        // a descriptor refused for its epoch never runs and retires as an epoch error
        if (desc_refused_q) begin
          assert (!ctx_sched_ready_o);
        end
        if (retire_fire && desc_refused_q && !abort_pending_q) begin
          assert (ctx_cpl_retire_status_o == STATUS_EPOCH_ERROR);
        end

        // each descriptor leaves once, and none runs while an abort is pending
        if (sched_ctx_fire_i || retire_fire) begin
          assert (desc_held_q);
        end
        if (ctx_sched_ready_o) begin
          assert (!abort_pending_q);
        end
        assert (ctx_job_abort_pending_o == abort_pending_q);
        if (retire_fire && (abort_pending_q || desc_in_abort_q)) begin
          assert (ctx_cpl_retire_status_o == STATUS_ABORTED);
        end

        // abort done only once every descriptor read has left and no read is open
        if (ctx_job_abort_done_o) begin
          assert (!desc_held_q && !read_open_q && sched_ctx_inflight_i == '0);
        end
      end
    end
  end

endmodule
