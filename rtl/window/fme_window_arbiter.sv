module fme_window_arbiter
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int CLIENTS = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [CLIENTS-1:0] arb_req_valid,
    output logic        [CLIENTS-1:0] arb_req_taken,
    input  rd_req_t     [CLIENTS-1:0] arb_req,
    input  fill_burst_t [CLIENTS-1:0] arb_burst,
    output logic                      arb_out_valid,
    input  logic                      arb_out_ready,
    output rd_req_t                   arb_out_req,
    output logic                      arb_out_fire,
    output fill_burst_t               arb_out_burst
);

  localparam int IndexWidth = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;

  logic arb_out_valid_q;
  rd_req_t arb_out_req_q;
  fill_burst_t arb_out_burst_q;
  logic [IndexWidth-1:0] arb_last_q;
  logic arb_load;
  logic arb_pick_valid;
  logic [IndexWidth-1:0] arb_pick;

  assign arb_out_fire = arb_out_valid_q && arb_out_ready;
  assign arb_load = !arb_out_valid_q || arb_out_ready;

  rd_req_t arb_pick_req;
  fill_burst_t arb_pick_burst;

  // round robin, the first client after the last grant, else the first one
  always_comb begin
    arb_pick_valid = 1'b0;
    arb_pick = '0;
    for (int client = CLIENTS - 1; client >= 0; client--) begin
      if (arb_req_valid[client]) begin
        arb_pick_valid = 1'b1;
        arb_pick = IndexWidth'(client);
      end
    end
    for (int client = CLIENTS - 1; client >= 0; client--) begin
      if (arb_req_valid[client] && (IndexWidth'(client) > arb_last_q)) begin
        arb_pick = IndexWidth'(client);
      end
    end
    arb_pick_req   = '0;
    arb_pick_burst = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (arb_pick == IndexWidth'(client)) begin
        arb_pick_req   = arb_req[client];
        arb_pick_burst = arb_burst[client];
      end
    end
  end

  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      arb_req_taken[client] = arb_load && arb_pick_valid && (arb_pick == IndexWidth'(client));
    end
  end

  // output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_out_valid_q <= 1'b0;
      arb_out_req_q <= '0;
      arb_out_burst_q <= '0;
      arb_last_q <= '0;
    end else if (arb_load) begin
      arb_out_valid_q <= arb_pick_valid;
      if (arb_pick_valid) begin
        arb_out_req_q <= arb_pick_req;
        arb_out_burst_q <= arb_pick_burst;
        arb_last_q <= arb_pick;
      end
    end
  end

  assign arb_out_valid = arb_out_valid_q;
  assign arb_out_req   = arb_out_req_q;
  assign arb_out_burst = arb_out_burst_q;

endmodule
