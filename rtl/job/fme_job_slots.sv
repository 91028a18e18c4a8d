module fme_job_slots
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    // dispatch
    input logic                 sched_slot_alloc_i,
    input logic  [  SLOT_W-1:0] sched_slot_alloc_slot_i,
    input slot_t                sched_slot_alloc_cfg_i,
    input logic                 sched_slot_pred_failed_i,
    input logic  [CONTEXTS-1:0] sched_cpl_hold_i,
    input logic  [CONTEXTS-1:0] ctx_job_abort_pending_i,

    // progress from the pipeline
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

    // completion
    output logic        [SLOT_COUNT-1:0] slot_cpl_valid_o,
    output completion_t [SLOT_COUNT-1:0] slot_cpl_entry_o,
    input  logic        [SLOT_COUNT-1:0] cpl_slot_grant_i,

    // slot table
    output slot_t       [SLOT_COUNT-1:0] job_slot_cfg,
    output slot_state_t [SLOT_COUNT-1:0] job_slot_state,
    output logic        [SLOT_COUNT-1:0] slot_busy_o,
    output logic        [SLOT_COUNT-1:0] slot_release_o,
    output logic        [SLOT_COUNT-1:0] slot_fail_o
);

  slot_t       [       SLOT_COUNT-1:0]                  cfg_q;
  slot_state_t [       SLOT_COUNT-1:0]                  state_q;
  status_e     [       SLOT_COUNT-1:0]                  status_q;
  logic        [       SLOT_COUNT-1:0][CTU_COUNT_W-1:0] started_count_q;
  logic        [       SLOT_COUNT-1:0][CTU_COUNT_W-1:0] good_count_q;
  logic        [       SLOT_COUNT-1:0]                  pic_started_q;
  logic        [       SLOT_COUNT-1:0]                  pred_pending_q;
  logic        [       SLOT_COUNT-1:0]                  pred_failed_q;
  logic        [       SLOT_COUNT-1:0][    CYCLE_W-1:0] cycles_q;

  logic        [       SLOT_COUNT-1:0]                  alloc;
  logic        [       SLOT_COUNT-1:0]                  start;
  logic        [       SLOT_COUNT-1:0]                  read_error;
  logic        [       SLOT_COUNT-1:0]                  write_error;
  logic        [       SLOT_COUNT-1:0]                  done;
  logic        [       SLOT_COUNT-1:0]                  aborted;
  logic        [       SLOT_COUNT-1:0]                  dependency;
  logic        [       SLOT_COUNT-1:0]                  mark;
  status_e     [       SLOT_COUNT-1:0]                  mark_status;
  logic        [       SLOT_COUNT-1:0][CTU_COUNT_W-1:0] started_now;
  logic        [CONTEXT_COUNT_MAX-1:0]                  abort_pending;
  logic        [CONTEXT_COUNT_MAX-1:0]                  hold;

  assign abort_pending = CONTEXT_COUNT_MAX'(ctx_job_abort_pending_i);
  assign hold = CONTEXT_COUNT_MAX'(sched_cpl_hold_i);

  // events per slot
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      logic live;
      live = state_q[s].busy && !state_q[s].ended;
      alloc[s] = sched_slot_alloc_i && (sched_slot_alloc_slot_i == SLOT_W'(s));
      start[s] = sf_job_ctu_start_valid && (sf_job_ctu_start_slot == SLOT_W'(s));
      done[s] = rw_job_ctu_done_valid && (rw_job_ctu_done_slot == SLOT_W'(s));
      read_error[s] = (sf_job_err_valid && (sf_job_err_slot == SLOT_W'(s))) ||
          (win_job_err_valid && (win_job_err_slot == SLOT_W'(s)));
      write_error[s] = done[s] && rw_job_ctu_done_error;
      aborted[s] = abort_pending[cfg_q[s].ctx];
      dependency[s] = pred_failed_q[s] || (cfg_q[s].dep_valid && pred_pending_q[s] &&
          (cfg_q[s].dep_colmv || (|cfg_q[s].dep_ref_dec)) && state_q[cfg_q[s].dep_slot].failed);
      mark[s] = live && !state_q[s].failed &&
          (read_error[s] || write_error[s] || aborted[s] || dependency[s]);
      mark_status[s] = read_error[s] ? STATUS_READ_ERROR :
          write_error[s] ? STATUS_WRITE_ERROR : aborted[s] ? STATUS_ABORTED : STATUS_DEPENDENCY;
      started_now[s] = start[s] ? CTU_COUNT_W'(sf_job_ctu_start_index) + 1'b1 : started_count_q[s];
    end
  end

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= '0;
      status_q        <= {SLOT_COUNT{STATUS_OK}};
      started_count_q <= '0;
      good_count_q    <= '0;
      pic_started_q   <= '0;
      pred_pending_q  <= '0;
      pred_failed_q   <= '0;
      cycles_q        <= '0;
    end else begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (alloc[s]) begin
          state_q[s].busy       <= 1'b1;
          state_q[s].ctu_limit  <= sched_slot_alloc_cfg_i.ctu_count;
          state_q[s].ctus_acked <= '0;
          state_q[s].ended      <= 1'b0;
          state_q[s].failed     <= 1'b0;
          status_q[s]           <= STATUS_OK;
          started_count_q[s]    <= '0;
          good_count_q[s]       <= '0;
          pic_started_q[s]      <= 1'b0;
          pred_pending_q[s]     <= sched_slot_alloc_cfg_i.dep_valid;
          pred_failed_q[s]      <= sched_slot_pred_failed_i;
          cycles_q[s]           <= '0;
        end else if (state_q[s].busy) begin
          cycles_q[s] <= cycles_q[s] + 1'b1;
          if (state_q[s].ended) begin
            state_q[s].busy  <= 1'b0;
            state_q[s].ended <= 1'b0;
          end
          if (cpl_slot_grant_i[s]) begin
            state_q[s].ended <= 1'b1;
          end
          if (start[s]) begin
            started_count_q[s] <= started_now[s];
          end
          if (done[s]) begin
            state_q[s].ctus_acked <= state_q[s].ctus_acked + 1'b1;
            if (!rw_job_ctu_done_error) begin
              good_count_q[s] <= good_count_q[s] + 1'b1;
            end
          end
          if (sf_job_pic_started_valid && (sf_job_pic_started_slot == SLOT_W'(s))) begin
            pic_started_q[s] <= 1'b1;
          end
          if (pred_pending_q[s] && cpl_slot_grant_i[cfg_q[s].dep_slot]) begin
            pred_pending_q[s] <= 1'b0;
          end
          if (mark[s]) begin
            state_q[s].failed    <= 1'b1;
            state_q[s].ctu_limit <= started_now[s];
            status_q[s]          <= mark_status[s];
          end
        end
      end
    end
  end

  // Slot contents are reset because their context and dependency fields steer control.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (alloc[s]) begin
          cfg_q[s] <= sched_slot_alloc_cfg_i;
        end
      end
    end
  end

  // completion requests, in picture order within a context
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      slot_cpl_valid_o[s] = state_q[s].busy && !state_q[s].ended && pic_started_q[s] &&
          (state_q[s].ctus_acked == state_q[s].ctu_limit) && !unit_job_slot_reading[s] &&
          !pred_pending_q[s] && !hold[cfg_q[s].ctx];
      slot_cpl_entry_o[s].ctx = cfg_q[s].ctx;
      slot_cpl_entry_o[s].status = status_q[s];
      slot_cpl_entry_o[s].ctus_done = good_count_q[s];
      slot_cpl_entry_o[s].poc = cfg_q[s].poc;
      slot_cpl_entry_o[s].cycles = cycles_q[s];
      slot_busy_o[s] = state_q[s].busy;
      slot_release_o[s] = state_q[s].busy && state_q[s].ended;
      slot_fail_o[s] = mark[s];
    end
  end

  assign job_slot_cfg   = cfg_q;
  assign job_slot_state = state_q;

endmodule
