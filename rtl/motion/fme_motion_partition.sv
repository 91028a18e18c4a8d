module fme_motion_partition
  import fme_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 refine_partition_clear,
    input  logic          [PART_COUNT-1:0]                       refine_partition_clear_part,
    input  logic                                                 refine_partition_valid,
    input  logic          [           3:0]                       refine_partition_stripes,
    input  logic          [           3:0][3:0][BLOCK_SAD_W-1:0] refine_partition_sad,
    input  logic          [           1:0]                       refine_partition_band,
    input  logic          [           5:0]                       refine_partition_offset,
    input  mv_component_t                                        refine_partition_vector_x,
    input  mv_component_t                                        refine_partition_vector_y,
    input  mv_component_t                                        refine_partition_anchor_x,
    input  mv_component_t                                        refine_partition_anchor_y,
    input  logic          [           7:0]                       refine_partition_columns,
    input  logic          [           7:0]                       refine_partition_rows,
    output logic                                                 partition_refine_busy,
    output part_result_t  [PART_COUNT-1:0]                       partition_refine_part
);

  localparam int STRIPES = 4;
  localparam int TYPES = 5;
  localparam int STRIPE_SAD_W = BLOCK_SAD_W + 2;
  localparam int KEY_W = 43;

  typedef logic [STRIPE_SAD_W-1:0] stripe_sad_t;
  typedef logic [SAD_W-1:0] sad_t;

  // partial sums of one offset, kept while the bands of a predictor pass
  typedef struct packed {
    stripe_sad_t [STRIPES-1:0] even_band;
    stripe_sad_t [STRIPES-2:0] this_band;
    sad_t                      left;
    sad_t                      right;
    sad_t                      upper;
    sad_t                      lower;
  } partial_t;

  typedef struct packed {
    sad_t             sad;
    logic [KEY_W-1:0] rank;
    mv_component_t    mvx;
    mv_component_t    mvy;
  } tracker_t;

  // input stage
  logic          [           3:0][      3:0][ BLOCK_SAD_W-1:0] masked_sad;
  stripe_sad_t   [   STRIPES-1:0]                              stripe_sad;
  logic          [   STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] node16_sad;

  // sum stage
  logic                                                        valid_s;
  logic          [           3:0]                              stripes_s;
  logic          [           1:0]                              band_s;
  logic          [           5:0]                              offset_s;
  mv_component_t                                               vector_x_s;
  mv_component_t                                               vector_y_s;
  logic          [           3:0][      3:0][ BLOCK_SAD_W-1:0] block_sad_s;
  stripe_sad_t   [   STRIPES-1:0]                              stripe_sad_s;
  logic          [   STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] node16_sad_s;
  sad_t                                                        left_sum_d;
  sad_t                                                        right_sum_d;

  // partial stage
  sad_t                                                        left_sum_p;
  sad_t                                                        right_sum_p;
  sad_t                                                        band_sum_p;
  logic                                                        valid_p;
  logic          [           3:0]                              stripes_p;
  logic          [           1:0]                              band_p;
  logic          [           5:0]                              offset_p;
  mv_component_t                                               vector_x_p;
  mv_component_t                                               vector_y_p;
  logic          [           3:0][      3:0][ BLOCK_SAD_W-1:0] block_sad_p;
  stripe_sad_t   [   STRIPES-1:0]                              stripe_sad_p;
  logic          [   STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] node16_sad_p;
  partial_t                                                    partial_read;
  partial_t                                                    partial_write;
  logic          [           1:0][TYPES-1:0]                   node32_valid_d;
  sad_t          [           1:0][TYPES-1:0]                   node32_sad_d;
  logic          [     TYPES-1:0]                              node64_valid_d;
  sad_t          [     TYPES-1:0]                              node64_sad_d;
  logic          [     KEY_W-1:0]                              rank_d;

  // candidate stage
  logic                                                        valid_c;
  logic          [           3:0]                              stripes_c;
  logic          [           1:0]                              band_c;
  mv_component_t                                               vector_x_c;
  mv_component_t                                               vector_y_c;
  logic          [     KEY_W-1:0]                              rank_c;
  logic          [           3:0][      3:0][ BLOCK_SAD_W-1:0] block_sad_c;
  logic          [   STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] node16_sad_c;
  logic          [           1:0][TYPES-1:0]                   node32_valid_c;
  sad_t          [           1:0][TYPES-1:0]                   node32_sad_c;
  logic          [     TYPES-1:0]                              node64_valid_c;
  sad_t          [     TYPES-1:0]                              node64_sad_c;
  logic          [PART_COUNT-1:0]                              candidate_valid;
  sad_t          [PART_COUNT-1:0]                              candidate_sad;
  logic          [PART_COUNT-1:0]                              candidate_wins;

  // write stage
  logic          [PART_COUNT-1:0]                              wins_w;
  logic          [PART_COUNT-1:0]                              clear_w;
  mv_component_t                                               vector_x_w;
  mv_component_t                                               vector_y_w;
  logic          [     KEY_W-1:0]                              rank_w;
  logic          [           3:0][      3:0][ BLOCK_SAD_W-1:0] block_sad_w;
  logic          [   STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] node16_sad_w;
  sad_t          [           1:0][TYPES-1:0]                   node32_sad_w;
  sad_t          [     TYPES-1:0]                              node64_sad_w;
  sad_t          [PART_COUNT-1:0]                              winner_sad;
  tracker_t      [PART_COUNT-1:0]                              tracker_q;
  tracker_t      [PART_COUNT-1:0]                              tracker;
  logic          [PART_COUNT-1:0]                              part_inside;

  // block masks and stripe sums
  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      for (int b = 0; b < 4; b++) begin
        logic [2:0] bx;
        logic [2:0] by;
        bx = 3'(2 * s + b % 2);
        by = {refine_partition_band, 1'(b / 2)};
        masked_sad[s][b] = (refine_partition_columns[bx] && refine_partition_rows[by]) ?
            refine_partition_sad[s][b] : '0;
      end
      stripe_sad[s] = STRIPE_SAD_W'(masked_sad[s][0]) + STRIPE_SAD_W'(masked_sad[s][1]) +
          STRIPE_SAD_W'(masked_sad[s][2]) + STRIPE_SAD_W'(masked_sad[s][3]);
      node16_sad[s][0] = stripe_sad[s];
      node16_sad[s][1] = STRIPE_SAD_W'(masked_sad[s][0]) + STRIPE_SAD_W'(masked_sad[s][1]);
      node16_sad[s][2] = STRIPE_SAD_W'(masked_sad[s][2]) + STRIPE_SAD_W'(masked_sad[s][3]);
      node16_sad[s][3] = STRIPE_SAD_W'(masked_sad[s][0]) + STRIPE_SAD_W'(masked_sad[s][2]);
      node16_sad[s][4] = STRIPE_SAD_W'(masked_sad[s][1]) + STRIPE_SAD_W'(masked_sad[s][3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= 1'b0;
      valid_p <= 1'b0;
    end else begin
      valid_s <= refine_partition_valid;
      valid_p <= valid_s;
    end
  end

  always_ff @(posedge clk) begin
    if (refine_partition_valid) begin
      stripes_s    <= refine_partition_stripes;
      band_s       <= refine_partition_band;
      offset_s     <= refine_partition_offset;
      vector_x_s   <= refine_partition_vector_x;
      vector_y_s   <= refine_partition_vector_y;
      block_sad_s  <= masked_sad;
      stripe_sad_s <= stripe_sad;
      node16_sad_s <= node16_sad;
    end
  end

  // stripe sums of this band, so the partial stage adds at most twice
  always_comb begin
    left_sum_d  = '0;
    right_sum_d = '0;
    for (int e = 0; e < STRIPES; e++) begin
      if (stripes_s[e] && e < 2) begin
        left_sum_d = left_sum_d + sad_t'(stripe_sad_s[e]);
      end
      if (stripes_s[e] && e >= 2) begin
        right_sum_d = right_sum_d + sad_t'(stripe_sad_s[e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s) begin
      stripes_p    <= stripes_s;
      band_p       <= band_s;
      offset_p     <= offset_s;
      vector_x_p   <= vector_x_s;
      vector_y_p   <= vector_y_s;
      block_sad_p  <= block_sad_s;
      stripe_sad_p <= stripe_sad_s;
      node16_sad_p <= node16_sad_s;
      left_sum_p   <= left_sum_d;
      right_sum_p  <= right_sum_d;
      band_sum_p   <= left_sum_d + right_sum_d;
    end
  end

  // Every offset entry is read back no sooner than 49 cycles after its write, so the
  // partial-sum RAM needs no forwarding.
  fme_ram_1r1w #(
      .DEPTH(REFINE_OFFSETS),
      .WIDTH($bits(partial_t))
  ) u_partial (
      .clk          (clk),
      .ram_rd_en_i  (valid_s),
      .ram_rd_addr_i(offset_s),
      .ram_rd_data_o(partial_read),
      .ram_wr_en_i  (valid_p),
      .ram_wr_addr_i(offset_p),
      .ram_wr_data_i(partial_write)
  );

  // sums that span stripes and bands
  always_comb begin
    partial_t entry;
    logic [1:0] horizontal_valid;
    sad_t [1:0] horizontal_sad;
    entry = partial_read;
    node32_valid_d = '0;
    node32_sad_d = '0;
    node64_valid_d = '0;
    node64_sad_d = '0;

    // 32x32 nodes of this band pair
    for (int h = 0; h < 2; h++) begin
      horizontal_valid[h] = stripes_p[2*h+1];
      horizontal_sad[h] = (stripes_p[2*h] ? sad_t'(stripe_sad_p[2*h]) :
                                            sad_t'(entry.this_band[2*h])) +
          sad_t'(stripe_sad_p[2*h+1]);
      if (horizontal_valid[h]) begin
        node32_valid_d[h][band_p[0]?2 : 1] = 1'b1;
        node32_sad_d[h][band_p[0]?2 : 1]   = horizontal_sad[h];
      end
      if (band_p[0] && stripes_p[2*h]) begin
        node32_valid_d[h][3] = 1'b1;
        node32_sad_d[h][3]   = sad_t'(entry.even_band[2*h]) + sad_t'(stripe_sad_p[2*h]);
      end
      if (band_p[0] && stripes_p[2*h+1]) begin
        node32_valid_d[h][4] = 1'b1;
        node32_sad_d[h][4] = sad_t'(entry.even_band[2*h+1]) + sad_t'(stripe_sad_p[2*h+1]);
        node32_valid_d[h][0] = 1'b1;
        node32_sad_d[h][0]   = (sad_t'(entry.even_band[2*h]) + sad_t'(entry.even_band[2*h+1])) +
            horizontal_sad[h];
      end
    end

    // stripe sums kept for later bands and stripes
    for (int e = 0; e < STRIPES; e++) begin
      if (stripes_p[e] && !band_p[0]) begin
        entry.even_band[e] = stripe_sad_p[e];
      end
      if (stripes_p[e] && e < STRIPES - 1) begin
        entry.this_band[e] = stripe_sad_p[e];
      end
    end

    // 64x64 accumulators, restarted by the first stripe of their span
    if (stripes_p[0] || stripes_p[1]) begin
      entry.left = ((band_p == 2'd0) && stripes_p[0]) ? left_sum_p : entry.left + left_sum_p;
    end
    if (stripes_p[2] || stripes_p[3]) begin
      entry.right = ((band_p == 2'd0) && stripes_p[2]) ? right_sum_p : entry.right + right_sum_p;
    end
    if (!band_p[1]) begin
      entry.upper = ((band_p == 2'd0) && stripes_p[0]) ? band_sum_p : entry.upper + band_sum_p;
    end else begin
      entry.lower = ((band_p == 2'd2) && stripes_p[0]) ? band_sum_p : entry.lower + band_sum_p;
    end
    if ((band_p == 2'd3) && stripes_p[1]) begin
      node64_valid_d[3] = 1'b1;
      node64_sad_d[3]   = entry.left;
    end
    if ((band_p == 2'd1) && stripes_p[3]) begin
      node64_valid_d[1] = 1'b1;
      node64_sad_d[1]   = entry.upper;
    end
    if ((band_p == 2'd3) && stripes_p[3]) begin
      node64_valid_d[4] = 1'b1;
      node64_sad_d[4]   = entry.right;
      node64_valid_d[2] = 1'b1;
      node64_sad_d[2]   = entry.lower;
      node64_valid_d[0] = 1'b1;
      node64_sad_d[0]   = entry.left + entry.right;
    end
    partial_write = entry;
  end

  fme_motion_tie_key #(
      .KEY_W(KEY_W)
  ) u_key (
      .key_vector_x(vector_x_p),
      .key_vector_y(vector_y_p),
      .key_anchor_x(refine_partition_anchor_x),
      .key_anchor_y(refine_partition_anchor_y),
      .key_rank    (rank_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
    end else begin
      valid_c <= valid_p;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p) begin
      stripes_c      <= stripes_p;
      band_c         <= band_p;
      vector_x_c     <= vector_x_p;
      vector_y_c     <= vector_y_p;
      rank_c         <= rank_d;
      block_sad_c    <= block_sad_p;
      node16_sad_c   <= node16_sad_p;
      node32_valid_c <= node32_valid_d;
      node32_sad_c   <= node32_sad_d;
      node64_valid_c <= node64_valid_d;
      node64_sad_c   <= node64_sad_d;
    end
  end

  function automatic sad_t [PART_COUNT-1:0] partition_sads(
      input logic [3:0][3:0][BLOCK_SAD_W-1:0] blocks,
      input logic [STRIPES-1:0][TYPES-1:0][STRIPE_SAD_W-1:0] sums16,
      input sad_t [1:0][TYPES-1:0] sums32, input sad_t [TYPES-1:0] sums64);
    sad_t [PART_COUNT-1:0] sads;
    for (int t = 0; t < TYPES; t++) begin
      sads[PART_BASE_64+t] = sums64[t];
    end
    for (int z = 0; z < 4; z++) begin
      for (int t = 0; t < TYPES; t++) begin
        sads[PART_BASE_32+5*z+t] = sums32[z%2][t];
      end
    end
    for (int z = 0; z < 16; z++) begin
      for (int t = 0; t < TYPES; t++) begin
        sads[PART_BASE_16+5*z+t] = sad_t'(sums16[(z%2)+2*((z/4)%2)][t]);
      end
    end
    for (int z = 0; z < 64; z++) begin
      int bx;
      int by;
      bx = (z % 2) + 2 * ((z / 4) % 2) + 4 * ((z / 16) % 2);
      by = ((z / 2) % 2) + 2 * ((z / 8) % 2) + 4 * (z / 32);
      sads[PART_BASE_8+z] = sad_t'(blocks[bx/2][(by%2)*2+bx%2]);
    end
    return sads;
  endfunction

  // candidate of every partition
  assign candidate_sad = partition_sads(block_sad_c, node16_sad_c, node32_sad_c, node64_sad_c);

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      candidate_valid[PART_BASE_64+t] = valid_c && node64_valid_c[t];
    end
    for (int z = 0; z < 4; z++) begin
      for (int t = 0; t < TYPES; t++) begin
        candidate_valid[PART_BASE_32+5*z+t] = valid_c && node32_valid_c[z%2][t] &&
            (int'(band_c[1]) == z / 2);
      end
    end
    for (int z = 0; z < 16; z++) begin
      logic [1:0] nx;
      int ny;
      nx = 2'((z % 2) + 2 * ((z / 4) % 2));
      ny = ((z / 2) % 2) + 2 * (z / 8);
      for (int t = 0; t < TYPES; t++) begin
        candidate_valid[PART_BASE_16+5*z+t] = valid_c && stripes_c[nx] && (int'(band_c) == ny);
      end
    end
    for (int z = 0; z < 64; z++) begin
      int bx;
      int by;
      bx = (z % 2) + 2 * ((z / 4) % 2) + 4 * ((z / 16) % 2);
      by = ((z / 2) % 2) + 2 * ((z / 8) % 2) + 4 * (z / 32);
      candidate_valid[PART_BASE_8+z] = valid_c && stripes_c[bx/2] && (int'(band_c) == by / 2);
    end
  end

  // least key per partition
  // The compare and the tracker write are a cycle apart, to keep the key compare off the
  // wide tracker enables. The tracker as seen by the compare and the readers therefore
  // has the pending write and clear folded in, so both see exactly the unsplit timing.
  // A tracker is cleared at the start of a job, or, while the last job's results are still
  // being handed off, in the cycle its own result is read.
  assign winner_sad = partition_sads(block_sad_w, node16_sad_w, node32_sad_w, node64_sad_w);

  always_comb begin
    for (int p = 0; p < PART_COUNT; p++) begin
      if (clear_w[p]) begin
        tracker[p] = '{sad: '1, rank: '1, mvx: '0, mvy: '0};
      end else if (wins_w[p]) begin
        tracker[p] = '{sad: winner_sad[p], rank: rank_w, mvx: vector_x_w, mvy: vector_y_w};
      end else begin
        tracker[p] = tracker_q[p];
      end
      candidate_wins[p] = candidate_valid[p] &&
          ({candidate_sad[p], rank_c} < {tracker[p].sad, tracker[p].rank});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wins_w  <= '0;
      clear_w <= '0;
    end else begin
      wins_w  <= candidate_wins;
      clear_w <= {PART_COUNT{refine_partition_clear}} | refine_partition_clear_part;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c) begin
      vector_x_w   <= vector_x_c;
      vector_y_w   <= vector_y_c;
      rank_w       <= rank_c;
      block_sad_w  <= block_sad_c;
      node16_sad_w <= node16_sad_c;
      node32_sad_w <= node32_sad_c;
      node64_sad_w <= node64_sad_c;
    end
  end

  always_ff @(posedge clk) begin
    tracker_q <= tracker;
  end

  // a partition is valid when its top-left block is inside
  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      part_inside[PART_BASE_64+t] = refine_partition_columns[(t == 4) ? 4 : 0] &&
          refine_partition_rows[(t == 2) ? 4 : 0];
    end
    for (int z = 0; z < 4; z++) begin
      for (int t = 0; t < TYPES; t++) begin
        part_inside[PART_BASE_32+5*z+t] =
            refine_partition_columns[4*(z%2)+((t == 4) ? 2 : 0)] &&
            refine_partition_rows[4*(z/2)+((t == 2) ? 2 : 0)];
      end
    end
    for (int z = 0; z < 16; z++) begin
      int nx;
      int ny;
      nx = (z % 2) + 2 * ((z / 4) % 2);
      ny = ((z / 2) % 2) + 2 * (z / 8);
      for (int t = 0; t < TYPES; t++) begin
        part_inside[PART_BASE_16+5*z+t] = refine_partition_columns[2*nx+((t == 4) ? 1 : 0)] &&
            refine_partition_rows[2*ny+((t == 2) ? 1 : 0)];
      end
    end
    for (int z = 0; z < 64; z++) begin
      part_inside[PART_BASE_8+z] =
          refine_partition_columns[(z%2)+2*((z/4)%2)+4*((z/16)%2)] &&
          refine_partition_rows[((z/2)%2)+2*((z/8)%2)+4*(z/32)];
    end
  end

  always_comb begin
    for (int p = 0; p < PART_COUNT; p++) begin
      partition_refine_part[p].valid = part_inside[p];
      partition_refine_part[p].mvx   = part_inside[p] ? tracker[p].mvx : '0;
      partition_refine_part[p].mvy   = part_inside[p] ? tracker[p].mvy : '0;
      partition_refine_part[p].sad   = part_inside[p] ? tracker[p].sad : '0;
    end
  end

  assign partition_refine_busy = valid_s || valid_p || valid_c;

endmodule
