`ifndef SYNTHESIS
module fme_analysis_checker
  import fme_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              sf_ana_row_valid,
    input logic              sf_ana_row_ready,
    input src_row_t          sf_ana_row,
    input logic              ana_dec_result_valid,
    input logic              ana_dec_result_ready,
    input analysis_t         ana_dec_result,
    input logic              spa_ana_result_valid,
    input logic              spa_ana_result_ready,
    input spatial_result_t   spa_ana_result,
    input logic              dir_ana_result_valid,
    input logic              dir_ana_result_ready,
    input direction_result_t dir_ana_result
);

  localparam int TagDepth = 8;

  logic              checker_row_fire;
  logic              checker_result_fire;
  logic              checker_join_fire;
  logic        [5:0] checker_row_expected_q;
  ctu_tag_t          checker_row_tag_q;
  ctu_tag_t          checker_tags_q         [TagDepth];
  int unsigned       checker_tag_write_q;
  int unsigned       checker_tag_read_q;
  int unsigned       checker_ctus_open;
  ctu_tag_t          checker_tag_oldest;
  logic        [5:0] checker_controls;

  assign checker_row_fire = sf_ana_row_valid && sf_ana_row_ready;
  assign checker_result_fire = ana_dec_result_valid && ana_dec_result_ready;
  assign checker_join_fire = spa_ana_result_valid && spa_ana_result_ready;
  assign checker_ctus_open = checker_tag_write_q - checker_tag_read_q;
  assign checker_tag_oldest = checker_tags_q[checker_tag_read_q%TagDepth];
  assign checker_controls = {
    sf_ana_row_valid,
    sf_ana_row_ready,
    ana_dec_result_valid,
    ana_dec_result_ready,
    spa_ana_result_valid,
    dir_ana_result_valid
  };

  // row order and CTUs in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_row_expected_q <= '0;
      checker_tag_write_q    <= 0;
      checker_tag_read_q     <= 0;
    end else begin
      if (checker_row_fire) begin
        checker_row_expected_q <= checker_row_expected_q + 6'd1;
        if (sf_ana_row.row == '0) begin
          checker_tag_write_q <= checker_tag_write_q + 1;
        end
      end
      if (checker_result_fire) begin
        checker_tag_read_q <= checker_tag_read_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checker_row_fire && sf_ana_row.row == '0) begin
      checker_row_tag_q <= sf_ana_row.tag;
      checker_tags_q[checker_tag_write_q%TagDepth] <= sf_ana_row.tag;
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no unknown controls
  analysis_controls_known_a :
  assert property (!$isunknown(checker_controls))
  else $error("analysis: unknown handshake");

  analysis_row_known_a :
  assert property (checker_row_fire |-> !$isunknown(sf_ana_row))
  else $error("analysis: row with unknown bits");

  analysis_result_known_a :
  assert property (ana_dec_result_valid |-> !$isunknown(ana_dec_result))
  else $error("analysis: result with unknown bits");

  // stable while stalled
  analysis_row_held_a :
  assert property (sf_ana_row_valid && !sf_ana_row_ready |=> sf_ana_row_valid && $stable(
      sf_ana_row
  ))
  else $error("analysis: row dropped or changed while stalled");

  analysis_result_held_a :
  assert property (ana_dec_result_valid && !ana_dec_result_ready |=> ana_dec_result_valid
      && $stable(
      ana_dec_result
  ))
  else $error("analysis: result dropped or changed while stalled");

  analysis_spatial_held_a :
  assert property (spa_ana_result_valid && !spa_ana_result_ready |=> spa_ana_result_valid
      && $stable(
      spa_ana_result
  ))
  else $error("analysis: spatial result dropped or changed while stalled");

  analysis_direction_held_a :
  assert property (dir_ana_result_valid && !dir_ana_result_ready |=> dir_ana_result_valid
      && $stable(
      dir_ana_result
  ))
  else $error("analysis: direction result dropped or changed while stalled");

  // 64 rows a CTU, in order, one tag
  analysis_row_order_a :
  assert property (checker_row_fire |-> sf_ana_row.row == checker_row_expected_q)
  else $error("analysis: row %0d, expected %0d", sf_ana_row.row, checker_row_expected_q);

  analysis_row_tag_a :
  assert property (checker_row_fire && sf_ana_row.row != '0 |-> sf_ana_row.tag == checker_row_tag_q)
  else $error("analysis: tag changed inside a CTU");

  analysis_open_bound_a :
  assert property (checker_ctus_open <= TagDepth)
  else $error("analysis: %0d CTUs in flight", checker_ctus_open);

  // one result a CTU, in order
  analysis_result_started_a :
  assert property (checker_result_fire |-> checker_ctus_open != 0)
  else $error("analysis: result for a CTU that never started");

  analysis_result_tag_a :
  assert property (checker_result_fire |-> ana_dec_result.tag == checker_tag_oldest)
  else $error("analysis: result tag out of order");

  analysis_result_rows_a :
  assert property (checker_result_fire && checker_ctus_open == 1 |-> checker_row_expected_q == '0)
  else $error("analysis: result before the last row of its CTU");

  // join
  analysis_join_together_a :
  assert property (spa_ana_result_ready == dir_ana_result_ready)
  else $error("analysis: join took one side only");

  analysis_join_tags_a :
  assert property (checker_join_fire |-> spa_ana_result.tag == dir_ana_result.tag)
  else $error("analysis: spatial and direction tags differ");

  // reachability
  analysis_row_stall_c :
  cover property (sf_ana_row_valid && !sf_ana_row_ready);

  analysis_result_stall_c :
  cover property (ana_dec_result_valid && !ana_dec_result_ready);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_analysis fme_analysis_checker u_fme_analysis_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sf_ana_row_valid    (sf_ana_row_valid),
    .sf_ana_row_ready    (sf_ana_row_ready),
    .sf_ana_row          (sf_ana_row),
    .ana_dec_result_valid(ana_dec_result_valid),
    .ana_dec_result_ready(ana_dec_result_ready),
    .ana_dec_result      (ana_dec_result),
    .spa_ana_result_valid(spa_ana_result_valid),
    .spa_ana_result_ready(spa_ana_result_ready),
    .spa_ana_result      (spa_ana_result),
    .dir_ana_result_valid(dir_ana_result_valid),
    .dir_ana_result_ready(dir_ana_result_ready),
    .dir_ana_result      (dir_ana_result)
);
`endif
