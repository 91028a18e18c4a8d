`ifndef SYNTHESIS
module fme_job_twin
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                          reg_job_cpl_pop,
    input logic                          job_reg_cpl_valid,
    input logic [             CTX_W-1:0] job_reg_cpl_ctx,
    input logic [             POC_W-1:0] job_reg_cpl_poc,
    input logic [COMPLETION_COUNT_W-1:0] job_reg_cpl_count,
    input logic [          CONTEXTS-1:0] ctx_abort_done,

    input logic                job_rd_req_valid,
    input logic                job_rd_req_ready,
    input logic                job_rd_beat_valid,
    input logic [   POC_W-1:0] job_rd_beat_poc,
    input logic [CONTEXTS-1:0] fetch_ctx_grant,
    input logic [CONTEXTS-1:0] fetch_ctx_beat_valid,
    input logic                cpl_push,
    input logic [   CTX_W-1:0] cpl_push_ctx,

    input slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [SLOT_COUNT-1:0] job_slot_state
);

  logic                           twin_req_valid_q;
  logic                           twin_beat_second_q;
  logic                           twin_reserve;
  logic                           twin_pop;
  logic                           twin_push_seen;
  logic  [COMPLETION_COUNT_W-1:0] twin_count_q;
  logic                           twin_pop_q;
  int                             twin_reserved_q;
  int                             twin_ctx_reserved_q[CONTEXTS];
  logic  [             POC_W-1:0] twin_poc_q         [CONTEXTS] [$];
  logic  [        SLOT_COUNT-1:0] twin_busy_q;
  slot_t [        SLOT_COUNT-1:0] twin_cfg_q;
  int                             twin_cpl_ctx;
  logic                           twin_head_known;
  logic  [             POC_W-1:0] twin_head_poc;

  // A request rises once for every descriptor, and its entry shows in the count a cycle
  // after the push.
  assign twin_reserve = job_rd_req_valid && !twin_req_valid_q;
  assign twin_cpl_ctx = int'(job_reg_cpl_ctx);
  assign twin_pop = reg_job_cpl_pop && job_reg_cpl_valid;
  assign twin_push_seen = (job_reg_cpl_count != twin_count_q - COMPLETION_COUNT_W'(twin_pop_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_req_valid_q   <= 1'b0;
      twin_beat_second_q <= 1'b0;
      twin_count_q       <= '0;
      twin_pop_q         <= 1'b0;
      twin_reserved_q    <= 0;
      twin_busy_q        <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        twin_ctx_reserved_q[c] <= 0;
        twin_poc_q[c].delete();
      end
    end else begin
      twin_req_valid_q <= job_rd_req_valid && !job_rd_req_ready;
      if (job_rd_beat_valid) twin_beat_second_q <= !twin_beat_second_q;
      twin_count_q    <= job_reg_cpl_count;
      twin_pop_q      <= twin_pop;
      twin_reserved_q <= twin_reserved_q + int'(twin_reserve) - int'(twin_push_seen);
      for (int c = 0; c < CONTEXTS; c++) begin
        twin_ctx_reserved_q[c] <= twin_ctx_reserved_q[c] + int'(fetch_ctx_grant[c]) -
            int'(cpl_push && 32'(cpl_push_ctx) == c);
        if (fetch_ctx_beat_valid[c] && !twin_beat_second_q) begin
          twin_poc_q[c].push_back(job_rd_beat_poc);
        end
      end
      if (twin_pop && twin_cpl_ctx < CONTEXTS && twin_poc_q[twin_cpl_ctx].size() > 0) begin
        void'(twin_poc_q[twin_cpl_ctx].pop_front());
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        twin_busy_q[s] <= job_slot_state[s].busy;
      end
      twin_cfg_q <= job_slot_cfg;
    end
  end

  always_comb begin
    twin_head_known = 1'b0;
    twin_head_poc   = '0;
    if (twin_cpl_ctx < CONTEXTS && twin_poc_q[twin_cpl_ctx].size() > 0) begin
      twin_head_known = 1'b1;
      twin_head_poc   = twin_poc_q[twin_cpl_ctx][0];
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); job_twin_credit_a :
  assert property (32'(job_reg_cpl_count) + twin_reserved_q - int'(twin_push_seen) <=
                   COMPLETION_DEPTH)
  else $error("job twin: %0d entries and %0d reservations", job_reg_cpl_count, twin_reserved_q);

  job_twin_reserved_a :
  assert property (twin_push_seen |-> twin_reserved_q > 0)
  else $error("job twin: completion entry without a reservation");

  job_twin_order_a :
  assert property (twin_pop |-> twin_head_known && job_reg_cpl_poc == twin_head_poc)
  else
    $error(
        "job twin: context %0d entry POC %0d, descriptor POC %0d",
        job_reg_cpl_ctx,
        job_reg_cpl_poc,
        twin_head_poc
    );

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    job_twin_abort_a :
    assert property (ctx_abort_done[c] |-> twin_ctx_reserved_q[c] == 0)
    else
      $error(
          "job twin: abort of context %0d done with %0d entries unposted", c, twin_ctx_reserved_q[c]
      );
  end

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot
    job_twin_slot_a :
    assert property (twin_busy_q[s] && job_slot_state[s].busy |->
                     job_slot_cfg[s].epoch == twin_cfg_q[s].epoch &&
                     job_slot_cfg[s].cfg == twin_cfg_q[s].cfg)
    else $error("job twin: slot %0d changed its epoch or configuration while running", s);
  end

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_job fme_job_twin #(
    .CONTEXTS(CONTEXTS)
) u_fme_job_twin (
    .clk                 (clk),
    .rst_n               (rst_n),
    .reg_job_cpl_pop     (reg_job_cpl_pop),
    .job_reg_cpl_valid   (job_reg_cpl_valid),
    .job_reg_cpl_ctx     (job_reg_cpl_entry.ctx),
    .job_reg_cpl_poc     (job_reg_cpl_entry.poc),
    .job_reg_cpl_count   (job_reg_cpl_count),
    .ctx_abort_done      (ctx_abort_done),
    .job_rd_req_valid    (job_rd_req_valid),
    .job_rd_req_ready    (job_rd_req_ready),
    .job_rd_beat_valid   (job_rd_beat_valid),
    .job_rd_beat_poc     (job_rd_beat.data[32+:POC_W]),
    .fetch_ctx_grant     (fetch_ctx_grant),
    .fetch_ctx_beat_valid(fetch_ctx_beat_valid),
    .cpl_push            (cpl_push),
    .cpl_push_ctx        (cpl_push_entry.ctx),
    .job_slot_cfg        (job_slot_cfg),
    .job_slot_state      (job_slot_state)
);
`endif
