module fme_spatial
  import fme_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  slot_t           [SLOT_COUNT-1:0] job_slot_cfg,
    input  logic                             ana_spa_row_valid,
    output logic                             ana_spa_row_ready,
    input  src_row_t                         ana_spa_row,
    output logic                             spa_ana_result_valid,
    input  logic                             spa_ana_result_ready,
    output spatial_result_t                  spa_ana_result
);

  localparam int Lanes = 8;
  localparam int Segments = CTU_SIZE / Lanes;
  localparam int SquareWidth = 2 * SAMPLE_W;
  localparam int SegmentSumWidth = SAMPLE_W + 3;
  localparam int SegmentSquareWidth = SquareWidth + 3;
  localparam int BlockSumWidth = SAMPLE_W + 6;
  localparam int BlockSquareWidth = SquareWidth + 6;
  localparam int NodeSumWidth = SAMPLE_W + 12;
  localparam int NodeSquareWidth = SquareWidth + 12;
  localparam int HalfSumWidth = NodeSumWidth / 2;
  localparam int HalfSquareWidth = NodeSquareWidth / 2;
  localparam int SumPartWidth = 2 * HalfSumWidth;
  localparam int BoundPartWidth = DC_THR_W + HalfSquareWidth;
  localparam int SumSquareWidth = 2 * NodeSumWidth;
  localparam int ProductWidth = DC_THR_W + NodeSquareWidth;
  localparam int ScaledWidth = SumSquareWidth + 10;

  typedef enum logic [1:0] {
    NODE_SIZE_8  = 2'd0,
    NODE_SIZE_16 = 2'd1,
    NODE_SIZE_32 = 2'd2,
    NODE_SIZE_64 = 2'd3
  } node_size_e;

  typedef struct packed {
    logic [NodeSumWidth-1:0]    sample_total;
    logic [NodeSquareWidth-1:0] square_total;
  } energy_t;

  function automatic logic [6:0] node_number(node_size_e size, logic [2:0] x, logic [2:0] y);
    unique case (size)
      NODE_SIZE_8:  node_number = 7'(NODE_BASE_8) + {1'b0, y[2], x[2], y[1], x[1], y[0], x[0]};
      NODE_SIZE_16: node_number = 7'(NODE_BASE_16) + {3'b000, y[1], x[1], y[0], x[0]};
      NODE_SIZE_32: node_number = 7'(NODE_BASE_32) + {5'b00000, y[0], x[0]};
      default:      node_number = 7'(NODE_BASE_64);
    endcase
  endfunction

  logic            [                   5:0]                  spa_row;
  logic            [                   2:0]                  spa_segment_q;
  ctu_tag_t                                                  spa_tag_q;
  logic                                                      spa_out_busy;
  logic                                                      spa_beat_issue;

  logic                                                      spa_beat_valid_r0;
  logic            [             Lanes-1:0][   SAMPLE_W-1:0] spa_samples_r0;
  logic            [                   5:0]                  spa_row_r0;
  logic            [                   2:0]                  spa_segment_r0;
  logic                                                      spa_beat_valid_r1;
  logic            [             Lanes-1:0][SquareWidth-1:0] spa_squares_r1;
  logic            [   SegmentSumWidth-1:0]                  spa_segment_sum_r1;
  logic            [                   5:0]                  spa_row_r1;
  logic            [                   2:0]                  spa_segment_r1;
  logic                                                      spa_beat_valid_r2;
  logic            [   SegmentSumWidth-1:0]                  spa_segment_sum_r2;
  logic            [SegmentSquareWidth-1:0]                  spa_segment_square_r2;
  logic            [                   5:0]                  spa_row_r2;
  logic            [                   2:0]                  spa_segment_r2;
  logic            [   SegmentSumWidth-1:0]                  spa_segment_sum_d1;
  logic            [SegmentSquareWidth-1:0]                  spa_segment_square_d2;

  logic            [     BlockSumWidth-1:0]                  spa_block_sum_q       [Segments];
  logic            [  BlockSquareWidth-1:0]                  spa_block_square_q    [Segments];
  logic            [     BlockSumWidth-1:0]                  spa_block_sum_d;
  logic            [  BlockSquareWidth-1:0]                  spa_block_square_d;
  logic                                                      spa_block_emit;
  logic                                                      spa_upper_start;

  logic            [                   3:0]                  spa_upper_step_q;
  logic            [                   2:0]                  spa_upper_row_q;
  logic                                                      spa_node_valid_n0;
  node_size_e                                                spa_node_size_n0;
  logic            [                   2:0]                  spa_node_x_n0;
  logic            [                   2:0]                  spa_node_y_n0;
  energy_t                                                   spa_node_energy_n0;
  logic                                                      spa_node_load;
  node_size_e                                                spa_node_size_d;
  logic            [                   2:0]                  spa_node_x_d;
  logic            [                   2:0]                  spa_node_y_d;
  energy_t                                                   spa_node_energy_d;
  ctu_tag_t                                                  spa_build_tag_q;

  energy_t                                                   spa_quad16_q          [       4];
  energy_t                                                   spa_quad32_q          [       2];
  energy_t                                                   spa_quad64_q;
  energy_t                                                   spa_parent_old;
  energy_t                                                   spa_parent_new;
  logic                                                      spa_parent_first;

  logic            [          DC_THR_W-1:0]                  spa_thr_flat_q;
  logic            [          DC_THR_W-1:0]                  spa_thr_homogeneous_q;
  logic            [      HalfSumWidth-1:0]                  spa_sum_high;
  logic            [      HalfSumWidth-1:0]                  spa_sum_low;
  logic            [   HalfSquareWidth-1:0]                  spa_square_high;
  logic            [   HalfSquareWidth-1:0]                  spa_square_low;
  logic                                                      spa_class_valid_c1;
  logic            [                   6:0]                  spa_class_node_c1;
  node_size_e                                                spa_class_size_c1;
  logic            [      SumPartWidth-1:0]                  spa_sum_high_high_c1;
  logic            [      SumPartWidth-1:0]                  spa_sum_high_low_c1;
  logic            [      SumPartWidth-1:0]                  spa_sum_low_low_c1;
  logic            [    BoundPartWidth-1:0]                  spa_flat_high_c1;
  logic            [    BoundPartWidth-1:0]                  spa_flat_low_c1;
  logic            [    BoundPartWidth-1:0]                  spa_homog_high_c1;
  logic            [    BoundPartWidth-1:0]                  spa_homog_low_c1;
  logic                                                      spa_class_valid_c2;
  logic            [                   6:0]                  spa_class_node_c2;
  node_size_e                                                spa_class_size_c2;
  logic            [    SumSquareWidth-1:0]                  spa_sum_square_c2;
  logic            [      ProductWidth-1:0]                  spa_flat_bound_c2;
  logic            [      ProductWidth-1:0]                  spa_homog_bound_c2;
  logic            [       ScaledWidth-1:0]                  spa_scaled_energy;
  logic                                                      spa_class_valid_c3;
  logic            [                   6:0]                  spa_class_node_c3;
  spatial_class_e                                            spa_class_c3;
  spatial_class_e                                            spa_class_d;

  logic            [        NODE_COUNT-1:0][            1:0] spa_build_class_q;
  logic                                                      spa_build_done_q;
  logic                                                      spa_out_valid_q;
  spatial_result_t                                           spa_out_result_q;

  // row beats
  // The last row of a CTU waits until the result register is free, so every CTU that
  // finishes always has a place for its result and the node pipeline never stalls.
  assign spa_out_busy = spa_out_valid_q || spa_build_done_q;
  assign spa_row = ana_spa_row.row;
  assign spa_beat_issue = ana_spa_row_valid && (spa_row != 6'd63 || !spa_out_busy);
  assign ana_spa_row_ready = spa_beat_issue && (spa_segment_q == 3'(Segments - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_segment_q <= '0;
    end else if (spa_beat_issue) begin
      spa_segment_q <= spa_segment_q + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (spa_beat_issue && spa_row == '0 && spa_segment_q == '0) begin
      spa_tag_q <= ana_spa_row.tag;
    end
  end

  // segment select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_beat_valid_r0 <= 1'b0;
      spa_beat_valid_r1 <= 1'b0;
      spa_beat_valid_r2 <= 1'b0;
    end else begin
      spa_beat_valid_r0 <= spa_beat_issue;
      spa_beat_valid_r1 <= spa_beat_valid_r0;
      spa_beat_valid_r2 <= spa_beat_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (spa_beat_issue) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        spa_samples_r0[lane] <= ana_spa_row.samples[{spa_segment_q, 3'(lane)}];
      end
      spa_row_r0     <= spa_row;
      spa_segment_r0 <= spa_segment_q;
    end
  end

  // squares and segment sum
  always_comb begin
    spa_segment_sum_d1 = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      spa_segment_sum_d1 = spa_segment_sum_d1 + SegmentSumWidth'(spa_samples_r0[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (spa_beat_valid_r0) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        spa_squares_r1[lane] <= SquareWidth'(spa_samples_r0[lane])
            * SquareWidth'(spa_samples_r0[lane]);
      end
      spa_segment_sum_r1 <= spa_segment_sum_d1;
      spa_row_r1         <= spa_row_r0;
      spa_segment_r1     <= spa_segment_r0;
    end
  end

  // segment sum of squares
  always_comb begin
    spa_segment_square_d2 = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      spa_segment_square_d2 = spa_segment_square_d2 + SegmentSquareWidth'(spa_squares_r1[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (spa_beat_valid_r1) begin
      spa_segment_sum_r2    <= spa_segment_sum_r1;
      spa_segment_square_r2 <= spa_segment_square_d2;
      spa_row_r2            <= spa_row_r1;
      spa_segment_r2        <= spa_segment_r1;
    end
  end

  // block accumulation
  always_comb begin
    if (spa_row_r2[2:0] == 3'd0) begin
      spa_block_sum_d    = BlockSumWidth'(spa_segment_sum_r2);
      spa_block_square_d = BlockSquareWidth'(spa_segment_square_r2);
    end else begin
      spa_block_sum_d = spa_block_sum_q[spa_segment_r2] + BlockSumWidth'(spa_segment_sum_r2);
      spa_block_square_d = spa_block_square_q[spa_segment_r2]
          + BlockSquareWidth'(spa_segment_square_r2);
    end
  end

  always_ff @(posedge clk) begin
    if (spa_beat_valid_r2) begin
      spa_block_sum_q[spa_segment_r2]    <= spa_block_sum_d;
      spa_block_square_q[spa_segment_r2] <= spa_block_square_d;
    end
  end

  assign spa_block_emit  = spa_beat_valid_r2 && (spa_row_r2[2:0] == 3'd7);
  assign spa_upper_start = spa_block_emit && spa_segment_r2 == 3'd7 && spa_row_r2[3];

  // Upper nodes of a finished block row follow its last block with two idle steps, so each
  // parent sum has taken its last child before it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_upper_step_q <= '0;
      spa_upper_row_q  <= '0;
    end else if (spa_upper_start) begin
      spa_upper_step_q <= 4'd1;
      spa_upper_row_q  <= spa_row_r2[5:3];
    end else if (spa_upper_step_q == 4'd9) begin
      spa_upper_step_q <= '0;
    end else if (spa_upper_step_q != '0) begin
      spa_upper_step_q <= spa_upper_step_q + 4'd1;
    end
  end

  // node feed
  always_comb begin
    spa_node_load = 1'b0;
    spa_node_size_d = NODE_SIZE_8;
    spa_node_x_d = spa_segment_r2;
    spa_node_y_d = spa_row_r2[5:3];
    spa_node_energy_d = '{
        sample_total: NodeSumWidth'(spa_block_sum_d),
        square_total: NodeSquareWidth'(spa_block_square_d)
    };
    if (spa_block_emit) begin
      spa_node_load = 1'b1;
    end else begin
      unique case (spa_upper_step_q)
        4'd1, 4'd2, 4'd3, 4'd4: begin
          spa_node_load     = 1'b1;
          spa_node_size_d   = NODE_SIZE_16;
          spa_node_x_d      = 3'(spa_upper_step_q - 4'd1);
          spa_node_y_d      = {1'b0, spa_upper_row_q[2:1]};
          spa_node_energy_d = spa_quad16_q[2'(spa_upper_step_q-4'd1)];
        end
        4'd6, 4'd7: begin
          spa_node_load     = spa_upper_row_q[1:0] == 2'd3;
          spa_node_size_d   = NODE_SIZE_32;
          spa_node_x_d      = 3'(spa_upper_step_q - 4'd6);
          spa_node_y_d      = {2'b00, spa_upper_row_q[2]};
          spa_node_energy_d = spa_quad32_q[1'(spa_upper_step_q-4'd6)];
        end
        4'd9: begin
          spa_node_load     = spa_upper_row_q == 3'd7;
          spa_node_size_d   = NODE_SIZE_64;
          spa_node_x_d      = '0;
          spa_node_y_d      = '0;
          spa_node_energy_d = spa_quad64_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_node_valid_n0 <= 1'b0;
    end else begin
      spa_node_valid_n0 <= spa_node_load;
    end
  end

  always_ff @(posedge clk) begin
    if (spa_node_load) begin
      spa_node_size_n0   <= spa_node_size_d;
      spa_node_x_n0      <= spa_node_x_d;
      spa_node_y_n0      <= spa_node_y_d;
      spa_node_energy_n0 <= spa_node_energy_d;
    end
    // The thresholds are taken with the tag to keep the slot select off the
    // multipliers. A slot's settings hold from dispatch until its release.
    if (spa_block_emit && spa_row_r2[5:3] == '0 && spa_segment_r2 == '0) begin
      spa_build_tag_q       <= spa_tag_q;
      spa_thr_flat_q        <= job_slot_cfg[spa_tag_q.slot].qp_row.thr_flat;
      spa_thr_homogeneous_q <= job_slot_cfg[spa_tag_q.slot].qp_row.thr_homogeneous;
    end
  end

  // parent sums
  always_comb begin
    unique case (spa_node_size_n0)
      NODE_SIZE_8:  spa_parent_old = spa_quad16_q[spa_node_x_n0[2:1]];
      NODE_SIZE_16: spa_parent_old = spa_quad32_q[spa_node_x_n0[1]];
      default:      spa_parent_old = spa_quad64_q;
    endcase
    spa_parent_first = !spa_node_x_n0[0] && !spa_node_y_n0[0];
    spa_parent_new.sample_total = (spa_parent_first ? '0 : spa_parent_old.sample_total)
        + spa_node_energy_n0.sample_total;
    spa_parent_new.square_total = (spa_parent_first ? '0 : spa_parent_old.square_total)
        + spa_node_energy_n0.square_total;
  end

  always_ff @(posedge clk) begin
    if (spa_node_valid_n0) begin
      unique case (spa_node_size_n0)
        NODE_SIZE_8: spa_quad16_q[spa_node_x_n0[2:1]] <= spa_parent_new;
        NODE_SIZE_16: spa_quad32_q[spa_node_x_n0[1]] <= spa_parent_new;
        NODE_SIZE_32: spa_quad64_q <= spa_parent_new;
        default: ;
      endcase
    end
  end

  // class, partial products
  assign spa_sum_high = spa_node_energy_n0.sample_total[NodeSumWidth-1:HalfSumWidth];
  assign spa_sum_low = spa_node_energy_n0.sample_total[HalfSumWidth-1:0];
  assign spa_square_high = spa_node_energy_n0.square_total[NodeSquareWidth-1:HalfSquareWidth];
  assign spa_square_low = spa_node_energy_n0.square_total[HalfSquareWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_class_valid_c1 <= 1'b0;
      spa_class_valid_c2 <= 1'b0;
      spa_class_valid_c3 <= 1'b0;
    end else begin
      spa_class_valid_c1 <= spa_node_valid_n0;
      spa_class_valid_c2 <= spa_class_valid_c1;
      spa_class_valid_c3 <= spa_class_valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (spa_node_valid_n0) begin
      spa_class_node_c1 <= node_number(spa_node_size_n0, spa_node_x_n0, spa_node_y_n0);
      spa_class_size_c1 <= spa_node_size_n0;
      spa_sum_high_high_c1 <= SumPartWidth'(spa_sum_high) * SumPartWidth'(spa_sum_high);
      spa_sum_high_low_c1 <= SumPartWidth'(spa_sum_high) * SumPartWidth'(spa_sum_low);
      spa_sum_low_low_c1 <= SumPartWidth'(spa_sum_low) * SumPartWidth'(spa_sum_low);
      spa_flat_high_c1 <= BoundPartWidth'(spa_thr_flat_q) * BoundPartWidth'(spa_square_high);
      spa_flat_low_c1 <= BoundPartWidth'(spa_thr_flat_q) * BoundPartWidth'(spa_square_low);
      spa_homog_high_c1 <= BoundPartWidth'(spa_thr_homogeneous_q) * BoundPartWidth'(spa_square_high);
      spa_homog_low_c1 <= BoundPartWidth'(spa_thr_homogeneous_q) * BoundPartWidth'(spa_square_low);
    end
  end

  // class, full products
  always_ff @(posedge clk) begin
    if (spa_class_valid_c1) begin
      spa_class_node_c2 <= spa_class_node_c1;
      spa_class_size_c2 <= spa_class_size_c1;
      spa_sum_square_c2 <= (SumSquareWidth'(spa_sum_high_high_c1) << (2 * HalfSumWidth))
          + (SumSquareWidth'(spa_sum_high_low_c1) << (HalfSumWidth + 1))
          + SumSquareWidth'(spa_sum_low_low_c1);
      spa_flat_bound_c2 <= (ProductWidth'(spa_flat_high_c1) << HalfSquareWidth)
          + ProductWidth'(spa_flat_low_c1);
      spa_homog_bound_c2 <= (ProductWidth'(spa_homog_high_c1) << HalfSquareWidth)
          + ProductWidth'(spa_homog_low_c1);
    end
  end

  // class, comparison
  // Both sides are divided by the node's sample count, a power of two no larger than 2^12,
  // so the sum square keeps a left shift of 16 minus log2 of the count.
  always_comb begin
    unique case (spa_class_size_c2)
      NODE_SIZE_8:  spa_scaled_energy = ScaledWidth'(spa_sum_square_c2) << 10;
      NODE_SIZE_16: spa_scaled_energy = ScaledWidth'(spa_sum_square_c2) << 8;
      NODE_SIZE_32: spa_scaled_energy = ScaledWidth'(spa_sum_square_c2) << 6;
      default:      spa_scaled_energy = ScaledWidth'(spa_sum_square_c2) << 4;
    endcase
    if (spa_scaled_energy >= ScaledWidth'(spa_flat_bound_c2)) begin
      spa_class_d = SPATIAL_FLAT;
    end else if (spa_scaled_energy >= ScaledWidth'(spa_homog_bound_c2)) begin
      spa_class_d = SPATIAL_HOMOGENEOUS;
    end else begin
      spa_class_d = SPATIAL_TEXTURED;
    end
  end

  always_ff @(posedge clk) begin
    if (spa_class_valid_c2) begin
      spa_class_node_c3 <= spa_class_node_c2;
      spa_class_c3      <= spa_class_d;
    end
  end

  // result
  always_ff @(posedge clk) begin
    if (spa_class_valid_c3) begin
      spa_build_class_q[spa_class_node_c3] <= spa_class_c3;
    end
    if (spa_build_done_q) begin
      spa_out_result_q.tag     <= spa_build_tag_q;
      spa_out_result_q.spatial <= spa_build_class_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spa_build_done_q <= 1'b0;
      spa_out_valid_q  <= 1'b0;
    end else begin
      spa_build_done_q <= spa_class_valid_c3 && spa_class_node_c3 == 7'(NODE_BASE_64);
      if (spa_build_done_q) begin
        spa_out_valid_q <= 1'b1;
      end else if (spa_ana_result_ready) begin
        spa_out_valid_q <= 1'b0;
      end
    end
  end

  assign spa_ana_result_valid = spa_out_valid_q;
  assign spa_ana_result = spa_out_result_q;

endmodule
