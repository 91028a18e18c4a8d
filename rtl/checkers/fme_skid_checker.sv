`ifndef SYNTHESIS
module fme_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             skid_in_valid_i,
    input logic             skid_in_ready_o,
    input logic [WIDTH-1:0] skid_in_data_i,
    input logic             skid_out_valid_o,
    input logic             skid_out_ready_i,
    input logic [WIDTH-1:0] skid_out_data_o
);

  logic              checker_push;
  logic              checker_pop;
  logic              checker_in_stall;
  logic              checker_out_stall;
  logic        [3:0] checker_controls;
  logic              checker_started_q;
  int unsigned       checker_count_q;

  assign checker_push = skid_in_valid_i && skid_in_ready_o;
  assign checker_pop = skid_out_valid_o && skid_out_ready_i;
  assign checker_in_stall = skid_in_valid_i && !skid_in_ready_o;
  assign checker_out_stall = skid_out_valid_o && !skid_out_ready_i;
  assign checker_controls = {skid_in_valid_i, skid_out_ready_i, skid_in_ready_o, skid_out_valid_o};

  // own occupancy count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_started_q <= 1'b0;
      checker_count_q   <= 0;
    end else begin
      checker_started_q <= 1'b1;
      checker_count_q   <= checker_count_q + 32'(checker_push) - 32'(checker_pop);
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no unknown controls
  skid_controls_known_a :
  assert property (!$isunknown(checker_controls))
  else $error("skid: unknown handshake");

  skid_in_data_known_a :
  assert property (checker_push |-> !$isunknown(skid_in_data_i))
  else $error("skid: accepted unknown data");

  // occupancy
  skid_count_range_a :
  assert property (checker_count_q <= 2)
  else $error("skid: holds %0d words", checker_count_q);

  skid_valid_matches_a :
  assert property (skid_out_valid_o == (checker_count_q != 0))
  else $error("skid: valid disagrees with count %0d", checker_count_q);

  // Ready stays low for the first cycle after reset, so the check starts one cycle later.
  skid_ready_matches_a :
  assert property (checker_started_q |-> skid_in_ready_o == (checker_count_q < 2))
  else $error("skid: ready disagrees with count %0d", checker_count_q);

  // stable while stalled
  skid_in_held_a :
  assert property (checker_in_stall |=> skid_in_valid_i && $stable(skid_in_data_i))
  else $error("skid: input dropped or changed while stalled");

  skid_out_held_a :
  assert property (checker_out_stall |=> skid_out_valid_o && $stable(skid_out_data_o))
  else $error("skid: output dropped or changed while stalled");

  // reachability
  skid_full_c :
  cover property (checker_count_q == 2);

  skid_streaming_c :
  cover property ((checker_push && checker_pop) [* 4]);

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
