module fme_decision_cost
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          decision_cost_start,
    // Only the anchors and searched references are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  motion_head_t                                  decision_cost_motion,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          cost_decision_rd_en,
    output result_addr_t                                  cost_decision_rd_word,
    input  result_word_t                                  decision_cost_rd_data,
    input  logic         [  LAMBDA_W-1:0]                 decision_cost_lambda,
    input  logic         [NODE_COUNT-1:0]                 decision_cost_homogeneous,
    input  logic                                          decision_cost_inter,
    output logic                                          cost_decision_done,
    output cost_t        [NODE_COUNT-1:0]                 cost_decision_leaf,
    output logic         [NODE_COUNT-1:0][TYPE_COUNT-1:0] cost_decision_mask
);

  localparam int RATE_W = 6;
  localparam int TYPE_SAD_W = SAD_W + 1;
  localparam int PRODUCT_W = LAMBDA_W + RATE_W;

  typedef enum logic [1:0] {
    COST_IDLE,
    COST_RUN,
    COST_DRAIN
  } cost_state_e;

  typedef logic [MV_W-1:0] distance_t;
  typedef logic [RATE_W-1:0] rate_t;

  cost_state_e                                   cost_state_q;
  node_t                                         cost_node_q;
  logic                                          cost_issue;
  logic                                          cost_pipe_busy;

  // store read of the node
  logic                                          cost_valid_r_q;
  node_t                                         cost_node_r_q;
  logic                                          cost_quad_r_q;
  logic         [           1:0]                 cost_position_r_q;
  node_units_t                                   cost_units;

  // stage 1, partition results of the node
  logic                                          cost_valid_s1_q;
  node_t                                         cost_node_s1_q;
  part_result_t [UNIT_COUNT-1:0]                 cost_part0_s1_q;
  part_result_t [UNIT_COUNT-1:0]                 cost_part1_s1_q;

  // stage 2, chosen units
  logic                                          cost_valid_s2_q;
  node_t                                         cost_node_s2_q;
  logic         [UNIT_COUNT-1:0][     SAD_W-1:0] cost_sad_s2_q;
  distance_t    [UNIT_COUNT-1:0]                 cost_distance_x_s2_q;
  distance_t    [UNIT_COUNT-1:0]                 cost_distance_y_s2_q;

  // stage 3, type sums
  logic                                          cost_valid_s3_q;
  node_t                                         cost_node_s3_q;
  logic         [TYPE_COUNT-1:0][TYPE_SAD_W-1:0] cost_sad_s3_q;
  rate_t        [TYPE_COUNT-1:0]                 cost_rate_s3_q;

  // stage 4, rate times lambda
  logic                                          cost_valid_s4_q;
  node_t                                         cost_node_s4_q;
  logic         [TYPE_COUNT-1:0][TYPE_SAD_W-1:0] cost_sad_s4_q;
  logic         [TYPE_COUNT-1:0][ PRODUCT_W-1:0] cost_product_s4_q;

  // stage 5, type costs
  logic                                          cost_valid_s5_q;
  node_t                                         cost_node_s5_q;
  cost_t        [TYPE_COUNT-1:0]                 cost_type_s5_q;

  // stage 6, leaf cost
  logic                                          cost_valid_s6_q;
  node_t                                         cost_node_s6_q;
  cost_t        [TYPE_COUNT-1:0]                 cost_type_s6_q;
  cost_t                                         cost_leaf_s6_q;
  logic                                          cost_single_s6_q;

  logic         [ NODE_SPAN-1:0]                 cost_homogeneous;

  cost_t        [NODE_COUNT-1:0]                 cost_leaf_q;
  logic         [NODE_COUNT-1:0][TYPE_COUNT-1:0] cost_mask_q;

  function automatic rate_t bit_length(distance_t value);
    rate_t length = '0;
    for (int position = 0; position < MV_W; position++) begin
      if (value[position]) length = rate_t'(position + 1);
    end
    return length;
  endfunction

  function automatic distance_t distance(mv_component_t value, mv_component_t anchor);
    logic signed [MV_W:0] difference = (MV_W + 1)'(value) - (MV_W + 1)'(anchor);
    return (difference < 0) ? MV_W'(-difference) : MV_W'(difference);
  endfunction

  // padded to a power of two, so no read can pass its end
  assign cost_homogeneous = NODE_SPAN'(decision_cost_homogeneous);

  // sequencer
  assign cost_issue = (cost_state_q == COST_RUN);
  assign cost_pipe_busy = cost_valid_r_q || cost_valid_s1_q || cost_valid_s2_q || cost_valid_s3_q ||
      cost_valid_s4_q || cost_valid_s5_q || cost_valid_s6_q;
  assign cost_decision_done = (cost_state_q == COST_DRAIN) && !cost_pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_state_q <= COST_IDLE;
      cost_node_q  <= '0;
    end else begin
      case (cost_state_q)
        COST_IDLE: begin
          cost_node_q <= '0;
          if (decision_cost_start) begin
            cost_state_q <= COST_RUN;
          end
        end
        COST_RUN: begin
          cost_node_q <= cost_node_q + 1'b1;
          if (cost_node_q == node_t'(NODE_COUNT - 1)) begin
            cost_state_q <= COST_DRAIN;
          end
        end
        COST_DRAIN: begin
          if (!cost_pipe_busy) begin
            cost_state_q <= COST_IDLE;
          end
        end
        default: cost_state_q <= COST_IDLE;
      endcase
    end
  end

  // valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_valid_r_q  <= 1'b0;
      cost_valid_s1_q <= 1'b0;
      cost_valid_s2_q <= 1'b0;
      cost_valid_s3_q <= 1'b0;
      cost_valid_s4_q <= 1'b0;
      cost_valid_s5_q <= 1'b0;
      cost_valid_s6_q <= 1'b0;
    end else begin
      cost_valid_r_q  <= cost_issue;
      cost_valid_s1_q <= cost_valid_r_q;
      cost_valid_s2_q <= cost_valid_s1_q;
      cost_valid_s3_q <= cost_valid_s2_q;
      cost_valid_s4_q <= cost_valid_s3_q;
      cost_valid_s5_q <= cost_valid_s4_q;
      cost_valid_s6_q <= cost_valid_s5_q;
    end
  end

  // store read
  assign cost_decision_rd_en   = cost_issue;
  assign cost_decision_rd_word = node_word(cost_node_q);

  always_ff @(posedge clk) begin
    if (cost_issue) begin
      cost_node_r_q     <= cost_node_q;
      cost_quad_r_q     <= node_level(cost_node_q) == 2'd3;
      cost_position_r_q <= node_quad_position(cost_node_q);
    end
  end

  // stage 1
  assign cost_units = word_units(decision_cost_rd_data, cost_quad_r_q, cost_position_r_q);

  always_ff @(posedge clk) begin
    if (cost_valid_r_q) begin
      cost_part0_s1_q <= cost_units[0];
      cost_part1_s1_q <= cost_units[1];
      cost_node_s1_q  <= cost_node_r_q;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (cost_valid_s1_q) begin
      unit_field_t unit_field;
      for (int unit = 0; unit < UNIT_COUNT; unit++) begin
        unit_field = unit_choose(cost_part0_s1_q[unit], cost_part1_s1_q[unit],
                                 decision_cost_motion.searched);
        cost_sad_s2_q[unit] <= unit_field.sad;
        cost_distance_x_s2_q[unit] <= distance(
            unit_field.mvx, decision_cost_motion.anchor[unit_field.ref_sel].mvx
        );
        cost_distance_y_s2_q[unit] <= distance(
            unit_field.mvy, decision_cost_motion.anchor[unit_field.ref_sel].mvy
        );
      end
      cost_node_s2_q <= cost_node_s1_q;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (cost_valid_s2_q) begin
      rate_t [UNIT_COUNT-1:0] rate;
      for (int unit = 0; unit < UNIT_COUNT; unit++) begin
        rate[unit] = rate_t'(2) + bit_length(cost_distance_x_s2_q[unit]) +
            bit_length(cost_distance_y_s2_q[unit]);
      end
      cost_sad_s3_q[0]  <= TYPE_SAD_W'(cost_sad_s2_q[0]);
      cost_sad_s3_q[1]  <= TYPE_SAD_W'(cost_sad_s2_q[1]) + TYPE_SAD_W'(cost_sad_s2_q[2]);
      cost_sad_s3_q[2]  <= TYPE_SAD_W'(cost_sad_s2_q[3]) + TYPE_SAD_W'(cost_sad_s2_q[4]);
      cost_rate_s3_q[0] <= rate_t'(1) + rate[0];
      cost_rate_s3_q[1] <= rate_t'(3) + rate[1] + rate[2];
      cost_rate_s3_q[2] <= rate_t'(3) + rate[3] + rate[4];
      cost_node_s3_q    <= cost_node_s2_q;
    end
  end

  // stage 4
  always_ff @(posedge clk) begin
    if (cost_valid_s3_q) begin
      for (int kind = 0; kind < TYPE_COUNT; kind++) begin
        cost_product_s4_q[kind] <= PRODUCT_W'(decision_cost_lambda) * PRODUCT_W'(cost_rate_s3_q[kind]);
      end
      cost_sad_s4_q  <= cost_sad_s3_q;
      cost_node_s4_q <= cost_node_s3_q;
    end
  end

  // stage 5
  always_ff @(posedge clk) begin
    if (cost_valid_s4_q) begin
      for (int kind = 0; kind < TYPE_COUNT; kind++) begin
        cost_type_s5_q[kind] <= COST_W'(cost_sad_s4_q[kind]) + COST_W'(cost_product_s4_q[kind] >> 4);
      end
      cost_node_s5_q <= cost_node_s4_q;
    end
  end

  // stage 6, earlier type on a tie
  always_ff @(posedge clk) begin
    if (cost_valid_s5_q) begin
      cost_t least;
      logic  single;
      least = cost_type_s5_q[0];
      if (cost_type_s5_q[1] < least) least = cost_type_s5_q[1];
      if (cost_type_s5_q[2] < least) least = cost_type_s5_q[2];
      single = (node_level(cost_node_s5_q) == 2'd3) || cost_homogeneous[cost_node_s5_q];
      cost_leaf_s6_q   <= single ? cost_type_s5_q[0] : least;
      cost_single_s6_q <= single || (cost_node_s5_q == node_t'(NODE_BASE_64));
      cost_type_s6_q   <= cost_type_s5_q;
      cost_node_s6_q   <= cost_node_s5_q;
    end
  end

  // stage 7, leaf cost and shortlist
  always_ff @(posedge clk) begin
    if (cost_valid_s6_q) begin
      logic [COST_W:0] limit;
      limit = {1'b0, cost_leaf_s6_q} + {4'b0, cost_leaf_s6_q[COST_W-1:3]};
      cost_leaf_q[cost_node_s6_q] <= cost_leaf_s6_q;
      if (!decision_cost_inter) begin
        cost_mask_q[cost_node_s6_q] <= '0;
      end else if (cost_single_s6_q) begin
        cost_mask_q[cost_node_s6_q] <= 3'b001;
      end else begin
        for (int kind = 0; kind < TYPE_COUNT; kind++) begin
          cost_mask_q[cost_node_s6_q][kind] <= ({1'b0, cost_type_s6_q[kind]} <= limit);
        end
      end
    end
  end

  assign cost_decision_leaf = cost_leaf_q;
  assign cost_decision_mask = cost_mask_q;

endmodule
