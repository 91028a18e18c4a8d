module fme_window_walker
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter  bit DECIMATED   = 1'b0,
    parameter  bit REF_INDEX   = 1'b0,
    parameter  int CREDIT_MAX  = FULL_BUFFER_BEATS,
    parameter  int CREDIT_COST = BURST_BEATS_MAX,
    localparam int CreditWidth = $clog2(CREDIT_MAX + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  win_slot_t   [ SLOT_COUNT-1:0]             slot_cfg,
    input  win_state_t  [ SLOT_COUNT-1:0]             slot_state,
    input  logic        [QUEUE_DEPTH-1:0][SLOT_W-1:0] queue_slot,
    input  logic        [QUEUE_DEPTH-1:0]             queue_dep_ended,
    input  seq_t                                      head_seq,
    input  logic        [CTU_COUNT_W-1:0]             head_idx,
    input  seq_t                                      tail_seq,
    input  logic                                      head_leave,
    input  seq_t                                      head_leave_seq,
    output logic                                      walk_req_valid,
    input  logic                                      walk_req_taken,
    output rd_req_t                                   walk_req,
    output fill_burst_t                               walk_burst,
    input  logic        [            1:0]             walk_credit_release,
    input  logic                                      walk_item_landed,
    output fill_pos_t                                 walk_landed,
    output logic                                      walk_place,
    output seq_t                                      walk_place_seq,
    output logic        [ RING_POS_W-1:0]             walk_base
);

  // unit: four rows of a luma tile, or one decimated tile row
  localparam int UNIT_FIRST_END = DECIMATED ? 2 : 33;
  localparam int UNIT_STEP = DECIMATED ? 1 : 16;
  localparam int RING_UNITS = DECIMATED ? DEC_TILE_SLOTS : FULL_RING_UNITS;
  localparam int GATE_REACH = DECIMATED ? DEC_GATE_REACH : FULL_GATE_REACH;
  localparam int COL_SHIFT = DECIMATED ? 9 : 13;

  // rows of one unit, and the rows below a CTU row's top that its search can read
  localparam int UNIT_ROWS = DECIMATED ? DEC_TILE : 4;
  localparam int NEED_REACH = DECIMATED ? RANGE_Y_MAX / DEC_FACTOR : RANGE_Y_MAX + REFINE_RADIUS;
  localparam int NEED_CTU_ROWS = DECIMATED ? CTU_SIZE / DEC_FACTOR : CTU_SIZE;
  localparam int NEED_ROW_MAX = (RING_UNITS * UNIT_ROWS - 1 + NEED_REACH) / NEED_CTU_ROWS;

  // A step writes over its own picture's rows one ring before, which are last read this many
  // CTU rows before the step's own row.
  localparam int OWN_LAG =
      (UNIT_ROWS * (RING_UNITS - UNIT_FIRST_END) + 1 - NEED_REACH + NEED_CTU_ROWS - 1) /
      NEED_CTU_ROWS;
  localparam int UNIT_W = 10;
  localparam int TAG_DEPTH = 4;
  localparam int RING_USERS = 3;
  localparam int GATE_ENTRIES = RING_USERS + 1;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_START,
    WALK_MARK,
    WALK_ROW,
    WALK_NEED,
    WALK_ITEM,
    WALK_GATE,
    WALK_BURST,
    WALK_NEXT
  } walk_state_e;

  walk_state_e walk_state_q;
  seq_t walk_seq_q;
  // The head has left the walker's picture. Set in the cycle the head leaves it, and
  // a walker that moves on from such a picture goes to the head's picture, so a
  // sequence number without this flag always names a picture in the queue.
  logic walk_left_q;
  logic [SLOT_W-1:0] walk_slot_q;
  // slot and state are read a few fields at a time
  /* verilator lint_off UNUSEDSIGNAL */
  win_slot_t walk_cfg;
  win_state_t walk_dep_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // picture fields
  coord_t walk_cols_q;
  coord_t walk_rows_q;
  logic [CTU_COUNT_W-1:0] walk_count_q;
  logic [UNIT_W-1:0] walk_unit_limit_q;
  logic [ROW_WORDS_W-1:0] walk_row_words_q;
  axi_addr_t walk_row_stride_q;
  axi_addr_t walk_wrap_stride_q;
  axi_addr_t walk_pic_addr_q;
  logic walk_dep_q;
  logic [SLOT_W-1:0] walk_dep_slot_q;

  // step and item
  coord_t walk_step_q;
  coord_t walk_col_q;
  logic walk_first_step_q;
  logic walk_last_step_q;
  logic walk_last_col_q;
  logic [UNIT_W-1:0] walk_step_first_q;
  logic [UNIT_W-1:0] walk_step_end_q;
  logic [RING_POS_W-1:0] walk_step_pos_q;
  axi_addr_t walk_step_addr_q;
  axi_addr_t walk_step_inc_q;
  logic [CTU_COUNT_W-1:0] walk_step_index_q;
  logic [CTU_COUNT_W-1:0] walk_gate_base_q;
  logic walk_own_wait_q;
  logic walk_own_need_q;
  logic [GATE_ENTRIES-1:0][CTU_COUNT_W-1:0] walk_gate_thresh_q;
  seq_t [GATE_ENTRIES-1:0] walk_gate_seq_q;
  logic [GATE_ENTRIES-1:0] walk_gate_free_q;
  logic [2:0] walk_words_q;

  // burst
  logic [UNIT_W-1:0] walk_unit_q;
  logic [UNIT_W-1:0] walk_unit_end_q;
  logic [RING_POS_W-1:0] walk_pos_q;
  axi_addr_t walk_burst_addr_q;
  logic [CTU_COUNT_W-1:0] walk_row_index_q;
  logic walk_req_valid_q;
  rd_req_t walk_req_q;
  fill_burst_t walk_burst_q;

  // ring placement
  logic [RING_POS_W-1:0] walk_free_q;
  logic [RING_POS_W-1:0] walk_base_q;
  logic [UNIT_W-1:0] walk_step_stop;
  logic [RING_POS_W-1:0] walk_step_units;
  logic [UNIT_W:0] walk_free_sum;

  // earlier pictures that used this ring, newest first
  logic [RING_USERS-1:0] user_active_q;
  seq_t [RING_USERS-1:0] user_seq_q;
  logic [RING_USERS-1:0][RING_POS_W-1:0] user_base_q;
  logic [RING_USERS-1:0][RING_POS_W-1:0] user_units_q;
  logic [RING_USERS-1:0][CTU_COUNT_W-1:0] user_row_start_q;
  coord_t [RING_USERS-1:0] user_cols_q;

  // what the walker's step overwrites of each user
  logic [RING_USERS-1:0] user_mark_q;
  logic [RING_USERS-1:0] user_need_last_q;
  logic [RING_USERS-1:0][RING_POS_W-1:0] user_need_top_q;
  logic [RING_USERS-1:0][2:0] user_need_row_q;
  logic [RING_USERS-1:0][CTU_COUNT_W-1:0] user_need_start_q;
  logic [RING_USERS-1:0][CTU_COUNT_W-1:0] user_need_rows_start;
  logic [RING_USERS-1:0] user_leaving;
  logic walk_push;

  // credits and landing
  logic [CreditWidth-1:0] credit_q;
  fill_pos_t done_pos_q;
  fill_pos_t landed_q;
  fill_pos_t [TAG_DEPTH-1:0] tag_q;
  logic [1:0] tag_write_q;
  logic [1:0] tag_read_q;
  logic [TAG_DEPTH-1:0] tag_leaving;
  logic done_leaving;
  logic landed_leaving;

  logic walk_has_pic;
  logic walk_behind;
  logic walk_leaving;
  seq_t walk_seq_next;
  logic walk_gate_open;
  logic walk_dep_ok;
  logic walk_credit_ok;
  logic walk_last_unit;
  logic walk_raise;
  logic walk_abandon;
  logic [CTU_COUNT_W-1:0] walk_tile_index;
  logic [CTU_COUNT_W-1:0] walk_reach_col;
  logic [RING_USERS-1:0][CTU_COUNT_W-1:0] user_reach_col;
  axi_addr_t walk_item_addr;
  logic [ROW_WORDS_W-1:0] walk_words_left;
  logic [RING_POS_W:0] walk_step_pos_sum;
  logic [RING_POS_W-1:0] walk_step_pos_next;

  assign walk_cfg = slot_cfg[walk_slot_q];
  assign walk_has_pic = (walk_seq_q != tail_seq);
  assign walk_behind = walk_left_q;
  assign walk_leaving = head_leave && (head_leave_seq == walk_seq_q);
  // the next picture, or the head's once the walker's own has been left
  assign walk_seq_next = walk_behind ? head_seq : walk_seq_q + 1'b1;
  assign walk_last_unit = (walk_unit_q + 1'b1 == walk_unit_end_q);
  assign walk_credit_ok = (credit_q >= CreditWidth'(CREDIT_COST));
  assign walk_abandon = walk_behind &&
      ((walk_state_q == WALK_GATE) || ((walk_state_q == WALK_BURST) && !walk_req_valid_q));

  // dependency on the predecessor's output
  assign walk_dep_state = slot_state[walk_dep_slot_q];
  assign walk_tile_index = walk_row_index_q + CTU_COUNT_W'(walk_col_q);
  assign walk_dep_ok = !walk_dep_q || queue_dep_ended[walk_seq_q[QUEUE_INDEX_W-1:0]] ||
      walk_dep_state.ended || (walk_dep_state.ctus_acked > walk_tile_index);

  // fill gate
  // Every step waits on the marked ring users and, from step OWN_LAG on and once it reaches
  // its own rows one ring before, on the walker's own picture in the last entry. A user has been left once its active flag clears, and
  // the walker's picture once it is behind, so no sequence numbers are ordered here.
  always_comb begin
    walk_gate_open = 1'b1;
    for (int entry = 0; entry < GATE_ENTRIES; entry++) begin
      logic left;
      left = (entry == RING_USERS) ? walk_behind : !user_active_q[entry];
      if (!walk_gate_free_q[entry] && !left && !((head_seq == walk_gate_seq_q[entry]) &&
                                                 (head_idx > walk_gate_thresh_q[entry]))) begin
        walk_gate_open = 1'b0;
      end
    end
  end

  assign walk_raise = (walk_state_q == WALK_BURST) && !walk_req_valid_q && !walk_behind &&
      walk_credit_ok && walk_dep_ok;

  // gate reach, clipped to the last column
  always_comb begin
    walk_reach_col = CTU_COUNT_W'(walk_col_q) + CTU_COUNT_W'(GATE_REACH);
    if (walk_reach_col > CTU_COUNT_W'(walk_cols_q) - 1'b1) begin
      walk_reach_col = CTU_COUNT_W'(walk_cols_q) - 1'b1;
    end
    for (int user = 0; user < RING_USERS; user++) begin
      user_reach_col[user] = CTU_COUNT_W'(walk_col_q) + CTU_COUNT_W'(GATE_REACH);
      if (user_reach_col[user] > CTU_COUNT_W'(user_cols_q[user]) - 1'b1) begin
        user_reach_col[user] = CTU_COUNT_W'(user_cols_q[user]) - 1'b1;
      end
    end
  end

  assign walk_free_sum = (UNIT_W + 1)'(walk_base_q) + (UNIT_W + 1)'(walk_unit_limit_q);
  // units the step fills within the picture
  assign walk_step_stop = (walk_step_end_q < walk_unit_limit_q) ? walk_step_end_q :
      walk_unit_limit_q;
  assign walk_step_units = (walk_step_first_q < walk_step_stop) ?
      RING_POS_W'(walk_step_stop - walk_step_first_q) : '0;

  // ring units from a to b, modulo the ring
  function automatic logic [RING_POS_W-1:0] ring_distance(logic [RING_POS_W-1:0] a,
                                                          logic [RING_POS_W-1:0] b);
    return (b >= a) ? b - a : b + RING_POS_W'(RING_UNITS) - a;
  endfunction

  // a user whose rows the step overwrites
  function automatic logic ring_overlap(
      logic [RING_POS_W-1:0] user_base, logic [RING_POS_W-1:0] user_units,
      logic [RING_POS_W-1:0] base, logic [RING_POS_W-1:0] units);
    return (ring_distance(user_base, base) < user_units) ||
        (ring_distance(base, user_base) < units);
  endfunction

  // Units of the user up to the last one the step overwrites. The step starts inside the
  // user's rows once newer pictures have reached them, and otherwise overwrites the user's
  // first rows.
  function automatic logic [RING_POS_W-1:0] overlap_top(
      logic [RING_POS_W-1:0] user_base, logic [RING_POS_W-1:0] user_units,
      logic [RING_POS_W-1:0] base, logic [RING_POS_W-1:0] units);
    logic [RING_POS_W:0] top;
    if (ring_distance(user_base, base) < user_units) begin
      top = (RING_POS_W + 1)'(ring_distance(user_base, base)) + (RING_POS_W + 1)'(units);
    end else begin
      top = (RING_POS_W + 1)'(units - ring_distance(base, user_base));
    end
    return (top > (RING_POS_W + 1)'(user_units)) ? user_units : RING_POS_W'(top);
  endfunction

  // the last CTU row that reads a user's units below top
  function automatic logic [2:0] need_row(logic [RING_POS_W-1:0] top);
    logic [RING_POS_W+5:0] rows;
    rows = (RING_POS_W + 6)'(top) * (RING_POS_W + 6)'(UNIT_ROWS) +
        (RING_POS_W + 6)'(NEED_REACH - 1);
    return 3'(rows / (RING_POS_W + 6)'(NEED_CTU_ROWS));
  endfunction

  if (NEED_ROW_MAX > 7 || OWN_LAG < 1) begin : g_need_check
    $error("a step reaches CTU row %0d of a user, or its own rows %0d before", NEED_ROW_MAX,
           OWN_LAG);
  end

  // first CTU of the row that needs the overwritten rows last, at most the user's last row
  always_comb begin
    for (int user = 0; user < RING_USERS; user++) begin
      user_need_rows_start[user] =
          (user_need_row_q[user][0] ? CTU_COUNT_W'(user_cols_q[user]) : '0) +
          (user_need_row_q[user][1] ? CTU_COUNT_W'(user_cols_q[user]) << 1 : '0) +
          (user_need_row_q[user][2] ? CTU_COUNT_W'(user_cols_q[user]) << 2 : '0);
    end
  end

  // Burst addresses take two cycles. The first burst of an item is computed while
  // the item waits at its gate, and each later one is a single step from the one before,
  // so a raise only copies a register.
  always_comb begin
    walk_item_addr = walk_step_addr_q + (axi_addr_t'(walk_col_q) << COL_SHIFT);
    if (!DECIMATED) begin
      walk_item_addr = walk_item_addr + (axi_addr_t'(walk_step_first_q[3:0]) << 9);
    end
  end

  // ring position of the next step, both advances below one ring
  assign walk_step_pos_sum = (RING_POS_W + 1)'(walk_step_pos_q) + (walk_first_step_q ?
      (RING_POS_W + 1)'(UNIT_FIRST_END % RING_UNITS) : (RING_POS_W + 1)'(UNIT_STEP % RING_UNITS));
  assign walk_step_pos_next = (walk_step_pos_sum >= (RING_POS_W + 1)'(RING_UNITS)) ?
      RING_POS_W'(walk_step_pos_sum - (RING_POS_W + 1)'(RING_UNITS)) :
      walk_step_pos_sum[RING_POS_W-1:0];

  assign walk_words_left = walk_row_words_q - ROW_WORDS_W'({walk_col_q, 2'b00});

  // walker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      walk_seq_q <= '0;
      walk_left_q <= 1'b0;
      walk_slot_q <= '0;
      walk_cols_q <= '0;
      walk_rows_q <= '0;
      walk_count_q <= '0;
      walk_unit_limit_q <= '0;
      walk_row_words_q <= '0;
      walk_row_stride_q <= '0;
      walk_wrap_stride_q <= '0;
      walk_pic_addr_q <= '0;
      walk_dep_q <= 1'b0;
      walk_dep_slot_q <= '0;
      walk_step_q <= '0;
      walk_col_q <= '0;
      walk_first_step_q <= 1'b0;
      walk_last_step_q <= 1'b0;
      walk_last_col_q <= 1'b0;
      walk_step_first_q <= '0;
      walk_step_end_q <= '0;
      walk_step_pos_q <= '0;
      walk_step_addr_q <= '0;
      walk_step_inc_q <= '0;
      walk_step_index_q <= '0;
      walk_gate_base_q <= '0;
      walk_own_wait_q <= 1'b0;
      walk_own_need_q <= 1'b0;
      walk_gate_thresh_q <= '0;
      walk_gate_seq_q <= '0;
      walk_gate_free_q <= '0;
      walk_words_q <= '0;
      walk_unit_q <= '0;
      walk_unit_end_q <= '0;
      walk_pos_q <= '0;
      walk_burst_addr_q <= '0;
      walk_row_index_q <= '0;
      walk_req_valid_q <= 1'b0;
      walk_req_q <= '0;
      walk_burst_q <= '0;
      walk_free_q <= '0;
      walk_base_q <= '0;
      user_mark_q <= '0;
      user_need_last_q <= '0;
      user_need_top_q <= '0;
      user_need_row_q <= '0;
      user_need_start_q <= '0;
      done_pos_q <= '0;
    end else begin
      // Each move below to walk_seq_next also sets the flag of the new picture. Only the
      // head's picture can be left in that cycle, and head_leave_seq is the head's.
      walk_left_q <= walk_left_q || walk_leaving;

      unique case (walk_state_q)
        WALK_IDLE: begin
          if (walk_behind) begin
            walk_seq_q  <= walk_seq_next;
            walk_left_q <= head_leave;
          end else if (walk_has_pic) begin
            walk_slot_q  <= queue_slot[walk_seq_q[QUEUE_INDEX_W-1:0]];
            walk_state_q <= WALK_LOAD;
          end
        end

        WALK_LOAD: begin
          walk_cols_q <= walk_cfg.ctu_cols;
          walk_rows_q <= walk_cfg.ctu_rows;
          walk_count_q <= walk_cfg.ctu_count;
          walk_unit_limit_q <= DECIMATED ? UNIT_W'(walk_cfg.ctu_rows) :
              UNIT_W'(walk_cfg.height >> 2);
          walk_row_words_q <= ROW_WORDS_W'(walk_cfg.width >> 4) +
              ROW_WORDS_W'(walk_cfg.width[3:0] != '0);
          walk_row_stride_q <= axi_addr_t'(walk_cfg.ctu_cols) << COL_SHIFT;
          walk_wrap_stride_q <= DECIMATED ? axi_addr_t'(walk_cfg.ctu_cols) << COL_SHIFT :
              (axi_addr_t'(walk_cfg.ctu_cols) << COL_SHIFT) - (axi_addr_t'(15) << 9);
          walk_dep_q <= DECIMATED && walk_cfg.dep_valid && walk_cfg.dep_ref_dec[REF_INDEX];
          walk_dep_slot_q <= walk_cfg.dep_slot;
          walk_step_q <= '0;
          walk_col_q <= '0;
          walk_first_step_q <= 1'b1;
          walk_last_step_q <= (walk_cfg.ctu_rows == coord_t'(1));
          walk_last_col_q <= (walk_cfg.ctu_cols == coord_t'(1));
          walk_step_first_q <= '0;
          walk_step_end_q <= UNIT_W'(UNIT_FIRST_END);
          walk_step_pos_q <= walk_free_q;
          walk_base_q <= walk_free_q;
          walk_pic_addr_q <= DECIMATED ? walk_cfg.ref_dec_addr[REF_INDEX] :
              walk_cfg.ref_luma_addr[REF_INDEX];
          walk_step_inc_q <= axi_addr_t'(walk_cfg.ctu_cols) << (COL_SHIFT + 1);
          walk_step_index_q <= '0;
          walk_gate_base_q <= '0;
          walk_own_wait_q <= (OWN_LAG == 0);
          if (walk_cfg.ref_use[REF_INDEX] && !walk_behind) begin
            walk_state_q <= WALK_START;
          end else begin
            done_pos_q   <= '{valid: 1'b1, seq: walk_seq_q, step: '1, col: '1};
            walk_seq_q   <= walk_seq_next;
            walk_left_q  <= walk_behind && head_leave;
            walk_state_q <= WALK_IDLE;
          end
        end

        // the step address counter loads from its own register, not from the slot table
        WALK_START: begin
          walk_step_addr_q <= walk_pic_addr_q;
          walk_free_q <= RING_POS_W'(walk_free_sum % (UNIT_W + 1)'(RING_UNITS));
          walk_state_q <= WALK_MARK;
        end

        // A user as tall as the ring has wrapped over itself and is waited on to its last row.
        WALK_MARK: begin
          walk_own_need_q <= walk_own_wait_q && (walk_step_stop > UNIT_W'(RING_UNITS));
          for (int user = 0; user < RING_USERS; user++) begin
            user_mark_q[user] <= ring_overlap(
                user_base_q[user], user_units_q[user], walk_step_pos_q, walk_step_units
            );
            user_need_last_q[user] <= (user_units_q[user] == RING_POS_W'(RING_UNITS));
            user_need_top_q[user] <= overlap_top(
                user_base_q[user], user_units_q[user], walk_step_pos_q, walk_step_units
            );
          end
          walk_state_q <= WALK_ROW;
        end

        WALK_ROW: begin
          for (int user = 0; user < RING_USERS; user++) begin
            user_need_row_q[user] <= need_row(user_need_top_q[user]);
          end
          walk_state_q <= WALK_NEED;
        end

        WALK_NEED: begin
          for (int user = 0; user < RING_USERS; user++) begin
            user_need_start_q[user] <= (user_need_last_q[user] ||
                                        (user_need_rows_start[user] > user_row_start_q[user])) ?
                user_row_start_q[user] : user_need_rows_start[user];
          end
          walk_state_q <= WALK_ITEM;
        end

        WALK_ITEM: begin
          walk_unit_q <= walk_step_first_q;
          walk_unit_end_q <= (walk_step_end_q < walk_unit_limit_q) ? walk_step_end_q :
              walk_unit_limit_q;
          walk_pos_q <= walk_step_pos_q;
          walk_row_index_q <= walk_step_index_q;
          walk_words_q <= (walk_words_left > ROW_WORDS_W'(CTU_WORDS)) ? 3'(CTU_WORDS) :
              walk_words_left[2:0];
          for (int user = 0; user < RING_USERS; user++) begin
            walk_gate_free_q[user] <= !user_mark_q[user] || !user_active_q[user] ||
                (walk_col_q >= user_cols_q[user]);
            walk_gate_seq_q[user] <= user_seq_q[user];
            walk_gate_thresh_q[user] <= user_need_start_q[user] + user_reach_col[user];
          end
          walk_gate_free_q[RING_USERS] <= !walk_own_need_q;
          walk_gate_seq_q[RING_USERS] <= walk_seq_q;
          walk_gate_thresh_q[RING_USERS] <= walk_gate_base_q + walk_reach_col;
          if (walk_step_first_q >= walk_unit_limit_q) begin
            walk_state_q <= WALK_NEXT;
          end else begin
            walk_state_q <= WALK_GATE;
          end
        end

        WALK_GATE: begin
          walk_burst_addr_q <= walk_item_addr;
          if (walk_abandon) begin
            walk_seq_q <= walk_seq_next;
            walk_left_q <= head_leave;
            walk_state_q <= WALK_IDLE;
          end else if (walk_gate_open) begin
            walk_state_q <= WALK_BURST;
          end
        end

        WALK_BURST: begin
          if (walk_abandon) begin
            walk_seq_q <= walk_seq_next;
            walk_left_q <= head_leave;
            walk_state_q <= WALK_IDLE;
          end else if (walk_raise) begin
            walk_req_valid_q <= 1'b1;
            walk_req_q.addr <= walk_burst_addr_q;
            walk_req_q.len <= BURST_LEN_W'(BURST_BEATS_MAX - 1);
            walk_burst_q <= '{
                slot: walk_slot_q,
                ref_sel: REF_INDEX,
                colmv: 1'b0,
                entry: 1'b0,
                pos: walk_pos_q,
                col: walk_col_q,
                words: walk_words_q,
                item_end: walk_last_unit
            };
          end else if (walk_req_valid_q && walk_req_taken) begin
            walk_req_valid_q <= 1'b0;
            walk_unit_q <= walk_unit_q + 1'b1;
            walk_pos_q <= (walk_pos_q == RING_POS_W'(RING_UNITS - 1)) ? '0 : walk_pos_q + 1'b1;
            walk_row_index_q <= walk_row_index_q + CTU_COUNT_W'(walk_cols_q);
            if (DECIMATED || (walk_unit_q[3:0] == 4'hf)) begin
              walk_burst_addr_q <= walk_burst_addr_q + walk_wrap_stride_q;
            end else begin
              walk_burst_addr_q <= walk_burst_addr_q + (axi_addr_t'(1) << 9);
            end
            if (walk_last_unit) begin
              walk_state_q <= WALK_NEXT;
            end
          end
        end

        WALK_NEXT: begin
          done_pos_q <= '{valid: 1'b1, seq: walk_seq_q, step: walk_step_q, col: walk_col_q};
          if (!walk_last_col_q) begin
            walk_col_q <= walk_col_q + 1'b1;
            walk_last_col_q <= (CTU_COUNT_W'(walk_col_q) + CTU_COUNT_W'(2) == CTU_COUNT_W'(walk_cols_q));
            walk_state_q <= WALK_ITEM;
          end else if (!walk_last_step_q) begin
            walk_col_q <= '0;
            walk_step_q <= walk_step_q + 1'b1;
            walk_first_step_q <= 1'b0;
            walk_last_step_q <= (CTU_COUNT_W'(walk_step_q) + CTU_COUNT_W'(2) == CTU_COUNT_W'(walk_rows_q));
            walk_last_col_q <= (walk_cols_q == coord_t'(1));
            walk_step_first_q <= walk_step_end_q;
            walk_step_end_q <= walk_step_end_q + UNIT_W'(UNIT_STEP);
            walk_step_pos_q <= walk_step_pos_next;
            walk_step_addr_q <= walk_step_addr_q + walk_step_inc_q;
            walk_step_inc_q <= walk_row_stride_q;
            if (walk_first_step_q) begin
              walk_step_index_q <= walk_step_index_q + (CTU_COUNT_W'(walk_cols_q) << 1);
            end else begin
              walk_step_index_q <= walk_step_index_q + CTU_COUNT_W'(walk_cols_q);
            end
            if (walk_own_wait_q) begin
              walk_gate_base_q <= walk_gate_base_q + CTU_COUNT_W'(walk_cols_q);
            end
            walk_own_wait_q <= (CTU_COUNT_W'(walk_step_q) + 1'b1 >= CTU_COUNT_W'(OWN_LAG));
            walk_state_q <= WALK_MARK;
          end else begin
            done_pos_q <= '{valid: 1'b1, seq: walk_seq_q, step: '1, col: '1};
            walk_seq_q <= walk_seq_next;
            walk_left_q <= walk_behind && head_leave;
            walk_state_q <= WALK_IDLE;
          end
        end

        default: walk_state_q <= WALK_IDLE;
      endcase

      // A done position is never of a picture the head has left. The walker's position is
      // at or behind the walker's picture, so it is left too once that picture is.
      if (walk_behind || walk_leaving || done_leaving) begin
        done_pos_q.valid <= 1'b0;
      end
    end
  end

  // ring users
  // An entry's flag clears in the cycle the head leaves its picture. A picture abandoned
  // behind the head leaves every earlier user left too.
  assign walk_push = (walk_state_q == WALK_NEXT) && walk_last_col_q && walk_last_step_q;

  always_comb begin
    for (int user = 0; user < RING_USERS; user++) begin
      user_leaving[user] = head_leave && (head_leave_seq == user_seq_q[user]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_active_q <= '0;
      user_seq_q <= '0;
      user_base_q <= '0;
      user_units_q <= '0;
      user_row_start_q <= '0;
      user_cols_q <= '0;
    end else begin
      user_active_q <= user_active_q & ~user_leaving;
      if (walk_abandon) begin
        user_active_q <= '0;
      end
      if (walk_push) begin
        for (int user = 1; user < RING_USERS; user++) begin
          user_active_q[user] <= user_active_q[user-1] && !user_leaving[user-1];
          user_seq_q[user] <= user_seq_q[user-1];
          user_base_q[user] <= user_base_q[user-1];
          user_units_q[user] <= user_units_q[user-1];
          user_row_start_q[user] <= user_row_start_q[user-1];
          user_cols_q[user] <= user_cols_q[user-1];
        end
        user_active_q[0] <= !walk_behind && !walk_leaving;
        user_seq_q[0] <= walk_seq_q;
        user_base_q[0] <= walk_base_q;
        user_units_q[0] <= (walk_unit_limit_q > UNIT_W'(RING_UNITS)) ? RING_POS_W'(RING_UNITS) :
            RING_POS_W'(walk_unit_limit_q);
        user_row_start_q[0] <= walk_count_q - CTU_COUNT_W'(walk_cols_q);
        user_cols_q[0] <= walk_cols_q;
      end
    end
  end

  // Positions of the picture the head leaves are cleared in that cycle, so a valid one
  // names a picture in the queue, at or after the head, and orders against the head
  // within the queue's depth.
  always_comb begin
    for (int tag = 0; tag < TAG_DEPTH; tag++) begin
      tag_leaving[tag] = head_leave && (head_leave_seq == tag_q[tag].seq);
    end
  end

  assign done_leaving   = head_leave && (head_leave_seq == done_pos_q.seq);
  assign landed_leaving = head_leave && (head_leave_seq == landed_q.seq);

  // credits and landed position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditWidth'(CREDIT_MAX);
      tag_q <= '0;
      tag_write_q <= '0;
      tag_read_q <= '0;
      landed_q <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(walk_credit_release) -
          ((walk_req_valid_q && walk_req_taken) ? CreditWidth'(CREDIT_COST) : '0);
      for (int tag = 0; tag < TAG_DEPTH; tag++) begin
        if (tag_leaving[tag]) begin
          tag_q[tag].valid <= 1'b0;
        end
      end
      // a burst taken after the head left its picture lands as no position
      if (walk_req_valid_q && walk_req_taken && walk_burst_q.item_end) begin
        tag_q[tag_write_q] <= '{
            valid: !walk_behind && !walk_leaving,
            seq: walk_seq_q,
            step: walk_step_q,
            col: walk_col_q
        };
        tag_write_q <= tag_write_q + 1'b1;
      end
      // Items without a burst have no beat to mark them, so once nothing is outstanding
      // the walker's own position counts as landed.
      if (walk_item_landed) begin
        landed_q       <= tag_q[tag_read_q];
        landed_q.valid <= tag_q[tag_read_q].valid && !tag_leaving[tag_read_q];
        tag_read_q     <= tag_read_q + 1'b1;
      end else if (credit_q == CreditWidth'(CREDIT_MAX)) begin
        landed_q       <= done_pos_q;
        landed_q.valid <= done_pos_q.valid && !done_leaving;
      end else if (landed_leaving) begin
        landed_q.valid <= 1'b0;
      end
    end
  end

  assign walk_req_valid = walk_req_valid_q;
  assign walk_req = walk_req_q;
  assign walk_burst = walk_burst_q;
  assign walk_landed = landed_q;
  assign walk_place = (walk_state_q == WALK_START);
  assign walk_place_seq = walk_seq_q;
  assign walk_base = walk_base_q;

  logic unused_walk;
  assign unused_walk = ^{walk_unit_q[UNIT_W-1:4], walk_words_left[ROW_WORDS_W-1:3]};

endmodule
