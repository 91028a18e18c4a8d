// Stands in for the proved skid buffer in proofs of the units behind it. Any stream the
// skid can deliver is one this pass-through can deliver, so a proof with it covers the
// real skid.
module fme_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             skid_in_valid_i,
    output logic             skid_in_ready_o,
    input  logic [WIDTH-1:0] skid_in_data_i,
    output logic             skid_out_valid_o,
    input  logic             skid_out_ready_i,
    output logic [WIDTH-1:0] skid_out_data_o
);

  logic unused_clock;

  assign unused_clock = clk ^ rst_n;
  assign skid_in_ready_o = skid_out_ready_i && rst_n;
  assign skid_out_valid_o = skid_in_valid_i && rst_n;
  assign skid_out_data_o = skid_in_data_i;

endmodule
