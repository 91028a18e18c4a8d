module fme_mutant_24_miter
  import fme_pkg::*;
(
    input logic clk,
    input logic signed [MV_W+6:0] difference
);

  // the lane deviation of the temporal classifier's stage 2, as drawn and as mutated
  localparam int ScaledWidth = MV_W + 7;

  logic [ScaledWidth-1:0] original;
  logic [ScaledWidth-1:0] mutated;

  assign original = (difference < 0) ? ScaledWidth'(-difference) : ScaledWidth'(difference);
  assign mutated  = (difference <= 0) ? ScaledWidth'(-difference) : ScaledWidth'(difference);

  always_ff @(posedge clk) begin
    assert (original == mutated);
  end

endmodule
