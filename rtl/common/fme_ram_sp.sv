module fme_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_en_i,
    input  logic              ram_we_i,
    input  logic [ADDR_W-1:0] ram_addr_i,
    input  logic [ WIDTH-1:0] ram_wdata_i,
    output logic [ WIDTH-1:0] ram_rdata_o
);

  logic [WIDTH-1:0] ram_array_q [DEPTH];
  logic [WIDTH-1:0] ram_rdata_q;

  // write port
  always_ff @(posedge clk) begin
    if (ram_en_i && ram_we_i) begin
      ram_array_q[ram_addr_i] <= ram_wdata_i;
    end
  end

  // read port, output held between reads
  always_ff @(posedge clk) begin
    if (ram_en_i && !ram_we_i) begin
      ram_rdata_q <= ram_array_q[ram_addr_i];
    end
  end

  assign ram_rdata_o = ram_rdata_q;

endmodule
