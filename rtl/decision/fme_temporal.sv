module fme_temporal
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  slot_t          [SLOT_COUNT-1:0] job_slot_cfg,
    input  logic                            me_tc_open_valid,
    output logic                            tc_me_open_ready,
    // The classifier reads reference 0's left and above vectors of the snapshot only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  motion_open_t                    me_tc_open,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            me_tc_write_valid,
    input  result_write_t                   me_tc_write,
    output logic                            tc_dec_result_valid,
    input  logic                            tc_dec_result_ready,
    output classified_t                     tc_dec_result,
    input  logic                            dec_tc_rd_en,
    input  result_addr_t                    dec_tc_rd_word,
    output result_word_t                    tc_dec_rd_data
);

  localparam int ENTRY_COUNT = 2;
  localparam int STORE_ADDR_W = 1 + RESULT_WORD_ADDR_W;
  localparam int STORE_DEPTH = 2 ** STORE_ADDR_W;
  localparam int TILE_ROW_W = DEC_TILE * SAMPLE_W;
  localparam int LANE_COUNT = 4;
  localparam int SUM16_W = MV_W + 2;
  localparam int SUM32_W = MV_W + 4;
  localparam int SUM64_W = MV_W + 6;
  localparam int SCALED_W = MV_W + 7;
  localparam int DEVIATION_W = 26;
  localparam int LIMIT_W = TEMPORAL_THR_W + 12;
  localparam int NEAR_W = MV_W + 3;

  typedef enum logic [2:0] {
    CLASSIFY_IDLE,
    CLASSIFY_SUM16,
    CLASSIFY_SUM64,
    CLASSIFY_RUN,
    CLASSIFY_DRAIN
  } classify_state_e;

  typedef logic signed [SUM16_W-1:0] sum16_t;
  typedef logic signed [SUM32_W-1:0] sum32_t;
  typedef logic signed [SUM64_W-1:0] sum64_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [DEVIATION_W-1:0] deviation_t;

  typedef struct packed {
    mv_component_t mvx;
    mv_component_t mvy;
  } vector_t;

  // neighbour with its availability
  typedef struct packed {
    logic          available;
    mv_component_t mvx;
    mv_component_t mvy;
  } neighbour_t;

  // reference 0 vectors of the entry being filled or classified, kept in registers because
  // the sums read every block at once
  typedef struct packed {
    vector_t [NODE_BASE_8-1:0] upper;
    vector_t [BLOCK_COUNT-1:0] block;
    vector_t [7:0]             left;
    vector_t [7:0]             above;
    vector_t [BLOCK_COUNT-1:0] colocated;
  } view_t;

  // entry storage
  motion_head_t                                              tc_head_q         [ENTRY_COUNT];
  view_t                                                     tc_view_q;
  temporal_class_t [           NODE_COUNT-1:0]               tc_flags_q        [ENTRY_COUNT];
  logic            [          ENTRY_COUNT-1:0]               tc_full_q;
  logic            [          ENTRY_COUNT-1:0]               tc_viewed_q;
  logic            [          ENTRY_COUNT-1:0]               tc_stored_q;
  logic            [          ENTRY_COUNT-1:0]               tc_classified_q;
  logic                                                      tc_open_q;
  logic                                                      tc_write_ptr_q;
  logic                                                      tc_read_ptr_q;
  logic                                                      tc_classify_ptr_q;
  logic                                                      tc_open_fire;

  // result store
  logic            [         STORE_ADDR_W-1:0]               tc_store_wr_addr;
  logic            [         STORE_ADDR_W-1:0]               tc_store_rd_addr;
  result_half_t    [            REF_COUNT-1:0]               tc_store_rd_half;
  result_addr_t                                              tc_rd_word_q;
  logic            [            REF_COUNT-1:0]               tc_rd_searched_q;
  logic                                                      tc_out_fire;
  logic                                                      tc_classify_done;

  // classifier
  classify_state_e                                           tc_state_q;
  node_t                                                     tc_node_q;
  logic            [                      3:0]               tc_chunk_q;
  logic            [                      3:0]               tc_chunk_last;
  logic                                                      tc_issue;
  logic                                                      tc_pipe_busy;
  // The classifier reads the tag, reference 0 and a few slot fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  motion_head_t                                              tc_motion;
  slot_t                                                     tc_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  view_t                                                     tc_view;
  mv_component_t   [          BLOCK_COUNT-1:0]               tc_block_x;
  mv_component_t   [          BLOCK_COUNT-1:0]               tc_block_y;

  // node sums
  sum16_t                                                    tc_sum16_x_q      [         16];
  sum16_t                                                    tc_sum16_y_q      [         16];
  sum32_t                                                    tc_sum32_x_q      [          4];
  sum32_t                                                    tc_sum32_y_q      [          4];
  sum64_t                                                    tc_sum64_x_q;
  sum64_t                                                    tc_sum64_y_q;
  sum32_t                                                    tc_sum32_x        [          4];
  sum32_t                                                    tc_sum32_y        [          4];

  // stage 1, lane vectors
  logic                                                      tc_valid_s1_q;
  node_t                                                     tc_node_s1_q;
  logic                                                      tc_first_s1_q;
  logic                                                      tc_last_s1_q;
  scaled_t         [           LANE_COUNT-1:0]               tc_lane_x_s1_q;
  scaled_t         [           LANE_COUNT-1:0]               tc_lane_y_s1_q;
  logic            [           LANE_COUNT-1:0]               tc_lane_used_s1_q;
  scaled_t                                                   tc_sum_x_s1_q;
  scaled_t                                                   tc_sum_y_s1_q;

  // stage 2, absolute deviations
  logic                                                      tc_valid_s2_q;
  node_t                                                     tc_node_s2_q;
  logic                                                      tc_first_s2_q;
  logic                                                      tc_last_s2_q;
  logic            [           LANE_COUNT-1:0][SCALED_W-1:0] tc_dev_x_s2_q;
  logic            [           LANE_COUNT-1:0][SCALED_W-1:0] tc_dev_y_s2_q;

  // stage 3, chunk sums
  logic                                                      tc_valid_s3_q;
  node_t                                                     tc_node_s3_q;
  logic                                                      tc_first_s3_q;
  logic                                                      tc_last_s3_q;
  deviation_t                                                tc_chunk_x_s3_q;
  deviation_t                                                tc_chunk_y_s3_q;

  // stage 4, node totals and neighbours
  deviation_t                                                tc_acc_x_q;
  deviation_t                                                tc_acc_y_q;
  deviation_t                                                tc_acc_x;
  deviation_t                                                tc_acc_y;
  logic                                                      tc_valid_s4_q;
  node_t                                                     tc_node_s4_q;
  deviation_t                                                tc_dx_s4_q;
  deviation_t                                                tc_dy_s4_q;
  vector_t                                                   tc_vector_s4_q;
  neighbour_t      [                      2:0]               tc_neighbour_s4_q;
  vector_t                                                   tc_vector;
  vector_t         [                     31:0]               tc_upper;
  neighbour_t      [                      2:0]               tc_neighbour;
  temporal_class_t                                           tc_class;

  // entry handshakes
  // A CTU is opened with its head and neighbours, then the motion search writes its store
  // words without a stall. A new CTU is taken only while an entry is free and every held
  // entry is classified, because the view holds one CTU.
  assign tc_me_open_ready = !tc_open_q && !tc_full_q[tc_write_ptr_q] &&
      ((tc_full_q & ~tc_classified_q) == '0);
  assign tc_open_fire = me_tc_open_valid && tc_me_open_ready;
  assign tc_dec_result_valid = tc_full_q[tc_read_ptr_q] && tc_stored_q[tc_read_ptr_q] &&
      tc_classified_q[tc_read_ptr_q];
  assign tc_out_fire = tc_dec_result_valid && tc_dec_result_ready;

  assign tc_dec_result.motion = tc_head_q[tc_read_ptr_q];
  assign tc_dec_result.temporal = tc_flags_q[tc_read_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_full_q         <= '0;
      tc_viewed_q       <= '0;
      tc_stored_q       <= '0;
      tc_classified_q   <= '0;
      tc_open_q         <= 1'b0;
      tc_write_ptr_q    <= 1'b0;
      tc_read_ptr_q     <= 1'b0;
      tc_classify_ptr_q <= 1'b0;
    end else begin
      if (tc_open_fire) begin
        tc_full_q[tc_write_ptr_q] <= 1'b1;
        tc_open_q                 <= 1'b1;
      end
      if (me_tc_write_valid && (me_tc_write.view || me_tc_write.last)) begin
        tc_viewed_q[tc_write_ptr_q] <= 1'b1;
      end
      if (me_tc_write_valid && me_tc_write.last) begin
        tc_stored_q[tc_write_ptr_q] <= 1'b1;
        tc_write_ptr_q              <= !tc_write_ptr_q;
        tc_open_q                   <= 1'b0;
      end
      if (tc_classify_done) begin
        tc_classified_q[tc_classify_ptr_q] <= 1'b1;
        tc_classify_ptr_q                  <= !tc_classify_ptr_q;
      end
      if (tc_out_fire) begin
        tc_full_q[tc_read_ptr_q]       <= 1'b0;
        tc_viewed_q[tc_read_ptr_q]     <= 1'b0;
        tc_stored_q[tc_read_ptr_q]     <= 1'b0;
        tc_classified_q[tc_read_ptr_q] <= 1'b0;
        tc_read_ptr_q                  <= !tc_read_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tc_open_fire) begin
      tc_head_q[tc_write_ptr_q] <= me_tc_open.head;
    end
  end

  // view of the open CTU, from its head and from its reference-0 node and block words
  always_ff @(posedge clk) begin
    if (tc_open_fire) begin
      for (int z = 0; z < BLOCK_COUNT; z++) begin
        tc_view_q.colocated[z].mvx <= me_tc_open.colmv0[z].mvx;
        tc_view_q.colocated[z].mvy <= me_tc_open.colmv0[z].mvy;
      end
      for (int index = 0; index < 8; index++) begin
        tc_view_q.left[index].mvx  <= me_tc_open.nbr.left[0][index].mvx;
        tc_view_q.left[index].mvy  <= me_tc_open.nbr.left[0][index].mvy;
        tc_view_q.above[index].mvx <= me_tc_open.nbr.above[0][index].mvx;
        tc_view_q.above[index].mvy <= me_tc_open.nbr.above[0][index].mvy;
      end
    end
    if (me_tc_write_valid && me_tc_write.half[0]) begin
      for (int node = 0; node < NODE_BASE_8; node++) begin
        if (me_tc_write.word == result_addr_t'(node)) begin
          tc_view_q.upper[node].mvx <= me_tc_write.data[0][0].mvx;
          tc_view_q.upper[node].mvy <= me_tc_write.data[0][0].mvy;
        end
      end
      for (int quad = 0; quad < 16; quad++) begin
        if (me_tc_write.word == result_addr_t'(RESULT_QUAD_BASE + quad)) begin
          for (int position = 0; position < 4; position++) begin
            tc_view_q.block[block_z({quad[0], position[1:0]}, quad[3:1])].mvx <=
                me_tc_write.data[0][position].mvx;
            tc_view_q.block[block_z({quad[0], position[1:0]}, quad[3:1])].mvy <=
                me_tc_write.data[0][position].mvy;
          end
        end
      end
    end
  end

  // result store, one RAM a reference, read by the decision unit from the entry it holds
  assign tc_store_wr_addr = {tc_write_ptr_q, me_tc_write.word};
  assign tc_store_rd_addr = {tc_read_ptr_q, dec_tc_rd_word};

  for (genvar r = 0; r < REF_COUNT; r++) begin : g_store
    fme_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH($bits(result_half_t))
    ) u_store (
        .clk          (clk),
        .ram_rd_en_i  (dec_tc_rd_en),
        .ram_rd_addr_i(tc_store_rd_addr),
        .ram_rd_data_o(tc_store_rd_half[r]),
        .ram_wr_en_i  (me_tc_write_valid && me_tc_write.half[r]),
        .ram_wr_addr_i(tc_store_wr_addr),
        .ram_wr_data_i(me_tc_write.data[r])
    );
  end

  always_ff @(posedge clk) begin
    if (dec_tc_rd_en) begin
      tc_rd_word_q     <= dec_tc_rd_word;
      tc_rd_searched_q <= tc_head_q[tc_read_ptr_q].searched;
    end
  end

  // Words of a reference that was not searched are never written, so they read as zero.
  always_comb begin
    tc_dec_rd_data = '0;
    if (tc_rd_word_q < result_addr_t'(RESULT_QUAD_BASE)) begin
      for (int reference = 0; reference < REF_COUNT; reference++) begin
        for (int unit = 0; unit < UNIT_COUNT; unit++) begin
          if (tc_rd_searched_q[reference]) begin
            tc_dec_rd_data[UNIT_COUNT*reference+unit] = tc_store_rd_half[reference][unit];
          end
        end
      end
    end else if (tc_rd_word_q < result_addr_t'(RESULT_TILE_BASE)) begin
      for (int position = 0; position < 4; position++) begin
        for (int reference = 0; reference < REF_COUNT; reference++) begin
          if (tc_rd_searched_q[reference]) begin
            tc_dec_rd_data[REF_COUNT*position+reference] = tc_store_rd_half[reference][position];
          end
        end
      end
    end else begin
      tc_dec_rd_data = result_word_t'($bits(result_word_t)'({
        TILE_ROW_W'(tc_store_rd_half[1]), TILE_ROW_W'(tc_store_rd_half[0])
      }));
    end
  end

  // entry under classification
  assign tc_motion = tc_head_q[tc_classify_ptr_q];
  assign tc_view   = tc_view_q;
  assign tc_slot   = job_slot_cfg[tc_motion.tag.slot];

  // padded to a power of two, so no read can pass its end
  assign tc_upper  = $bits(tc_upper)'(tc_view.upper);

  always_comb begin
    for (int z = 0; z < BLOCK_COUNT; z++) begin
      tc_block_x[z] = tc_view.block[z].mvx;
      tc_block_y[z] = tc_view.block[z].mvy;
    end
  end

  // sequencer
  assign tc_chunk_last = (tc_node_q == node_t'(NODE_BASE_64)) ? 4'd15 : (node_level(
      tc_node_q
  ) == 2'd1) ? 4'd3 : 4'd0;
  assign tc_issue = (tc_state_q == CLASSIFY_RUN);
  assign tc_pipe_busy = tc_valid_s1_q || tc_valid_s2_q || tc_valid_s3_q || tc_valid_s4_q;
  assign tc_classify_done = (tc_state_q == CLASSIFY_DRAIN) && !tc_pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_state_q <= CLASSIFY_IDLE;
      tc_node_q  <= '0;
      tc_chunk_q <= '0;
    end else begin
      case (tc_state_q)
        CLASSIFY_IDLE: begin
          if (tc_full_q[tc_classify_ptr_q] && tc_viewed_q[tc_classify_ptr_q] &&
              !tc_classified_q[tc_classify_ptr_q]) begin
            tc_state_q <= CLASSIFY_SUM16;
          end
          tc_node_q  <= '0;
          tc_chunk_q <= '0;
        end
        CLASSIFY_SUM16: tc_state_q <= CLASSIFY_SUM64;
        CLASSIFY_SUM64: tc_state_q <= CLASSIFY_RUN;
        CLASSIFY_RUN: begin
          if (tc_chunk_q == tc_chunk_last) begin
            tc_chunk_q <= '0;
            tc_node_q  <= tc_node_q + 1'b1;
            if (tc_node_q == node_t'(NODE_COUNT - 1)) begin
              tc_state_q <= CLASSIFY_DRAIN;
            end
          end else begin
            tc_chunk_q <= tc_chunk_q + 1'b1;
          end
        end
        CLASSIFY_DRAIN: begin
          if (!tc_pipe_busy) begin
            tc_state_q <= CLASSIFY_IDLE;
          end
        end
        default: tc_state_q <= CLASSIFY_IDLE;
      endcase
    end
  end

  // node sums, one level a cycle
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      tc_sum32_x[q] = SUM32_W'(tc_sum16_x_q[4*q]) + SUM32_W'(tc_sum16_x_q[4*q+1]) +
          SUM32_W'(tc_sum16_x_q[4*q+2]) + SUM32_W'(tc_sum16_x_q[4*q+3]);
      tc_sum32_y[q] = SUM32_W'(tc_sum16_y_q[4*q]) + SUM32_W'(tc_sum16_y_q[4*q+1]) +
          SUM32_W'(tc_sum16_y_q[4*q+2]) + SUM32_W'(tc_sum16_y_q[4*q+3]);
    end
  end

  always_ff @(posedge clk) begin
    if (tc_state_q == CLASSIFY_SUM16) begin
      for (int q = 0; q < 16; q++) begin
        tc_sum16_x_q[q] <= SUM16_W'(tc_block_x[4*q]) + SUM16_W'(tc_block_x[4*q+1]) +
            SUM16_W'(tc_block_x[4*q+2]) + SUM16_W'(tc_block_x[4*q+3]);
        tc_sum16_y_q[q] <= SUM16_W'(tc_block_y[4*q]) + SUM16_W'(tc_block_y[4*q+1]) +
            SUM16_W'(tc_block_y[4*q+2]) + SUM16_W'(tc_block_y[4*q+3]);
      end
    end
    if (tc_state_q == CLASSIFY_SUM64) begin
      tc_sum32_x_q <= tc_sum32_x;
      tc_sum32_y_q <= tc_sum32_y;
      tc_sum64_x_q <= SUM64_W'(tc_sum32_x[0]) + SUM64_W'(tc_sum32_x[1]) +
          SUM64_W'(tc_sum32_x[2]) + SUM64_W'(tc_sum32_x[3]);
      tc_sum64_y_q <= SUM64_W'(tc_sum32_y[0]) + SUM64_W'(tc_sum32_y[1]) +
          SUM64_W'(tc_sum32_y[2]) + SUM64_W'(tc_sum32_y[3]);
    end
  end

  // stage 1, blocks of the chunk scaled by M, and the node sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_valid_s1_q <= 1'b0;
    end else begin
      tc_valid_s1_q <= tc_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_issue) begin
      logic   [1:0] level;
      block_t       first;
      block_t       block;
      block_t       z;
      level = node_level(tc_node_q);
      first = node_first_block(tc_node_q);
      z     = node_z(tc_node_q);
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        block = first + block_t'({tc_chunk_q, 2'(lane)});
        tc_lane_x_s1_q[lane]    <= scaled_t'(tc_block_x[block]) <<< (2 * (3 - int'(level)));
        tc_lane_y_s1_q[lane]    <= scaled_t'(tc_block_y[block]) <<< (2 * (3 - int'(level)));
        tc_lane_used_s1_q[lane] <= (level != 2'd3) || (lane == 0);
      end
      case (level)
        2'd0: begin
          tc_sum_x_s1_q <= scaled_t'(tc_sum64_x_q);
          tc_sum_y_s1_q <= scaled_t'(tc_sum64_y_q);
        end
        2'd1: begin
          tc_sum_x_s1_q <= scaled_t'(tc_sum32_x_q[z[1:0]]);
          tc_sum_y_s1_q <= scaled_t'(tc_sum32_y_q[z[1:0]]);
        end
        2'd2: begin
          tc_sum_x_s1_q <= scaled_t'(tc_sum16_x_q[z[3:0]]);
          tc_sum_y_s1_q <= scaled_t'(tc_sum16_y_q[z[3:0]]);
        end
        default: begin
          tc_sum_x_s1_q <= scaled_t'(tc_block_x[z]);
          tc_sum_y_s1_q <= scaled_t'(tc_block_y[z]);
        end
      endcase
      tc_node_s1_q  <= tc_node_q;
      tc_first_s1_q <= (tc_chunk_q == '0);
      tc_last_s1_q  <= (tc_chunk_q == tc_chunk_last);
    end
  end

  // stage 2, |M v - sum| per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_valid_s2_q <= 1'b0;
    end else begin
      tc_valid_s2_q <= tc_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_valid_s1_q) begin
      scaled_t difference_x;
      scaled_t difference_y;
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        difference_x = tc_lane_x_s1_q[lane] - tc_sum_x_s1_q;
        difference_y = tc_lane_y_s1_q[lane] - tc_sum_y_s1_q;
        tc_dev_x_s2_q[lane] <= !tc_lane_used_s1_q[lane] ? '0 :
            (difference_x < 0) ? SCALED_W'(-difference_x) : SCALED_W'(difference_x);
        tc_dev_y_s2_q[lane] <= !tc_lane_used_s1_q[lane] ? '0 :
            (difference_y < 0) ? SCALED_W'(-difference_y) : SCALED_W'(difference_y);
      end
      tc_node_s2_q  <= tc_node_s1_q;
      tc_first_s2_q <= tc_first_s1_q;
      tc_last_s2_q  <= tc_last_s1_q;
    end
  end

  // stage 3, lane sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_valid_s3_q <= 1'b0;
    end else begin
      tc_valid_s3_q <= tc_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_valid_s2_q) begin
      tc_chunk_x_s3_q <= DEVIATION_W'(tc_dev_x_s2_q[0]) + DEVIATION_W'(tc_dev_x_s2_q[1]) +
          DEVIATION_W'(tc_dev_x_s2_q[2]) + DEVIATION_W'(tc_dev_x_s2_q[3]);
      tc_chunk_y_s3_q <= DEVIATION_W'(tc_dev_y_s2_q[0]) + DEVIATION_W'(tc_dev_y_s2_q[1]) +
          DEVIATION_W'(tc_dev_y_s2_q[2]) + DEVIATION_W'(tc_dev_y_s2_q[3]);
      tc_node_s3_q <= tc_node_s2_q;
      tc_first_s3_q <= tc_first_s2_q;
      tc_last_s3_q <= tc_last_s2_q;
    end
  end

  // stage 4, node accumulation and neighbour vectors
  assign tc_acc_x = (tc_first_s3_q ? '0 : tc_acc_x_q) + tc_chunk_x_s3_q;
  assign tc_acc_y = (tc_first_s3_q ? '0 : tc_acc_y_q) + tc_chunk_y_s3_q;

  always_comb begin
    level_t       level;
    block_t       first;
    logic   [2:0] x;
    logic   [2:0] y;
    logic   [2:0] last;
    logic   [2:0] half;
    level = node_level(tc_node_s3_q);
    first = node_first_block(tc_node_s3_q);
    x     = block_x(first);
    y     = block_y(first);
    last  = 3'(level_blocks(level) - 1'b1);
    half  = 3'(level_blocks(level) >> 1);

    if (level == 2'd3) begin
      tc_vector = tc_view.block[node_z(tc_node_s3_q)];
    end else begin
      tc_vector = tc_upper[5'(tc_node_s3_q)];
    end

    // A1, left of the bottom-left block
    if (x != '0) begin
      tc_neighbour[0].available = 1'b1;
      tc_neighbour[0].mvx = tc_block_x[block_z(x-1'b1, y+last)];
      tc_neighbour[0].mvy = tc_block_y[block_z(x-1'b1, y+last)];
    end else begin
      tc_neighbour[0].available = (tc_motion.tag.cx != '0);
      tc_neighbour[0].mvx = tc_view.left[y+last].mvx;
      tc_neighbour[0].mvy = tc_view.left[y+last].mvy;
    end

    // B1, above the top-right block
    if (y != '0) begin
      tc_neighbour[1].available = 1'b1;
      tc_neighbour[1].mvx = tc_block_x[block_z(x+last, y-1'b1)];
      tc_neighbour[1].mvy = tc_block_y[block_z(x+last, y-1'b1)];
    end else begin
      tc_neighbour[1].available = (tc_motion.tag.cy != '0);
      tc_neighbour[1].mvx = tc_view.above[x+last].mvx;
      tc_neighbour[1].mvy = tc_view.above[x+last].mvy;
    end

    // co-located block at the node centre, raster order
    tc_neighbour[2].available = tc_slot.colmv_use;
    tc_neighbour[2].mvx = tc_view.colocated[{y+half, x+half}].mvx;
    tc_neighbour[2].mvy = tc_view.colocated[{y+half, x+half}].mvy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_valid_s4_q <= 1'b0;
    end else begin
      tc_valid_s4_q <= tc_valid_s3_q && tc_last_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_valid_s3_q) begin
      tc_acc_x_q <= tc_acc_x;
      tc_acc_y_q <= tc_acc_y;
    end
    if (tc_valid_s3_q && tc_last_s3_q) begin
      tc_node_s4_q      <= tc_node_s3_q;
      tc_dx_s4_q        <= tc_acc_x;
      tc_dy_s4_q        <= tc_acc_y;
      tc_vector_s4_q    <= tc_vector;
      tc_neighbour_s4_q <= tc_neighbour;
    end
  end

  // stage 5, flags
  always_comb begin
    logic        [LIMIT_W-1:0] limit_x;
    logic        [LIMIT_W-1:0] limit_y;
    logic        [ NEAR_W-1:0] near_x;
    logic        [ NEAR_W-1:0] near_y;
    logic signed [     MV_W:0] difference_x;
    logic signed [     MV_W:0] difference_y;
    logic                      homogeneous;
    logic                      matched;
    logic                      close;
    level_t                    level;
    level = node_level(tc_node_s4_q);
    limit_x = LIMIT_W'(tc_slot.cfg.temporal_thr_h) << (4 * (3 - int'(level)));
    limit_y = LIMIT_W'(tc_slot.cfg.temporal_thr_v) << (4 * (3 - int'(level)));
    homogeneous = ({tc_dx_s4_q, 2'b00} <= (DEVIATION_W + 2)'(limit_x)) &&
        ({tc_dy_s4_q, 2'b00} <= (DEVIATION_W + 2)'(limit_y));
    matched = 1'b0;
    close = 1'b1;
    for (int index = 0; index < 3; index++) begin
      difference_x = (MV_W + 1)'(tc_vector_s4_q.mvx) - (MV_W + 1)'(tc_neighbour_s4_q[index].mvx);
      difference_y = (MV_W + 1)'(tc_vector_s4_q.mvy) - (MV_W + 1)'(tc_neighbour_s4_q[index].mvy);
      near_x = {1'b0, (difference_x < 0) ? MV_W'(-difference_x) : MV_W'(difference_x), 2'b00};
      near_y = {1'b0, (difference_y < 0) ? MV_W'(-difference_y) : MV_W'(difference_y), 2'b00};
      if (tc_neighbour_s4_q[index].available) begin
        if (difference_x == '0 && difference_y == '0) begin
          matched = 1'b1;
        end
        if (near_x > NEAR_W'(tc_slot.cfg.temporal_thr_h) ||
            near_y > NEAR_W'(tc_slot.cfg.temporal_thr_v)) begin
          close = 1'b0;
        end
      end
    end
    tc_class = '0;
    if (tc_motion.searched[0] && node_inside(
            tc_node_s4_q, tc_motion.tag.width_in, tc_motion.tag.height_in
        )) begin
      tc_class.homogeneous       = homogeneous;
      tc_class.skip_candidate    = homogeneous && matched;
      tc_class.early_termination = homogeneous && close;
    end
  end

  always_ff @(posedge clk) begin
    if (tc_valid_s4_q) begin
      tc_flags_q[tc_classify_ptr_q][tc_node_s4_q] <= tc_class;
    end
  end

endmodule
