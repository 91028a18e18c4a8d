`ifndef SYNTHESIS
module fme_motion_coarse_checker
  import fme_pkg::*;
#(
    parameter int ENGINES = 4,
    parameter int ORDER_W = 70
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        column_arrive,
    input logic                        column_turn,
    input logic                        column_reverse,
    input logic                        launch_active,
    input logic                        launch_last,
    input logic          [        2:0] launch_lanes,
    input logic          [        5:0] range_x,
    input logic          [        4:0] range_y,
    input logic                        lane_stage,
    input logic                        lane_first,
    input logic                        lane_last,
    input logic          [ENGINES-1:0] lane_valid,
    input logic          [ENGINES-1:0] lane_whole,
    input mv_component_t [ENGINES-1:0] lane_dx,
    input mv_component_t [ENGINES-1:0] lane_dy,
    input logic                        table_build,
    input logic                        table_read,
    input logic                        whole_valid,
    input logic          [ORDER_W-1:0] whole_order,
    input mv_component_t               whole_x,
    input mv_component_t               whole_y,
    input logic                        partial_valid,
    input logic          [ORDER_W-1:0] partial_order,
    input mv_component_t               partial_x,
    input mv_component_t               partial_y,
    input logic                        done,
    input mv_component_t               best_x,
    input mv_component_t               best_y,
    input logic                        alternate_valid,
    input mv_component_t               alternate_x,
    input mv_component_t               alternate_y
);

  localparam int ROWS_W = $clog2(DEC_COLUMN_SAMPLES + 1);
  localparam int COUNT_W = 16;
  localparam int PASS_ROWS = 4;

  typedef logic [ROWS_W-1:0] rows_t;

  rows_t [DEC_TILE-1:0] checker_rows_q;
  rows_t                checker_rows_least;
  rows_t                checker_rows_needed;
  logic  [ COUNT_W-1:0] checker_lanes_q;
  logic  [ COUNT_W-1:0] checker_lanes_total;
  logic  [ COUNT_W-1:0] checker_lanes_expected;
  logic                 checker_lanes_in_range;
  logic                 checker_zero_whole;
  logic                 checker_partial_first;
  logic                 checker_best_whole;
  logic                 checker_best_partial;
  logic                 checker_alternate_whole;
  logic                 checker_alternate_partial;

  // rows of each held column that belong to the current pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_rows_q <= '0;
    end else if (column_arrive) begin
      if (column_turn) begin
        for (int c = 0; c < DEC_TILE; c++) begin
          checker_rows_q[c] <= (checker_rows_q[c] > rows_t'(PASS_ROWS)) ?
              checker_rows_q[c] - rows_t'(PASS_ROWS) : '0;
        end
      end else if (column_reverse) begin
        checker_rows_q <= {checker_rows_q[DEC_TILE-2:0], rows_t'(DEC_COLUMN_SAMPLES)};
      end else begin
        checker_rows_q <= {rows_t'(DEC_COLUMN_SAMPLES), checker_rows_q[DEC_TILE-1:1]};
      end
    end
  end

  always_comb begin
    checker_rows_least = checker_rows_q[0];
    for (int c = 1; c < DEC_TILE; c++) begin
      if (checker_rows_q[c] < checker_rows_least) begin
        checker_rows_least = checker_rows_q[c];
      end
    end
  end

  assign checker_rows_needed = rows_t'(DEC_TILE - 1) + rows_t'(launch_lanes);

  // candidates of one search
  always_comb begin
    checker_lanes_total = lane_first ? '0 : checker_lanes_q;
    checker_lanes_in_range = 1'b1;
    checker_zero_whole = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if (lane_valid[e] && lane_dx[e] == '0 && lane_dy[e] == '0 && !lane_whole[e]) begin
        checker_zero_whole = 1'b0;
      end
      checker_lanes_total = checker_lanes_total + COUNT_W'(lane_valid[e]);
      if (lane_valid[e] && (lane_dx[e] > mv_component_t'(range_x) ||
                            lane_dx[e] < -mv_component_t'(range_x) ||
                            lane_dy[e] > mv_component_t'(range_y) ||
                            lane_dy[e] < -mv_component_t'(range_y))) begin
        checker_lanes_in_range = 1'b0;
      end
    end
    checker_lanes_expected = (COUNT_W'(range_x) * 2 + 1) * (COUNT_W'(range_y) * 2 + 1);
  end

  // kind of the reported best and alternate, by their vectors
  assign checker_partial_first = partial_valid && (!whole_valid || partial_order < whole_order);
  assign checker_best_whole = whole_valid && best_x == whole_x && best_y == whole_y;
  assign checker_best_partial = partial_valid && best_x == partial_x && best_y == partial_y;
  assign checker_alternate_whole = whole_valid && alternate_x == whole_x &&
      alternate_y == whole_y;
  assign checker_alternate_partial = partial_valid && alternate_x == partial_x &&
      alternate_y == partial_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_lanes_q <= '0;
    end else if (lane_stage) begin
      checker_lanes_q <= checker_lanes_total;
    end
  end

  // Checkers are never synthesized, so the reset in disable iff is waived for lint.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every launched lane reads rows loaded for its own pass
  coarse_rows_loaded_a :
  assert property (launch_active |-> checker_rows_least >= checker_rows_needed)
  else $error("motion coarse: launch reads reference rows of an earlier pass");

  // the register holds still until every lane of a column is launched
  coarse_column_after_lanes_a :
  assert property (column_arrive |-> !launch_active || launch_last)
  else $error("motion coarse: column arrived while lanes were waiting for launch");

  coarse_lanes_in_range_a :
  assert property (lane_stage |-> checker_lanes_in_range)
  else $error("motion coarse: candidate outside the search range");

  coarse_lanes_count_a :
  assert property (lane_stage && lane_last |-> checker_lanes_total == checker_lanes_expected)
  else
    $error(
        "motion coarse: search ended after %0d candidates, expected %0d",
        checker_lanes_total,
        checker_lanes_expected
    );

  // the gate reads an activity table that is complete and not being rebuilt
  coarse_table_stable_a :
  assert property (table_read |-> !table_build)
  else $error("motion coarse: gate read the activity table during a rebuild");

  // candidate (0, 0) is always whole, so every search ends with an eligible whole best
  coarse_zero_whole_a :
  assert property (lane_stage |-> checker_zero_whole)
  else $error("motion coarse: candidate (0, 0) is not whole");

  coarse_best_found_a :
  assert property (done |-> whole_valid)
  else $error("motion coarse: search ended without an eligible whole candidate");

  // the best is the lesser of the two kinds' bests, and the alternate the other one
  coarse_best_least_a :
  assert property (done |-> (checker_partial_first ? checker_best_partial : checker_best_whole))
  else $error("motion coarse: coarse best is not the least of the two kinds' bests");

  coarse_alternate_valid_a :
  assert property (done |-> alternate_valid == (whole_valid && partial_valid))
  else $error("motion coarse: alternate valid without an eligible candidate of each kind");

  coarse_alternate_kind_a :
  assert property (done && alternate_valid |->
                   (checker_best_whole && checker_alternate_partial) ||
                   (checker_best_partial && checker_alternate_whole))
  else $error("motion coarse: alternate is not the best of the other kind");

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
