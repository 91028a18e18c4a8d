module fme_decision
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  slot_t        [SLOT_COUNT-1:0] job_slot_cfg,
    input  logic                          tc_dec_result_valid,
    output logic                          tc_dec_result_ready,
    input  classified_t                   tc_dec_result,
    output logic                          dec_tc_rd_en,
    output result_addr_t                  dec_tc_rd_word,
    input  result_word_t                  tc_dec_rd_data,
    input  logic                          ana_dec_result_valid,
    output logic                          ana_dec_result_ready,
    input  analysis_t                     ana_dec_result,
    output logic                          dec_rw_beat_valid,
    input  logic                          dec_rw_beat_ready,
    output wr_beat_t                      dec_rw_beat
);

  localparam int ANALYSIS_DEPTH = 2;

  typedef enum logic [2:0] {
    DECISION_IDLE,
    DECISION_LOAD,
    DECISION_COST,
    DECISION_TREE,
    DECISION_EMIT,
    DECISION_RELEASE
  } decision_state_e;

  decision_state_e                                                decision_state_q;
  logic                                                           decision_join_valid;
  logic                                                           decision_release;
  slot_t                                                          decision_slot;

  // analysis buffer
  logic                                                           decision_analysis_valid;
  analysis_t                                                      decision_analysis;
  // The buffer's valid is enough here, so its count is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [$clog2(ANALYSIS_DEPTH+1)-1:0]                 decision_analysis_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // per CTU facts, fixed while the CTU is decided
  logic            [              NODE_COUNT-1:0]                 decision_homogeneous_q;
  logic            [              NODE_COUNT-1:0]                 decision_inside_q;
  logic                                                           decision_inter_q;
  logic            [                LAMBDA_W-1:0]                 decision_lambda_q;

  // submodule handshakes
  logic                                                           cost_decision_done;
  cost_t           [              NODE_COUNT-1:0]                 cost_decision_leaf;
  logic            [              NODE_COUNT-1:0][TYPE_COUNT-1:0] cost_decision_mask;
  logic                                                           tree_decision_done;
  logic            [        INNER_NODE_COUNT-1:0]                 tree_decision_leaf_ok;
  logic                                                           emit_decision_done;
  logic                                                           cost_decision_rd_en;
  result_addr_t                                                   cost_decision_rd_word;
  logic                                                           emit_decision_rd_en;
  result_addr_t                                                   emit_decision_rd_word;

  fme_fifo #(
      .WIDTH($bits(analysis_t)),
      .DEPTH(ANALYSIS_DEPTH)
  ) u_analysis_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(ana_dec_result_valid),
      .fifo_in_ready_o(ana_dec_result_ready),
      .fifo_in_data_i(ana_dec_result),
      .fifo_out_valid_o(decision_analysis_valid),
      .fifo_out_ready_i(decision_release),
      .fifo_out_data_o(decision_analysis),
      .fifo_count_o(decision_analysis_count)
  );

  // join, both inputs held until the CTU's last beat is formed
  assign decision_join_valid = tc_dec_result_valid && decision_analysis_valid;
  assign decision_release    = (decision_state_q == DECISION_RELEASE);
  assign tc_dec_result_ready = decision_release;
  assign decision_slot       = job_slot_cfg[tc_dec_result.motion.tag.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_state_q <= DECISION_IDLE;
    end else begin
      case (decision_state_q)
        DECISION_IDLE: begin
          if (decision_join_valid) begin
            decision_state_q <= DECISION_LOAD;
          end
        end
        DECISION_LOAD: decision_state_q <= DECISION_COST;
        DECISION_COST: begin
          if (cost_decision_done) begin
            decision_state_q <= DECISION_TREE;
          end
        end
        DECISION_TREE: begin
          if (tree_decision_done) begin
            decision_state_q <= DECISION_EMIT;
          end
        end
        DECISION_EMIT: begin
          if (emit_decision_done) begin
            decision_state_q <= DECISION_RELEASE;
          end
        end
        DECISION_RELEASE: decision_state_q <= DECISION_IDLE;
        default: decision_state_q <= DECISION_IDLE;
      endcase
    end
  end

  // node facts
  always_ff @(posedge clk) begin
    if (decision_state_q == DECISION_IDLE && decision_join_valid) begin
      for (int node = 0; node < NODE_COUNT; node++) begin
        decision_homogeneous_q[node] <= (decision_analysis.spatial[node] != SPATIAL_TEXTURED &&
                                         decision_analysis.spatial[node] <= SPATIAL_FLAT) ||
            tc_dec_result.temporal[node].homogeneous;
        decision_inside_q[node] <= node_inside(
            node_t'(node), tc_dec_result.motion.tag.width_in, tc_dec_result.motion.tag.height_in
        );
      end
      decision_inter_q  <= |tc_dec_result.motion.searched;
      decision_lambda_q <= decision_slot.qp_row.lambda;
    end
  end

  // result store reads, the cost pass and the emitter never overlap
  assign dec_tc_rd_en   = cost_decision_rd_en || emit_decision_rd_en;
  assign dec_tc_rd_word = cost_decision_rd_en ? cost_decision_rd_word : emit_decision_rd_word;

  // The cost pass starts with the join, one cycle ahead of the load state, to cover its
  // store read. Lambda and the node facts, latched at the join, are first read by stage 4.
  fme_decision_cost u_cost (
      .clk(clk),
      .rst_n(rst_n),
      .decision_cost_start(decision_state_q == DECISION_IDLE && decision_join_valid),
      .decision_cost_motion(tc_dec_result.motion),
      .cost_decision_rd_en(cost_decision_rd_en),
      .cost_decision_rd_word(cost_decision_rd_word),
      .decision_cost_rd_data(tc_dec_rd_data),
      .decision_cost_lambda(decision_lambda_q),
      .decision_cost_homogeneous(decision_homogeneous_q),
      .decision_cost_inter(decision_inter_q),
      .cost_decision_done(cost_decision_done),
      .cost_decision_leaf(cost_decision_leaf),
      .cost_decision_mask(cost_decision_mask)
  );

  fme_decision_tree u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .decision_tree_start(decision_state_q == DECISION_COST && cost_decision_done),
      .decision_tree_leaf(cost_decision_leaf),
      .decision_tree_homogeneous(decision_homogeneous_q),
      .tree_decision_done(tree_decision_done),
      .tree_decision_leaf_ok(tree_decision_leaf_ok)
  );

  fme_decision_emit u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .decision_emit_start(decision_state_q == DECISION_TREE && tree_decision_done),
      .decision_emit_classified(tc_dec_result),
      .emit_decision_rd_en(emit_decision_rd_en),
      .emit_decision_rd_word(emit_decision_rd_word),
      .decision_emit_rd_data(tc_dec_rd_data),
      .decision_emit_analysis(decision_analysis),
      .decision_emit_slot(decision_slot),
      .decision_emit_inside(decision_inside_q),
      .decision_emit_homogeneous(decision_homogeneous_q),
      .decision_emit_inter(decision_inter_q),
      .decision_emit_leaf_ok(tree_decision_leaf_ok),
      .decision_emit_mask(cost_decision_mask),
      .emit_decision_done(emit_decision_done),
      .dec_rw_beat_valid(dec_rw_beat_valid),
      .dec_rw_beat_ready(dec_rw_beat_ready),
      .dec_rw_beat(dec_rw_beat)
  );

endmodule
