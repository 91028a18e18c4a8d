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
    input mv_component_t ctl_coarse_anchor_x,
    input mv_component_t ctl_coarse_anchor_y,
    input logic ctl_coarse_anchor_again,
    output logic coarse_ctl_scan_idle,
    output logic coarse_ctl_launch_idle,
    output logic coarse_ctl_done,
    output logic coarse_ctl_done_ref,
    output mv_component_t coarse_ctl_best_x,
    output mv_component_t coarse_ctl_best_y,
    output logic coarse_engine_valid,
    output dec_tile_t coarse_engine_source,
    output logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] coarse_engine_reference,
    output logic [DEC_TILE-1:0] coarse_engine_row_mask,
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

  typedef struct packed {
    logic          ref_sel;
    logic          first;
    logic          last;
    mv_component_t dx;
    mv_component_t dy_base;
    logic [2:0]    lanes;
    logic [1:0]    lane;
  } launch_meta_t;

  typedef struct packed {
    logic ref_sel;
    logic first;
    logic last;
  } pick_meta_t;

  typedef struct packed {
    logic [SAD_W-1:0] sad;
    logic [KEY_W-1:0] rank;
    mv_component_t    dx;
    mv_component_t    dy;
  } coarse_key_t;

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
  logic [DEC_TILE-1:0] scan_row_mask_q;
  logic [DEC_TILE-1:0] scan_column_mask_q;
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
  launch_meta_t engine_meta_q[ENGINE_LATENCY];
  launch_meta_t launch_engine_meta;
  launch_meta_t lane_meta;

  // candidate compare
  logic [ENGINES-1:0] lane_valid_s1;
  coarse_key_t [ENGINES-1:0] lane_key_s1;
  logic [ENGINES-1:0] lane_valid_d;
  coarse_key_t [ENGINES-1:0] lane_key_d;
  mv_component_t [ENGINES-1:0] lane_dx;
  mv_component_t [ENGINES-1:0] lane_dy;
  logic [ENGINES-1:0][KEY_W-1:0] lane_rank;
  pick_meta_t pick_meta_s1;
  pick_meta_t pick_meta_s2;
  logic pick_valid_s2;
  coarse_key_t pick_key_s2;
  logic pick_valid_d;
  coarse_key_t pick_key_d;
  coarse_key_t best_q;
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
      for (int i = 0; i < DEC_TILE; i++) begin
        scan_row_mask_q[i]    <= 5'(i) < ctl_coarse_rows;
        scan_column_mask_q[i] <= 5'(i) < ctl_coarse_columns;
      end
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

  assign coarse_engine_valid = launch_active_q;
  assign coarse_engine_source = scan_tile_q;
  assign coarse_engine_row_mask = scan_row_mask_q;
  assign coarse_engine_column_mask = scan_column_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_meta_valid_q <= '0;
    end else begin
      engine_meta_valid_q <= {engine_meta_valid_q[ENGINE_LATENCY-2:0], launch_active_q};
    end
  end

  // one engine marks only its first and last lanes
  always_comb begin
    launch_engine_meta = launch_meta_q;
    launch_engine_meta.first = launch_meta_q.first && (launch_meta_q.lane == '0);
    launch_engine_meta.last = launch_meta_q.last && launch_last;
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
      lane = (ENGINES > 1) ? 2'(e) : lane_meta.lane;
      lane_valid_d[e] = engine_meta_valid_q[ENGINE_LATENCY-1] && (3'(lane) < lane_meta.lanes);
      lane_key_d[e].sad = SAD_W'(engine_coarse_sad[e][0]) + SAD_W'(engine_coarse_sad[e][1]) +
          SAD_W'(engine_coarse_sad[e][2]) + SAD_W'(engine_coarse_sad[e][3]);
      lane_key_d[e].rank = lane_rank[e];
      lane_key_d[e].dx = lane_dx[e];
      lane_key_d[e].dy = lane_dy[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s1 <= '0;
    end else begin
      lane_valid_s1 <= lane_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    lane_key_s1  <= lane_key_d;
    pick_meta_s1 <= '{ref_sel: lane_meta.ref_sel, first: lane_meta.first, last: lane_meta.last};
  end

  // least key of the lanes, as a two-level tree
  function automatic logic key_less(logic [SAD_W+KEY_W-1:0] left, logic [SAD_W+KEY_W-1:0] right);
    return left < right;
  endfunction

  if (ENGINES == 1) begin : g_pick_single
    assign pick_valid_d = lane_valid_s1[0];
    assign pick_key_d   = lane_key_s1[0];
  end else begin : g_pick_tree
    always_comb begin
      logic        [1:0]                  pair_valid;
      coarse_key_t [1:0]                  pair_key;
      logic        [3:0][SAD_W+KEY_W-1:0] lane_order;
      logic        [1:0][SAD_W+KEY_W-1:0] pair_order;
      for (int e = 0; e < 4; e++) begin
        lane_order[e] = {lane_key_s1[e].sad, lane_key_s1[e].rank};
      end
      for (int h = 0; h < 2; h++) begin
        pair_valid[h] = lane_valid_s1[2*h] || lane_valid_s1[2*h+1];
        if (lane_valid_s1[2*h+1] && (!lane_valid_s1[2*h] || key_less(
                lane_order[2*h+1], lane_order[2*h]
            ))) begin
          pair_key[h] = lane_key_s1[2*h+1];
        end else begin
          pair_key[h] = lane_key_s1[2*h];
        end
        pair_order[h] = {pair_key[h].sad, pair_key[h].rank};
      end
      pick_valid_d = |pair_valid;
      if (pair_valid[1] && (!pair_valid[0] || key_less(pair_order[1], pair_order[0]))) begin
        pick_key_d = pair_key[1];
      end else begin
        pick_key_d = pair_key[0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s2 <= 1'b0;
    end else begin
      pick_valid_s2 <= pick_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    pick_key_s2  <= pick_key_d;
    pick_meta_s2 <= pick_meta_s1;
  end

  // Running best, restarted by the first candidate of each search, so the next search can
  // start while this one drains. The done pulse shows the final best of its own search.
  always_ff @(posedge clk) begin
    if (pick_valid_s2 && (pick_meta_s2.first ||
        ({pick_key_s2.sad, pick_key_s2.rank} < {best_q.sad, best_q.rank}))) begin
      best_q <= pick_key_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      done_ref_q <= 1'b0;
    end else begin
      done_q     <= pick_valid_s2 && pick_meta_s2.last;
      done_ref_q <= pick_meta_s2.ref_sel;
    end
  end

  assign coarse_ctl_scan_idle   = scan_idle;
  assign coarse_ctl_launch_idle = scan_idle && !(|column_valid_q) && !launch_active_q;
  assign coarse_ctl_done        = done_q;
  assign coarse_ctl_done_ref    = done_ref_q;
  assign coarse_ctl_best_x      = best_q.dx;
  assign coarse_ctl_best_y      = best_q.dy;

endmodule
