`ifndef SYNTHESIS
module fme_window_full_write_twin
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ring_push_valid,
    input logic                  ring_push_room,
    input logic [FULL_BANKS-1:0] ring_rd_en,
    input logic                  ring_drain,
    input logic                  ring_read_hold
);

  localparam int WaitLimit = FULL_DRAIN_WAIT + 3;

  int twin_pending_q;
  int twin_run_q;
  int twin_wait_q;

  // beats held, consecutive read cycles, cycles waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_pending_q <= 0;
      twin_run_q     <= 0;
      twin_wait_q    <= 0;
    end else begin
      twin_pending_q <= twin_pending_q + int'(ring_push_valid) - int'(ring_drain);
      twin_run_q     <= (ring_rd_en != '0) ? twin_run_q + 1 : 0;
      twin_wait_q    <= (twin_pending_q != 0 && !ring_drain) ? twin_wait_q + 1 : 0;
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); write_twin_room_a :
  assert property (ring_push_valid |-> ring_push_room)
  else $error("write twin: push into a full write buffer");

  write_twin_drain_a :
  assert property (ring_drain |-> twin_pending_q > 0)
  else $error("write twin: drain with no beat held");

  write_twin_progress_a :
  assert property (twin_wait_q <= WaitLimit)
  else $error("write twin: beats waited %0d cycles for a bank", twin_wait_q);

  // the window takes no request in a hold cycle, so the banks are free in the next one
  write_twin_hold_free_a :
  assert property (ring_read_hold |=> ring_rd_en == '0)
  else $error("write twin: read in the cycle after a hold");

  write_twin_hold_run_a :
  assert property (ring_read_hold |-> twin_run_q >= FULL_DRAIN_WAIT)
  else $error("write twin: hold after a run of %0d reads", twin_run_q);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_window_full_write fme_window_full_write_twin u_fme_window_full_write_twin (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_push_valid(ring_push_valid),
    .ring_push_room (ring_push_room),
    .ring_rd_en     (ring_rd_en),
    .ring_drain     (ring_drain),
    .ring_read_hold (ring_read_hold)
);
`endif
