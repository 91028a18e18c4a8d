`ifndef SYNTHESIS
module fme_window_dec_write_twin
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ring_beat_valid,
    input logic [          3:0] ring_beat_index,
    input logic                 ring_room,
    input logic [DEC_BANKS-1:0] ring_rd_en,
    input logic                 ring_tile_done,
    input logic                 ring_read_hold
);

  // A tile writes sixteen words. The reader can free one group for a single cycle just
  // before the hold would rise, so each word may cost a whole stall run and its hold.
  localparam int WaitLimit = DEC_TILE * (DEC_DRAIN_WAIT + 2);

  int   twin_pending_q;
  int   twin_run_q;
  int   twin_wait_q;
  logic twin_tile_end;

  assign twin_tile_end = ring_beat_valid && (ring_beat_index == 4'hf);

  // tiles held, consecutive read cycles, cycles waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_pending_q <= 0;
      twin_run_q     <= 0;
      twin_wait_q    <= 0;
    end else begin
      twin_pending_q <= twin_pending_q + int'(twin_tile_end) - int'(ring_tile_done);
      twin_run_q     <= (ring_rd_en != '0) ? twin_run_q + 1 : 0;
      twin_wait_q    <= (twin_pending_q != 0 && !ring_tile_done) ? twin_wait_q + 1 : 0;
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); dec_twin_room_a :
  assert property (ring_beat_valid && ring_beat_index == '0 |-> ring_room)
  else $error("dec write twin: tile started with both buffers full");

  dec_twin_done_a :
  assert property (ring_tile_done |-> twin_pending_q > 0)
  else $error("dec write twin: tile done with no tile held");

  dec_twin_progress_a :
  assert property (twin_wait_q <= WaitLimit)
  else $error("dec write twin: tile waited %0d cycles for its banks", twin_wait_q);

  // the window takes no request in a hold cycle, so the banks are free in the next one
  dec_twin_hold_free_a :
  assert property (ring_read_hold |=> ring_rd_en == '0)
  else $error("dec write twin: read in the cycle after a hold");

  dec_twin_hold_run_a :
  assert property (ring_read_hold |-> twin_run_q >= DEC_DRAIN_WAIT)
  else $error("dec write twin: hold after a run of %0d reads", twin_run_q);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_window_dec_write fme_window_dec_write_twin u_fme_window_dec_write_twin (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_beat_valid(ring_beat_valid),
    .ring_beat_index(ring_beat_index),
    .ring_room      (ring_room),
    .ring_rd_en     (ring_rd_en),
    .ring_tile_done (ring_tile_done),
    .ring_read_hold (ring_read_hold)
);
`endif
