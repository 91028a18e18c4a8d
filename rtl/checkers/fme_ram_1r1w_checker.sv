`ifndef SYNTHESIS
module fme_ram_1r1w_checker #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ram_rd_en_i,
    input logic [ADDR_W-1:0] ram_rd_addr_i,
    input logic [ WIDTH-1:0] ram_rd_data_o,
    input logic              ram_wr_en_i,
    input logic [ADDR_W-1:0] ram_wr_addr_i
);

  logic [1:0] checker_enables;
  bit         checker_armed_q;

  assign checker_enables = {ram_rd_en_i, ram_wr_en_i};

  // The memory has no reset, so checks start once both enables have first been known.
  always_ff @(posedge clk) begin
    if (!$isunknown(checker_enables)) begin
      checker_armed_q <= 1'b1;
    end
  end

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!checker_armed_q); ram_1r1w_en_known_a :
  assert property (!$isunknown(checker_enables))
  else $error("ram_1r1w: unknown enable");

  ram_1r1w_rd_addr_known_a :
  assert property (ram_rd_en_i |-> !$isunknown(ram_rd_addr_i))
  else $error("ram_1r1w: unknown read address");

  ram_1r1w_rd_addr_range_a :
  assert property (ram_rd_en_i |-> 32'(ram_rd_addr_i) < DEPTH)
  else $error("ram_1r1w: read address %0d past depth %0d", ram_rd_addr_i, DEPTH);

  ram_1r1w_wr_addr_known_a :
  assert property (ram_wr_en_i |-> !$isunknown(ram_wr_addr_i))
  else $error("ram_1r1w: unknown write address");

  ram_1r1w_wr_addr_range_a :
  assert property (ram_wr_en_i |-> 32'(ram_wr_addr_i) < DEPTH)
  else $error("ram_1r1w: write address %0d past depth %0d", ram_wr_addr_i, DEPTH);

  ram_1r1w_rd_data_held_a :
  assert property (!ram_rd_en_i |=> $stable(ram_rd_data_o))
  else $error("ram_1r1w: read data changed without a read");

endmodule
`endif
