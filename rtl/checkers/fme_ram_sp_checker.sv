`ifndef SYNTHESIS
module fme_ram_sp_checker #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              ram_en_i,
    input logic              ram_we_i,
    input logic [ADDR_W-1:0] ram_addr_i,
    input logic [ WIDTH-1:0] ram_rdata_o
);

  logic checker_read;
  bit   checker_armed_q;

  assign checker_read = ram_en_i && !ram_we_i;

  // The memory has no reset, so checks start once the enable has first been known.
  always_ff @(posedge clk) begin
    if (!$isunknown(ram_en_i)) begin
      checker_armed_q <= 1'b1;
    end
  end

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!checker_armed_q); ram_sp_en_known_a :
  assert property (!$isunknown(ram_en_i))
  else $error("ram_sp: unknown enable");

  ram_sp_access_known_a :
  assert property (ram_en_i |-> !$isunknown({ram_we_i, ram_addr_i}))
  else $error("ram_sp: unknown write enable or address");

  ram_sp_addr_range_a :
  assert property (ram_en_i |-> 32'(ram_addr_i) < DEPTH)
  else $error("ram_sp: address %0d past depth %0d", ram_addr_i, DEPTH);

  ram_sp_rdata_held_a :
  assert property (!checker_read |=> $stable(ram_rdata_o))
  else $error("ram_sp: read data changed without a read");

endmodule
`endif
