`ifndef SYNTHESIS
module fme_direction_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       dir_block_emit,
    input logic [3:0] dir_upper_step_q,
    input logic       sobel_dir_valid_r4,
    input logic [2:0] sobel_dir_segment_r4,
    input logic       dir_bin_valid_r5,
    input logic [2:0] dir_bin_segment_r5,
    input logic       list_dir_valid_l7,
    input logic       dir_build_done_q,
    input logic       dir_out_valid_q
);

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); direction_controls_known_a :
  assert property (!$isunknown(
      {
        dir_block_emit,
        dir_upper_step_q,
        sobel_dir_valid_r4,
        dir_bin_valid_r5,
        list_dir_valid_l7,
        dir_build_done_q,
        dir_out_valid_q
      }
  ))
  else $error("direction: unknown control");

  // a block never meets an upper node at the node feed
  direction_feed_free_a :
  assert property (dir_block_emit |-> dir_upper_step_q == '0)
  else $error("direction: block and upper node in the same cycle");

  // the block memory returns the old word on a same-address read and write
  direction_block_read_clear_a :
  assert property (sobel_dir_valid_r4 && dir_bin_valid_r5 |->
      sobel_dir_segment_r4 != dir_bin_segment_r5)
  else $error("direction: block read meets a write of the same segment");

  // a finished CTU always finds the result register free
  direction_result_free_a :
  assert property (dir_build_done_q |-> !dir_out_valid_q)
  else $error("direction: result register busy when a CTU finished");

  direction_build_quiet_a :
  assert property (dir_build_done_q |-> !list_dir_valid_l7)
  else $error("direction: next CTU wrote a list before the last one was taken");

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_direction fme_direction_checker u_fme_direction_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dir_block_emit      (dir_block_emit),
    .dir_upper_step_q    (dir_upper_step_q),
    .sobel_dir_valid_r4  (sobel_dir_valid_r4),
    .sobel_dir_segment_r4(sobel_dir_side_r4[2:0]),
    .dir_bin_valid_r5    (dir_bin_valid_r5),
    .dir_bin_segment_r5  (dir_bin_segment_r5),
    .list_dir_valid_l7   (list_dir_valid_l7),
    .dir_build_done_q    (dir_build_done_q),
    .dir_out_valid_q     (dir_out_valid_q)
);
`endif
