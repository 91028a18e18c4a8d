`ifndef SYNTHESIS
module fme_job_context_twin
  import fme_pkg::*;
  import fme_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    reg_ctx_req_valid_i,
    input logic                    reg_ctx_req_write_i,
    input logic [CTX_OFFSET_W-1:0] reg_ctx_req_offset_i,
    input logic [  REG_DATA_W-1:0] reg_ctx_req_wdata_i,
    input logic [  REG_STRB_W-1:0] reg_ctx_req_wstrb_i,
    input logic                    ctx_reg_rsp_valid_o,
    input logic [  REG_DATA_W-1:0] ctx_reg_rsp_rdata_o,

    input logic               fetch_ctx_grant_i,
    input logic               fetch_ctx_beat_valid_i,
    input logic               fetch_ctx_beat_second_i,
    input logic [EPOCH_W-1:0] fetch_ctx_beat_epoch_i,

    input logic               ctx_sched_ready_o,
    input logic               ctx_sched_epoch_ok_o,
    input logic [EPOCH_W-1:0] ctx_sched_desc_epoch_o,
    input cfg_t               ctx_sched_cfg_o,
    input logic               sched_ctx_check_i,
    input logic               sched_ctx_fire_i,
    input logic [        1:0] sched_ctx_inflight_i,

    input logic    ctx_cpl_retire_valid_o,
    input status_e ctx_cpl_retire_status_o,
    input logic    cpl_ctx_retire_ready_i,

    input logic ctx_job_abort_pending_o,
    input logic ctx_job_abort_done_o,
    input logic ctx_job_commit_reject_o
);

  logic                  twin_write;
  // Merged words carry the unused bits of their registers.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_DATA_W-1:0] twin_size_word;
  logic [REG_DATA_W-1:0] twin_search_word;
  logic [REG_DATA_W-1:0] twin_temporal_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  twin_commit;
  logic                  twin_retire;
  cfg_t                  twin_edit_q;
  logic [   EPOCH_W-1:0] twin_next_epoch_q;
  logic                  twin_staged_valid_q;
  logic [   EPOCH_W-1:0] twin_staged_epoch_q;
  logic                  twin_active_valid_q;
  logic [   EPOCH_W-1:0] twin_active_epoch_q;
  logic                  twin_match_active;
  logic                  twin_match_staged;
  logic                  twin_bind;
  logic [   EPOCH_W-1:0] twin_commit_epoch;
  cfg_t                  twin_staged_cfg_q;
  cfg_t                  twin_active_cfg_q;
  logic [   EPOCH_W-1:0] twin_beat_epoch_q;
  logic                  twin_held_q;
  logic                  twin_refused_q;
  logic                  twin_in_abort_q;
  logic                  twin_abort_q;
  logic                  twin_read_open_q;
  logic                  twin_submit_read_q;
  logic [REG_DATA_W-1:0] twin_submit_word_q;

  function automatic logic [REG_DATA_W-1:0] twin_merge(input logic [REG_DATA_W-1:0] old_value,
                                                       input logic [REG_DATA_W-1:0] new_value,
                                                       input logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] merged;
    for (int b = 0; b < REG_STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  assign twin_write = reg_ctx_req_valid_i && reg_ctx_req_write_i;
  assign twin_size_word = twin_merge(
      {4'b0, twin_edit_q.height, 4'b0, twin_edit_q.width}, reg_ctx_req_wdata_i, reg_ctx_req_wstrb_i
  );
  assign twin_search_word = twin_merge(
      {
        6'b0, twin_edit_q.refs, 1'b0, twin_edit_q.range_y, 8'b0, twin_edit_q.range_x
      },
      reg_ctx_req_wdata_i,
      reg_ctx_req_wstrb_i
  );
  assign twin_temporal_word = twin_merge(
      {
        16'b0, twin_edit_q.temporal_thr_v, twin_edit_q.temporal_thr_h
      },
      reg_ctx_req_wdata_i,
      reg_ctx_req_wstrb_i
  );
  assign twin_commit = twin_write && (reg_ctx_req_offset_i == CTX_COMMIT) &&
      !ctx_job_commit_reject_o;
  assign twin_retire = ctx_cpl_retire_valid_o && cpl_ctx_retire_ready_i;
  assign twin_match_active = twin_active_valid_q && (twin_beat_epoch_q == twin_active_epoch_q);
  assign twin_match_staged = twin_staged_valid_q && (twin_beat_epoch_q == twin_staged_epoch_q);
  assign twin_bind = sched_ctx_fire_i && !twin_match_active && twin_match_staged;

  // a commit skips the epoch that is active once this cycle's binding is done
  always_comb begin
    twin_commit_epoch = twin_next_epoch_q;
    if (twin_bind ? (twin_next_epoch_q == twin_staged_epoch_q) :
        (twin_active_valid_q && twin_next_epoch_q == twin_active_epoch_q)) begin
      twin_commit_epoch = twin_next_epoch_q + 1'b1;
    end
  end

  // edit fields, epochs and the configuration committed with the staged and active ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_edit_q         <= '0;
      twin_next_epoch_q   <= '0;
      twin_staged_valid_q <= 1'b0;
      twin_staged_epoch_q <= '0;
      twin_active_valid_q <= 1'b0;
      twin_active_epoch_q <= '0;
      twin_staged_cfg_q   <= '0;
      twin_active_cfg_q   <= '0;
    end else begin
      if (twin_write) begin
        unique case (reg_ctx_req_offset_i)
          CTX_CFG_SIZE: begin
            twin_edit_q.width  <= twin_size_word[PIC_DIM_W-1:0];
            twin_edit_q.height <= twin_size_word[16+:PIC_DIM_W];
          end
          CTX_CFG_SEARCH: begin
            twin_edit_q.range_x <= twin_search_word[RANGE_X_W-1:0];
            twin_edit_q.range_y <= twin_search_word[16+:RANGE_Y_W];
            twin_edit_q.refs    <= twin_search_word[24+:REFS_W];
          end
          CTX_CFG_TEMPORAL: begin
            twin_edit_q.temporal_thr_h <= twin_temporal_word[TEMPORAL_THR_W-1:0];
            twin_edit_q.temporal_thr_v <= twin_temporal_word[8+:TEMPORAL_THR_W];
          end
          default: ;
        endcase
      end
      if (twin_bind) begin
        twin_active_valid_q <= 1'b1;
        twin_active_epoch_q <= twin_staged_epoch_q;
        twin_active_cfg_q   <= twin_staged_cfg_q;
        twin_staged_valid_q <= 1'b0;
      end
      if (twin_commit) begin
        twin_next_epoch_q   <= twin_commit_epoch + 1'b1;
        twin_staged_valid_q <= 1'b1;
        twin_staged_epoch_q <= twin_commit_epoch;
        twin_staged_cfg_q   <= twin_edit_q;
      end
    end
  end

  // SUBMIT_EPOCH as the epochs stand in the cycle of the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_submit_read_q <= 1'b0;
      twin_submit_word_q <= '0;
    end else begin
      twin_submit_read_q <= reg_ctx_req_valid_i && !reg_ctx_req_write_i &&
          (reg_ctx_req_offset_i == CTX_SUBMIT_EPOCH);
      twin_submit_word_q <= {
        15'b0,
        twin_staged_valid_q || twin_active_valid_q,
        twin_staged_valid_q ? twin_staged_epoch_q : twin_active_epoch_q
      };
    end
  end

  // descriptors and abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_beat_epoch_q <= '0;
      twin_held_q       <= 1'b0;
      twin_refused_q    <= 1'b0;
      twin_in_abort_q   <= 1'b0;
      twin_abort_q      <= 1'b0;
      twin_read_open_q  <= 1'b0;
    end else begin
      if (fetch_ctx_grant_i) begin
        twin_read_open_q <= 1'b1;
      end else if (fetch_ctx_beat_valid_i && fetch_ctx_beat_second_i) begin
        twin_read_open_q <= 1'b0;
      end
      if (fetch_ctx_beat_valid_i && !fetch_ctx_beat_second_i) begin
        twin_beat_epoch_q <= fetch_ctx_beat_epoch_i;
      end
      if (fetch_ctx_beat_valid_i && fetch_ctx_beat_second_i) begin
        twin_held_q     <= 1'b1;
        twin_refused_q  <= 1'b0;
        twin_in_abort_q <= twin_abort_q;
      end
      if (sched_ctx_check_i && !ctx_sched_epoch_ok_o) begin
        twin_refused_q <= 1'b1;
      end
      if (sched_ctx_fire_i || twin_retire) begin
        twin_held_q <= 1'b0;
      end
      if (twin_write && (reg_ctx_req_offset_i == CTX_ABORT) && !twin_abort_q) begin
        twin_abort_q <= 1'b1;
      end else if (ctx_job_abort_done_o) begin
        twin_abort_q <= 1'b0;
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); context_twin_epoch_check_a :
  assert property (twin_held_q |-> ctx_sched_desc_epoch_o == twin_beat_epoch_q &&
                   ctx_sched_epoch_ok_o == (twin_match_active || twin_match_staged))
  else $error("context twin: epoch %0d checked as %0d", twin_beat_epoch_q, ctx_sched_epoch_ok_o);

  context_twin_bound_cfg_a :
  assert property (sched_ctx_fire_i |-> (twin_match_active || twin_match_staged) &&
                   ctx_sched_cfg_o == (twin_match_active ? twin_active_cfg_q : twin_staged_cfg_q))
  else
    $error(
        "context twin: picture of epoch %0d runs under another configuration",
        ctx_sched_desc_epoch_o
    );

  context_twin_refused_a :
  assert property (twin_refused_q |-> !ctx_sched_ready_o)
  else $error("context twin: descriptor refused for its epoch is offered again");

  context_twin_epoch_error_a :
  assert property (twin_retire && twin_refused_q && !twin_abort_q |->
                   ctx_cpl_retire_status_o == STATUS_EPOCH_ERROR)
  else $error("context twin: refused descriptor retired as %0d", ctx_cpl_retire_status_o);

  context_twin_once_a :
  assert property (sched_ctx_fire_i || twin_retire |-> twin_held_q)
  else $error("context twin: descriptor run or retired twice");

  context_twin_abort_a :
  assert property (ctx_job_abort_pending_o == twin_abort_q && !(ctx_sched_ready_o && twin_abort_q))
  else
    $error("context twin: abort pending %0d, expected %0d", ctx_job_abort_pending_o, twin_abort_q);

  context_twin_aborted_a :
  assert property (twin_retire && (twin_abort_q || twin_in_abort_q) |->
                   ctx_cpl_retire_status_o == STATUS_ABORTED)
  else $error("context twin: descriptor of an abort retired as %0d", ctx_cpl_retire_status_o);

  context_twin_submit_epoch_a :
  assert property (twin_submit_read_q |-> ctx_reg_rsp_valid_o &&
                   ctx_reg_rsp_rdata_o == twin_submit_word_q)
  else
    $error(
        "context twin: SUBMIT_EPOCH read 0x%08h, expected 0x%08h",
        ctx_reg_rsp_rdata_o,
        twin_submit_word_q
    );

  context_twin_abort_done_a :
  assert property (ctx_job_abort_done_o |->
                   !twin_held_q && !twin_read_open_q && sched_ctx_inflight_i == '0)
  else $error("context twin: abort done with a descriptor or read still open");

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_job_context fme_job_context_twin u_fme_job_context_twin (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .reg_ctx_req_valid_i    (reg_ctx_req_valid_i),
    .reg_ctx_req_write_i    (reg_ctx_req_write_i),
    .reg_ctx_req_offset_i   (reg_ctx_req_offset_i),
    .reg_ctx_req_wdata_i    (reg_ctx_req_wdata_i),
    .reg_ctx_req_wstrb_i    (reg_ctx_req_wstrb_i),
    .ctx_reg_rsp_valid_o    (ctx_reg_rsp_valid_o),
    .ctx_reg_rsp_rdata_o    (ctx_reg_rsp_rdata_o),
    .fetch_ctx_grant_i      (fetch_ctx_grant_i),
    .fetch_ctx_beat_valid_i (fetch_ctx_beat_valid_i),
    .fetch_ctx_beat_second_i(fetch_ctx_beat_second_i),
    .fetch_ctx_beat_epoch_i (fetch_ctx_beat_data_i[DESC_EPOCH_LSB+:EPOCH_W]),
    .ctx_sched_ready_o      (ctx_sched_ready_o),
    .ctx_sched_epoch_ok_o   (ctx_sched_epoch_ok_o),
    .ctx_sched_desc_epoch_o (ctx_sched_desc_o.epoch),
    .ctx_sched_cfg_o        (ctx_sched_cfg_o),
    .sched_ctx_check_i      (sched_ctx_check_i),
    .sched_ctx_fire_i       (sched_ctx_fire_i),
    .sched_ctx_inflight_i   (sched_ctx_inflight_i),
    .ctx_cpl_retire_valid_o (ctx_cpl_retire_valid_o),
    .ctx_cpl_retire_status_o(ctx_cpl_retire_status_o),
    .cpl_ctx_retire_ready_i (cpl_ctx_retire_ready_i),
    .ctx_job_abort_pending_o(ctx_job_abort_pending_o),
    .ctx_job_abort_done_o   (ctx_job_abort_done_o),
    .ctx_job_commit_reject_o(ctx_job_commit_reject_o)
);
`endif
