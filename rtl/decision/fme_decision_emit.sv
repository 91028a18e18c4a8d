module fme_decision_emit
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  decision_emit_start,
    input  classified_t                                           decision_emit_classified,
    output logic                                                  emit_decision_rd_en,
    output result_addr_t                                          emit_decision_rd_word,
    input  result_word_t                                          decision_emit_rd_data,
    output logic                                                  emit_analysis_rd_en,
    output node_t                                                 emit_analysis_rd_node,
    input  node_analysis_t                                        decision_emit_node,
    // The header takes a few slot fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                                 decision_emit_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      NODE_COUNT-1:0]                 decision_emit_inside,
    input  logic           [      NODE_COUNT-1:0]                 decision_emit_homogeneous,
    input  logic                                                  decision_emit_inter,
    input  logic           [INNER_NODE_COUNT-1:0]                 decision_emit_leaf_ok,
    input  logic           [      NODE_COUNT-1:0][TYPE_COUNT-1:0] decision_emit_mask,
    output logic                                                  emit_decision_done,
    output logic                                                  dec_rw_beat_valid,
    input  logic                                                  dec_rw_beat_ready,
    output wr_beat_t                                              dec_rw_beat
);

  localparam int LEAF_COUNT_W = 7;
  localparam int COMPONENT_W = 16;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_WALK,
    EMIT_COUNT,
    EMIT_FIELD,
    EMIT_TILE,
    EMIT_HEADER,
    EMIT_LEAF
  } emit_state_e;

  // one beat to form
  typedef struct packed {
    beat_kind_e kind;
    logic       header;
    logic [3:0] index;
    node_t      node;
    block_t     block;
    level_t     level;
    logic       last;
  } beat_request_t;

  // the leaf written for one record beat
  typedef struct packed {
    logic [AXI_DATA_W-1:255]                 unused;
    logic [UNIT_COUNT-1:0][UNIT_FIELD_W-1:0] unit_fields;
    logic [INTRA_LIST-1:0][MODE_W-1:0]       intra;
    logic [TYPE_COUNT-1:0]                   shortlist;
    logic                                    early_termination;
    logic                                    skip_candidate;
    logic                                    temporal_homogeneous;
    logic [1:0]                              spatial;
    logic [1:0]                              size;
    logic [2:0]                              y;
    logic [2:0]                              x;
  } leaf_beat_t;

  // per node facts a leaf beat reports beside its analysis word
  typedef struct packed {
    temporal_class_t       temporal;
    logic [TYPE_COUNT-1:0] shortlist;
  } node_facts_t;

  emit_state_e                              emit_state_q;
  logic          [                     3:0] emit_index_q;
  logic          [         BLOCK_COUNT-1:0] emit_start_q;
  level_t        [         BLOCK_COUNT-1:0] emit_level_q;
  logic          [         BLOCK_COUNT-1:0] emit_remaining_q;
  logic          [        LEAF_COUNT_W-1:0] emit_leaf_count_q;
  logic          [          NODE_COUNT-1:0] emit_leaf_rule;
  logic          [         BLOCK_COUNT-1:0] emit_start;
  level_t        [         BLOCK_COUNT-1:0] emit_level;
  block_t                                   emit_next_block;
  logic          [         BLOCK_COUNT-1:0] emit_after_next;
  logic                                     emit_generate;
  beat_request_t                            emit_request;
  logic          [        LEAF_COUNT_W-1:0] emit_popcount;
  logic          [                     3:0] emit_group_count     [8];
  node_facts_t   [           NODE_SPAN-1:0] emit_node_facts;
  node_units_t                              emit_units;
  logic          [$bits(result_word_t)-1:0] emit_rd_bits;

  // A beat's store word already names its quad or tile rows, so the upper index bits
  // of the held request are not read again.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_request_t                            emit_request_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     emit_request_valid_q;
  logic                                     emit_request_fire;
  logic                                     emit_skid_ready;
  wr_beat_t                                 emit_beat;
  // the anchor valid bits are not written out
  /* verilator lint_off UNUSEDSIGNAL */
  motion_head_t                             emit_motion;
  /* verilator lint_on UNUSEDSIGNAL */

  assign emit_motion = decision_emit_classified.motion;

  // padded to a power of two, so no read can pass its end
  always_comb begin
    emit_node_facts = '0;
    for (int node = 0; node < NODE_COUNT; node++) begin
      emit_node_facts[node].temporal  = decision_emit_classified.temporal[node];
      emit_node_facts[node].shortlist = decision_emit_mask[node];
    end
  end

  // leaf rule of every node, walk rules 1 to 7
  always_comb begin
    for (int node = 0; node < NODE_COUNT; node++) begin
      emit_leaf_rule[node] = decision_emit_inside[node] &&
          (decision_emit_homogeneous[node] || (node >= NODE_BASE_8) ||
           (node >= NODE_BASE_32 && node < NODE_BASE_8 && decision_emit_inter &&
            decision_emit_leaf_ok[node]));
    end
  end

  // a node is emitted when it is a leaf and no ancestor is
  always_comb begin
    for (int block = 0; block < BLOCK_COUNT; block++) begin
      logic [NODE_W-1:0] node32;
      logic [NODE_W-1:0] node16;
      logic [NODE_W-1:0] node8;
      node32 = NODE_W'(NODE_BASE_32 + block / 16);
      node16 = NODE_W'(NODE_BASE_16 + block / 4);
      node8 = NODE_W'(NODE_BASE_8 + block);
      emit_start[block] = 1'b0;
      emit_level[block] = 2'd3;
      if (block == 0 && emit_leaf_rule[0]) begin
        emit_start[block] = 1'b1;
        emit_level[block] = 2'd0;
      end else if (block % 16 == 0 && emit_leaf_rule[node32] && !emit_leaf_rule[0]) begin
        emit_start[block] = 1'b1;
        emit_level[block] = 2'd1;
      end else if (block % 4 == 0 && emit_leaf_rule[node16] && !emit_leaf_rule[node32] &&
                   !emit_leaf_rule[0]) begin
        emit_start[block] = 1'b1;
        emit_level[block] = 2'd2;
      end else if (emit_leaf_rule[node8] && !emit_leaf_rule[node16] &&
                   !emit_leaf_rule[node32] && !emit_leaf_rule[0]) begin
        emit_start[block] = 1'b1;
      end
    end
  end

  // leaf count, eight blocks a group
  always_comb begin
    for (int group = 0; group < 8; group++) begin
      emit_group_count[group] = '0;
      for (int block = 0; block < 8; block++) begin
        emit_group_count[group] = emit_group_count[group] + 4'(emit_start_q[8*group+block]);
      end
    end
    emit_popcount = LEAF_COUNT_W'(emit_group_count[0]) + LEAF_COUNT_W'(emit_group_count[1]) +
        LEAF_COUNT_W'(emit_group_count[2]) + LEAF_COUNT_W'(emit_group_count[3]) +
        LEAF_COUNT_W'(emit_group_count[4]) + LEAF_COUNT_W'(emit_group_count[5]) +
        LEAF_COUNT_W'(emit_group_count[6]) + LEAF_COUNT_W'(emit_group_count[7]);
  end

  // lowest remaining leaf
  always_comb begin
    emit_next_block = '0;
    for (int block = BLOCK_COUNT - 1; block >= 0; block--) begin
      if (emit_remaining_q[block]) emit_next_block = block_t'(block);
    end
  end
  assign emit_after_next = emit_remaining_q & (emit_remaining_q - 1'b1);

  // request sequencer
  assign emit_request_fire = emit_request_valid_q && emit_skid_ready;
  assign emit_generate = (!emit_request_valid_q || emit_request_fire) &&
      (emit_state_q == EMIT_FIELD || emit_state_q == EMIT_TILE ||
       emit_state_q == EMIT_HEADER || emit_state_q == EMIT_LEAF);

  always_comb begin
    emit_request = '0;
    emit_request.index = emit_index_q;
    case (emit_state_q)
      EMIT_FIELD: emit_request.kind = BEAT_MFIELD;
      EMIT_TILE:  emit_request.kind = BEAT_DEC;
      EMIT_HEADER: begin
        emit_request.kind   = BEAT_RECORD;
        emit_request.header = 1'b1;
        emit_request.last   = (emit_remaining_q == '0);
      end
      default: begin
        emit_request.kind  = BEAT_RECORD;
        emit_request.block = emit_next_block;
        emit_request.level = emit_level_q[emit_next_block];
        emit_request.node  = block_node(emit_next_block, emit_level_q[emit_next_block]);
        emit_request.last  = (emit_after_next == '0);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state_q         <= EMIT_IDLE;
      emit_index_q         <= '0;
      emit_request_valid_q <= 1'b0;
    end else begin
      if (emit_generate) begin
        emit_request_valid_q <= 1'b1;
      end else if (emit_request_fire) begin
        emit_request_valid_q <= 1'b0;
      end
      case (emit_state_q)
        EMIT_IDLE: begin
          emit_index_q <= '0;
          if (decision_emit_start) begin
            emit_state_q <= EMIT_WALK;
          end
        end
        EMIT_WALK: emit_state_q <= EMIT_COUNT;
        EMIT_COUNT: emit_state_q <= EMIT_FIELD;
        EMIT_FIELD: begin
          if (emit_generate) begin
            emit_index_q <= emit_index_q + 1'b1;
            if (emit_index_q == 4'(MFIELD_BEATS - 1)) begin
              emit_state_q <= EMIT_TILE;
            end
          end
        end
        EMIT_TILE: begin
          if (emit_generate) begin
            emit_index_q <= emit_index_q + 1'b1;
            if (emit_index_q == 4'(DEC_BEATS - 1)) begin
              emit_state_q <= EMIT_HEADER;
            end
          end
        end
        EMIT_HEADER: begin
          if (emit_generate) begin
            emit_state_q <= emit_request.last ? EMIT_IDLE : EMIT_LEAF;
          end
        end
        EMIT_LEAF: begin
          if (emit_generate && emit_request.last) begin
            emit_state_q <= EMIT_IDLE;
          end
        end
        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (emit_state_q == EMIT_WALK) begin
      emit_start_q <= emit_start;
      emit_level_q <= emit_level;
    end
    if (emit_state_q == EMIT_COUNT) begin
      emit_leaf_count_q <= emit_popcount;
      emit_remaining_q  <= emit_start_q;
    end
    if (emit_state_q == EMIT_LEAF && emit_generate) begin
      emit_remaining_q <= emit_after_next;
    end
    if (emit_generate) begin
      emit_request_q <= emit_request;
    end
  end

  // store read of a request
  // The word of a request arrives with the request register and is held until the next
  // read, which only a new request makes.
  assign emit_decision_rd_en = emit_generate && !emit_request.header;

  always_comb begin
    case (emit_request.kind)
      BEAT_MFIELD:
      emit_decision_rd_word = result_addr_t'(RESULT_QUAD_BASE) + result_addr_t'(emit_request.index);
      BEAT_DEC:
      emit_decision_rd_word = result_addr_t'(RESULT_TILE_BASE) +
          result_addr_t'(emit_request.index[3:1]);
      default: emit_decision_rd_word = node_word(emit_request.node);
    endcase
  end

  // analysis word of a request, node 0 for the header's spatial class
  assign emit_analysis_rd_en = emit_generate;
  assign emit_analysis_rd_node = emit_request.node;

  // the request that carries last has been taken
  assign emit_decision_done = emit_request_fire && emit_request_q.last;

  // beat formation
  assign emit_rd_bits = decision_emit_rd_data;

  always_comb begin
    leaf_beat_t leaf;
    node_t      node;
    emit_beat = '0;
    emit_beat.tag = emit_motion.tag;
    emit_beat.kind = emit_request_q.kind;
    emit_beat.last = emit_request_q.last;
    node = emit_request_q.node;
    leaf = '0;
    emit_units =
        word_units(decision_emit_rd_data, emit_request_q.level == 2'd3, node_quad_position(node));

    if (emit_request_q.kind == BEAT_MFIELD) begin
      for (int entry = 0; entry < 4; entry++) begin
        for (int reference = 0; reference < REF_COUNT; reference++) begin
          if (decision_emit_rd_data[REF_COUNT*entry+reference].valid &&
              emit_motion.searched[reference]) begin
            emit_beat.data[64*entry+32*reference+:COMPONENT_W] =
                COMPONENT_W'(decision_emit_rd_data[REF_COUNT*entry+reference].mvx);
            emit_beat.data[64*entry+32*reference+COMPONENT_W+:COMPONENT_W] =
                COMPONENT_W'(decision_emit_rd_data[REF_COUNT*entry+reference].mvy);
          end
        end
      end
    end else if (emit_request_q.kind == BEAT_DEC) begin
      for (int column = 0; column < DEC_TILE; column++) begin
        emit_beat.data[COMPONENT_W*column+:COMPONENT_W] = COMPONENT_W'(emit_rd_bits[
            DEC_TILE*SAMPLE_W*int'(emit_request_q.index[0])+SAMPLE_W*column+:SAMPLE_W]);
      end
    end else if (emit_request_q.header) begin
      emit_beat.data[7:0]   = 8'(decision_emit_slot.ctx);
      emit_beat.data[21:16] = decision_emit_slot.qp;
      emit_beat.data[31:24] = 8'(emit_leaf_count_q);
      emit_beat.data[63:32] = decision_emit_slot.poc;
      emit_beat.data[74:64] = emit_motion.tag.index;
      emit_beat.data[85:80] = emit_motion.tag.cx;
      emit_beat.data[93:88] = emit_motion.tag.cy;
      emit_beat.data[97:96] = emit_motion.searched;
      emit_beat.data[98]    = decision_emit_slot.colmv_use;
      emit_beat.data[127:112] = decision_emit_slot.epoch;
      for (int reference = 0; reference < REF_COUNT; reference++) begin
        if (emit_motion.searched[reference]) begin
          emit_beat.data[128+20*reference+:MV_W]      = emit_motion.anchor[reference].mvx;
          emit_beat.data[128+20*reference+MV_W+:MV_W] = emit_motion.anchor[reference].mvy;
        end
      end
      emit_beat.data[169:168] = decision_emit_node.spatial;
    end else begin
      leaf.x = block_x(emit_request_q.block);
      leaf.y = block_y(emit_request_q.block);
      leaf.size = 2'(3 - emit_request_q.level);
      leaf.spatial = decision_emit_node.spatial;
      leaf.temporal_homogeneous = emit_node_facts[node].temporal.homogeneous;
      leaf.skip_candidate = emit_node_facts[node].temporal.skip_candidate;
      leaf.early_termination = emit_node_facts[node].temporal.early_termination;
      leaf.shortlist = emit_node_facts[node].shortlist;
      leaf.intra = decision_emit_node.intra;
      if (decision_emit_inter) begin
        for (int unit = 0; unit < UNIT_COUNT; unit++) begin
          if (unit == 0 || emit_request_q.level != 2'd3) begin
            leaf.unit_fields[unit] =
                unit_choose(emit_units[0][unit], emit_units[1][unit], emit_motion.searched);
          end
        end
      end
      emit_beat.data = leaf;
    end
  end

  fme_skid #(
      .WIDTH($bits(wr_beat_t))
  ) u_beat_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(emit_request_valid_q),
      .skid_in_ready_o(emit_skid_ready),
      .skid_in_data_i(emit_beat),
      .skid_out_valid_o(dec_rw_beat_valid),
      .skid_out_ready_i(dec_rw_beat_ready),
      .skid_out_data_o(dec_rw_beat)
  );

endmodule
