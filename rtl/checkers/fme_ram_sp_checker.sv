`ifndef SYNTHESIS
module fme_ram_sp_checker #(
    parameter int DEPTH      = 256,
    parameter int WIDTH      = 32,
    parameter int ADDR_W     = $clog2(DEPTH),
    parameter bit OUTPUT_REG = 1'b0
) (
    input logic              clk,
    input logic              ram_en_i,
    input logic              ram_we_i,
    input logic [ADDR_W-1:0] ram_addr_i,
    input logic [ WIDTH-1:0] ram_wdata_i,
    input logic [ WIDTH-1:0] ram_rdata_o
);

  logic checker_read;
  logic checker_read_q;
  logic checker_data_read;
  bit   checker_armed_q;

  assign checker_read = ram_en_i && !ram_we_i;

  // With output registers, read data changes one cycle later. The read flags of the wrapper
  // and of this checker have no reset, so the check waits two cycles past arming for both.
  bit [1:0] checker_settle_q;

  always_ff @(posedge clk) begin
    checker_read_q   <= checker_read;
    checker_settle_q <= {checker_settle_q[0], checker_armed_q};
  end

  assign checker_data_read = OUTPUT_REG ? (checker_read_q || !checker_settle_q[1]) : checker_read;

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

  // shadow of the words written, which read data must match whatever the array is built from
  logic [WIDTH-1:0] shadow_word     [DEPTH];
  bit               shadow_written  [DEPTH];
  logic [WIDTH-1:0] shadow_expect_q;
  bit               shadow_check_q;

  always_ff @(posedge clk) begin
    shadow_check_q <= 1'b0;
    if (checker_armed_q && ram_en_i === 1'b1 && !$isunknown({ram_we_i, ram_addr_i})) begin
      if (ram_we_i) begin
        shadow_word[ram_addr_i]    <= ram_wdata_i;
        shadow_written[ram_addr_i] <= 1'b1;
      end else if (shadow_written[ram_addr_i]) begin
        shadow_expect_q <= shadow_word[ram_addr_i];
        shadow_check_q  <= 1'b1;
      end
    end
  end

  if (OUTPUT_REG) begin : g_late_match
    logic [WIDTH-1:0] shadow_expect_late_q;
    bit               shadow_check_late_q;

    always_ff @(posedge clk) begin
      shadow_check_late_q  <= shadow_check_q;
      shadow_expect_late_q <= shadow_expect_q;
    end

    ram_sp_rdata_match_a :
    assert property (shadow_check_late_q |-> ram_rdata_o === shadow_expect_late_q)
    else $error("ram_sp: read data %h, written %h", ram_rdata_o, shadow_expect_late_q);
  end else begin : g_match
    ram_sp_rdata_match_a :
    assert property (shadow_check_q |-> ram_rdata_o === shadow_expect_q)
    else $error("ram_sp: read data %h, written %h", ram_rdata_o, shadow_expect_q);
  end

  ram_sp_rdata_held_a :
  assert property (!checker_data_read |=> $stable(ram_rdata_o))
  else $error("ram_sp: read data changed without a read");

endmodule
`endif
