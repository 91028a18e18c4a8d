`ifndef SYNTHESIS
module fme_window_walker_checker
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int TAG_DEPTH  = 4,
    parameter int RING_USERS = 3,
    parameter int RING_UNITS = FULL_RING_UNITS,
    parameter int GATE_REACH = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  decimated,
    input logic      [         RING_USERS-1:0]   user_active,
    input seq_t      [         RING_USERS-1:0]   user_seq,
    input logic      [         RING_USERS-1:0][RING_POS_W-1:0] user_base,
    input logic      [         RING_USERS-1:0][RING_POS_W-1:0] user_units,
    input logic      [         RING_USERS-1:0][CTU_COUNT_W-1:0] user_row_start,
    input logic      [         RING_USERS-1:0][CTU_COORD_W-1:0] user_cols,
    input logic                                  walk_raise,
    input logic      [         RING_POS_W-1:0]   walk_pos,
    input logic      [                    9:0]   walk_unit,
    input logic      [        CTU_COORD_W-1:0]   walk_col,
    input logic      [        CTU_COORD_W-1:0]   walk_cols,
    input logic      [        CTU_COUNT_W-1:0]   head_idx,
    input logic                                  walk_place,
    input logic      [         RING_POS_W-1:0]   walk_base,
    input logic                                  walk_req_valid,
    input logic      [                    2:0]   walk_burst_words,
    input logic      [        CTU_COORD_W-1:0]   walk_burst_col,
    input logic      [          PIC_DIM_W-1:0]   pic_width,
    input seq_t                                  head_seq,
    input seq_t                                  tail_seq,
    input logic                                  walk_left,
    input seq_t                                  walk_seq,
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

  // ring users still active cover at least one column
  for (genvar user = 0; user < RING_USERS; user++) begin : g_user
    walker_user_columns_a :
    assert property (user_active[user] |-> user_cols[user] != '0)
    else $error("window walker: ring user %0d active with no columns", user);

    walker_user_queued_a :
    assert property (user_active[user] |-> queued(user_seq[user], head_seq, tail_seq))
    else $error("window walker: ring user %0d of picture %0d active but not queued", user,
                user_seq[user]);
  end

  // a base inside the ring, even on the full-resolution ring
  walker_base_a :
  assert property (walk_place |-> int'(walk_base) < RING_UNITS && (decimated || !walk_base[0]))
  else $error("window walker: picture placed at ring unit %0d", walk_base);

  // Every burst writes a unit that no active user and not the walker's own picture still
  // needs. The unit lies in a user's rows when its distance from the user's base is below
  // the user's height, and it holds the own picture's unit one ring before. CTU row t
  // searches rows from its top less the vertical range and the refinement's reach (tile
  // rows from t - 1 on the decimated ring), so a picture needs the unit until the head has
  // passed the column's reach in the last row that reaches it. A user as tall as the ring
  // has wrapped, and its units are needed up to its last row.
  localparam int FULL_NEED_REACH = RANGE_Y_MAX + REFINE_RADIUS;
  localparam int DEC_NEED_REACH = RANGE_Y_MAX / DEC_FACTOR;

  function automatic int need_row(logic dec, int distance, int last_row, int units);
    int row;
    if (dec) begin
      row = (DEC_TILE * distance + DEC_TILE - 1 + DEC_NEED_REACH) / DEC_TILE;
    end else begin
      row = (4 * distance + 3 + FULL_NEED_REACH) / CTU_SIZE;
    end
    if (units >= RING_UNITS || row > last_row) begin
      row = last_row;
    end
    return row;
  endfunction

  logic step_safe;

  always_comb begin
    int own_reach;
    int own_need;
    step_safe = 1'b1;
    for (int user = 0; user < RING_USERS; user++) begin
      int distance;
      int reach;
      int last_row;
      int need;
      distance = (int'(walk_pos) - int'(user_base[user]) + RING_UNITS) % RING_UNITS;
      reach = int'(walk_col) + GATE_REACH;
      if (reach > int'(user_cols[user]) - 1) begin
        reach = int'(user_cols[user]) - 1;
      end
      last_row = (user_cols[user] == '0) ? 0 : int'(user_row_start[user]) / int'(user_cols[user]);
      need = need_row(decimated, distance, last_row, int'(user_units[user]));
      if (user_active[user] && distance < int'(user_units[user]) &&
          int'(walk_col) < int'(user_cols[user]) &&
          !(head_seq == user_seq[user] &&
            int'(head_idx) > need * int'(user_cols[user]) + reach)) begin
        step_safe = 1'b0;
      end
    end
    own_reach = int'(walk_col) + GATE_REACH;
    if (own_reach > int'(walk_cols) - 1) begin
      own_reach = int'(walk_cols) - 1;
    end
    own_need = need_row(decimated, int'(walk_unit) - RING_UNITS, 1 << 20, 0);
    if (int'(walk_unit) >= RING_UNITS &&
        !(head_seq == walk_seq && int'(head_idx) > own_need * int'(walk_cols) + own_reach)) begin
      step_safe = 1'b0;
    end
  end

  walker_step_unit_free_a :
  assert property (walk_raise |-> step_safe)
  else $error("window walker: burst of unit %0d at ring unit %0d, column %0d, still needed",
              walk_unit, walk_pos, walk_col);

  // luma words of the burst's column that lie inside the picture, at most one CTU wide
  int column_words;

  always_comb begin
    column_words = ((int'(pic_width) + 15) >> 4) - 4 * int'(walk_burst_col);
    if (column_words > 4) begin
      column_words = 4;
    end
  end

  // Sequence numbers are ordered only inside the queue. A walker whose picture the head
  // has not left is on a queued picture or waits at the tail, and a ring user still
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
    .TAG_DEPTH (TAG_DEPTH),
    .RING_USERS(RING_USERS),
    .RING_UNITS(RING_UNITS),
    .GATE_REACH(GATE_REACH)
) u_fme_window_walker_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .decimated       (DECIMATED),
    .user_active     (user_active_q),
    .user_seq        (user_seq_q),
    .user_base       (user_base_q),
    .user_units      (user_units_q),
    .user_row_start  (user_row_start_q),
    .user_cols       (user_cols_q),
    .walk_raise      (walk_raise),
    .walk_pos        (walk_pos_q),
    .walk_unit       (walk_unit_q),
    .walk_col        (walk_col_q),
    .walk_cols       (walk_cols_q),
    .head_idx        (head_idx),
    .walk_place      (walk_place),
    .walk_base       (walk_base_q),
    .walk_req_valid  (walk_req_valid_q),
    .walk_burst_words(walk_burst_q.words),
    .walk_burst_col  (walk_burst_q.col),
    .pic_width       (walk_cfg.width),
    .head_seq        (head_seq),
    .tail_seq        (tail_seq),
    .walk_left       (walk_left_q),
    .walk_seq        (walk_seq_q),
    .done_pos        (done_pos_q),
    .tags            (tag_q),
    .landed          (landed_q)
);
`endif
