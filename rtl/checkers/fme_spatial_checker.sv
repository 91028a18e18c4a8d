`ifndef SYNTHESIS
module fme_spatial_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       spa_block_emit,
    input logic [3:0] spa_upper_step_q,
    input logic       spa_class_valid_c3,
    input logic       spa_build_done_q,
    input logic       spa_out_valid_q
);

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); spatial_controls_known_a :
  assert property (!$isunknown(
      {spa_block_emit, spa_upper_step_q, spa_class_valid_c3, spa_build_done_q, spa_out_valid_q}
  ))
  else $error("spatial: unknown control");

  // a block never meets an upper node at the node feed
  spatial_feed_free_a :
  assert property (spa_block_emit |-> spa_upper_step_q == '0)
  else $error("spatial: block and upper node in the same cycle");

  // a finished CTU always finds the result register free
  spatial_result_free_a :
  assert property (spa_build_done_q |-> !spa_out_valid_q)
  else $error("spatial: result register busy when a CTU finished");

  spatial_build_quiet_a :
  assert property (spa_build_done_q |-> !spa_class_valid_c3)
  else $error("spatial: next CTU wrote a class before the last one was taken");

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_spatial fme_spatial_checker u_fme_spatial_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .spa_block_emit    (spa_block_emit),
    .spa_upper_step_q  (spa_upper_step_q),
    .spa_class_valid_c3(spa_class_valid_c3),
    .spa_build_done_q  (spa_build_done_q),
    .spa_out_valid_q   (spa_out_valid_q)
);
`endif
