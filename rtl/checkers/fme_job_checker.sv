`ifndef SYNTHESIS
module fme_job_checker
  import fme_pkg::*;
  import fme_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    job_rd_req_valid,
    input logic    job_rd_req_ready,
    input rd_req_t job_rd_req,
    input logic    job_rd_beat_valid,
    input logic    job_rd_beat_last,

    input slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [SLOT_COUNT-1:0] job_slot_state,
    input logic        [SLOT_COUNT-1:0] slot_pic_started,
    input logic        [SLOT_COUNT-1:0] unit_job_slot_reading,
    input logic                         job_sf_pic_valid,
    input logic                         job_sf_pic_ready,
    input logic        [    SLOT_W-1:0] job_sf_pic_slot,
    input logic                         job_win_pic_valid,
    input logic                         job_win_pic_ready,
    input logic        [    SLOT_W-1:0] job_win_pic_slot,

    input logic                   sf_job_ctu_start_valid,
    input logic [     SLOT_W-1:0] sf_job_ctu_start_slot,
    input logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index,
    input logic                   rw_job_ctu_done_valid,
    input logic [     SLOT_W-1:0] rw_job_ctu_done_slot,

    input logic              slot_alloc,
    input logic [SLOT_W-1:0] slot_alloc_slot,
    input logic              slot_alloc_older_failed,
    input logic              cpl_push,
    input logic              cpl_in_ready,
    input logic              sf_queue_in_ready,
    input logic              win_queue_in_ready,
    input logic              tag_in_ready,

    input logic [fme_job_pkg::COMPLETION_COUNT_W-1:0] cpl_credit,
    input logic [fme_job_pkg::COMPLETION_COUNT_W-1:0] cpl_count
);

  // A slot that may post keeps waiting only while completions ahead of it drain and a
  // dispatch of its context holds it, which takes a few cycles.
  localparam int PostBound = 64;

  int checker_beats_due_q;
  int checker_alloc_count_q;
  int checker_alloc_order_q[SLOT_COUNT];
  int checker_post_wait_q[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] checker_post_due;
  logic checker_second_beat_q;
  logic [SLOT_COUNT-1:0] checker_busy_q;
  logic [SLOT_COUNT-1:0][CTU_COUNT_W-1:0] checker_limit_q;

  // beats still owed by the memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_beats_due_q <= 0;
    end else begin
      checker_beats_due_q <= checker_beats_due_q +
          ((job_rd_req_valid && job_rd_req_ready) ? int'(job_rd_req.len) + 1 : 0) -
          int'(job_rd_beat_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_second_beat_q <= 1'b0;
    end else if (job_rd_beat_valid) begin
      checker_second_beat_q <= !checker_second_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_busy_q  <= '0;
      checker_limit_q <= '0;
    end else begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        checker_busy_q[s]  <= job_slot_state[s].busy;
        checker_limit_q[s] <= job_slot_state[s].ctu_limit;
      end
    end
  end

  // Dispatch order of the busy slots, and how long a slot has had nothing left to wait for
  // but its turn in the completion queue: it has started, every CTU up to its limit is
  // acknowledged, no read of it is outstanding and no older picture of its context is busy.
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      logic older_busy;
      older_busy = 1'b0;
      for (int t = 0; t < SLOT_COUNT; t++) begin
        if ((t != s) && job_slot_state[t].busy && (job_slot_cfg[t].ctx == job_slot_cfg[s].ctx) &&
            (checker_alloc_order_q[t] < checker_alloc_order_q[s])) begin
          older_busy = 1'b1;
        end
      end
      checker_post_due[s] = job_slot_state[s].busy && !job_slot_state[s].ended &&
          slot_pic_started[s] && (job_slot_state[s].ctus_acked == job_slot_state[s].ctu_limit) &&
          !unit_job_slot_reading[s] && !older_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_alloc_count_q <= 0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        checker_alloc_order_q[s] <= 0;
        checker_post_wait_q[s]   <= 0;
      end
    end else begin
      if (slot_alloc) begin
        checker_alloc_count_q <= checker_alloc_count_q + 1;
        checker_alloc_order_q[slot_alloc_slot] <= checker_alloc_count_q;
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        checker_post_wait_q[s] <= checker_post_due[s] ? checker_post_wait_q[s] + 1 : 0;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // descriptor client
  job_rd_req_held_a :
  assert property (job_rd_req_valid && !job_rd_req_ready |=> job_rd_req_valid && $stable(
      job_rd_req
  ))
  else $error("job: descriptor request dropped or changed while stalled");

  job_rd_req_shape_a :
  assert property (job_rd_req_valid |-> job_rd_req.len == BURST_LEN_W'(1) &&
                   job_rd_req.addr[5:0] == '0)
  else $error("job: descriptor request is not one aligned 2-beat burst");

  job_rd_beat_requested_a :
  assert property (job_rd_beat_valid |-> checker_beats_due_q > 0)
  else $error("job: descriptor beat without a request");

  job_rd_beat_last_a :
  assert property (job_rd_beat_valid |-> job_rd_beat_last == checker_second_beat_q)
  else $error("job: descriptor beat with last on the wrong beat");

  job_tag_room_a :
  assert property (job_rd_req_valid && job_rd_req_ready |-> tag_in_ready)
  else $error("job: descriptor tag FIFO full");

  // slots
  job_alloc_free_slot_a :
  assert property (slot_alloc |-> !job_slot_state[slot_alloc_slot].busy)
  else $error("job: slot %0d allocated while busy", slot_alloc_slot);

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot
    job_limit_never_rises_a :
    assert property (checker_busy_q[s] && job_slot_state[s].busy |->
                     job_slot_state[s].ctu_limit <= checker_limit_q[s])
    else $error("job: limit of slot %0d rose", s);

    job_acked_within_limit_a :
    assert property (job_slot_state[s].busy |->
                     job_slot_state[s].ctus_acked <= job_slot_state[s].ctu_limit)
    else $error("job: slot %0d acknowledged past its limit", s);

    job_posts_when_due_a :
    assert property (checker_post_wait_q[s] < PostBound)
    else $error("job: slot %0d has waited %0d cycles to post its completion", s, PostBound);

    job_ended_one_cycle_a :
    assert property (job_slot_state[s].ended |=> !job_slot_state[s].busy)
    else $error("job: slot %0d not released after its completion", s);
  end

  // pipeline reports name busy slots
  job_start_in_limit_a :
  assert property (sf_job_ctu_start_valid |->
                   job_slot_state[sf_job_ctu_start_slot].busy &&
                   CTU_COUNT_W'(sf_job_ctu_start_index) <
                   job_slot_state[sf_job_ctu_start_slot].ctu_limit)
  else $error("job: CTU started past the limit of slot %0d", sf_job_ctu_start_slot);

  job_done_busy_a :
  assert property (rw_job_ctu_done_valid |-> job_slot_state[rw_job_ctu_done_slot].busy)
  else $error("job: CTU done for idle slot %0d", rw_job_ctu_done_slot);

  // queues never overflow, because entries and slots are reserved ahead
  job_cpl_room_a :
  assert property (cpl_push |-> cpl_in_ready)
  else $error("job: completion queue overflow");

  job_pic_queue_room_a :
  assert property (slot_alloc |-> sf_queue_in_ready && win_queue_in_ready)
  else $error("job: picture queue overflow");

  job_sf_pic_held_a :
  assert property (job_sf_pic_valid && !job_sf_pic_ready |=> job_sf_pic_valid && $stable(
      job_sf_pic_slot
  ))
  else $error("job: source fetch picture dropped or changed while stalled");

  job_win_pic_held_a :
  assert property (job_win_pic_valid && !job_win_pic_ready |=> job_win_pic_valid && $stable(
      job_win_pic_slot
  ))
  else $error("job: window picture dropped or changed while stalled");

  // reachability
  job_two_slots_c :
  cover property ($countones(
      {job_slot_state[0].busy, job_slot_state[1].busy,
                              job_slot_state[2].busy, job_slot_state[3].busy}
  ) >= 2);

  job_dependency_two_back_c :
  cover property (slot_alloc && slot_alloc_older_failed);

  job_limit_lowered_c :
  cover property (checker_busy_q[0] && job_slot_state[0].busy &&
                  job_slot_state[0].ctu_limit < checker_limit_q[0]);

  // verilator lint_on SYNCASYNCNET

  // completion entries: credits and queued entries never exceed the queue
  job_cpl_credit_bound_a :
  assert property (32'(cpl_credit) + 32'(cpl_count) <= fme_job_pkg::COMPLETION_DEPTH)
  else $error("job: completion credits and queued entries exceed the queue depth");

endmodule

// The context checker sits with the job checker, so the checker list keeps one line per unit.
// verilator lint_off DECLFILENAME

module fme_job_context_checker
  import fme_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               staged_valid,
    input logic [EPOCH_W-1:0] staged_epoch,
    input logic               active_valid,
    input logic [EPOCH_W-1:0] active_epoch,
    input logic               request_valid,
    input logic               request_commit,
    input logic               request_save,
    input logic               desc_ready,
    input logic               sched_ready,
    input logic               sched_check,
    input logic               sched_fire_last,
    input logic               ram_enable,
    input logic               ram_write,
    input logic               copy_busy,
    input logic               commit_fire,
    input logic               commit_reject
);

  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // epochs
  job_context_epochs_distinct_a :
  assert property (staged_valid && active_valid |-> staged_epoch != active_epoch)
  else $error("job: staged epoch %0d equals the active epoch", staged_epoch);

  // register port, never held: a save takes the table RAM in its own cycle, and its
  // context sits out the dispatch check
  job_context_commit_applied_a :
  assert property (request_valid && request_commit |-> commit_fire)
  else $error("job: COMMIT not applied in the cycle it reached its context");

  job_context_save_no_check_a :
  assert property (request_valid && request_save |-> !sched_ready && !sched_check)
  else $error("job: context checked for dispatch while a row save is pending");

  job_context_save_written_a :
  assert property (request_valid && request_save |-> ram_enable && ram_write)
  else $error("job: row save without a table RAM write");

  job_context_commit_during_copy_a :
  assert property (commit_fire && copy_busy |-> commit_reject)
  else $error("job: COMMIT during the table copy accepted");

  job_context_commit_during_copy_c :
  cover property (commit_fire && copy_busy);

  job_context_save_after_pick_c :
  cover property (request_valid && request_save && sched_fire_last);

  job_context_save_holds_dispatch_c :
  cover property (request_valid && request_save && desc_ready);

  // verilator lint_on SYNCASYNCNET

endmodule

// verilator lint_on DECLFILENAME
`endif
