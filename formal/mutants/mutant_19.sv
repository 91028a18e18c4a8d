module fme_mutant_19_miter
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input logic                                         clk,
    input part_result_t [REF_COUNT-1:0][PART_COUNT-1:0] motion_part
);

  // the decision emit's padded partition table, as drawn and one pass past the end
  part_result_t [REF_COUNT-1:0][PART_SPAN-1:0] original;
  part_result_t [REF_COUNT-1:0][PART_SPAN-1:0] mutated;

  always_comb begin
    original = '0;
    for (int reference = 0; reference < REF_COUNT; reference++) begin
      original[reference][PART_SPAN-1:PART_COUNT] = '0;
      original[reference][PART_COUNT-1:0] = motion_part[reference];
    end
  end

  always_comb begin
    mutated = '0;
    for (int reference = 0; reference <= REF_COUNT; reference++) begin
      mutated[reference][PART_SPAN-1:PART_COUNT] = '0;
      mutated[reference][PART_COUNT-1:0] = motion_part[reference];
    end
  end

  always_ff @(posedge clk) begin
    assert (original == mutated);
  end

endmodule
