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

  logic             skid_in_ready_q;
  logic             skid_main_valid_q;
  logic [WIDTH-1:0] skid_main_data_q;
  logic             skid_spare_valid_q;
  logic [WIDTH-1:0] skid_spare_data_q;
  logic             skid_in_fire;
  logic             skid_main_free;
  logic             skid_main_load;
  logic             skid_spare_load;
  logic             skid_main_valid_d;
  logic             skid_spare_valid_d;

  // handshakes
  assign skid_in_fire = skid_in_valid_i && skid_in_ready_q;
  assign skid_main_free = !skid_main_valid_q || skid_out_ready_i;
  assign skid_main_load = skid_main_free && (skid_spare_valid_q || skid_in_fire);
  assign skid_spare_load = skid_in_fire && !skid_main_free;

  // occupancy
  always_comb begin
    skid_main_valid_d  = skid_main_valid_q;
    skid_spare_valid_d = skid_spare_valid_q;
    if (skid_main_free) begin
      skid_main_valid_d  = skid_spare_valid_q || skid_in_fire;
      skid_spare_valid_d = 1'b0;
    end else if (skid_in_fire) begin
      skid_spare_valid_d = 1'b1;
    end
  end

  // Ready is low while reset is held, so no transfer can be seen before the first edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_in_ready_q    <= 1'b0;
      skid_main_valid_q  <= 1'b0;
      skid_spare_valid_q <= 1'b0;
    end else begin
      skid_in_ready_q    <= !skid_spare_valid_d;
      skid_main_valid_q  <= skid_main_valid_d;
      skid_spare_valid_q <= skid_spare_valid_d;
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (skid_main_load) begin
      skid_main_data_q <= skid_spare_valid_q ? skid_spare_data_q : skid_in_data_i;
    end
    if (skid_spare_load) begin
      skid_spare_data_q <= skid_in_data_i;
    end
  end

  assign skid_in_ready_o  = skid_in_ready_q;
  assign skid_out_valid_o = skid_main_valid_q;
  assign skid_out_data_o  = skid_main_data_q;

endmodule
