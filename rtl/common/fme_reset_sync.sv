module fme_reset_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic reset_first_q;
  logic reset_last_q;

  // asserted at once, released through both stages
  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reset_first_q <= 1'b0;
      reset_last_q  <= 1'b0;
    end else begin
      reset_first_q <= 1'b1;
      reset_last_q  <= reset_first_q;
    end
  end

  assign rst_n_o = reset_last_q;

endmodule
