module fme_motion_sad_engine
  import fme_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               engine_in_valid,
    input  logic [DEC_TILE-1:0][   DEC_TILE-1:0][SAMPLE_W-1:0] engine_in_source,
    input  logic [DEC_TILE-1:0][   DEC_TILE-1:0][SAMPLE_W-1:0] engine_in_reference,
    input  logic [DEC_TILE-1:0]                                engine_in_row_mask,
    input  logic [DEC_TILE-1:0]                                engine_in_column_mask,
    output logic [         3:0][BLOCK_SAD_W-1:0]               engine_out_sad
);

  localparam int SUM2_W = SAMPLE_W + 2;
  localparam int SUM4_W = SAMPLE_W + 4;

  logic [DEC_TILE-1:0][   DEC_TILE-1:0][SAMPLE_W-1:0] source_s1;
  logic [DEC_TILE-1:0][   DEC_TILE-1:0][SAMPLE_W-1:0] reference_s1;
  logic [DEC_TILE-1:0][   DEC_TILE-1:0]               mask_s1;
  logic [         3:0][           15:0][  SUM2_W-1:0] quad_s2;
  logic [         3:0][            3:0][  SUM4_W-1:0] group_s3;
  logic [         3:0][BLOCK_SAD_W-1:0]               sad_s4;
  logic                                               valid_s1;
  logic                                               valid_s2;
  logic                                               valid_s3;
  logic [         3:0][           15:0][  SUM2_W-1:0] quad_d;
  logic [         3:0][            3:0][  SUM4_W-1:0] group_d;
  logic [         3:0][BLOCK_SAD_W-1:0]               sad_d;

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= engine_in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // operand capture
  always_ff @(posedge clk) begin
    if (engine_in_valid) begin
      source_s1    <= engine_in_source;
      reference_s1 <= engine_in_reference;
      for (int i = 0; i < DEC_TILE; i++) begin
        for (int j = 0; j < DEC_TILE; j++) begin
          mask_s1[i][j] <= engine_in_row_mask[i] && engine_in_column_mask[j];
        end
      end
    end
  end

  // absolute differences and 2x2 sums
  always_comb begin
    quad_d = '0;
    for (int b = 0; b < 4; b++) begin
      for (int q = 0; q < 16; q++) begin
        for (int a = 0; a < 4; a++) begin
          int row;
          int col;
          logic [SAMPLE_W-1:0] diff;
          row = (b / 2) * 8 + (q / 4) * 2 + a / 2;
          col = (b % 2) * 8 + (q % 4) * 2 + a % 2;
          diff = (source_s1[row][col] >= reference_s1[row][col]) ?
              source_s1[row][col] - reference_s1[row][col] :
              reference_s1[row][col] - source_s1[row][col];
          if (mask_s1[row][col]) begin
            quad_d[b][q] = quad_d[b][q] + SUM2_W'(diff);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      quad_s2 <= quad_d;
    end
  end

  // 4x4 sums
  always_comb begin
    group_d = '0;
    for (int b = 0; b < 4; b++) begin
      for (int g = 0; g < 4; g++) begin
        for (int a = 0; a < 4; a++) begin
          group_d[b][g] = group_d[b][g] + SUM4_W'(quad_s2[b][(g/2)*8+(g%2)*2+(a/2)*4+a%2]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      group_s3 <= group_d;
    end
  end

  // 8x8 sums
  always_comb begin
    sad_d = '0;
    for (int b = 0; b < 4; b++) begin
      for (int g = 0; g < 4; g++) begin
        sad_d[b] = sad_d[b] + BLOCK_SAD_W'(group_s3[b][g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      sad_s4 <= sad_d;
    end
  end

  assign engine_out_sad = sad_s4;

endmodule
