`ifndef SYNTHESIS
module fme_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fifo_in_valid_i,
    input logic                  fifo_in_ready_o,
    input logic [     WIDTH-1:0] fifo_in_data_i,
    input logic                  fifo_out_valid_o,
    input logic                  fifo_out_ready_i,
    input logic [     WIDTH-1:0] fifo_out_data_o,
    input logic [CountWidth-1:0] fifo_count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic              checker_push;
  logic              checker_pop;
  logic              checker_in_stall;
  logic              checker_out_stall;
  logic        [3:0] checker_controls;
  int unsigned       checker_count_q;

  assign checker_push = fifo_in_valid_i && fifo_in_ready_o;
  assign checker_pop = fifo_out_valid_o && fifo_out_ready_i;
  assign checker_in_stall = fifo_in_valid_i && !fifo_in_ready_o;
  assign checker_out_stall = fifo_out_valid_o && !fifo_out_ready_i;
  assign checker_controls = {fifo_in_valid_i, fifo_out_ready_i, fifo_in_ready_o, fifo_out_valid_o};

  // own occupancy count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_count_q <= 0;
    end else begin
      checker_count_q <= checker_count_q + 32'(checker_push) - 32'(checker_pop);
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no unknown controls
  fifo_controls_known_a :
  assert property (!$isunknown(checker_controls))
  else $error("fifo: unknown handshake");

  fifo_in_data_known_a :
  assert property (checker_push |-> !$isunknown(fifo_in_data_i))
  else $error("fifo: pushed unknown data");

  // occupancy
  fifo_push_not_full_a :
  assert property (checker_push |-> fifo_count_o != FullCount)
  else $error("fifo: push when full");

  fifo_pop_not_empty_a :
  assert property (checker_pop |-> fifo_count_o != '0)
  else $error("fifo: pop when empty");

  fifo_count_matches_a :
  assert property (32'(fifo_count_o) == checker_count_q && checker_count_q <= DEPTH)
  else $error("fifo: count %0d, expected %0d", fifo_count_o, checker_count_q);

  fifo_valid_matches_a :
  assert property (fifo_out_valid_o == (fifo_count_o != '0))
  else $error("fifo: valid disagrees with count %0d", fifo_count_o);

  fifo_ready_matches_a :
  assert property (fifo_in_ready_o == (fifo_count_o != FullCount))
  else $error("fifo: ready disagrees with count %0d", fifo_count_o);

  // stable while stalled
  fifo_in_held_a :
  assert property (checker_in_stall |=> fifo_in_valid_i && $stable(fifo_in_data_i))
  else $error("fifo: input dropped or changed while stalled");

  fifo_out_held_a :
  assert property (checker_out_stall |=> fifo_out_valid_o && $stable(fifo_out_data_o))
  else $error("fifo: output dropped or changed while stalled");

  // reachability
  fifo_full_c :
  cover property (!fifo_in_ready_o);

  fifo_full_pop_push_c :
  cover property (!fifo_in_ready_o && checker_pop ##1 checker_push && checker_pop);

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
