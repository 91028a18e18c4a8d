module fme_ram_1r1w #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_rd_en_i,
    input  logic [ADDR_W-1:0] ram_rd_addr_i,
    output logic [ WIDTH-1:0] ram_rd_data_o,
    input  logic              ram_wr_en_i,
    input  logic [ADDR_W-1:0] ram_wr_addr_i,
    input  logic [ WIDTH-1:0] ram_wr_data_i
);

  logic [WIDTH-1:0] ram_array_q[DEPTH];
  logic [WIDTH-1:0] ram_rd_data_q;

  // write port
  always_ff @(posedge clk) begin
    if (ram_wr_en_i) begin
      ram_array_q[ram_wr_addr_i] <= ram_wr_data_i;
    end
  end

  // read port
  // A read and a write of one address in the same cycle return the old word, as the
  // register-file macro does, so callers must forward the new word themselves.
  always_ff @(posedge clk) begin
    if (ram_rd_en_i) begin
      ram_rd_data_q <= ram_array_q[ram_rd_addr_i];
    end
  end

  assign ram_rd_data_o = ram_rd_data_q;

endmodule
