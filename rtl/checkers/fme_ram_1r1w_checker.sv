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
    input logic [ADDR_W-1:0] ram_wr_addr_i,
    input logic [ WIDTH-1:0] ram_wr_data_i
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

  // shadow of the words written, which read data must match whatever the array is built from
  // The read is taken before the write of the same clock, so a read of the word being
  // written expects the old word.
  logic [WIDTH-1:0] shadow_word     [DEPTH];
  bit               shadow_written  [DEPTH];
  logic [WIDTH-1:0] shadow_expect_q;
  bit               shadow_check_q;

  always_ff @(posedge clk) begin
    shadow_check_q <= 1'b0;
    if (checker_armed_q && ram_rd_en_i === 1'b1 && !$isunknown(
            ram_rd_addr_i
        ) && shadow_written[ram_rd_addr_i]) begin
      shadow_expect_q <= shadow_word[ram_rd_addr_i];
      shadow_check_q  <= 1'b1;
    end
    if (checker_armed_q && ram_wr_en_i === 1'b1 && !$isunknown(ram_wr_addr_i)) begin
      shadow_word[ram_wr_addr_i]    <= ram_wr_data_i;
      shadow_written[ram_wr_addr_i] <= 1'b1;
    end
  end

  ram_1r1w_rd_data_match_a :
  assert property (shadow_check_q |-> ram_rd_data_o === shadow_expect_q)
  else $error("ram_1r1w: read data %h, written %h", ram_rd_data_o, shadow_expect_q);

  ram_1r1w_rd_data_held_a :
  assert property (!ram_rd_en_i |=> $stable(ram_rd_data_o))
  else $error("ram_1r1w: read data changed without a read");

endmodule
`endif
