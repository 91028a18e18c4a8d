module fme_motion_coarse
  import fme_pkg::*;
#(
    parameter int ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_coarse_start,
    input logic ctl_coarse_ref,
    input dec_tile_t ctl_coarse_tile,
    input logic [4:0] ctl_coarse_rows,
    input logic [4:0] ctl_coarse_columns,
    input logic [CTU_COORD_W-1:0] ctl_coarse_cx,
    input logic [CTU_COORD_W-1:0] ctl_coarse_cy,
    input logic [5:0] ctl_coarse_range_x,
    input logic [4:0] ctl_coarse_range_y,
    input logic [PIC_DIM_W-3:0] ctl_coarse_dec_width,
    input logic [PIC_DIM_W-3:0] ctl_coarse_dec_height,
    input mv_component_t ctl_coarse_anchor_x,
    input mv_component_t ctl_coarse_anchor_y,
    input logic ctl_coarse_anchor_again,
    output logic coarse_ctl_scan_idle,
    output logic coarse_ctl_launch_idle,
    output logic coarse_ctl_done,
    output logic coarse_ctl_done_ref,
    output mv_component_t coarse_ctl_best_x,
    output mv_component_t coarse_ctl_best_y,
    output logic coarse_ctl_alternate_valid,
    output mv_component_t coarse_ctl_alternate_x,
    output mv_component_t coarse_ctl_alternate_y,
    output logic coarse_engine_valid,
    output dec_tile_t coarse_engine_source,
    output logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] coarse_engine_reference,
    output logic [ENGINES-1:0][DEC_TILE-1:0] coarse_engine_row_mask,
    output logic [DEC_TILE-1:0] coarse_engine_column_mask,
    input logic [ENGINES-1:0][3:0][BLOCK_SAD_W-1:0] engine_coarse_sad,
    output logic me_win_dec_req_valid,
    input logic win_me_dec_req_ready,
    output win_dec_req_t me_win_dec_req,
    input win_dec_column_t win_me_dec_column
);

  localparam int REG_ROWS = DEC_COLUMN_SAMPLES;
  localparam int ENGINE_LATENCY = 4;
  localparam int KEY_W = 43;
  localparam int DEC_COORD_W = PIC_DIM_W - 1;
  localparam int COLUMN_W = 8;
  localparam int PASS_ROWS = 4;
  localparam int LANES = 4;
  localparam int BOUND_W = 5;
  localparam int COUNT_W = 9;
  localparam int WEIGHT_W = 15;
  localparam int SCORE_W = 27;
  localparam int ORDER_W = SCORE_W + KEY_W;
  localparam int ACT_W = SAMPLE_W + 1;
  localparam int ROW_ACT_W = ACT_W + 4;
  localparam int TILE_ACT_W = ACT_W + 8;
  localparam int BUILD_COLUMNS = 2;
  localparam int BUILD_STEPS = DEC_TILE / BUILD_COLUMNS;
  localparam int GATE_FIRST = 3;
  localparam int KINDS = 2;
  localparam int WHOLE = 0;
  localparam int PARTIAL = 1;

  typedef logic signed [DEC_COORD_W-1:0] dec_coord_t;

  typedef struct packed {
    logic          candidate;
    logic          turn;
    logic          ref_sel;
    logic          first;
    logic          last;
    mv_component_t dx;
    mv_component_t dy_base;
    logic [2:0]    lanes;
    logic          reverse;
  } column_meta_t;

  // counted rows and columns of a column's candidates, and whether each lane competes
  typedef struct packed {
    logic [BOUND_W-1:0]                  column_lo;
    logic [BOUND_W-1:0]                  column_hi;
    logic [LANES-1:0][BOUND_W-1:0]       row_lo;
    logic [LANES-1:0][BOUND_W-1:0]       row_hi;
    logic [LANES-1:0]                    whole;
    logic [LANES-1:0]                    eligible;
    logic [LANES-1:0][WEIGHT_W-1:0]      weight;
  } gate_t;

  typedef struct packed {
    logic          ref_sel;
    logic          first;
    logic          last;
    mv_component_t dx;
    mv_component_t dy_base;
    logic [2:0]    lanes;
    logic [1:0]    lane;
    gate_t         gate;
  } launch_meta_t;

  typedef struct packed {
    logic          ref_sel;
    logic          first;
    logic          last;
    mv_component_t dx;
    mv_component_t dy_base;
    logic [2:0]    lanes;
    logic [1:0]    lane;
    logic [LANES-1:0] whole;
    logic [LANES-1:0] eligible;
    logic [LANES-1:0][WEIGHT_W-1:0] weight;
  } engine_meta_t;

  typedef struct packed {
    logic ref_sel;
    logic first;
    logic last;
  } pick_meta_t;

  typedef struct packed {
    logic [SCORE_W-1:0] score;
    logic [KEY_W-1:0] rank;
    mv_component_t    dx;
    mv_component_t    dy;
  } coarse_key_t;

  typedef struct packed {
    mv_component_t best_x;
    mv_component_t best_y;
    logic          alternate_valid;
    mv_component_t alternate_x;
    mv_component_t alternate_y;
  } coarse_result_t;

  // scan state
  logic scan_active_q;
  logic [3:0] scan_pass_q;
  logic [3:0] scan_passes_q;
  logic [COLUMN_W-1:0] scan_column_q;
  logic [COLUMN_W-1:0] scan_columns_q;
  logic [1:0] scan_gap_q;
  logic scan_ref_q;
  logic scan_reload_q;
  dec_coord_t scan_origin_x_q;
  dec_coord_t scan_origin_y_q;
  logic [5:0] scan_range_x_q;
  logic [4:0] scan_range_y_q;
  dec_tile_t scan_tile_q;
  logic [BOUND_W-1:0] scan_rows_q;
  logic [BOUND_W-1:0] scan_columns_in_q;
  logic [COUNT_W-1:0] scan_samples_q;
  logic [PIC_DIM_W-3:0] scan_dec_width_q;
  logic [PIC_DIM_W-3:0] scan_dec_height_q;

  // activity table of the tile
  function automatic logic [TILE_ACT_W-1:0] tile_sum(
      logic [DEC_TILE-1:0][DEC_TILE-1:0][ROW_ACT_W-1:0] table_rows);
    logic [TILE_ACT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < DEC_TILE; i++) begin
      sum += TILE_ACT_W'(table_rows[i][DEC_TILE-1]);
    end
    return sum;
  endfunction

  logic [BUILD_STEPS:0] build_step_q;
  logic [DEC_TILE-1:0][DEC_TILE-1:0][ROW_ACT_W-1:0] prefix_q;
  logic [TILE_ACT_W-1:0] tile_activity_q;
  logic [DEC_TILE-1:0][BUILD_COLUMNS-1:0][ROW_ACT_W-1:0] build_prefix;
  logic [DEC_TILE-1:0][BUILD_COLUMNS-1:0][ACT_W-1:0] build_activity;
  logic [BOUND_W-1:0] build_column;

  // candidate gate, alongside the column pipeline
  logic [BOUND_W-1:0] bound_column_lo;
  logic [BOUND_W-1:0] bound_column_hi;
  logic [LANES-1:0][BOUND_W-1:0] bound_row_lo;
  logic [LANES-1:0][BOUND_W-1:0] bound_row_hi;
  logic [BOUND_W-1:0] s1_column_lo_q;
  logic [BOUND_W-1:0] s1_column_hi_q;
  logic [LANES-1:0][BOUND_W-1:0] s1_row_lo_q;
  logic [LANES-1:0][BOUND_W-1:0] s1_row_hi_q;
  logic [BOUND_W-1:0] s2_column_lo_q;
  logic [BOUND_W-1:0] s2_column_hi_q;
  logic [LANES-1:0][BOUND_W-1:0] s2_row_lo_q;
  logic [LANES-1:0][BOUND_W-1:0] s2_row_hi_q;
  logic [DEC_TILE-1:0][ROW_ACT_W-1:0] s2_row_activity_q;
  logic [LANES-1:0][COUNT_W-1:0] s2_count_q;
  logic [TILE_ACT_W-1:0] s2_tile_activity_q;
  logic [COUNT_W-1:0] s2_samples_q;
  logic [BOUND_W-1:0] s3_column_lo_q;
  logic [BOUND_W-1:0] s3_column_hi_q;
  logic [LANES-1:0][BOUND_W-1:0] s3_row_lo_q;
  logic [LANES-1:0][BOUND_W-1:0] s3_row_hi_q;
  logic [LANES-1:0][TILE_ACT_W-1:0] s3_activity_q;
  logic [LANES-1:0][COUNT_W-1:0] s3_count_q;
  logic [TILE_ACT_W-1:0] s3_tile_activity_q;
  logic [COUNT_W-1:0] s3_samples_q;
  logic [LANES-1:0] gate_whole;
  logic [LANES-1:0] gate_eligible;
  logic [LANES-1:0][WEIGHT_W-1:0] gate_weight;
  gate_t gate_q[GATE_FIRST:WIN_DEC_LATENCY-1];
  gate_t column_arrive_gate;
  logic anchor_take_q;
  mv_component_t [REF_COUNT-1:0] scan_anchor_x_q;
  mv_component_t [REF_COUNT-1:0] scan_anchor_y_q;
  logic scan_issue;
  logic scan_step;
  logic scan_idle;
  logic scan_pass_last;
  logic scan_column_last;
  logic scan_reverse;
  logic scan_candidate;
  logic scan_turn;
  logic scan_first;
  mv_component_t scan_dy_base;
  logic signed [MV_W+1:0] scan_lanes_left;
  logic [2:0] scan_lanes;
  mv_component_t scan_dx;
  dec_coord_t scan_request_x;

  // column pipeline, request to data
  logic [WIN_DEC_LATENCY-1:0] column_valid_q;
  column_meta_t column_meta_q[WIN_DEC_LATENCY];
  logic column_arrive;
  column_meta_t column_arrive_meta;

  // reference register and launch
  logic [REG_ROWS-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] window_q;
  logic launch_active_q;
  launch_meta_t launch_meta_q;
  logic launch_last;

  // engine metadata
  logic [ENGINE_LATENCY-1:0] engine_meta_valid_q;
  engine_meta_t engine_meta_q[ENGINE_LATENCY];
  engine_meta_t launch_engine_meta;
  engine_meta_t lane_meta;
  logic [LANES-1:0][DEC_TILE-1:0] launch_row_mask;
  logic [DEC_TILE-1:0] launch_column_mask;

  // candidate compare, one tree and one running best per kind
  logic [ENGINES-1:0] lane_slot_d;
  logic [ENGINES-1:0] lane_whole_d;
  logic [KINDS-1:0][ENGINES-1:0] lane_valid_s1;
  coarse_key_t [ENGINES-1:0] lane_key_s1;
  logic [ENGINES-1:0] lane_valid_d;
  coarse_key_t [ENGINES-1:0] lane_key_d;
  mv_component_t [ENGINES-1:0] lane_dx;
  mv_component_t [ENGINES-1:0] lane_dy;
  logic [ENGINES-1:0][KEY_W-1:0] lane_rank;
  pick_meta_t pick_meta_s1;
  pick_meta_t pick_meta_s2;
  logic pick_slot_s1;
  logic pick_slot_s2;
  logic [KINDS-1:0] pick_valid_s2;
  coarse_key_t [KINDS-1:0] pick_key_s2;
  logic [KINDS-1:0] pick_valid_d;
  coarse_key_t [KINDS-1:0] pick_key_d;
  coarse_key_t [KINDS-1:0] best_q;
  logic [KINDS-1:0] best_valid_q;
  logic [KINDS-1:0] best_held;
  logic [KINDS-1:0][ORDER_W-1:0] pick_order;
  logic [KINDS-1:0][ORDER_W-1:0] best_order;
  logic [KINDS-1:0] best_take;
  logic [KINDS-1:0] best_valid;
  coarse_key_t [KINDS-1:0] best_next;
  logic partial_less_q;
  logic partial_less;
  logic partial_first;
  coarse_result_t result_q;
  logic done_q;
  logic done_ref_q;

  // scan geometry
  assign scan_reverse = scan_pass_q[0] && !scan_reload_q;
  assign scan_dy_base = mv_component_t'(signed'({4'b0, scan_pass_q, 2'b0})) -
      mv_component_t'(signed'({5'b0, scan_range_y_q}));
  assign scan_lanes_left = (MV_W + 2)'(signed'({1'b0, scan_range_y_q})) -
      (MV_W + 2)'(scan_dy_base) + (MV_W + 2)'(1);
  assign scan_lanes = (scan_lanes_left > 4) ? 3'd4 : scan_lanes_left[2:0];
  assign scan_candidate = scan_column_q >= COLUMN_W'(DEC_TILE - 1);
  assign scan_turn = !scan_reload_q && (scan_pass_q != '0) &&
      (scan_column_q == COLUMN_W'(DEC_TILE - 1));
  assign scan_first = (scan_pass_q == '0) && (scan_column_q == COLUMN_W'(DEC_TILE - 1));
  assign scan_dx = scan_reverse ?
      mv_component_t'(signed'({4'b0, scan_range_x_q})) + mv_component_t'(DEC_TILE - 1) -
      mv_component_t'(signed'({2'b0, scan_column_q})) :
      mv_component_t'(signed'({2'b0, scan_column_q})) - mv_component_t'(DEC_TILE - 1) -
      mv_component_t'(signed'({4'b0, scan_range_x_q}));
  assign scan_request_x = scan_origin_x_q + dec_coord_t'(scan_dx) +
      (scan_reverse ? dec_coord_t'(0) : dec_coord_t'(DEC_TILE - 1));
  assign scan_issue = scan_active_q && (scan_gap_q == 2'd0);
  assign scan_step = scan_issue && (win_me_dec_req_ready || scan_turn);
  assign scan_idle = !scan_active_q && (scan_gap_q == 2'd0);
  assign scan_column_last = scan_column_q == scan_columns_q;
  assign scan_pass_last = scan_pass_q == scan_passes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_pass_q   <= '0;
      scan_column_q <= '0;
      scan_gap_q    <= '0;
    end else if (ctl_coarse_start) begin
      scan_active_q <= 1'b1;
      scan_pass_q   <= '0;
      scan_column_q <= '0;
      scan_gap_q    <= '0;
    end else if (scan_gap_q != 2'd0) begin
      scan_gap_q <= scan_gap_q - 2'd1;
    end else if (scan_step) begin
      // One engine walks the lanes of a column in turn, so the next column waits. The gap
      // after the last column also holds off the next search, whose first column would
      // otherwise land in the register before the last lanes are launched.
      if (ENGINES == 1 && scan_candidate) begin
        scan_gap_q <= 2'(scan_lanes - 3'd1);
      end
      // The next pass starts on the columns already held, its rows shifted up. A pass of
      // fewer than 16 new columns would leave held columns with rows of an earlier pass, so
      // narrow ranges reload every column of each pass instead.
      if (scan_column_last) begin
        scan_column_q <= scan_reload_q ? '0 : COLUMN_W'(DEC_TILE - 1);
        scan_pass_q   <= scan_pass_q + 4'd1;
        if (scan_pass_last) begin
          scan_active_q <= 1'b0;
        end
      end else begin
        scan_column_q <= scan_column_q + COLUMN_W'(1);
      end
    end
  end

  // job parameters
  always_ff @(posedge clk) begin
    if (ctl_coarse_start) begin
      scan_ref_q      <= ctl_coarse_ref;
      scan_tile_q     <= ctl_coarse_tile;
      scan_origin_x_q <= dec_coord_t'({ctl_coarse_cx, 4'b0});
      scan_origin_y_q <= dec_coord_t'({ctl_coarse_cy, 4'b0});
      scan_range_x_q  <= ctl_coarse_range_x;
      scan_range_y_q  <= ctl_coarse_range_y;
      scan_reload_q   <= ctl_coarse_range_x < 6'(DEC_TILE / 2);
      scan_columns_q  <= COLUMN_W'({ctl_coarse_range_x, 1'b0}) + COLUMN_W'(DEC_TILE - 1);
      scan_passes_q   <= 4'(ctl_coarse_range_y[4:1]);
      scan_rows_q     <= ctl_coarse_rows;
      scan_columns_in_q <= ctl_coarse_columns;
      scan_samples_q  <= COUNT_W'(ctl_coarse_rows) * COUNT_W'(ctl_coarse_columns);
      scan_dec_width_q  <= ctl_coarse_dec_width;
      scan_dec_height_q <= ctl_coarse_dec_height;
    end
  end

  // Activity table, two tile columns a step from the cycle after the start. It is
  // complete eight steps later, long before the first candidate column reads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_step_q <= '0;
    end else begin
      build_step_q <= {build_step_q[BUILD_STEPS-1:0], ctl_coarse_start};
    end
  end

  always_comb begin
    build_column = '0;
    for (int step = 0; step < BUILD_STEPS; step++) begin
      if (build_step_q[step]) begin
        build_column = BOUND_W'(step * BUILD_COLUMNS);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEC_TILE; i++) begin
      for (int k = 0; k < BUILD_COLUMNS; k++) begin
        logic [BOUND_W-1:0] j;
        logic [SAMPLE_W-1:0] here;
        logic [SAMPLE_W-1:0] right;
        logic [SAMPLE_W-1:0] below;
        j = build_column + BOUND_W'(k);
        here = scan_tile_q[i][4'(j)];
        right = scan_tile_q[i][4'(j+BOUND_W'(1))];
        below = scan_tile_q[(i+1)%DEC_TILE][4'(j)];
        build_activity[i][k] = '0;
        if (BOUND_W'(i) < scan_rows_q && j < scan_columns_in_q) begin
          if (j + BOUND_W'(1) < scan_columns_in_q) begin
            build_activity[i][k] += ACT_W'((here >= right) ? here - right : right - here);
          end
          if (BOUND_W'(i + 1) < scan_rows_q) begin
            build_activity[i][k] += ACT_W'((here >= below) ? here - below : below - here);
          end
        end
      end
      build_prefix[i][0] = ((build_column == '0) ? '0 : prefix_q[i][4'(build_column-BOUND_W'(1))]) +
          ROW_ACT_W'(build_activity[i][0]);
      for (int k = 1; k < BUILD_COLUMNS; k++) begin
        build_prefix[i][k] = build_prefix[i][k-1] + ROW_ACT_W'(build_activity[i][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int step = 0; step < BUILD_STEPS; step++) begin
      if (build_step_q[step]) begin
        for (int i = 0; i < DEC_TILE; i++) begin
          for (int k = 0; k < BUILD_COLUMNS; k++) begin
            prefix_q[i][step*BUILD_COLUMNS+k] <= build_prefix[i][k];
          end
        end
      end
    end
    if (build_step_q[BUILD_STEPS]) begin
      tile_activity_q <= tile_sum(prefix_q);
    end
  end

  // anchor, given in the cycle after the start, or again later for an early start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_take_q <= 1'b0;
    end else begin
      anchor_take_q <= ctl_coarse_start;
    end
  end

  always_ff @(posedge clk) begin
    if (anchor_take_q || ctl_coarse_anchor_again) begin
      scan_anchor_x_q[scan_ref_q] <= ctl_coarse_anchor_x;
      scan_anchor_y_q[scan_ref_q] <= ctl_coarse_anchor_y;
    end
  end

  // column request
  assign me_win_dec_req_valid = scan_issue && !scan_turn;
  assign me_win_dec_req.ref_sel = scan_ref_q;
  assign me_win_dec_req.x = scan_request_x;
  assign me_win_dec_req.y = scan_origin_y_q + dec_coord_t'(scan_dy_base);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_valid_q <= '0;
    end else begin
      column_valid_q <= {column_valid_q[WIN_DEC_LATENCY-2:0], scan_step};
    end
  end

  always_ff @(posedge clk) begin
    column_meta_q[0] <= '{
        candidate: scan_candidate,
        turn: scan_turn,
        ref_sel: scan_ref_q,
        first: scan_first,
        last: scan_pass_last && scan_column_last,
        dx: scan_dx,
        dy_base: scan_dy_base,
        lanes: scan_lanes,
        reverse: scan_reverse
    };
    for (int s = 1; s < WIN_DEC_LATENCY; s++) begin
      column_meta_q[s] <= column_meta_q[s-1];
    end
  end

  assign column_arrive = column_valid_q[WIN_DEC_LATENCY-1];
  assign column_arrive_meta = column_meta_q[WIN_DEC_LATENCY-1];
  assign column_arrive_gate = gate_q[WIN_DEC_LATENCY-1];

  // counted rows and columns of the requested column's candidates
  function automatic logic [BOUND_W-1:0] bound_low(logic signed [PIC_DIM_W:0] position);
    if (position >= 0) begin
      return '0;
    end else if (position < -(PIC_DIM_W + 1)'(DEC_TILE)) begin
      return BOUND_W'(DEC_TILE);
    end else begin
      return BOUND_W'(-position);
    end
  endfunction

  function automatic logic [BOUND_W-1:0] bound_high(logic signed [PIC_DIM_W:0] left,
                                                    logic [BOUND_W-1:0] size,
                                                    logic [BOUND_W-1:0] low);
    logic [BOUND_W-1:0] high;
    if (left <= 0) begin
      high = '0;
    end else if (left >= (PIC_DIM_W + 1)'(size)) begin
      high = size;
    end else begin
      high = BOUND_W'(left);
    end
    return (high < low) ? low : high;
  endfunction

  always_comb begin
    logic signed [PIC_DIM_W:0] column_position;
    logic signed [PIC_DIM_W:0] row_position;
    column_position = (PIC_DIM_W + 1)'(scan_origin_x_q) + (PIC_DIM_W + 1)'(scan_dx);
    bound_column_lo = bound_low(column_position);
    bound_column_hi = bound_high((PIC_DIM_W + 1)'({1'b0, scan_dec_width_q}) - column_position,
                                 scan_columns_in_q, bound_column_lo);
    for (int e = 0; e < LANES; e++) begin
      row_position = (PIC_DIM_W + 1)'(scan_origin_y_q) + (PIC_DIM_W + 1)'(scan_dy_base) +
          (PIC_DIM_W + 1)'(e);
      bound_row_lo[e] = bound_low(row_position);
      bound_row_hi[e] = bound_high((PIC_DIM_W + 1)'({1'b0, scan_dec_height_q}) - row_position,
                                   scan_rows_q, bound_row_lo[e]);
    end
  end

  always_ff @(posedge clk) begin
    s1_column_lo_q <= bound_column_lo;
    s1_column_hi_q <= bound_column_hi;
    s1_row_lo_q    <= bound_row_lo;
    s1_row_hi_q    <= bound_row_hi;
  end

  // row activities over the counted columns, and the counts
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEC_TILE; i++) begin
      logic [ROW_ACT_W-1:0] upper;
      logic [ROW_ACT_W-1:0] lower;
      upper = (s1_column_hi_q == '0) ? '0 : prefix_q[i][4'(s1_column_hi_q-BOUND_W'(1))];
      lower = (s1_column_lo_q == '0) ? '0 : prefix_q[i][4'(s1_column_lo_q-BOUND_W'(1))];
      s2_row_activity_q[i] <= upper - lower;
    end
    for (int e = 0; e < LANES; e++) begin
      s2_count_q[e] <= COUNT_W'(s1_row_hi_q[e] - s1_row_lo_q[e]) *
          COUNT_W'(s1_column_hi_q - s1_column_lo_q);
    end
    s2_column_lo_q     <= s1_column_lo_q;
    s2_column_hi_q     <= s1_column_hi_q;
    s2_row_lo_q        <= s1_row_lo_q;
    s2_row_hi_q        <= s1_row_hi_q;
    s2_tile_activity_q <= tile_activity_q;
    s2_samples_q       <= scan_samples_q;
  end

  // activity of each lane's counted rows
  always_ff @(posedge clk) begin
    for (int e = 0; e < LANES; e++) begin
      logic [TILE_ACT_W-1:0] sum;
      sum = '0;
      for (int i = 0; i < DEC_TILE; i++) begin
        if (BOUND_W'(i) >= s2_row_lo_q[e] && BOUND_W'(i) < s2_row_hi_q[e]) begin
          sum += TILE_ACT_W'(s2_row_activity_q[i]);
        end
      end
      s3_activity_q[e] <= sum;
    end
    s3_count_q         <= s2_count_q;
    s3_column_lo_q     <= s2_column_lo_q;
    s3_column_hi_q     <= s2_column_hi_q;
    s3_row_lo_q        <= s2_row_lo_q;
    s3_row_hi_q        <= s2_row_hi_q;
    s3_tile_activity_q <= s2_tile_activity_q;
    s3_samples_q       <= s2_samples_q;
  end

  // eligibility and weight
  for (genvar e = 0; e < LANES; e++) begin : g_gate
    logic [COUNT_W+TILE_ACT_W+1:0] counted_activity;
    logic [COUNT_W+TILE_ACT_W+1:0] tile_activity;

    assign counted_activity = (COUNT_W + TILE_ACT_W + 2)'(s3_samples_q) *
        (COUNT_W + TILE_ACT_W + 2)'(s3_activity_q[e]) * 4;
    assign tile_activity = (COUNT_W + TILE_ACT_W + 2)'(s3_count_q[e]) *
        (COUNT_W + TILE_ACT_W + 2)'(s3_tile_activity_q) * 3;
    assign gate_whole[e] = s3_count_q[e] == s3_samples_q;
    assign gate_eligible[e] = gate_whole[e] || ((s3_count_q[e] >= COUNT_W'(16)) &&
        ({s3_count_q[e], 3'b0} >= (COUNT_W + 3)'(s3_samples_q)) &&
        (counted_activity >= tile_activity));

    fme_motion_coarse_weight u_weight (
        .weight_count(s3_count_q[e]),
        .weight_whole(gate_whole[e]),
        .weight_value(gate_weight[e])
    );
  end

  always_ff @(posedge clk) begin
    gate_q[GATE_FIRST] <= '{
        column_lo: s3_column_lo_q,
        column_hi: s3_column_hi_q,
        row_lo: s3_row_lo_q,
        row_hi: s3_row_hi_q,
        whole: gate_whole,
        eligible: gate_eligible,
        weight: gate_weight
    };
    for (int s = GATE_FIRST + 1; s < WIN_DEC_LATENCY; s++) begin
      gate_q[s] <= gate_q[s-1];
    end
  end

  // reference register, one column per arrival or one pass of rows at a turn
  always_ff @(posedge clk) begin
    if (column_arrive) begin
      for (int i = 0; i < REG_ROWS; i++) begin
        if (column_arrive_meta.turn) begin
          if (i + PASS_ROWS < REG_ROWS) begin
            window_q[i] <= window_q[i+PASS_ROWS];
          end
        end else if (column_arrive_meta.reverse) begin
          window_q[i] <= {window_q[i][DEC_TILE-2:0], win_me_dec_column[i]};
        end else begin
          window_q[i] <= {win_me_dec_column[i], window_q[i][DEC_TILE-1:1]};
        end
      end
    end
  end

  // launch, all lanes at once or one lane per cycle
  assign launch_last = (ENGINES > 1) || (3'(launch_meta_q.lane) + 3'd1 >= launch_meta_q.lanes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_active_q <= 1'b0;
    end else if (column_arrive && column_arrive_meta.candidate) begin
      launch_active_q <= 1'b1;
    end else if (launch_last) begin
      launch_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (column_arrive && column_arrive_meta.candidate) begin
      launch_meta_q.ref_sel <= column_arrive_meta.ref_sel;
      launch_meta_q.first   <= column_arrive_meta.first;
      launch_meta_q.last    <= column_arrive_meta.last;
      launch_meta_q.dx      <= column_arrive_meta.dx;
      launch_meta_q.dy_base <= column_arrive_meta.dy_base;
      launch_meta_q.lanes   <= column_arrive_meta.lanes;
      launch_meta_q.lane    <= '0;
      launch_meta_q.gate    <= column_arrive_gate;
    end else if (launch_active_q) begin
      launch_meta_q.lane <= launch_meta_q.lane + 2'd1;
    end
  end

  // shared engines
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int i = 0; i < DEC_TILE; i++) begin
        if (ENGINES > 1) begin
          coarse_engine_reference[e][i] = window_q[i+e];
        end else begin
          coarse_engine_reference[e][i] = window_q[i+32'(launch_meta_q.lane)];
        end
      end
    end
  end

  // masks of the counted samples
  always_comb begin
    for (int j = 0; j < DEC_TILE; j++) begin
      launch_column_mask[j] = (BOUND_W'(j) >= launch_meta_q.gate.column_lo) &&
          (BOUND_W'(j) < launch_meta_q.gate.column_hi);
    end
    for (int e = 0; e < LANES; e++) begin
      for (int i = 0; i < DEC_TILE; i++) begin
        launch_row_mask[e][i] = (BOUND_W'(i) >= launch_meta_q.gate.row_lo[e]) &&
            (BOUND_W'(i) < launch_meta_q.gate.row_hi[e]);
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      coarse_engine_row_mask[e] = (ENGINES > 1) ? launch_row_mask[e] :
          launch_row_mask[launch_meta_q.lane];
    end
  end

  assign coarse_engine_valid = launch_active_q;
  assign coarse_engine_source = scan_tile_q;
  assign coarse_engine_column_mask = launch_column_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_meta_valid_q <= '0;
    end else begin
      engine_meta_valid_q <= {engine_meta_valid_q[ENGINE_LATENCY-2:0], launch_active_q};
    end
  end

  // one engine marks only its first and last lanes
  always_comb begin
    launch_engine_meta = '{
        ref_sel: launch_meta_q.ref_sel,
        first: launch_meta_q.first && (launch_meta_q.lane == '0),
        last: launch_meta_q.last && launch_last,
        dx: launch_meta_q.dx,
        dy_base: launch_meta_q.dy_base,
        lanes: launch_meta_q.lanes,
        lane: launch_meta_q.lane,
        whole: launch_meta_q.gate.whole,
        eligible: launch_meta_q.gate.eligible,
        weight: launch_meta_q.gate.weight
    };
  end

  always_ff @(posedge clk) begin
    engine_meta_q[0] <= launch_engine_meta;
    for (int s = 1; s < ENGINE_LATENCY; s++) begin
      engine_meta_q[s] <= engine_meta_q[s-1];
    end
  end

  // lane keys
  assign lane_meta = engine_meta_q[ENGINE_LATENCY-1];

  for (genvar e = 0; e < ENGINES; e++) begin : g_lane
    assign lane_dx[e] = lane_meta.dx;
    assign lane_dy[e] = lane_meta.dy_base +
        ((ENGINES > 1) ? mv_component_t'(e) : mv_component_t'(lane_meta.lane));

    fme_motion_tie_key #(
        .KEY_W(KEY_W)
    ) u_key (
        .key_vector_x(lane_dx[e]),
        .key_vector_y(lane_dy[e]),
        .key_anchor_x(scan_anchor_x_q[lane_meta.ref_sel]),
        .key_anchor_y(scan_anchor_y_q[lane_meta.ref_sel]),
        .key_rank    (lane_rank[e])
    );

    always_comb begin
      logic [1:0] lane;
      logic [SAD_W-1:0] sad;
      lane = (ENGINES > 1) ? 2'(e) : lane_meta.lane;
      lane_slot_d[e] = engine_meta_valid_q[ENGINE_LATENCY-1] && (3'(lane) < lane_meta.lanes);
      lane_valid_d[e] = lane_slot_d[e] && lane_meta.eligible[lane];
      lane_whole_d[e] = lane_meta.whole[lane];
      sad = SAD_W'(engine_coarse_sad[e][0]) + SAD_W'(engine_coarse_sad[e][1]) +
          SAD_W'(engine_coarse_sad[e][2]) + SAD_W'(engine_coarse_sad[e][3]);
      lane_key_d[e].score = SCORE_W'(SCORE_W'(sad) * SCORE_W'(lane_meta.weight[lane]));
      lane_key_d[e].rank = lane_rank[e];
      lane_key_d[e].dx = lane_dx[e];
      lane_key_d[e].dy = lane_dy[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s1 <= '0;
      pick_slot_s1  <= 1'b0;
    end else begin
      lane_valid_s1[WHOLE]   <= lane_valid_d & lane_whole_d;
      lane_valid_s1[PARTIAL] <= lane_valid_d & ~lane_whole_d;
      pick_slot_s1  <= engine_meta_valid_q[ENGINE_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    lane_key_s1  <= lane_key_d;
    pick_meta_s1 <= '{ref_sel: lane_meta.ref_sel, first: lane_meta.first, last: lane_meta.last};
  end

  // least key of each kind's lanes, as a two-level tree
  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    if (ENGINES == 1) begin : g_pick_single
      assign pick_valid_d[k] = lane_valid_s1[k][0];
      assign pick_key_d[k]   = lane_key_s1[0];
    end else begin : g_pick_tree
      always_comb begin
        logic        [1:0]              pair_valid;
        coarse_key_t [1:0]              pair_key;
        logic        [3:0][ORDER_W-1:0] lane_order;
        logic        [1:0][ORDER_W-1:0] pair_order;
        for (int e = 0; e < 4; e++) begin
          lane_order[e] = {lane_key_s1[e].score, lane_key_s1[e].rank};
        end
        for (int h = 0; h < 2; h++) begin
          pair_valid[h] = lane_valid_s1[k][2*h] || lane_valid_s1[k][2*h+1];
          if (lane_valid_s1[k][2*h+1] && (!lane_valid_s1[k][2*h] ||
                                          lane_order[2*h+1] < lane_order[2*h])) begin
            pair_key[h] = lane_key_s1[2*h+1];
          end else begin
            pair_key[h] = lane_key_s1[2*h];
          end
          pair_order[h] = {pair_key[h].score, pair_key[h].rank};
        end
        pick_valid_d[k] = |pair_valid;
        if (pair_valid[1] && (!pair_valid[0] || pair_order[1] < pair_order[0])) begin
          pick_key_d[k] = pair_key[1];
        end else begin
          pick_key_d[k] = pair_key[0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s2 <= '0;
      pick_slot_s2  <= 1'b0;
    end else begin
      pick_valid_s2 <= pick_valid_d;
      pick_slot_s2  <= pick_slot_s1;
    end
  end

  always_ff @(posedge clk) begin
    pick_key_s2  <= pick_key_d;
    pick_meta_s2 <= pick_meta_s1;
  end

  // Running bests of each kind, restarted by the first column of each search, so the next
  // search can start while this one drains. A column whose lanes are all ineligible still
  // restarts them and still ends the search.
  always_comb begin
    for (int k = 0; k < KINDS; k++) begin
      pick_order[k] = {pick_key_s2[k].score, pick_key_s2[k].rank};
      best_order[k] = {best_q[k].score, best_q[k].rank};
      best_held[k]  = best_valid_q[k] && !pick_meta_s2.first;
      best_take[k]  = pick_valid_s2[k] && (!best_held[k] || pick_order[k] < best_order[k]);
      best_valid[k] = pick_valid_s2[k] || best_held[k];
      best_next[k]  = best_take[k] ? pick_key_s2[k] : best_q[k];
    end
  end

  // The order of the two bests is taken from the compare of the keys they will hold, each
  // pairing compared beside the takes, so that no compare waits for another.
  always_comb begin
    if (best_take[WHOLE] && best_take[PARTIAL]) begin
      partial_less = pick_order[PARTIAL] < pick_order[WHOLE];
    end else if (best_take[WHOLE]) begin
      partial_less = best_order[PARTIAL] < pick_order[WHOLE];
    end else if (best_take[PARTIAL]) begin
      partial_less = pick_order[PARTIAL] < best_order[WHOLE];
    end else begin
      partial_less = partial_less_q;
    end
    partial_first = best_valid[PARTIAL] && (!best_valid[WHOLE] || partial_less);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= '0;
    end else if (pick_slot_s2) begin
      best_valid_q <= best_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < KINDS; k++) begin
      if (best_take[k]) begin
        best_q[k] <= pick_key_s2[k];
      end
    end
  end

  // coarse best and alternate, which the done pulse shows for its own search
  always_ff @(posedge clk) begin
    if (pick_slot_s2) begin
      partial_less_q <= partial_less;
      result_q <= '{
          best_x: partial_first ? best_next[PARTIAL].dx : best_next[WHOLE].dx,
          best_y: partial_first ? best_next[PARTIAL].dy : best_next[WHOLE].dy,
          alternate_valid: &best_valid,
          alternate_x: partial_first ? best_next[WHOLE].dx : best_next[PARTIAL].dx,
          alternate_y: partial_first ? best_next[WHOLE].dy : best_next[PARTIAL].dy
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      done_ref_q <= 1'b0;
    end else begin
      done_q     <= pick_slot_s2 && pick_meta_s2.last;
      done_ref_q <= pick_meta_s2.ref_sel;
    end
  end

  assign coarse_ctl_scan_idle       = scan_idle;
  assign coarse_ctl_launch_idle     = scan_idle && !(|column_valid_q) && !launch_active_q;
  assign coarse_ctl_done            = done_q;
  assign coarse_ctl_done_ref        = done_ref_q;
  assign coarse_ctl_best_x          = result_q.best_x;
  assign coarse_ctl_best_y          = result_q.best_y;
  assign coarse_ctl_alternate_valid = result_q.alternate_valid;
  assign coarse_ctl_alternate_x     = result_q.alternate_x;
  assign coarse_ctl_alternate_y     = result_q.alternate_y;

endmodule
