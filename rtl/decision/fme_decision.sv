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
  localparam int ANALYSIS_WORDS = ANALYSIS_DEPTH * NODE_COUNT;
  localparam int ANALYSIS_ADDR_W = $clog2(ANALYSIS_WORDS);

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
  logic                                                           analysis_head_ready;
  logic                                                           analysis_fill_write;
  logic                                                           analysis_fill_last;
  node_t                                                          analysis_fill_node_q;
  logic                                                           analysis_fill_entry_q;
  logic                                                           analysis_read_entry_q;
  analysis_head_t                                                 analysis_fill_head;
  node_analysis_t  [               NODE_SPAN-1:0]                 analysis_fill_words;
  node_analysis_t                                                 analysis_fill_word;
  logic            [         ANALYSIS_ADDR_W-1:0]                 analysis_wr_addr;
  logic            [         ANALYSIS_ADDR_W-1:0]                 analysis_rd_addr;
  logic                                                           decision_analysis_valid;
  analysis_head_t                                                 decision_analysis;
  node_analysis_t                                                 decision_node_analysis;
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
  logic                                                           emit_analysis_rd_en;
  node_t                                                          emit_analysis_rd_node;

  // analysis fill
  // The analysis unit holds its result until it is taken, so its node words are written
  // one a cycle and the result is taken with the last of them. The head, which the join
  // reads whole, enters the FIFO in that cycle.
  assign analysis_fill_last   = (analysis_fill_node_q == node_t'(NODE_COUNT - 1));
  assign analysis_fill_write  = ana_dec_result_valid && analysis_head_ready;
  assign ana_dec_result_ready = analysis_head_ready && analysis_fill_last;

  always_comb begin
    analysis_fill_head.tag = ana_dec_result.tag;
    for (int node = 0; node < NODE_COUNT; node++) begin
      analysis_fill_head.flat[node] = ana_dec_result.spatial[node] != SPATIAL_TEXTURED &&
          ana_dec_result.spatial[node] <= SPATIAL_FLAT;
    end
  end

  // padded to a power of two, so no read can pass its end
  always_comb begin
    analysis_fill_words = '0;
    for (int node = 0; node < NODE_COUNT; node++) begin
      analysis_fill_words[node].spatial = ana_dec_result.spatial[node];
      analysis_fill_words[node].intra   = ana_dec_result.intra[node];
    end
  end

  assign analysis_fill_word = analysis_fill_words[analysis_fill_node_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      analysis_fill_node_q  <= '0;
      analysis_fill_entry_q <= 1'b0;
      analysis_read_entry_q <= 1'b0;
    end else begin
      if (analysis_fill_write) begin
        analysis_fill_node_q <= analysis_fill_last ? '0 : analysis_fill_node_q + 1'b1;
      end
      if (analysis_fill_write && analysis_fill_last) begin
        analysis_fill_entry_q <= !analysis_fill_entry_q;
      end
      if (decision_release) begin
        analysis_read_entry_q <= !analysis_read_entry_q;
      end
    end
  end

  fme_fifo #(
      .WIDTH($bits(analysis_head_t)),
      .DEPTH(ANALYSIS_DEPTH)
  ) u_analysis_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(ana_dec_result_valid && analysis_fill_last),
      .fifo_in_ready_o(analysis_head_ready),
      .fifo_in_data_i(analysis_fill_head),
      .fifo_out_valid_o(decision_analysis_valid),
      .fifo_out_ready_i(decision_release),
      .fifo_out_data_o(decision_analysis),
      .fifo_count_o(decision_analysis_count)
  );

  // node words, entry by entry
  // The emitter reads only the head entry, which the fill never writes, so no read meets
  // a write of its own word.
  assign analysis_wr_addr = ANALYSIS_ADDR_W'(analysis_fill_node_q) +
      (analysis_fill_entry_q ? ANALYSIS_ADDR_W'(NODE_COUNT) : '0);
  assign analysis_rd_addr = ANALYSIS_ADDR_W'(emit_analysis_rd_node) +
      (analysis_read_entry_q ? ANALYSIS_ADDR_W'(NODE_COUNT) : '0);

  fme_ram_1r1w #(
      .DEPTH(ANALYSIS_WORDS),
      .WIDTH($bits(node_analysis_t))
  ) u_analysis_ram (
      .clk          (clk),
      .ram_rd_en_i  (emit_analysis_rd_en),
      .ram_rd_addr_i(analysis_rd_addr),
      .ram_rd_data_o(decision_node_analysis),
      .ram_wr_en_i  (analysis_fill_write),
      .ram_wr_addr_i(analysis_wr_addr),
      .ram_wr_data_i(analysis_fill_word)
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
        decision_homogeneous_q[node] <= decision_analysis.flat[node] ||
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
      .emit_analysis_rd_en(emit_analysis_rd_en),
      .emit_analysis_rd_node(emit_analysis_rd_node),
      .decision_emit_node(decision_node_analysis),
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
