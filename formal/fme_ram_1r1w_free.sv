// Stands in for the register-file wrapper in proofs that do not depend on the stored
// data. It holds no words: a read loads a free word, which appears in the next cycle and
// is held until the next read, as the wrapper presents its data. Any word the wrapper
// can return is one this model can return, so a proof with it covers the wrapper.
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

  // The word is left undriven, and the prover makes an undriven net free in every cycle.
  (* anyseq *) logic [WIDTH-1:0] free_word;
  logic [WIDTH-1:0] read_hold_q;
  logic unused_inputs;

  assign unused_inputs = ^{ram_rd_addr_i, ram_wr_en_i, ram_wr_addr_i, ram_wr_data_i};

  always_ff @(posedge clk) begin
    if (ram_rd_en_i) begin
      read_hold_q <= free_word;
    end
  end

  assign ram_rd_data_o = read_hold_q;

endmodule
