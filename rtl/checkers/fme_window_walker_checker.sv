`ifndef SYNTHESIS
module fme_window_walker_checker (
    input logic clk,
    input logic rst_n,
    input logic prev_active,
    input logic prev_cols_zero
);

  // The reset is sampled on the clock in disable iff, which the lint tool takes for a
  // synchronous use of an asynchronous reset. Checkers are never synthesized.
  /* verilator lint_off SYNCASYNCNET */
  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // a previous picture still using the ring covers at least one column
  walker_prev_columns_a :
  assert property (prev_active |-> !prev_cols_zero)
  else $error("window walker: previous picture active with no columns");

endmodule

bind fme_window_walker fme_window_walker_checker u_fme_window_walker_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .prev_active   (prev_active_q),
    .prev_cols_zero(prev_cols_q == '0)
);
`endif
