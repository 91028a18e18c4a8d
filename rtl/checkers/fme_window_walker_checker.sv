`ifndef SYNTHESIS
module fme_window_walker_checker
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int TAG_DEPTH = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  decimated,
    input logic                                  prev_active,
    input logic                                  prev_cols_zero,
    input logic                                  walk_req_valid,
    input logic      [                    2:0]   walk_burst_words,
    input logic      [        CTU_COORD_W-1:0]   walk_burst_col,
    input logic      [          PIC_DIM_W-1:0]   pic_width,
    input seq_t                                  head_seq,
    input seq_t                                  tail_seq,
    input logic                                  walk_left,
    input seq_t                                  walk_seq,
    input seq_t                                  prev_seq,
    // positions are watched for their picture only
    /* verilator lint_off UNUSEDSIGNAL */
    input fill_pos_t                             done_pos,
    input fill_pos_t [TAG_DEPTH-1:0]             tags,
    input fill_pos_t                             landed
    /* verilator lint_on UNUSEDSIGNAL */
);

  // a picture in the queue, at or after the head
  // The head and tail are arguments, so that a property samples them with the position.
  function automatic logic queued(seq_t seq, seq_t head, seq_t tail);
    return seq_t'(seq - head) < seq_t'(tail - head);
  endfunction

  logic tags_queued;

  always_comb begin
    tags_queued = 1'b1;
    for (int tag = 0; tag < TAG_DEPTH; tag++) begin
      if (tags[tag].valid && !queued(tags[tag].seq, head_seq, tail_seq)) begin
        tags_queued = 1'b0;
      end
    end
  end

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

  // Sequence numbers are ordered only inside the queue. A walker whose picture the head
  // has not left is on a queued picture or waits at the tail, and a previous user still
  // active, a done position, a tag and the landed position name a queued picture while
  // they are valid. So none of them lags the head, by half the sequence range or at all.
  walker_seq_queued_a :
  assert property (!walk_left |-> seq_t'(walk_seq - head_seq) <= seq_t'(tail_seq - head_seq))
  else
    $error(
        "window walker: picture %0d not left but outside the queue, head %0d, tail %0d",
        walk_seq,
        head_seq,
        tail_seq
    );

  walker_prev_queued_a :
  assert property (prev_active |-> queued(prev_seq, head_seq, tail_seq))
  else $error("window walker: previous user %0d active but not queued", prev_seq);

  walker_done_queued_a :
  assert property (done_pos.valid |-> queued(done_pos.seq, head_seq, tail_seq))
  else
    $error(
        "window walker: done position of picture %0d, head %0d, tail %0d",
        done_pos.seq,
        head_seq,
        tail_seq
    );

  walker_tags_queued_a :
  assert property (tags_queued)
  else $error("window walker: a valid tag names a picture outside the queue");

  walker_landed_queued_a :
  assert property (landed.valid |-> queued(landed.seq, head_seq, tail_seq))
  else
    $error(
        "window walker: landed position of picture %0d, head %0d, tail %0d",
        landed.seq,
        head_seq,
        tail_seq
    );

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

bind fme_window_walker fme_window_walker_checker #(
    .TAG_DEPTH(TAG_DEPTH)
) u_fme_window_walker_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .decimated       (DECIMATED),
    .prev_active     (prev_active_q),
    .prev_cols_zero  (prev_cols_q == '0),
    .walk_req_valid  (walk_req_valid_q),
    .walk_burst_words(walk_burst_q.words),
    .walk_burst_col  (walk_burst_q.col),
    .pic_width       (walk_cfg.width),
    .head_seq        (head_seq),
    .tail_seq        (tail_seq),
    .walk_left       (walk_left_q),
    .walk_seq        (walk_seq_q),
    .prev_seq        (prev_seq_q),
    .done_pos        (done_pos_q),
    .tags            (tag_q),
    .landed          (landed_q)
);
`endif
