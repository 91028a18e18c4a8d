module fme_intra_shortlist
  import fme_pkg::*;
#(
    parameter int HIST_W = 25
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                dir_list_valid_n0,
    input  logic [             6:0]             dir_list_node_n0,
    input  logic [ANGULAR_BINS-1:0][HIST_W-1:0] dir_list_hist_n0,
    output logic                                list_dir_valid_l7,
    output logic [             6:0]             list_dir_node_l7,
    output logic [  INTRA_LIST-1:0][MODE_W-1:0] list_dir_modes_l7
);

  localparam int BinWidth = $clog2(ANGULAR_BINS);
  localparam int Bins = ANGULAR_BINS;
  localparam int Levels = $clog2(Bins);
  localparam logic [MODE_W-1:0] ModePlanar = MODE_W'(0);
  localparam logic [MODE_W-1:0] ModeDc = MODE_W'(1);
  localparam logic [MODE_W-1:0] ModeHorizontal = MODE_W'(10);
  localparam logic [MODE_W-1:0] ModeVertical = MODE_W'(26);
  localparam logic [MODE_W-1:0] ModeFirst = MODE_W'(2);
  localparam logic [MODE_W-1:0] ModeLast = MODE_W'(34);

  // Histogram sums never pass the node's magnitude total, at most 4096 * 8184 < 2^25, so
  // runs and totals keep the bin width.
  typedef struct packed {
    logic [HIST_W-1:0]   best_value;
    logic [BinWidth-1:0] best_bin;
    logic [HIST_W-1:0]   best_run;
    logic                second_valid;
    logic [HIST_W-1:0]   second_value;
    logic [BinWidth-1:0] second_bin;
    logic [HIST_W-1:0]   total;
  } rank_t;

  // Every bin of the lower input is below every bin of the upper one, so ties go to the
  // lower input.
  function automatic rank_t rank_merge(rank_t lower, rank_t upper);
    rank_t merged;
    merged.total = lower.total + upper.total;
    merged.second_valid = 1'b1;
    if (lower.best_value >= upper.best_value) begin
      merged.best_value = lower.best_value;
      merged.best_bin   = lower.best_bin;
      merged.best_run   = lower.best_run;
      if (lower.second_valid && lower.second_value >= upper.best_value) begin
        merged.second_value = lower.second_value;
        merged.second_bin   = lower.second_bin;
      end else begin
        merged.second_value = upper.best_value;
        merged.second_bin   = upper.best_bin;
      end
    end else begin
      merged.best_value = upper.best_value;
      merged.best_bin   = upper.best_bin;
      merged.best_run   = upper.best_run;
      if (!upper.second_valid || lower.best_value >= upper.second_value) begin
        merged.second_value = lower.best_value;
        merged.second_bin   = lower.best_bin;
      end else begin
        merged.second_value = upper.second_value;
        merged.second_bin   = upper.second_bin;
      end
    end
    return merged;
  endfunction

  function automatic int level_entries(int level);
    int entries;
    entries = Bins;
    for (int step = 0; step < level; step++) begin
      entries = (entries + 1) / 2;
    end
    return entries;
  endfunction

  logic  [    HIST_W-1:0]             list_run_d1        [Bins];
  rank_t                              list_leaf_d1       [Bins];
  logic  [    MODE_W-1:0]             list_best_mode;
  logic  [    MODE_W-1:0]             list_previous_mode;
  logic  [    MODE_W-1:0]             list_next_mode;
  logic  [    MODE_W-1:0]             list_second_mode;
  logic  [INTRA_LIST-1:0][MODE_W-1:0] list_modes_d7;

  // leaves, with the run around each bin and modes 2 and 34 adjacent
  always_comb begin
    for (int bin = 0; bin < Bins; bin++) begin
      list_run_d1[bin] = dir_list_hist_n0[(bin+Bins-1)%Bins] + dir_list_hist_n0[bin]
          + dir_list_hist_n0[(bin+1)%Bins];
      list_leaf_d1[bin] = '{
          best_value: dir_list_hist_n0[bin],
          best_bin: BinWidth'(bin),
          best_run: list_run_d1[bin],
          second_valid: 1'b0,
          second_value: '0,
          second_bin: '0,
          total: dir_list_hist_n0[bin]
      };
    end
  end

  // ranking, one level a stage
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int Inputs = level_entries(level - 1);
    localparam int Outputs = level_entries(level);

    rank_t       rank_in  [ Inputs];
    rank_t       rank_d   [Outputs];
    rank_t       rank_q   [Outputs];
    logic        valid_in;
    logic        valid_q;
    logic  [6:0] node_in;
    logic  [6:0] node_q;

    if (level == 1) begin : g_first
      assign rank_in  = list_leaf_d1;
      assign valid_in = dir_list_valid_n0;
      assign node_in  = dir_list_node_n0;
    end else begin : g_next
      assign rank_in  = g_level[level-1].rank_q;
      assign valid_in = g_level[level-1].valid_q;
      assign node_in  = g_level[level-1].node_q;
    end

    always_comb begin
      for (int entry = 0; entry < Inputs / 2; entry++) begin
        rank_d[entry] = rank_merge(rank_in[2*entry], rank_in[2*entry+1]);
      end
      if (Inputs % 2 != 0) begin
        rank_d[Outputs-1] = rank_in[Inputs-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        rank_q <= rank_d;
        node_q <= node_in;
      end
    end
  end

  // shortlist
  always_comb begin
    list_best_mode = MODE_W'(g_level[Levels].rank_q[0].best_bin) + ModeFirst;
    list_previous_mode = (list_best_mode == ModeFirst) ? ModeLast : list_best_mode - MODE_W'(1);
    list_next_mode = (list_best_mode == ModeLast) ? ModeFirst : list_best_mode + MODE_W'(1);
    list_second_mode = MODE_W'(g_level[Levels].rank_q[0].second_bin) + ModeFirst;
    if (g_level[Levels].rank_q[0].best_value == '0) begin
      list_modes_d7 = {ModeVertical, ModeHorizontal, ModeDc, ModePlanar};
    end else if ({g_level[Levels].rank_q[0].best_run, 1'b0}
        >= {1'b0, g_level[Levels].rank_q[0].total}) begin
      list_modes_d7 = {ModePlanar, list_next_mode, list_previous_mode, list_best_mode};
    end else begin
      list_modes_d7 = {list_second_mode, list_best_mode, ModeDc, ModePlanar};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_dir_valid_l7 <= 1'b0;
    end else begin
      list_dir_valid_l7 <= g_level[Levels].valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (g_level[Levels].valid_q) begin
      list_dir_modes_l7 <= list_modes_d7;
      list_dir_node_l7  <= g_level[Levels].node_q;
    end
  end

endmodule
