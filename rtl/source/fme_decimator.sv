module fme_decimator
  import fme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // clamped quarter rows in arrival order
    input logic                                  dec_in_valid,
    input logic [ SRC_ENTRY_W-1:0]               dec_in_entry,
    input logic [             5:0]               dec_in_row,
    input logic [             1:0]               dec_in_quarter,
    input logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] dec_in_samples,
    input logic                                  dec_in_last,
    input logic [    IN_CTU_W-1:0]               dec_in_height,

    // finished tiles
    output logic                        dec_done_valid,
    output logic      [SRC_ENTRY_W-1:0] dec_done_entry,
    output dec_tile_t                   dec_tile      [SRC_ENTRY_COUNT]
);

  localparam int GroupCount = BEAT_SAMPLES / DEC_FACTOR;
  localparam int HsumW = SAMPLE_W + 2;
  localparam int AccW = SAMPLE_W + 4;

  logic                                   sum_valid_q;
  logic      [SRC_ENTRY_W-1:0]            sum_entry_q;
  logic      [            5:0]            sum_row_q;
  logic      [            1:0]            sum_quarter_q;
  logic      [ GroupCount-1:0][HsumW-1:0] sum_hsum_q;
  logic                                   sum_last_q;
  logic      [   IN_CTU_W-1:0]            sum_height_q;
  logic      [   DEC_TILE-1:0][ AccW-1:0] acc_q;
  logic      [   DEC_TILE-1:0][HsumW-1:0] last_row_hsum_q;
  logic      [ GroupCount-1:0][ AccW-1:0] acc_next;
  logic                                   fill_valid_q;
  logic      [SRC_ENTRY_W-1:0]            fill_entry_q;
  logic      [   DEC_TILE-1:0]            fill_row_mask_q;
  dec_tile_t                              tile_q          [SRC_ENTRY_COUNT];

  // horizontal sums of four
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= dec_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_in_valid) begin
      sum_entry_q   <= dec_in_entry;
      sum_row_q     <= dec_in_row;
      sum_quarter_q <= dec_in_quarter;
      sum_last_q    <= dec_in_last;
      sum_height_q  <= dec_in_height;
      for (int group = 0; group < GroupCount; group++) begin
        sum_hsum_q[group] <= HsumW'(dec_in_samples[4*group]) + HsumW'(dec_in_samples[4*group+1])
            + HsumW'(dec_in_samples[4*group+2]) + HsumW'(dec_in_samples[4*group+3]);
      end
    end
  end

  // vertical accumulation over four rows
  always_comb begin
    for (int group = 0; group < GroupCount; group++) begin
      acc_next[group] = AccW'(sum_hsum_q[group]);
      if (sum_row_q[1:0] != 2'd0) begin
        acc_next[group] = acc_next[group] + acc_q[4*sum_quarter_q+group];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      for (int group = 0; group < GroupCount; group++) begin
        acc_q[4*sum_quarter_q+group] <= acc_next[group];
        last_row_hsum_q[4*sum_quarter_q+group] <= sum_hsum_q[group];
      end
    end
  end

  // Rows past the picture edge repeat the last row, so their tile rows are the rounded mean
  // of four copies of its horizontal sums, (4 h + 8) >> 4 = (h + 2) >> 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= sum_valid_q && sum_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q && sum_last_q) begin
      fill_entry_q <= sum_entry_q;
      for (int row = 0; row < DEC_TILE; row++) begin
        fill_row_mask_q[row] <= (IN_CTU_W'(4 * row) >= sum_height_q);
      end
    end
  end

  // tile rows
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SRC_ENTRY_COUNT; entry++) begin
      if (sum_valid_q && sum_entry_q == SRC_ENTRY_W'(entry) && sum_row_q[1:0] == 2'd3) begin
        for (int group = 0; group < GroupCount; group++) begin
          tile_q[entry][sum_row_q[5:2]][4*sum_quarter_q+group] <= SAMPLE_W'((acc_next[group] + AccW'(8)) >> 4);
        end
      end
      if (fill_valid_q && fill_entry_q == SRC_ENTRY_W'(entry)) begin
        for (int row = 0; row < DEC_TILE; row++) begin
          if (fill_row_mask_q[row]) begin
            for (int column = 0; column < DEC_TILE; column++) begin
              tile_q[entry][row][column] <= SAMPLE_W'((last_row_hsum_q[column] + HsumW'(2)) >> 2);
            end
          end
        end
      end
    end
  end

  assign dec_done_valid = fill_valid_q;
  assign dec_done_entry = fill_entry_q;
  assign dec_tile = tile_q;

endmodule
