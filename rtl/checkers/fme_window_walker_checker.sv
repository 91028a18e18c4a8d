`ifndef SYNTHESIS
module fme_window_walker_checker
  import fme_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   decimated,
    input logic                   prev_active,
    input logic                   prev_cols_zero,
    input logic                   walk_req_valid,
    input logic [            2:0] walk_burst_words,
    input logic [CTU_COORD_W-1:0] walk_burst_col,
    input logic [  PIC_DIM_W-1:0] pic_width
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

  // luma words of the burst's column that lie inside the picture, at most one CTU wide
  int column_words;

  always_comb begin
    column_words = ((int'(pic_width) + 15) >> 4) - 4 * int'(walk_burst_col);
    if (column_words > 4) begin
      column_words = 4;
    end
  end

  walker_burst_words_a :
  assert property (walk_req_valid && !decimated |-> int'(walk_burst_words) == column_words)
  else
    $error(
        "window walker: burst of column %0d keeps %0d words, picture width %0d gives %0d",
        walk_burst_col,
        walk_burst_words,
        pic_width,
        column_words
    );

endmodule

bind fme_window_walker fme_window_walker_checker u_fme_window_walker_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .decimated       (DECIMATED),
    .prev_active     (prev_active_q),
    .prev_cols_zero  (prev_cols_q == '0),
    .walk_req_valid  (walk_req_valid_q),
    .walk_burst_words(walk_burst_q.words),
    .walk_burst_col  (walk_burst_q.col),
    .pic_width       (walk_cfg.width)
);
`endif
