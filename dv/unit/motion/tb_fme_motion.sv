module tb_fme_motion;
  import fme_pkg::*;

  parameter int ENGINES = 4;
  parameter int MAX_WIDTH = 1920;

  localparam int PIC_W_MAX = 256;
  localparam int PIC_H_MAX = 192;
  localparam int CTU_MAX = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  // engine cycles per CTU required at full range with two references
  localparam int FULL_RANGE_CYCLES = (ENGINES > 1) ? 2406 : 9094;
  localparam int SWEEP_RANGE_X[8] = '{0, 4, 8, 12, 16, 24, 28, 32};
  localparam int SWEEP_RANGE_Y[8] = '{36, 20, 60, 44, 28, 52, 64, 12};
  localparam int COLOCATED_MOTION[6][2] = '{
      '{20, 8}, '{-24, 12}, '{36, -16}, '{-40, -20}, '{8, 24}, '{-8, -24}
  };
  localparam int MOVED_UP[2] = '{2, -14};

  typedef struct {
    string name;
    int    width;
    int    height;
    int    range_x;
    int    range_y;
    bit [1:0] ref_use;
    bit    colmv_use;
    int    pattern;
    int    seed;
    bit    result_stall;
    bit    ready_delay;
  } case_t;

  typedef struct {
    bit valid;
    int mvx;
    int mvy;
    int sad;
  } expect_part_t;

  // pictures of the current case
  int source_picture[PIC_H_MAX][PIC_W_MAX];
  int reference_picture[2][PIC_H_MAX][PIC_W_MAX];
  int reference_dec[2][PIC_H_MAX/4][PIC_W_MAX/4];
  int colmv_field[CTU_MAX][2][64][2];
  expect_part_t expect_part[CTU_MAX][2][PART_COUNT];
  int expect_anchor[CTU_MAX][2][2];
  int expect_coarse[CTU_MAX][2][2];
  int expect_alternate[CTU_MAX][2][3];
  int coarse_tile[CTU_MAX][16][16];
  int gate_decides;
  int weight_decides;
  int partial_wins;
  int part_rect[PART_COUNT][4];
  case_t cur;
  int pic_cols;
  int pic_rows;
  int pic_ctus;
  int errors;
  int case_errors;
  int checks;
  int seed_state;

  logic clk;
  logic rst_n;
  slot_t [SLOT_COUNT-1:0] job_slot_cfg;
  slot_state_t [SLOT_COUNT-1:0] job_slot_state;
  logic sf_me_token_valid;
  logic sf_me_token_ready;
  me_token_t sf_me_token;
  logic me_sf_rd_en;
  logic [SRC_ENTRY_W-1:0] me_sf_rd_entry;
  logic [5:0] me_sf_rd_row;
  logic [CTU_SIZE-1:0][SAMPLE_W-1:0] sf_me_rd_samples;
  logic me_sf_release;
  logic [REF_COUNT-1:0] win_me_coarse_ready;
  logic [REF_COUNT-1:0] win_me_fine_ready;
  logic win_me_colmv_ready;
  mv_t [REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv;
  logic me_win_ctu_done;
  logic me_win_full_req_valid;
  logic win_me_full_req_ready;
  win_full_req_t me_win_full_req;
  win_full_row_t win_me_full_row;
  logic me_win_dec_req_valid;
  logic win_me_dec_req_ready;
  win_dec_req_t me_win_dec_req;
  win_dec_column_t win_me_dec_column;
  logic me_tc_open_valid;
  logic tc_me_open_ready;
  motion_open_t me_tc_open;
  logic me_tc_write_valid;
  result_write_t me_tc_write;

  fme_motion #(
      .ENGINES   (ENGINES),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(1080)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_slot_cfg         (job_slot_cfg),
      .job_slot_state       (job_slot_state),
      .sf_me_token_valid    (sf_me_token_valid),
      .sf_me_token_ready    (sf_me_token_ready),
      .sf_me_token          (sf_me_token),
      .me_sf_rd_en          (me_sf_rd_en),
      .me_sf_rd_entry       (me_sf_rd_entry),
      .me_sf_rd_row         (me_sf_rd_row),
      .sf_me_rd_samples     (sf_me_rd_samples),
      .me_sf_release        (me_sf_release),
      .win_me_coarse_ready  (win_me_coarse_ready),
      .win_me_fine_ready    (win_me_fine_ready),
      .win_me_colmv_ready   (win_me_colmv_ready),
      .win_me_colmv         (win_me_colmv),
      .me_win_ctu_done      (me_win_ctu_done),
      .me_win_full_req_valid(me_win_full_req_valid),
      .win_me_full_req_ready(win_me_full_req_ready),
      .me_win_full_req      (me_win_full_req),
      .win_me_full_row      (win_me_full_row),
      .me_win_dec_req_valid (me_win_dec_req_valid),
      .win_me_dec_req_ready (win_me_dec_req_ready),
      .me_win_dec_req       (me_win_dec_req),
      .win_me_dec_column    (win_me_dec_column),
      .me_tc_open_valid     (me_tc_open_valid),
      .tc_me_open_ready     (tc_me_open_ready),
      .me_tc_open           (me_tc_open),
      .me_tc_write_valid    (me_tc_write_valid),
      .me_tc_write          (me_tc_write)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // random numbers from a fixed seed
  function automatic int next_random(int limit);
    seed_state = seed_state * 1103515245 + 12345;
    return int'((unsigned'(seed_state) >> 8) % unsigned'(limit));
  endfunction

  function automatic int clamp(int value, int low, int high);
    /* verilator no_inline_task */
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int abs_value(int value);
    /* verilator no_inline_task */
    return (value < 0) ? -value : value;
  endfunction

  function automatic int asr2(int value);
    /* verilator no_inline_task */
    return (value >= 0) ? value / 4 : -((-value + 3) / 4);
  endfunction

  function automatic int source_sample(int cx, int cy, int i, int j);
    return source_picture[clamp(64*cy+i, 0, cur.height-1)][clamp(64*cx+j, 0, cur.width-1)];
  endfunction

  function automatic int luma(int r, int x, int y);
    return reference_picture[r][clamp(y, 0, cur.height-1)][clamp(x, 0, cur.width-1)];
  endfunction

  function automatic int dec_sample(int r, int u, int v);
    return reference_dec[r][clamp(v, 0, cur.height/4-1)][clamp(u, 0, cur.width/4-1)];
  endfunction

  function automatic int dec_tile_sample(int cx, int cy, int i, int j);
    int sum;
    sum = 8;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        sum += source_sample(cx, cy, 4 * i + a, 4 * j + b);
      end
    end
    return sum >> 4;
  endfunction

  function automatic int block_z(int bx, int by);
    /* verilator no_inline_task */
    return (bx % 2) + 2 * (by % 2) + 4 * ((bx / 2) % 2) + 8 * ((by / 2) % 2) + 16 * (bx / 4) +
        32 * (by / 4);
  endfunction

  function automatic int isqrt(int value);
    /* verilator no_inline_task */
    longint root;
    root = 0;
    for (longint step = 1 << 15; step > 0; step = step >> 1) begin
      if ((root + step) * (root + step) <= longint'(value)) root += step;
    end
    return int'(root);
  endfunction

  function automatic int coarse_weight(int count, bit whole);
    /* verilator no_inline_task */
    return whole ? (1 << 20) / (16 * count) :
        (1 << 20) / (16 * count - (isqrt(1024 * count - 1) + 1));
  endfunction

  // counted SAD, sample count and activity test of one coarse candidate
  function automatic void coarse_candidate(int ctu, int r, int dx, int dy, output int sad,
                                           output int count, output int total,
                                           output bit active);
    int cx, cy, rows, cols, u0, v0, r0, r1, c0, c1;
    longint activity, counted;
    cx    = ctu % pic_cols;
    cy    = ctu / pic_cols;
    cols  = ((cur.width - 64 * cx < 64) ? cur.width - 64 * cx : 64) / 4;
    rows  = ((cur.height - 64 * cy < 64) ? cur.height - 64 * cy : 64) / 4;
    u0    = 16 * cx + dx;
    v0    = 16 * cy + dy;
    r0    = (-v0 > 0) ? -v0 : 0;
    r1    = (cur.height / 4 - v0 < rows) ? cur.height / 4 - v0 : rows;
    c0    = (-u0 > 0) ? -u0 : 0;
    c1    = (cur.width / 4 - u0 < cols) ? cur.width / 4 - u0 : cols;
    count = (r1 > r0 && c1 > c0) ? (r1 - r0) * (c1 - c0) : 0;
    total = rows * cols;
    sad   = 0;
    activity = 0;
    counted = 0;
    for (int i = 0; i < rows; i++) begin
      for (int j = 0; j < cols; j++) begin
        int a;
        a = 0;
        if (j + 1 < cols) a += abs_value(coarse_tile[ctu][i][j] - coarse_tile[ctu][i][j+1]);
        if (i + 1 < rows) a += abs_value(coarse_tile[ctu][i][j] - coarse_tile[ctu][i+1][j]);
        activity += longint'(a);
        if (i >= r0 && i < r1 && j >= c0 && j < c1) begin
          counted += longint'(a);
          sad += abs_value(coarse_tile[ctu][i][j] - reference_dec[r][v0+i][u0+j]);
        end
      end
    end
    active = 4 * longint'(total) * counted >= 3 * longint'(count) * activity;
  endfunction

  // coarse score of one candidate, -1 when it is not eligible
  function automatic int coarse_score(int ctu, int r, int dx, int dy);
    int sad, count, total;
    bit active;
    coarse_candidate(ctu, r, dx, dy, sad, count, total, active);
    if (count == total) return sad * coarse_weight(count, 1'b1);
    if (count < 16 || 8 * count < total || !active) return -1;
    return sad * coarse_weight(count, 1'b0);
  endfunction

  // textured 4x4 blocks whose column 7 repeats column 0
  function automatic int tie_block(int i, int j);
    /* verilator no_inline_task */
    return 150 + (37 * i + 101 * (j % 7) + 53 * ((i * (j % 7)) % 7)) % 700;
  endfunction

  // tie-break of the algorithm specification
  function automatic bit better(int sad, int vx, int vy, int best_sad, int best_x, int best_y,
                                int ax, int ay);
    /* verilator no_inline_task */
    int da;
    int db;
    if (sad != best_sad) return sad < best_sad;
    da = abs_value(vx - ax) + abs_value(vy - ay);
    db = abs_value(best_x - ax) + abs_value(best_y - ay);
    if (da != db) return da < db;
    da = abs_value(vx) + abs_value(vy);
    db = abs_value(best_x) + abs_value(best_y);
    if (da != db) return da < db;
    if (vy != best_y) return vy < best_y;
    return vx < best_x;
  endfunction

  // partition rectangles in blocks: x, y, width, height
  task automatic build_part_rects();
    for (int t = 0; t < 5; t++) begin
      set_rect(PART_BASE_64 + t, 0, 0, 8, t);
    end
    for (int z = 0; z < 4; z++) begin
      for (int t = 0; t < 5; t++) begin
        set_rect(PART_BASE_32 + 5 * z + t, 4 * (z % 2), 4 * (z / 2), 4, t);
      end
    end
    for (int z = 0; z < 16; z++) begin
      int nx;
      int ny;
      nx = (z % 2) + 2 * ((z / 4) % 2);
      ny = ((z / 2) % 2) + 2 * (z / 8);
      for (int t = 0; t < 5; t++) begin
        set_rect(PART_BASE_16 + 5 * z + t, 2 * nx, 2 * ny, 2, t);
      end
    end
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        part_rect[PART_BASE_8+block_z(bx, by)] = '{bx, by, 1, 1};
      end
    end
  endtask

  task automatic set_rect(int p, int x, int y, int size, int t);
    case (t)
      0: part_rect[p] = '{x, y, size, size};
      1: part_rect[p] = '{x, y, size, size / 2};
      2: part_rect[p] = '{x, y + size / 2, size, size / 2};
      3: part_rect[p] = '{x, y, size / 2, size};
      default: part_rect[p] = '{x + size / 2, y, size / 2, size};
    endcase
  endtask

  // reference model of one CTU, written from the algorithm specification
  task automatic model_ctu(int ctu);
    int cx, cy, w, h, x0, y0, crx, cry;
    cx  = ctu % pic_cols;
    cy  = ctu / pic_cols;
    x0  = 64 * cx;
    y0  = 64 * cy;
    w   = (cur.width - x0 < 64) ? cur.width - x0 : 64;
    h   = (cur.height - y0 < 64) ? cur.height - y0 : 64;
    crx = cur.range_x / 4;
    cry = cur.range_y / 4;
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) begin
        coarse_tile[ctu][i][j] = dec_tile_sample(cx, cy, i, j);
      end
    end
    for (int r = 0; r < 2; r++) begin
      int ax, ay, cbx, cby;
      bit best_whole;
      int kind_score[2];
      int kind_x[2];
      int kind_y[2];
      int fill_x[7];
      int fill_y[7];
      int filled;
      int ungated_best, ungated_x, ungated_y, flat_best, flat_x, flat_y;
      int spatial_x[4];
      int spatial_y[4];
      bit spatial_ok[4];
      int px[3];
      int py[3];
      int sad8[8][8];
      int centre;
      centre = (h / 2 / 8) * 8 + (w / 2 / 8);
      for (int p = 0; p < PART_COUNT; p++) begin
        expect_part[ctu][r][p] = '{valid: 1'b0, mvx: 0, mvy: 0, sad: 0};
      end
      expect_anchor[ctu][r] = '{0, 0};
      expect_coarse[ctu][r] = '{0, 0};
      expect_alternate[ctu][r] = '{0, 0, 0};
      if (!cur.ref_use[r]) continue;

      // anchor
      if (cx > 0 || cy > 0) begin
        ax = expect_part[ctu-1][r][0].mvx;
        ay = expect_part[ctu-1][r][0].mvy;
      end else if (cur.colmv_use) begin
        ax = colmv_field[ctu][r][centre][0];
        ay = colmv_field[ctu][r][centre][1];
      end else begin
        ax = 0;
        ay = 0;
      end
      expect_anchor[ctu][r] = '{ax, ay};

      // coarse search
      // The same pass also finds the winners without the activity gate and with the whole
      // weight on partial candidates, so the directed cases can show that both decide.
      kind_score = '{-1, -1};
      kind_x = '{0, 0};
      kind_y = '{0, 0};
      ungated_best = -1;
      ungated_x = 0;
      ungated_y = 0;
      flat_best = -1;
      flat_x = 0;
      flat_y = 0;
      for (int dy = -cry; dy <= cry; dy++) begin
        for (int dx = -crx; dx <= crx; dx++) begin
          int sad, count, total, score, flat_score;
          bit active, whole, sized;
          coarse_candidate(ctu, r, dx, dy, sad, count, total, active);
          whole = count == total;
          sized = count >= 16 && 8 * count >= total;
          if (!whole && !sized) continue;
          score = sad * coarse_weight(count, whole);
          flat_score = sad * coarse_weight(count, 1'b1);
          if (whole || active) begin
            if (kind_score[whole] < 0 || better(score, dx, dy, kind_score[whole], kind_x[whole],
                                                kind_y[whole], asr2(ax), asr2(ay))) begin
              kind_score[whole] = score;
              kind_x[whole] = dx;
              kind_y[whole] = dy;
            end
            if (flat_best < 0 ||
                better(flat_score, dx, dy, flat_best, flat_x, flat_y, asr2(ax), asr2(ay))) begin
              flat_best = flat_score;
              flat_x = dx;
              flat_y = dy;
            end
          end
          if (ungated_best < 0 ||
              better(score, dx, dy, ungated_best, ungated_x, ungated_y, asr2(ax), asr2(ay))) begin
            ungated_best = score;
            ungated_x = dx;
            ungated_y = dy;
          end
        end
      end

      // best of the two kinds, the other one the alternate
      best_whole = kind_score[0] < 0 || better(kind_score[1], kind_x[1], kind_y[1], kind_score[0],
                                               kind_x[0], kind_y[0], asr2(ax), asr2(ay));
      cbx  = kind_x[best_whole];
      cby  = kind_y[best_whole];
      if (kind_score[!best_whole] >= 0) begin
        expect_alternate[ctu][r] = '{1, kind_x[!best_whole], kind_y[!best_whole]};
      end
      if (ungated_x != cbx || ungated_y != cby) gate_decides++;
      if (flat_x != cbx || flat_y != cby) weight_decides++;
      if (!best_whole) partial_wins++;

      expect_coarse[ctu][r] = '{cbx, cby};

      // predictors
      px[0] = 4 * cbx;
      py[0] = 4 * cby;
      // spatial candidates A1, B0, B1, B2 (A0 is never available)
      spatial_ok[0] = cx > 0;
      spatial_ok[1] = cy > 0 && w == 64 && cx + 1 < pic_cols;
      spatial_ok[2] = cy > 0;
      spatial_ok[3] = cx > 0 && cy > 0;
      if (spatial_ok[0]) begin
        spatial_x[0] = expect_part[ctu-1][r][PART_BASE_8+block_z(7, (h-1)/8)].mvx;
        spatial_y[0] = expect_part[ctu-1][r][PART_BASE_8+block_z(7, (h-1)/8)].mvy;
      end
      if (spatial_ok[1]) begin
        spatial_x[1] = expect_part[ctu-pic_cols+1][r][PART_BASE_8+block_z(0, 7)].mvx;
        spatial_y[1] = expect_part[ctu-pic_cols+1][r][PART_BASE_8+block_z(0, 7)].mvy;
      end
      if (spatial_ok[2]) begin
        spatial_x[2] = expect_part[ctu-pic_cols][r][PART_BASE_8+block_z((w-1)/8, 7)].mvx;
        spatial_y[2] = expect_part[ctu-pic_cols][r][PART_BASE_8+block_z((w-1)/8, 7)].mvy;
      end
      if (spatial_ok[3]) begin
        spatial_x[3] = expect_part[ctu-pic_cols-1][r][PART_BASE_8+block_z(7, 7)].mvx;
        spatial_y[3] = expect_part[ctu-pic_cols-1][r][PART_BASE_8+block_z(7, 7)].mvy;
      end

      // fill list: the available candidates, the alternate, then (0, 0) twice
      filled = 0;
      for (int c = 0; c < 4; c++) begin
        if (spatial_ok[c]) begin
          fill_x[filled] = spatial_x[c];
          fill_y[filled] = spatial_y[c];
          filled++;
        end
      end
      if (expect_alternate[ctu][r][0] != 0) begin
        fill_x[filled] = 4 * expect_alternate[ctu][r][1];
        fill_y[filled] = 4 * expect_alternate[ctu][r][2];
        filled++;
      end
      for (int k = 0; k < 2; k++) begin
        fill_x[filled] = 0;
        fill_y[filled] = 0;
        filled++;
      end

      // P1 the first of the fill list, P2 the co-located centre or the second
      px[1] = fill_x[0];
      py[1] = fill_y[0];
      px[2] = fill_x[1];
      py[2] = fill_y[1];
      if (cur.colmv_use) begin
        px[2] = colmv_field[ctu][r][centre][0];
        py[2] = colmv_field[ctu][r][centre][1];
      end
      for (int p = 0; p < 3; p++) begin
        px[p] = clamp(px[p], -cur.range_x, cur.range_x);
        py[p] = clamp(py[p], -cur.range_y, cur.range_y);
      end

      // refinement over the searched set
      for (int p = 0; p < 3; p++) begin
        bit skip;
        skip = 1'b0;
        for (int q = 0; q < p; q++) begin
          if (px[q] == px[p] && py[q] == py[p]) skip = 1'b1;
        end
        if (skip) continue;
        for (int oy = -3; oy <= 3; oy++) begin
          for (int ox = -3; ox <= 3; ox++) begin
            int vx, vy;
            vx = px[p] + ox;
            vy = py[p] + oy;
            for (int by = 0; by < 8; by++) begin
              for (int bx = 0; bx < 8; bx++) begin
                sad8[by][bx] = 0;
                if (8 * bx < w && 8 * by < h) begin
                  for (int i = 0; i < 8; i++) begin
                    for (int j = 0; j < 8; j++) begin
                      sad8[by][bx] += abs_value(
                          source_sample(
                              cx, cy, 8 * by + i, 8 * bx + j
                          ) - luma(
                              r, x0 + 8 * bx + j + vx, y0 + 8 * by + i + vy)
                      );
                    end
                  end
                end
              end
            end
            for (int q = 0; q < PART_COUNT; q++) begin
              int sad;
              bit in_picture;
              sad = 0;
              in_picture = 1'b0;
              for (int by = part_rect[q][1]; by < part_rect[q][1] + part_rect[q][3]; by++) begin
                for (int bx = part_rect[q][0]; bx < part_rect[q][0] + part_rect[q][2]; bx++) begin
                  if (8 * bx < w && 8 * by < h) begin
                    in_picture = 1'b1;
                    sad += sad8[by][bx];
                  end
                end
              end
              if (in_picture && (!expect_part[ctu][r][q].valid || better(
                      sad,
                      vx,
                      vy,
                      expect_part[ctu][r][q].sad,
                      expect_part[ctu][r][q].mvx,
                      expect_part[ctu][r][q].mvy,
                      ax,
                      ay
                  ))) begin
                expect_part[ctu][r][q] = '{valid: 1'b1, mvx: vx, mvy: vy, sad: sad};
              end
            end
          end
        end
      end

      // the directed case must leave CTU 4's true vector to the co-located predictor alone
      if (cur.pattern == 5 && ctu == 4) begin
        bit isolated;
        isolated = spatial_ok[0] && spatial_ok[1] &&
            (spatial_x[0] != spatial_x[1] || spatial_y[0] != spatial_y[1]) &&
            expect_part[ctu][r][PART_BASE_64].mvx == COLOCATED_MOTION[4][0] &&
            expect_part[ctu][r][PART_BASE_64].mvy == COLOCATED_MOTION[4][1];
        for (int p = 0; p < 2; p++) begin
          if (abs_value(px[p] - COLOCATED_MOTION[4][0]) <= 3 &&
              abs_value(py[p] - COLOCATED_MOTION[4][1]) <= 3) begin
            isolated = 1'b0;
          end
        end
        if (abs_value(spatial_x[1] - COLOCATED_MOTION[4][0]) <= 3 &&
            abs_value(spatial_y[1] - COLOCATED_MOTION[4][1]) <= 3) begin
          isolated = 1'b0;
        end
        if (!isolated) begin
          $display("ERROR %s: CTU 4 does not isolate the co-located predictor", cur.name);
          errors++;
        end
      end
    end
  endtask

  // expected neighbour entry
  function automatic mv_t expect_neighbour(int ctu, int r, int bx, int by, bit available);
    mv_t value;
    value = '0;
    if (available && cur.ref_use[r]) begin
      value.valid = 1'b1;
      value.mvx   = mv_component_t'(expect_part[ctu][r][PART_BASE_8+block_z(bx, by)].mvx);
      value.mvy   = mv_component_t'(expect_part[ctu][r][PART_BASE_8+block_z(bx, by)].mvy);
    end
    return value;
  endfunction

  // pictures of a case
  task automatic make_pictures();
    int motion_x[CTU_MAX];
    int motion_y[CTU_MAX];
    int noise[PIC_H_MAX][PIC_W_MAX];
    seed_state = cur.seed;
    for (int k = 0; k < CTU_MAX; k++) begin
      motion_x[k] = next_random(2 * cur.range_x + 9) - cur.range_x - 4;
      motion_y[k] = next_random(2 * cur.range_y + 9) - cur.range_y - 4;
    end
    // CTU 4 moves far from its left and above-right neighbours and from its anchor
    if (cur.pattern == 5) begin
      for (int k = 0; k < 6; k++) begin
        motion_x[k] = COLOCATED_MOTION[k][0];
        motion_y[k] = COLOCATED_MOTION[k][1];
      end
    end
    for (int r = 0; r < 2; r++) begin
      for (int y = 0; y < PIC_H_MAX; y++) begin
        for (int x = 0; x < PIC_W_MAX; x++) begin
          noise[y][x] = next_random(1024);
        end
      end
      for (int y = 0; y < cur.height; y++) begin
        for (int x = 0; x < cur.width; x++) begin
          int value;
          case (cur.pattern)
            1: value = 512;
            2: value = (x < 100 + 3 * r) ? 200 : 800;
            3: value = ((x / 16 + y / 16) % 2 == 0) ? 300 : ((y > cur.height / 2) ? 301 : 700);
            4: value = noise[0][(x+y)%PIC_W_MAX];
            9: value = noise[y][x];
            // sample pairs that sum to 1024, so every decimated sample is 512
            5: value = (x % 2 == 0) ? 512 + (noise[y][x/2] - 512) * 3 / 4 :
                                      512 - (noise[y][x/2] - 512) * 3 / 4;
            // texture that repeats every 8 samples, so the decimated plane repeats every 2
            7: value = 200 + noise[y%8][x%8] * 600 / 1024;
            // The plane right of u = 16 is the source's right CTU raised by 17 (25 on one
            // sample, 8 on the last column), so that CTU's whole SAD of 2,040 and the SAD of
            // 128 on its one-column window at dx = 7 score 1,044,480 and 1,048,576. The
            // second reference raises the last column by 4 only, and that window of 16
            // samples wins.
            8: begin
              if (x < 64) begin
                value = 100 + noise[y/4][x/4] * 800 / 1024;
              end else begin
                value = tie_block(y / 4, x / 4 - 16) +
                    ((x / 4 == 23) ? 8 - 4 * r : ((x / 4 == 16 && y < 4) ? 25 : 17));
              end
            end
            default: begin
              value = 0;
              for (int a = -2; a <= 2; a++) begin
                for (int b = -2; b <= 2; b++) begin
                  value += noise[clamp(y+a, 0, PIC_H_MAX-1)][clamp(x+b, 0, PIC_W_MAX-1)];
                end
              end
              value = value / 25;
              value = clamp((value - 512) * 4 + 512, 0, 1023);
              // flat bands along the left and right edges
              if (cur.pattern == 6 && (x < 32 || x >= cur.width - 32)) value = 512;
            end
          endcase
          reference_picture[r][y][x] = value;
        end
      end
    end
    for (int y = 0; y < cur.height; y++) begin
      for (int x = 0; x < cur.width; x++) begin
        int k;
        k = (y / 64) * pic_cols + x / 64;
        case (cur.pattern)
          1: source_picture[y][x] = next_random(1024);
          2: source_picture[y][x] = (x < 96) ? 200 : 800;
          4: source_picture[y][x] = luma(0, x + 1, y + 1);
          // Each edge CTU is half texture and, on its inner half, as flat as the reference's
          // edge band, so only partial windows flatter than the tile match that half.
          6: begin
            if (x < 32) begin
              source_picture[y][x] = luma(0, x + 64, y);
            end else if (x >= cur.width - 32) begin
              source_picture[y][x] = luma(0, x - 64, y);
            end else if (x < 64 || x >= cur.width - 64) begin
              source_picture[y][x] = 512;
            end else begin
              source_picture[y][x] =
                  clamp(luma(0, x + motion_x[k], y + motion_y[k]) + next_random(9) - 4, 0, 1023);
            end
          end
          // Decimated noise of -8 to 8 on every sample and an offset on the outer decimated
          // column, 8 on the left and 40 on the right, which a partial window two columns in
          // leaves out. The whole window wins on the left, the partial one on the right.
          7: source_picture[y][x] = luma(0, x, y) + noise[y/4][x/4] % 17 - 8 +
              ((x < 4) ? 8 : 0) + ((x >= cur.width - 4) ? 40 : 0);
          8: source_picture[y][x] = (x < 64) ? next_random(1024) : tie_block(y / 4, x / 4 - 16);
          9: source_picture[y][x] = luma(0, x + MOVED_UP[0], y + MOVED_UP[1]);
          default:
          source_picture[y][x] =
              clamp(luma(0, x + motion_x[k], y + motion_y[k]) + next_random(9) - 4, 0, 1023);
        endcase
      end
    end
    for (int r = 0; r < 2; r++) begin
      for (int v = 0; v < cur.height / 4; v++) begin
        for (int u = 0; u < cur.width / 4; u++) begin
          int sum;
          sum = 8;
          for (int a = 0; a < 4; a++) begin
            for (int b = 0; b < 4; b++) begin
              sum += reference_picture[r][4*v+a][4*u+b];
            end
          end
          reference_dec[r][v][u] = sum >> 4;
        end
      end
    end
    for (int k = 0; k < CTU_MAX; k++) begin
      for (int r = 0; r < 2; r++) begin
        for (int b = 0; b < 64; b++) begin
          colmv_field[k][r][b][0] = clamp(
              motion_x[k] + next_random(9) - 4 + ((next_random(8) == 0) ? 900 : 0), -512, 511);
          colmv_field[k][r][b][1] = clamp(motion_y[k] + next_random(9) - 4, -512, 511);
          if (cur.pattern == 5) begin
            colmv_field[k][r][b][0] = motion_x[k] + next_random(5) - 2;
            colmv_field[k][r][b][1] = motion_y[k] + next_random(5) - 2;
          end
        end
      end
    end
  endtask

  // source buffer model, three entries in token order
  // The models answer from clocked blocks because a combinational block that reads the
  // picture arrays makes the compiled simulation watch every array element.
  int entry_ctu[SRC_ENTRY_COUNT];
  int entries_held;
  logic [SRC_READ_LATENCY-2:0] source_pipe_valid;
  int source_pipe_ctu[SRC_READ_LATENCY-1];
  int source_pipe_row[SRC_READ_LATENCY-1];

  always @(posedge clk) begin
    int ctu;
    int row;
    ctu = source_pipe_ctu[SRC_READ_LATENCY-2];
    row = source_pipe_row[SRC_READ_LATENCY-2];
    for (int j = 0; j < CTU_SIZE; j++) begin
      sf_me_rd_samples[j] <= source_pipe_valid[SRC_READ_LATENCY-2] ?
          SAMPLE_W'(source_sample(ctu % pic_cols, ctu / pic_cols, row, j)) : '1;
    end
    source_pipe_valid[0] <= me_sf_rd_en;
    source_pipe_ctu[0]   <= entry_ctu[me_sf_rd_entry];
    source_pipe_row[0]   <= int'(me_sf_rd_row);
    for (int s = 1; s < SRC_READ_LATENCY - 1; s++) begin
      source_pipe_valid[s] <= source_pipe_valid[s-1];
      source_pipe_ctu[s]   <= source_pipe_ctu[s-1];
      source_pipe_row[s]   <= source_pipe_row[s-1];
    end
  end

  // window model
  logic [WIN_FULL_LATENCY-2:0] full_pipe_valid;
  win_full_req_t full_pipe_req[WIN_FULL_LATENCY-1];
  logic [WIN_DEC_LATENCY-2:0] dec_pipe_valid;
  win_dec_req_t dec_pipe_req[WIN_DEC_LATENCY-1];
  int head_ctu;
  int head_age;
  int ready_delay[5];
  bit full_hold_random = 1'b0;
  int full_held = 0;
  bit dec_hold_random = 1'b0;
  int dec_held = 0;

  // The window's decimated hold rises only after 271 cycles of reads on one reference,
  // so the coarse search must never read one reference longer than 270 cycles in a row.
  localparam int DEC_RUN_LIMIT = 270;
  int dec_run = 0;
  int dec_run_max = 0;
  bit dec_run_ref = 1'b0;

  always @(posedge clk) begin
    win_full_req_t request;
    win_dec_req_t  column;
    request = full_pipe_req[WIN_FULL_LATENCY-2];
    column  = dec_pipe_req[WIN_DEC_LATENCY-2];
    for (int k = 0; k < FULL_ROW_SAMPLES; k++) begin
      win_me_full_row[k] <= full_pipe_valid[WIN_FULL_LATENCY-2] ?
          SAMPLE_W'(luma(int'(request.ref_sel), int'(request.x) + k, int'(request.y))) : '1;
    end
    // rows below the resident three tile rows come back as junk, as the ring may hold them
    for (int k = 0; k < DEC_COLUMN_SAMPLES; k++) begin
      if (!dec_pipe_valid[WIN_DEC_LATENCY-2]) begin
        win_me_dec_column[k] <= '1;
      end else if (clamp(
              int'(column.y) + k, 0, cur.height / 4 - 1
          ) > 16 * (head_ctu / pic_cols) + 31) begin
        win_me_dec_column[k] <= SAMPLE_W'(997 * k + 311);
      end else begin
        win_me_dec_column[k] <=
            SAMPLE_W'(dec_sample(int'(column.ref_sel), int'(column.x), int'(column.y) + k));
      end
    end
    // The random holds draw from their own generator, so the other cases keep their timing.
    win_me_full_req_ready <= !full_hold_random || ($urandom_range(0, 3) != 0);
    if (me_win_full_req_valid && !win_me_full_req_ready) begin
      full_held++;
    end
    full_pipe_valid[0] <= me_win_full_req_valid && win_me_full_req_ready;
    full_pipe_req[0] <= me_win_full_req;
    win_me_dec_req_ready <= !dec_hold_random || ($urandom_range(0, 3) != 0);
    if (me_win_dec_req_valid && !win_me_dec_req_ready) begin
      dec_held++;
    end
    dec_pipe_valid[0] <= me_win_dec_req_valid && win_me_dec_req_ready;
    if (me_win_dec_req_valid && win_me_dec_req_ready) begin
      dec_run = (dec_run > 0 && dec_run_ref == me_win_dec_req.ref_sel) ? dec_run + 1 : 1;
      dec_run_ref = me_win_dec_req.ref_sel;
      if (dec_run > dec_run_max) dec_run_max = dec_run;
    end else begin
      dec_run = 0;
    end
    dec_pipe_req[0] <= me_win_dec_req;
    for (int s = 1; s < WIN_FULL_LATENCY - 1; s++) begin
      full_pipe_valid[s] <= full_pipe_valid[s-1];
      full_pipe_req[s]   <= full_pipe_req[s-1];
    end
    for (int s = 1; s < WIN_DEC_LATENCY - 1; s++) begin
      dec_pipe_valid[s] <= dec_pipe_valid[s-1];
      dec_pipe_req[s]   <= dec_pipe_req[s-1];
    end
  end

  // ready bits of the head CTU, raised after random delays
  always @(posedge clk) begin
    int age;
    if (rst_n && me_win_ctu_done) begin
      head_ctu++;
      for (int k = 0; k < 5; k++) begin
        ready_delay[k] = cur.ready_delay ? next_random(300) : 0;
      end
    end
    if (!rst_n || me_win_ctu_done) begin
      age = 0;
    end else begin
      age = head_age + 1;
    end
    head_age <= age;
    win_me_coarse_ready[0] <= age >= ready_delay[0];
    win_me_coarse_ready[1] <= age >= ready_delay[1];
    win_me_fine_ready[0] <= age >= ready_delay[2];
    win_me_fine_ready[1] <= age >= ready_delay[3];
    win_me_colmv_ready <= age >= ready_delay[4];
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 64; b++) begin
        if (age >= ready_delay[4] && cur.colmv_use && head_ctu < pic_ctus) begin
          win_me_colmv[r][b] <= '{
              valid: 1'b1,
              mvx: mv_component_t'(colmv_field[head_ctu][r][b][0]),
              mvy: mv_component_t'(colmv_field[head_ctu][r][b][1])
          };
        end else if (age >= ready_delay[4]) begin
          win_me_colmv[r][b] <= '0;
        end else begin
          win_me_colmv[r][b] <= '1;
        end
      end
    end
  end

  // read rules of the window
  always @(posedge clk) begin
    if (rst_n && me_win_dec_req_valid && !win_me_coarse_ready[me_win_dec_req.ref_sel]) begin
      $display("ERROR decimated read of ref %0d before coarse ready", me_win_dec_req.ref_sel);
      errors++;
    end
    if (rst_n && me_win_full_req_valid && !win_me_fine_ready[me_win_full_req.ref_sel]) begin
      $display("ERROR full read of ref %0d before fine ready", me_win_full_req.ref_sel);
      errors++;
    end
    if (rst_n && (me_win_dec_req_valid && !cur.ref_use[me_win_dec_req.ref_sel] ||
                  me_win_full_req_valid && !cur.ref_use[me_win_full_req.ref_sel])) begin
      $display("ERROR read of a reference that is not searched");
      errors++;
    end
  end

  // result checker
  int results_seen;
  int coarse_seen;
  int alternates_seen;
  int dones_seen;
  int releases_seen;
  int done_cycle[CTU_MAX];
  int cycle_count;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst_n && me_win_ctu_done) begin
      done_cycle[dones_seen] = cycle_count;
      dones_seen++;
    end
    if (rst_n && me_sf_release) begin
      releases_seen++;
      entries_held--;
    end
  end

  // classifier model: a CTU is opened, its store words are collected, and the result is
  // put together as the classifier's read port returns it
  motion_open_t opened_head;
  result_half_t store_half[2][RESULT_WORDS];
  bit store_written[2][RESULT_WORDS];
  bit ctu_open;

  always @(posedge clk) begin
    if (rst_n && me_tc_open_valid && tc_me_open_ready) begin
      opened_head = me_tc_open;
      ctu_open = 1'b1;
      for (int r = 0; r < 2; r++) begin
        for (int w = 0; w < RESULT_WORDS; w++) begin
          store_written[r][w] = 1'b0;
        end
      end
    end
    if (rst_n && me_tc_write_valid) begin
      if (!ctu_open) begin
        compare("write with no CTU open", 0, 1);
      end
      for (int r = 0; r < 2; r++) begin
        if (me_tc_write.half[r]) begin
          store_half[r][me_tc_write.word] = me_tc_write.data[r];
          store_written[r][me_tc_write.word] = 1'b1;
        end
      end
      if (me_tc_write.last) begin
        check_result(results_seen, assemble_result());
        results_seen++;
        ctu_open = 1'b0;
      end
    end
    // ready only while no CTU is open, as in the classifier
    tc_me_open_ready <= (!cur.result_stall || (next_random(4) != 0)) && !ctu_open;
  end

  function automatic motion_result_t assemble_result();
    motion_result_t result;
    result = '0;
    result.tag = opened_head.head.tag;
    result.searched = opened_head.head.searched;
    result.anchor = opened_head.head.anchor;
    result.nbr = opened_head.nbr;
    result.colmv0 = opened_head.colmv0;
    for (int r = 0; r < 2; r++) begin
      if (result.searched[r]) begin
        for (int w = 0; w < 37; w++) begin
          compare($sformatf("ref %0d word %0d written", r, w), int'(store_written[r][w]), 1);
        end
        for (int w = 0; w < 21; w++) begin
          for (int u = 0; u < 5; u++) begin
            result.part[r][5*w+u] = store_half[r][w][u];
          end
        end
        for (int q = 0; q < 16; q++) begin
          for (int p = 0; p < 4; p++) begin
            result.part[r][PART_BASE_8+block_z(4*(q%2)+p, q/2)] = store_half[r][21+q][p];
          end
        end
      end
    end
    for (int pair = 0; pair < 8; pair++) begin
      compare($sformatf("tile word %0d written", pair),
              int'(store_written[0][37+pair] && store_written[1][37+pair]), 1);
      result.dec_tile[2*pair] = (DEC_TILE * SAMPLE_W)'(store_half[0][37+pair]);
      result.dec_tile[2*pair+1] = (DEC_TILE * SAMPLE_W)'(store_half[1][37+pair]);
    end
    return result;
  endfunction

  // coarse best of every search, taken inside the unit because the refinement can hide a miss
  always @(posedge clk) begin
    if (rst_n && dut.coarse_done) begin
      int ctu;
      int r;
      ctu = int'(dut.ctu_q.tag.index);
      r   = int'(dut.coarse_done_ref);
      compare($sformatf("ref %0d coarse x", r), int'(dut.coarse_best_x), expect_coarse[ctu][r][0],
              ctu);
      compare($sformatf("ref %0d coarse y", r), int'(dut.coarse_best_y), expect_coarse[ctu][r][1],
              ctu);
      if ((int'(dut.coarse_best_x) != expect_coarse[ctu][r][0] ||
           int'(dut.coarse_best_y) != expect_coarse[ctu][r][1]) && case_errors <= 10) begin
        $display("  ref %0d coarse best (%0d, %0d) score %0d, model (%0d, %0d) score %0d", r,
                 int'(dut.coarse_best_x), int'(dut.coarse_best_y),
                 coarse_score(ctu, r, int'(dut.coarse_best_x), int'(dut.coarse_best_y)),
                 expect_coarse[ctu][r][0], expect_coarse[ctu][r][1],
                 coarse_score(ctu, r, expect_coarse[ctu][r][0], expect_coarse[ctu][r][1]));
      end
      compare($sformatf("ref %0d alternate valid", r), int'(dut.coarse_alternate_valid),
              expect_alternate[ctu][r][0], ctu);
      if (dut.coarse_alternate_valid && expect_alternate[ctu][r][0] != 0) begin
        compare($sformatf("ref %0d alternate x", r), int'(dut.coarse_alternate_x),
                expect_alternate[ctu][r][1], ctu);
        compare($sformatf("ref %0d alternate y", r), int'(dut.coarse_alternate_y),
                expect_alternate[ctu][r][2], ctu);
      end
      if (expect_alternate[ctu][r][0] != 0) alternates_seen++;
      coarse_seen++;
    end
  end

  function automatic void compare(string what, int got, int want, int ctu = -1);
    checks++;
    if (got != want) begin
      errors++;
      case_errors++;
      if (case_errors <= 10) begin
        $display("ERROR %s ctu %0d: %s got %0d expected %0d", cur.name,
                 (ctu < 0) ? results_seen : ctu, what, got, want);
      end
    end
  endfunction

  task automatic check_result(int ctu, motion_result_t result);
    int cx, cy, w, h;
    cx = ctu % pic_cols;
    cy = ctu / pic_cols;
    w  = (cur.width - 64 * cx < 64) ? cur.width - 64 * cx : 64;
    h  = (cur.height - 64 * cy < 64) ? cur.height - 64 * cy : 64;
    compare("tag index", int'(result.tag.index), ctu);
    compare("tag cx", int'(result.tag.cx), cx);
    compare("searched", int'(result.searched), int'(cur.ref_use));
    for (int r = 0; r < 2; r++) begin
      compare($sformatf("anchor %0d x", r), int'(result.anchor[r].mvx),
              expect_anchor[ctu][r][0]);
      compare($sformatf("anchor %0d y", r), int'(result.anchor[r].mvy),
              expect_anchor[ctu][r][1]);
      for (int p = 0; p < PART_COUNT; p++) begin
        compare($sformatf("ref %0d part %0d valid", r, p), int'(result.part[r][p].valid),
                int'(expect_part[ctu][r][p].valid));
        if (expect_part[ctu][r][p].valid) begin
          compare($sformatf("ref %0d part %0d sad", r, p), int'(result.part[r][p].sad),
                  expect_part[ctu][r][p].sad);
          compare($sformatf("ref %0d part %0d mvx", r, p), int'(result.part[r][p].mvx),
                  expect_part[ctu][r][p].mvx);
          compare($sformatf("ref %0d part %0d mvy", r, p), int'(result.part[r][p].mvy),
                  expect_part[ctu][r][p].mvy);
        end
      end
      for (int b = 0; b < 8; b++) begin
        check_neighbour($sformatf("left %0d %0d", r, b), result.nbr.left[r][b],
                        expect_neighbour(ctu - 1, r, 7, b, cx > 0 && 8 * b < h));
        check_neighbour($sformatf("above %0d %0d", r, b), result.nbr.above[r][b],
                        expect_neighbour(ctu - pic_cols, r, b, 7, cy > 0 && 8 * b < w));
      end
      check_neighbour($sformatf("above left %0d", r), result.nbr.above_left[r],
                      expect_neighbour(ctu - pic_cols - 1, r, 7, 7, cx > 0 && cy > 0));
      check_neighbour($sformatf("above right %0d", r), result.nbr.above_right[r],
                      expect_neighbour(ctu - pic_cols + 1, r, 0, 7, cy > 0 && cx + 1 < pic_cols));
    end
    for (int b = 0; b < 64; b++) begin
      compare($sformatf("colmv0 %0d valid", b), int'(result.colmv0[b].valid),
              int'(cur.colmv_use));
      if (cur.colmv_use) begin
        compare($sformatf("colmv0 %0d x", b), int'(result.colmv0[b].mvx),
                colmv_field[ctu][0][b][0]);
        compare($sformatf("colmv0 %0d y", b), int'(result.colmv0[b].mvy),
                colmv_field[ctu][0][b][1]);
      end
    end
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) begin
        compare("dec tile", int'(result.dec_tile[i][j]), dec_tile_sample(cx, cy, i, j));
      end
    end
  endtask

  task automatic check_neighbour(string what, mv_t got, mv_t want);
    compare({what, " valid"}, int'(got.valid), int'(want.valid));
    if (want.valid) begin
      compare({what, " x"}, int'(got.mvx), int'(want.mvx));
      compare({what, " y"}, int'(got.mvy), int'(want.mvy));
    end
  endtask


  // one picture through the unit
  task automatic run_case(case_t test, int slot);
    int sent;
    int base_results;
    int start_cycle;
    int interval_sum;
    int interval_max;
    cur = test;
    pic_cols = (cur.width + 63) / 64;
    pic_rows = (cur.height + 63) / 64;
    pic_ctus = pic_cols * pic_rows;
    make_pictures();
    gate_decides = 0;
    weight_decides = 0;
    partial_wins = 0;
    for (int k = 0; k < pic_ctus; k++) begin
      model_ctu(k);
    end
    if (cur.pattern == 6 && gate_decides == 0) begin
      $display("ERROR %s: the activity gate decides no coarse search", cur.name);
      errors++;
    end
    // right CTU: a near tie on the first reference, the one-column window on the second
    if (cur.pattern == 8 && (expect_coarse[1][0][0] != 0 || expect_coarse[1][1][0] != 7 ||
                             coarse_score(1, 0, 7, 0) < 0 ||
                             100 * (coarse_score(1, 0, 7, 0) - coarse_score(1, 0, 0, 0)) >=
                             coarse_score(1, 0, 7, 0))) begin
      $display("ERROR %s: no near tie of the whole and the one-column window", cur.name);
      errors++;
    end
    // first CTU: the coarse best misses the window moved up, and only the alternate reaches it
    if (cur.pattern == 9 && (!expect_alternate[0][0][0] ||
                             abs_value(4 * expect_coarse[0][0][0] - MOVED_UP[0]) <= 3 &&
                             abs_value(4 * expect_coarse[0][0][1] - MOVED_UP[1]) <= 3 ||
                             abs_value(4 * expect_alternate[0][0][1] - MOVED_UP[0]) > 3 ||
                             abs_value(4 * expect_alternate[0][0][2] - MOVED_UP[1]) > 3 ||
                             expect_part[0][0][PART_BASE_64].mvx != MOVED_UP[0] ||
                             expect_part[0][0][PART_BASE_64].mvy != MOVED_UP[1])) begin
      $display("ERROR %s: CTU 0 does not need the alternate", cur.name);
      errors++;
    end
    if (cur.pattern == 7 && (weight_decides == 0 || partial_wins == 0)) begin
      $display("ERROR %s: the partial weight decides %0d coarse searches, partial wins %0d",
               cur.name, weight_decides, partial_wins);
      errors++;
    end
    job_slot_cfg[slot] = '0;
    job_slot_cfg[slot].cfg.width = PIC_DIM_W'(cur.width);
    job_slot_cfg[slot].cfg.height = PIC_DIM_W'(cur.height);
    job_slot_cfg[slot].cfg.range_x = RANGE_X_W'(cur.range_x);
    job_slot_cfg[slot].cfg.range_y = RANGE_Y_W'(cur.range_y);
    job_slot_cfg[slot].ref_use = cur.ref_use;
    job_slot_cfg[slot].colmv_use = cur.colmv_use;
    job_slot_cfg[slot].ctu_cols = CTU_COORD_W'(pic_cols);
    job_slot_cfg[slot].ctu_rows = CTU_COORD_W'(pic_rows);
    job_slot_cfg[slot].ctu_count = CTU_COUNT_W'(pic_ctus);
    results_seen = 0;
    coarse_seen = 0;
    alternates_seen = 0;
    case_errors = 0;
    dones_seen = 0;
    releases_seen = 0;
    head_ctu = 0;
    start_cycle = cycle_count;
    sent = 0;
    while (results_seen < pic_ctus) begin
      @(negedge clk);
      if (cycle_count - start_cycle > WATCHDOG_CYCLES) begin
        $display("ERROR %s: watchdog after %0d cycles", cur.name, WATCHDOG_CYCLES);
        errors++;
        break;
      end
      if (!sf_me_token_valid && sent < pic_ctus && entries_held < SRC_ENTRY_COUNT) begin
        int cx, cy;
        cx = sent % pic_cols;
        cy = sent / pic_cols;
        sf_me_token.tag.slot = SLOT_W'(slot);
        sf_me_token.tag.index = CTU_INDEX_W'(sent);
        sf_me_token.tag.cx = CTU_COORD_W'(cx);
        sf_me_token.tag.cy = CTU_COORD_W'(cy);
        sf_me_token.tag.width_in = IN_CTU_W'((cur.width - 64 * cx < 64) ? cur.width - 64 * cx : 64);
        sf_me_token.tag.height_in = IN_CTU_W'((cur.height - 64 * cy < 64) ? cur.height - 64 * cy : 64);
        sf_me_token.entry = SRC_ENTRY_W'(sent % SRC_ENTRY_COUNT);
        for (int i = 0; i < 16; i++) begin
          for (int j = 0; j < 16; j++) begin
            sf_me_token.dec_tile[i][j] = SAMPLE_W'(dec_tile_sample(cx, cy, i, j));
          end
        end
        entry_ctu[sent%SRC_ENTRY_COUNT] = sent;
        entries_held++;
        sent++;
        sf_me_token_valid = 1'b1;
      end
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    compare("ctu done pulses", dones_seen, pic_ctus);
    compare("source releases", releases_seen, pic_ctus);
    compare("coarse searches", coarse_seen,
            pic_ctus * (int'(cur.ref_use[0]) + int'(cur.ref_use[1])));
    interval_sum = 0;
    interval_max = 0;
    for (int k = 1; k < pic_ctus; k++) begin
      interval_sum += done_cycle[k] - done_cycle[k-1];
      if (done_cycle[k] - done_cycle[k-1] > interval_max) begin
        interval_max = done_cycle[k] - done_cycle[k-1];
      end
    end
    $display(
        "case %-14s %0dx%0d range %0dx%0d refs %b colmv %0d: %0d CTUs, cycles per CTU mean %0d max %0d",
        cur.name, cur.width, cur.height, cur.range_x, cur.range_y, cur.ref_use, cur.colmv_use,
        pic_ctus, (pic_ctus > 1) ? interval_sum / (pic_ctus - 1) : 0, interval_max);
    $display("  coarse: %0d partial winners, gate decides %0d, partial weight decides %0d",
             partial_wins, gate_decides, weight_decides);
    $display("  coarse: %0d alternates", alternates_seen);
    if (case_errors != 0) begin
      $display("case %s: %0d errors", cur.name, case_errors);
    end
    if (cur.name == "full_range" && interval_sum / (pic_ctus - 1) > FULL_RANGE_CYCLES) begin
      $display("ERROR %s: cycles per CTU mean %0d, limit %0d", cur.name,
               interval_sum / (pic_ctus - 1), FULL_RANGE_CYCLES);
      errors++;
    end
  endtask

  // token handshake, valid held until taken
  always @(posedge clk) begin
    if (sf_me_token_valid && sf_me_token_ready) begin
      sf_me_token_valid <= 1'b0;
    end
  end

  logic [8:0] table_count;
  logic table_whole;
  logic [14:0] table_weight;

  fme_motion_coarse_weight u_weight_table (
      .weight_count(table_count),
      .weight_whole(table_whole),
      .weight_value(table_weight)
  );

  initial begin
    case_t cases[$];
    errors = 0;
    checks = 0;
    cycle_count = 0;
    entries_held = 0;
    sf_me_token_valid = 1'b0;
    sf_me_token = '0;
    job_slot_cfg = '0;
    job_slot_state = '0;
    cur = '{
        name: "reset",
        width: 64,
        height: 64,
        range_x: 0,
        range_y: 0,
        ref_use: 0,
        colmv_use: 0,
        pattern: 0,
        seed: 1,
        result_stall: 0,
        ready_delay: 0
    };
    for (int k = 0; k < 5; k++) ready_delay[k] = 0;
    build_part_rects();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    cases.push_back('{"full_range", 192, 128, 128, 64, 2'b11, 1, 0, 11, 0, 0});
    cases.push_back('{"flat_ties", 192, 128, 16, 8, 2'b11, 0, 1, 12, 1, 1});
    cases.push_back('{"edge_ties", 192, 128, 24, 12, 2'b11, 1, 2, 13, 0, 1});
    cases.push_back('{"plateau_ties", 128, 128, 16, 8, 2'b11, 0, 3, 14, 1, 0});
    cases.push_back('{"diagonal_ties", 64, 192, 16, 8, 2'b11, 0, 4, 22, 0, 0});
    cases.push_back('{"above_left", 192, 192, 20, 12, 2'b11, 0, 0, 15, 1, 1});
    cases.push_back('{"height_120", 192, 120, 32, 16, 2'b11, 1, 0, 16, 0, 1});
    cases.push_back('{"ragged_edges", 200, 136, 40, 20, 2'b11, 1, 0, 17, 1, 1});
    cases.push_back('{"refs_1", 192, 128, 16, 12, 2'b01, 1, 0, 18, 0, 0});
    cases.push_back('{"no_reference", 192, 128, 16, 8, 2'b00, 0, 0, 19, 1, 1});
    cases.push_back('{"ref1_only", 128, 64, 8, 4, 2'b10, 1, 0, 20, 0, 1});
    cases.push_back('{"range_zero", 64, 64, 0, 0, 2'b11, 1, 0, 21, 0, 0});
    cases.push_back('{"range_y_36", 64, 64, 8, 36, 2'b01, 0, 0, 23, 0, 0});
    cases.push_back('{"narrow_x", 128, 120, 4, 20, 2'b01, 0, 0, 24, 0, 1});
    cases.push_back('{"bottom_row", 128, 64, 32, 28, 2'b11, 0, 0, 25, 1, 0});

    // coarse windows that reach outside the reference
    cases.push_back('{"edge_gate", 192, 64, 64, 8, 2'b11, 0, 6, 28, 0, 1});
    cases.push_back('{"edge_weight", 192, 128, 16, 8, 2'b11, 1, 7, 29, 1, 0});
    cases.push_back('{"edge_weight_tie", 96, 64, 28, 0, 2'b11, 0, 8, 39, 0, 0});
    cases.push_back('{"moved_up", 128, 64, 32, 16, 2'b01, 0, 9, 57, 0, 0});

    // passes that end short of four rows, narrow columns and the last row of the range
    for (int s = 0; s < 8; s++) begin
      case_t sweep_case;
      sweep_case = '{
          name: $sformatf("sweep_%0d", s),
          width: (s % 2 == 0) ? 64 : 128,
          height: (s % 2 == 0) ? 128 : 64,
          range_x: SWEEP_RANGE_X[s],
          range_y: SWEEP_RANGE_Y[s],
          ref_use: (s % 3 == 2) ? 2'b01 : 2'b11,
          colmv_use: s % 2 == 1,
          pattern: 0,
          seed: 30 + s,
          result_stall: s % 4 == 3,
          ready_delay: s % 3 == 1
      };
      cases.push_back(sweep_case);
    end

    for (int s = 0; s < 6; s++) begin
      case_t random_case;
      seed_state = 1000 + 7919 * s;
      for (int k = 0; k < 8; k++) begin
        void'(next_random(2));
      end
      random_case.name = $sformatf("random_%0d", s);
      random_case.width = 64 + 8 * next_random(25);
      random_case.height = 64 + 8 * next_random(17);
      random_case.range_x = 4 * next_random(9);
      random_case.range_y = 4 * next_random(5);
      random_case.ref_use = 2'(1 + next_random(300) / 100);
      random_case.colmv_use = next_random(2) == 1;
      random_case.pattern = (next_random(4) == 0) ? 3 : 0;
      random_case.seed = 2000 + s;
      random_case.result_stall = next_random(2) == 1;
      random_case.ready_delay = 1'b1;
      cases.push_back(random_case);
    end

    // random cases over the whole range
    for (int s = 0; s < 6; s++) begin
      case_t random_case;
      seed_state = 5000 + 7919 * s;
      random_case.name = $sformatf("random_range_%0d", s);
      random_case.width = 64 + 8 * next_random(9);
      random_case.height = 64 + 8 * next_random(9);
      random_case.range_x = 4 * next_random(33);
      random_case.range_y = 4 * next_random(17);
      random_case.ref_use = 2'(1 + next_random(300) / 100);
      random_case.colmv_use = next_random(2) == 1;
      random_case.pattern = 0;
      random_case.seed = 3000 + s;
      random_case.result_stall = next_random(2) == 1;
      random_case.ready_delay = next_random(2) == 1;
      cases.push_back(random_case);
    end

    // the longest run of decimated reads, nine passes of 30 columns with no turn between
    cases.push_back('{"longest_run", 128, 128, 28, 64, 2'b01, 0, 0, 26, 0, 0});

    // The coarse search ties everywhere and the true vector of CTU 4 lies only near its
    // co-located vector, while its left and above-right candidates are both available and
    // differ, so only a co-located P2 finds it.
    cases.push_back('{"colocated_only", 192, 128, 64, 32, 2'b01, 1, 5, 27, 0, 0});

    for (int k = 0; k < cases.size(); k++) begin
      run_case(cases[k], k % SLOT_COUNT);
    end
    if (full_held != 0) begin
      $display("ERROR full-resolution reads held %0d cycles with the hold off", full_held);
      errors++;
    end
    if (dec_held != 0) begin
      $display("ERROR decimated reads held %0d cycles with the hold off", dec_held);
      errors++;
    end
    $display("longest run of decimated reads on one reference: %0d cycles", dec_run_max);
    if (dec_run_max > DEC_RUN_LIMIT) begin
      $display("ERROR decimated reads ran %0d cycles, over %0d", dec_run_max, DEC_RUN_LIMIT);
      errors++;
    end

    // the window holds a quarter of the full-resolution reads
    full_hold_random = 1'b1;
    foreach (cases[k]) begin
      if (cases[k].name inside {"full_range", "ragged_edges", "bottom_row", "random_range_3"}) begin
        case_t held_case;
        held_case = cases[k];
        held_case.name = {"held_", cases[k].name};
        run_case(held_case, k % SLOT_COUNT);
      end
    end
    $display("full-resolution reads held: %0d cycles", full_held);
    if (full_held == 0) begin
      $display("ERROR no full-resolution read was held");
      errors++;
    end

    // the window holds a quarter of the decimated reads
    full_hold_random = 1'b0;
    dec_hold_random  = 1'b1;
    foreach (cases[k]) begin
      if (cases[k].name inside {"full_range", "ragged_edges", "bottom_row", "random_range_3"}) begin
        case_t held_case;
        held_case = cases[k];
        held_case.name = {"dec_held_", cases[k].name};
        run_case(held_case, k % SLOT_COUNT);
      end
    end
    $display("decimated reads held: %0d cycles", dec_held);
    if (dec_held == 0) begin
      $display("ERROR no decimated read was held");
      errors++;
    end

    // weight table at every count, beside the rule's own weights
    cur.name = "weight_table";
    case_errors = 0;
    for (int whole = 0; whole < 2; whole++) begin
      for (int count = 0; count < 512; count++) begin
        table_count = 9'(count);
        table_whole = whole[0];
        @(posedge clk);
        if (count >= (whole ? 4 : 16) && count <= 256) begin
          compare($sformatf("weight of %0d %s", count, whole ? "whole" : "partial"),
                  int'(table_weight), coarse_weight(count, whole[0]));
        end
      end
    end

    $display("tb_fme_motion ENGINES=%0d: %0d checks, %0d errors", ENGINES, checks, errors);
    if (errors != 0) begin
      $error("tb_fme_motion failed");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
