module fme_window_arbiter
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int CLIENTS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [ CLIENTS-1:0]     arb_req_valid,
    output logic        [ CLIENTS-1:0]     arb_req_taken,
    input  rd_req_t     [ CLIENTS-1:0]     arb_req,
    input  fill_burst_t [ CLIENTS-1:0]     arb_burst,
    output logic                           arb_out_valid,
    input  logic                           arb_out_ready,
    output rd_req_t                        arb_out_req,
    output logic                           arb_fire,
    output fill_burst_t                    arb_fire_burst,
    output logic        [ARB_ENTRIES-1:0]  arb_held_valid,
    output fill_burst_t [ARB_ENTRIES-1:0]  arb_held_burst
);

  localparam int IndexWidth = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;

  // The port's ready goes straight into a flop, so a transfer is known one cycle after
  // it. Entry 0 keeps the request that was shown until then, and entry 1 the one
  // behind it, which the port shows at once after a transfer, so a request can still
  // go out every cycle.
  logic out_ready_q;
  logic out_shown_q;
  logic [1:0] count_q;
  rd_req_t [ARB_ENTRIES-1:0] entry_req_q;
  fill_burst_t [ARB_ENTRIES-1:0] entry_burst_q;
  logic [IndexWidth-1:0] arb_last_q;

  logic out_taken;
  logic [1:0] count_left;
  logic arb_load;
  logic arb_pick_valid;
  logic [IndexWidth-1:0] arb_pick;
  rd_req_t arb_pick_req;
  fill_burst_t arb_pick_burst;

  assign out_taken  = out_shown_q && out_ready_q;
  assign count_left = count_q - 2'(out_taken);
  assign arb_load   = (count_left != 2'd2);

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

  // request entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready_q <= 1'b0;
      out_shown_q <= 1'b0;
      count_q <= '0;
      entry_req_q <= '0;
      entry_burst_q <= '0;
      arb_last_q <= '0;
    end else begin
      out_ready_q <= arb_out_ready;
      out_shown_q <= (count_left != '0);
      count_q <= count_left + 2'(arb_load && arb_pick_valid);
      if (out_taken) begin
        entry_req_q[0]   <= entry_req_q[1];
        entry_burst_q[0] <= entry_burst_q[1];
      end
      if (arb_load && arb_pick_valid) begin
        arb_last_q <= arb_pick;
        if (count_left == '0) begin
          entry_req_q[0]   <= arb_pick_req;
          entry_burst_q[0] <= arb_pick_burst;
        end else begin
          entry_req_q[1]   <= arb_pick_req;
          entry_burst_q[1] <= arb_pick_burst;
        end
      end
    end
  end

  // port
  assign arb_out_valid = (count_left != '0);
  assign arb_out_req   = out_taken ? entry_req_q[1] : entry_req_q[0];

  // the request taken in the previous cycle
  assign arb_fire       = out_taken;
  assign arb_fire_burst = entry_burst_q[0];

  always_comb begin
    for (int entry = 0; entry < ARB_ENTRIES; entry++) begin
      arb_held_valid[entry] = (count_q > 2'(entry));
    end
  end

  assign arb_held_burst = entry_burst_q;

endmodule
