module fme_reset_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  localparam int Stages = 2;

  logic [Stages-1:0] reset_sync_q;

  // asserted at once, released through both stages
  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reset_sync_q <= '0;
    end else begin
      reset_sync_q <= {reset_sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_o = reset_sync_q[Stages-1];

endmodule
