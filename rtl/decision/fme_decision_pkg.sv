package fme_decision_pkg;

  import fme_pkg::*;

  localparam int NODE_W = 7;
  localparam int PART_W = 8;
  localparam int BLOCK_W = 6;
  localparam int LEVEL_W = 2;
  localparam int COST_W = 32;
  localparam int UNIT_COUNT = 5;
  localparam int UNIT_FIELD_W = 43;
  localparam int TYPE_COUNT = 3;
  localparam int INNER_NODE_COUNT = NODE_BASE_8;

  localparam int NODE_SPAN = 2 ** NODE_W;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [COST_W-1:0] cost_t;

  // analysis of a CTU as the decision keeps it, the head in flops and one RAM word a node
  typedef struct packed {
    ctu_tag_t              tag;
    logic [NODE_COUNT-1:0] flat;
  } analysis_head_t;

  typedef struct packed {
    spatial_class_e                    spatial;
    logic [INTRA_LIST-1:0][MODE_W-1:0] intra;
  } node_analysis_t;

  // level 0 is 64x64, level 3 is 8x8
  function automatic level_t node_level(node_t node);
    if (node < node_t'(NODE_BASE_32)) return level_t'(0);
    if (node < node_t'(NODE_BASE_16)) return level_t'(1);
    if (node < node_t'(NODE_BASE_8)) return level_t'(2);
    return level_t'(3);
  endfunction

  function automatic node_t level_base(level_t level);
    case (level)
      2'd0: return node_t'(NODE_BASE_64);
      2'd1: return node_t'(NODE_BASE_32);
      2'd2: return node_t'(NODE_BASE_16);
      default: return node_t'(NODE_BASE_8);
    endcase
  endfunction

  function automatic block_t node_z(node_t node);
    return block_t'(node - level_base(node_level(node)));
  endfunction

  // first 8x8 block of a node, z-order
  function automatic block_t node_first_block(node_t node);
    level_t level = node_level(node);
    return node_z(node) << (2 * (3 - int'(level)));
  endfunction

  // node of a level holding a z-order block
  function automatic node_t block_node(block_t block, level_t level);
    return level_base(level) + (node_t'(block) >> (2 * (3 - int'(level))));
  endfunction

  // block column and row of a z-order block
  // Each function reads only the even or the odd bits of the block number.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] block_x(block_t block);
    return {block[4], block[2], block[0]};
  endfunction

  function automatic logic [2:0] block_y(block_t block);
    return {block[5], block[3], block[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic block_t block_z(logic [2:0] x, logic [2:0] y);
    return {y[2], x[2], y[1], x[1], y[0], x[0]};
  endfunction

  // partition of a node, unit 0 to 4 in 2Nx2N, 2NxN upper, lower, Nx2N left, right order
  function automatic part_t node_part(node_t node, int unit);
    level_t level = node_level(node);
    part_t  z = part_t'(node_z(node));
    case (level)
      2'd0: return part_t'(PART_BASE_64 + unit);
      2'd1: return part_t'(PART_BASE_32) + 8'd5 * z + part_t'(unit);
      2'd2: return part_t'(PART_BASE_16) + 8'd5 * z + part_t'(unit);
      default: return part_t'(PART_BASE_8) + z;
    endcase
  endfunction

  function automatic logic [3:0] level_blocks(level_t level);
    return 4'd8 >> level;
  endfunction

  // node fully inside the in-picture part of its CTU
  function automatic logic node_inside(node_t node, logic [IN_CTU_W-1:0] width_in,
                                       logic [IN_CTU_W-1:0] height_in);
    block_t first = node_first_block(node);
    logic [IN_CTU_W-1:0] size = IN_CTU_W'(CTU_SIZE) >> node_level(node);
    logic [IN_CTU_W:0] right = {1'b0, IN_CTU_W'(block_x(first)) << 3} + {1'b0, size};
    logic [IN_CTU_W:0] bottom = {1'b0, IN_CTU_W'(block_y(first)) << 3} + {1'b0, size};
    return (right <= {1'b0, width_in}) && (bottom <= {1'b0, height_in});
  endfunction

  // result store layout
  // Words 0 to 20 hold the five word_parts of a node above 8x8, reference 0 first. Words 21 to
  // 36 each hold four 8x8 blocks of one raster row, so that a motion field beat is one
  // read. Words 37 to 44 hold the decimated tile, two rows a word.
  localparam int RESULT_QUAD_BASE = NODE_BASE_8;
  localparam int RESULT_TILE_BASE = NODE_BASE_8 + 16;

  typedef part_result_t [REF_COUNT-1:0][UNIT_COUNT-1:0] node_units_t;

  // Only the position bits of the block number are read, by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic result_addr_t node_word(node_t node);
    block_t z = node_z(node);
    if (node < node_t'(NODE_BASE_8)) return result_addr_t'(node);
    return result_addr_t'(RESULT_QUAD_BASE) + result_addr_t'({z[5], z[3], z[1], z[4]});
  endfunction

  function automatic logic [1:0] node_quad_position(node_t node);
    block_t z = node_z(node);
    return {z[2], z[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word_parts of a node from its store word, unit 0 alone for an 8x8 block
  function automatic node_units_t word_units(result_word_t word, logic quad, logic [1:0] position);
    node_units_t word_parts = '0;
    for (int reference = 0; reference < REF_COUNT; reference++) begin
      if (quad) begin
        word_parts[reference][0] = word[REF_COUNT*int'(position)+reference];
      end else begin
        for (int unit = 0; unit < UNIT_COUNT; unit++) begin
          word_parts[reference][unit] = word[UNIT_COUNT*reference+unit];
        end
      end
    end
    return word_parts;
  endfunction

  // prediction unit as the decision sees it
  typedef struct packed {
    logic [SAD_W-1:0] sad;
    mv_component_t    mvy;
    mv_component_t    mvx;
    logic             ref_sel;
  } unit_field_t;

  // searched reference with the smaller valid SAD, reference 0 on a tie
  function automatic unit_field_t unit_choose(part_result_t part0, part_result_t part1,
                                              logic [REF_COUNT-1:0] searched);
    unit_field_t unit;
    logic valid0 = part0.valid && searched[0];
    logic valid1 = part1.valid && searched[1];
    unit = '0;
    if (valid1 && (!valid0 || part1.sad < part0.sad)) begin
      unit.ref_sel = 1'b1;
      unit.mvx = part1.mvx;
      unit.mvy = part1.mvy;
      unit.sad = part1.sad;
    end else if (valid0) begin
      unit.mvx = part0.mvx;
      unit.mvy = part0.mvy;
      unit.sad = part0.sad;
    end
    return unit;
  endfunction

endpackage
