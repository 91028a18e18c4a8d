// Stands in for the single-port RAM wrapper in proofs that do not depend on the stored
// data. It holds no words: a read loads a free word, which appears in the next cycle and
// is held until the next read, as the wrapper presents its data. Any word the wrapper
// can return is one this model can return, so a proof with it covers the wrapper.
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

  // The word is left undriven, and the prover makes an undriven net free in every cycle.
  (* anyseq *) logic [WIDTH-1:0] free_word;
  logic [WIDTH-1:0] read_hold_q;
  logic unused_inputs;

  assign unused_inputs = ^{ram_addr_i, ram_wdata_i};

  always_ff @(posedge clk) begin
    if (ram_en_i && !ram_we_i) begin
      read_hold_q <= free_word;
    end
  end

  assign ram_rdata_o = read_hold_q;

endmodule
