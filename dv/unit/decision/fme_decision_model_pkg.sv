package fme_decision_model_pkg;

  import fme_pkg::*;

  // one CTU as the testbench sees it
  typedef struct {
    motion_result_t motion;
    analysis_t      analysis_result;
    slot_t          slot;
  } model_ctu_t;

  typedef struct {
    int size;
    int ox;
    int oy;
  } model_leaf_t;

  typedef struct {
    beat_kind_e            kind;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } model_beat_t;

  // geometry
  function automatic int z_index(int x, int y);
    int z = 0;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      z |= ((x >> bit_index) & 1) << (2 * bit_index);
      z |= ((y >> bit_index) & 1) << (2 * bit_index + 1);
    end
    return z;
  endfunction

  function automatic int node_number(int size, int ox, int oy);
    int base;
    case (size)
      64: base = 0;
      32: base = 1;
      16: base = 5;
      default: base = 21;
    endcase
    return base + z_index(ox / size, oy / size);
  endfunction

  function automatic int part_number(int size, int ox, int oy, int kind);
    int z = z_index(ox / size, oy / size);
    case (size)
      64: return kind;
      32: return 5 + 5 * z + kind;
      16: return 25 + 5 * z + kind;
      default: return 105 + z;
    endcase
  endfunction

  function automatic bit node_inside(model_ctu_t ctu, int size, int ox, int oy);
    return ox + size <= int'(ctu.motion.tag.width_in) && oy + size <= int'(ctu.motion.tag.height_in);
  endfunction

  function automatic bit node_outside(model_ctu_t ctu, int ox, int oy);
    return ox >= int'(ctu.motion.tag.width_in) || oy >= int'(ctu.motion.tag.height_in);
  endfunction

  function automatic int absolute(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int bit_length(int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  function automatic part_result_t block_result(model_ctu_t ctu, int reference, int bx, int by);
    return ctu.motion.part[reference][105+z_index(bx, by)];
  endfunction

  // temporal classes
  function automatic temporal_class_t temporal_of(model_ctu_t ctu, int size, int ox, int oy);
    temporal_class_t flags = '0;
    int count = (size / 8) * (size / 8);
    longint sum_x = 0;
    longint sum_y = 0;
    longint deviation_x = 0;
    longint deviation_y = 0;
    int node_x;
    int node_y;
    int thr_h = int'(ctu.slot.cfg.temporal_thr_h);
    int thr_v = int'(ctu.slot.cfg.temporal_thr_v);
    bit homogeneous;
    bit matched = 0;
    bit close = 1;
    int neighbour_x[3];
    int neighbour_y[3];
    bit available[3];
    int sample_x;
    int sample_y;
    part_result_t block;

    if (!ctu.motion.searched[0] || !node_inside(ctu, size, ox, oy)) return flags;

    for (int by = oy / 8; by < (oy + size) / 8; by++) begin
      for (int bx = ox / 8; bx < (ox + size) / 8; bx++) begin
        block = block_result(ctu, 0, bx, by);
        sum_x += longint'(block.mvx);
        sum_y += longint'(block.mvy);
      end
    end
    for (int by = oy / 8; by < (oy + size) / 8; by++) begin
      for (int bx = ox / 8; bx < (ox + size) / 8; bx++) begin
        longint term_x;
        longint term_y;
        block  = block_result(ctu, 0, bx, by);
        term_x = count * longint'(block.mvx) - sum_x;
        term_y = count * longint'(block.mvy) - sum_y;
        deviation_x += (term_x < 0) ? -term_x : term_x;
        deviation_y += (term_y < 0) ? -term_y : term_y;
      end
    end
    homogeneous = (4 * deviation_x <= longint'(thr_h) * count * count) &&
        (4 * deviation_y <= longint'(thr_v) * count * count);

    node_x = int'(ctu.motion.part[0][part_number(size, ox, oy, 0)].mvx);
    node_y = int'(ctu.motion.part[0][part_number(size, ox, oy, 0)].mvy);

    // A1
    sample_x = ox - 1;
    sample_y = oy + size - 1;
    available[0] = (sample_x >= 0) || (ctu.motion.tag.cx != 0);
    if (sample_x >= 0) begin
      block = block_result(ctu, 0, sample_x / 8, sample_y / 8);
      neighbour_x[0] = int'(block.mvx);
      neighbour_y[0] = int'(block.mvy);
    end else begin
      neighbour_x[0] = int'(ctu.motion.nbr.left[0][sample_y/8].mvx);
      neighbour_y[0] = int'(ctu.motion.nbr.left[0][sample_y/8].mvy);
    end

    // B1
    sample_x = ox + size - 1;
    sample_y = oy - 1;
    available[1] = (sample_y >= 0) || (ctu.motion.tag.cy != 0);
    if (sample_y >= 0) begin
      block = block_result(ctu, 0, sample_x / 8, sample_y / 8);
      neighbour_x[1] = int'(block.mvx);
      neighbour_y[1] = int'(block.mvy);
    end else begin
      neighbour_x[1] = int'(ctu.motion.nbr.above[0][sample_x/8].mvx);
      neighbour_y[1] = int'(ctu.motion.nbr.above[0][sample_x/8].mvy);
    end

    // co-located
    sample_x = ox + size / 2;
    sample_y = oy + size / 2;
    available[2] = ctu.slot.colmv_use;
    neighbour_x[2] = int'(ctu.motion.colmv0[8*(sample_y/8)+sample_x/8].mvx);
    neighbour_y[2] = int'(ctu.motion.colmv0[8*(sample_y/8)+sample_x/8].mvy);

    for (int index = 0; index < 3; index++) begin
      if (available[index]) begin
        if (neighbour_x[index] == node_x && neighbour_y[index] == node_y) matched = 1;
        if (4 * absolute(
                node_x - neighbour_x[index]
            ) > thr_h || 4 * absolute(
                node_y - neighbour_y[index]
            ) > thr_v) begin
          close = 0;
        end
      end
    end

    flags.homogeneous       = homogeneous;
    flags.skip_candidate    = homogeneous && matched;
    flags.early_termination = homogeneous && close;
    return flags;
  endfunction

  function automatic temporal_class_t [NODE_COUNT-1:0] temporal_all(model_ctu_t ctu);
    temporal_class_t [NODE_COUNT-1:0] flags;
    for (int size = 64; size >= 8; size /= 2) begin
      for (int oy = 0; oy < 64; oy += size) begin
        for (int ox = 0; ox < 64; ox += size) begin
          flags[node_number(size, ox, oy)] = temporal_of(ctu, size, ox, oy);
        end
      end
    end
    return flags;
  endfunction

  // decision
  typedef struct {
    bit     reference;
    int     mvx;
    int     mvy;
    longint sad;
    int     rate;
  } model_unit_t;

  function automatic model_unit_t unit_of(model_ctu_t ctu, int part);
    model_unit_t unit = '{default: 0};
    part_result_t result0 = ctu.motion.part[0][part];
    part_result_t result1 = ctu.motion.part[1][part];
    bit valid0 = result0.valid && ctu.motion.searched[0];
    bit valid1 = result1.valid && ctu.motion.searched[1];
    part_result_t chosen;
    if (!valid0 && !valid1) return unit;
    unit.reference = valid1 && (!valid0 || result1.sad < result0.sad);
    chosen = unit.reference ? result1 : result0;
    unit.mvx = int'(chosen.mvx);
    unit.mvy = int'(chosen.mvy);
    unit.sad = longint'(chosen.sad);
    unit.rate = 2 + bit_length(absolute(unit.mvx - int'(ctu.motion.anchor[unit.reference].mvx))) +
        bit_length(absolute(unit.mvy - int'(ctu.motion.anchor[unit.reference].mvy)));
    return unit;
  endfunction

  function automatic longint type_cost(model_ctu_t ctu, int size, int ox, int oy, int kind);
    longint lambda = longint'(ctu.slot.qp_row.lambda);
    model_unit_t first;
    model_unit_t second;
    if (kind == 0) begin
      first = unit_of(ctu, part_number(size, ox, oy, 0));
      return first.sad + ((lambda * (1 + first.rate)) >> 4);
    end
    first  = unit_of(ctu, part_number(size, ox, oy, 2 * kind - 1));
    second = unit_of(ctu, part_number(size, ox, oy, 2 * kind));
    return first.sad + second.sad + ((lambda * (3 + first.rate + second.rate)) >> 4);
  endfunction

  function automatic bit homogeneous_of(model_ctu_t ctu, int size, int ox, int oy);
    int node = node_number(size, ox, oy);
    temporal_class_t flags = temporal_of(ctu, size, ox, oy);
    return ctu.analysis_result.spatial[node] == SPATIAL_FLAT ||
        ctu.analysis_result.spatial[node] == SPATIAL_HOMOGENEOUS || flags.homogeneous;
  endfunction

  function automatic longint leaf_cost(model_ctu_t ctu, int size, int ox, int oy);
    longint least;
    if (size == 8 || homogeneous_of(ctu, size, ox, oy)) return type_cost(ctu, size, ox, oy, 0);
    least = type_cost(ctu, size, ox, oy, 0);
    for (int kind = 1; kind < 3; kind++) begin
      if (type_cost(ctu, size, ox, oy, kind) < least) least = type_cost(ctu, size, ox, oy, kind);
    end
    return least;
  endfunction

  function automatic longint children_cost(model_ctu_t ctu, int size, int ox, int oy);
    int half = size / 2;
    return tree_cost(
        ctu, half, ox, oy
    ) + tree_cost(
        ctu, half, ox + half, oy
    ) + tree_cost(
        ctu, half, ox, oy + half
    ) + tree_cost(
        ctu, half, ox + half, oy + half
    );
  endfunction

  function automatic longint tree_cost(model_ctu_t ctu, int size, int ox, int oy);
    longint leaf = leaf_cost(ctu, size, ox, oy);
    longint children;
    if (size == 8 || homogeneous_of(ctu, size, ox, oy)) return leaf;
    children = children_cost(ctu, size, ox, oy);
    return (leaf < children) ? leaf : children;
  endfunction

  function automatic void walk(model_ctu_t ctu, int size, int ox, int oy,
                               ref model_leaf_t leaves[$]);
    int half = size / 2;
    bit leaf;
    if (node_outside(ctu, ox, oy)) return;
    if (!node_inside(ctu, size, ox, oy)) leaf = 0;
    else if (homogeneous_of(ctu, size, ox, oy)) leaf = 1;
    else if (size == 64) leaf = 0;
    else if (size == 8) leaf = 1;
    else if (ctu.motion.searched == '0) leaf = 0;
    else leaf = leaf_cost(ctu, size, ox, oy) <= children_cost(ctu, size, ox, oy);
    if (leaf) begin
      leaves.push_back('{size: size, ox: ox, oy: oy});
      return;
    end
    walk(ctu, half, ox, oy, leaves);
    walk(ctu, half, ox + half, oy, leaves);
    walk(ctu, half, ox, oy + half, leaves);
    walk(ctu, half, ox + half, oy + half, leaves);
  endfunction

  function automatic logic [2:0] shortlist_of(model_ctu_t ctu, model_leaf_t leaf);
    longint least;
    logic [2:0] mask = '0;
    if (ctu.motion.searched == '0) return '0;
    if (leaf.size == 8 || leaf.size == 64 || homogeneous_of(ctu, leaf.size, leaf.ox, leaf.oy)) begin
      return 3'b001;
    end
    least = leaf_cost(ctu, leaf.size, leaf.ox, leaf.oy);
    for (int kind = 0; kind < 3; kind++) begin
      mask[kind] = type_cost(ctu, leaf.size, leaf.ox, leaf.oy, kind) <= least + (least >> 3);
    end
    return mask;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] leaf_beat(model_ctu_t ctu, model_leaf_t leaf);
    logic [AXI_DATA_W-1:0] data = '0;
    int node = node_number(leaf.size, leaf.ox, leaf.oy);
    temporal_class_t flags = temporal_of(ctu, leaf.size, leaf.ox, leaf.oy);
    int unit_total = (leaf.size == 8) ? 1 : 5;
    data[2:0]   = 3'(leaf.ox / 8);
    data[5:3]   = 3'(leaf.oy / 8);
    data[7:6]   = 2'(bit_length(leaf.size / 8) - 1);
    data[9:8]   = ctu.analysis_result.spatial[node];
    data[10]    = flags.homogeneous;
    data[11]    = flags.skip_candidate;
    data[12]    = flags.early_termination;
    data[15:13] = shortlist_of(ctu, leaf);
    for (int mode = 0; mode < INTRA_LIST; mode++) begin
      data[16+6*mode+:6] = ctu.analysis_result.intra[node][mode];
    end
    if (ctu.motion.searched != '0) begin
      for (int unit = 0; unit < unit_total; unit++) begin
        model_unit_t chosen = unit_of(ctu, part_number(leaf.size, leaf.ox, leaf.oy, unit));
        data[40+43*unit]        = chosen.reference;
        data[40+43*unit+1+:10]  = 10'(chosen.mvx);
        data[40+43*unit+11+:10] = 10'(chosen.mvy);
        data[40+43*unit+21+:22] = 22'(chosen.sad);
      end
    end
    return data;
  endfunction

  // whole write stream of one CTU
  function automatic void expected_beats(model_ctu_t ctu, ref model_beat_t beats[$]);
    logic [7:0] field[512];
    model_leaf_t leaves[$];
    model_beat_t beat;
    logic [AXI_DATA_W-1:0] header = '0;

    // motion field entry
    for (int by = 0; by < 8; by++) begin
      for (int bx = 0; bx < 8; bx++) begin
        for (int reference = 0; reference < 2; reference++) begin
          part_result_t block = block_result(ctu, reference, bx, by);
          logic [15:0] x = '0;
          logic [15:0] y = '0;
          if (block.valid && ctu.motion.searched[reference]) begin
            x = 16'(int'(block.mvx));
            y = 16'(int'(block.mvy));
          end
          field[8*(8*by+bx)+4*reference+0] = x[7:0];
          field[8*(8*by+bx)+4*reference+1] = x[15:8];
          field[8*(8*by+bx)+4*reference+2] = y[7:0];
          field[8*(8*by+bx)+4*reference+3] = y[15:8];
        end
      end
    end
    for (int index = 0; index < 16; index++) begin
      beat = '{kind: BEAT_MFIELD, last: 0, data: '0};
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        beat.data[8*byte_index+:8] = field[32*index+byte_index];
      end
      beats.push_back(beat);
    end

    // decimated tile
    for (int row = 0; row < 16; row++) begin
      beat = '{kind: BEAT_DEC, last: 0, data: '0};
      for (int column = 0; column < 16; column++) begin
        beat.data[16*column+:16] = 16'(ctu.motion.dec_tile[row][column]);
      end
      beats.push_back(beat);
    end

    // record
    walk(ctu, 64, 0, 0, leaves);
    header[7:0]   = 8'(ctu.slot.ctx);
    header[127:112] = ctu.slot.epoch;
    header[21:16] = ctu.slot.qp;
    header[31:24] = 8'(leaves.size());
    header[63:32] = ctu.slot.poc;
    header[74:64] = ctu.motion.tag.index;
    header[85:80] = ctu.motion.tag.cx;
    header[93:88] = ctu.motion.tag.cy;
    header[96]    = ctu.motion.searched[0];
    header[97]    = ctu.motion.searched[1];
    header[98]    = ctu.slot.colmv_use;
    for (int reference = 0; reference < 2; reference++) begin
      if (ctu.motion.searched[reference]) begin
        header[128+20*reference+:10] = ctu.motion.anchor[reference].mvx;
        header[138+20*reference+:10] = ctu.motion.anchor[reference].mvy;
      end
    end
    header[169:168] = ctu.analysis_result.spatial[0];
    beats.push_back('{kind: BEAT_RECORD, last: (leaves.size() == 0), data: header});
    foreach (leaves[index]) begin
      beats.push_back('{kind: BEAT_RECORD, last: (index == leaves.size() - 1),
                      data: leaf_beat(ctu, leaves[index])});
    end
  endfunction

endpackage
