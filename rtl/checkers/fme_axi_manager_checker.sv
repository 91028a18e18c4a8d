`ifndef SYNTHESIS
module fme_axi_manager_checker
  import fme_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic     [       AXI_ID_W-1:0] m_axi_awid,
    input logic     [     AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic     [      AXI_LEN_W-1:0] m_axi_awlen,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic     [     AXI_DATA_W-1:0] m_axi_wdata,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic     [       AXI_ID_W-1:0] m_axi_bid,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic     [       AXI_ID_W-1:0] m_axi_arid,
    input logic     [     AXI_ADDR_W-1:0] m_axi_araddr,
    input logic     [      AXI_LEN_W-1:0] m_axi_arlen,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic     [       AXI_ID_W-1:0] m_axi_rid,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic     [RD_CLIENT_COUNT-1:0] rd_req_valid,
    input logic     [RD_CLIENT_COUNT-1:0] rd_req_ready,
    input logic     [RD_CLIENT_COUNT-1:0] rd_beat_valid,
    // beats are watched for their last flag only
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           wr_aw_valid,
    input logic                           wr_aw_ready,
    input logic                           wr_w_valid,
    input logic                           wr_w_ready
);

  localparam int IdCount = 1 << AXI_ID_W;

  logic started_q;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  int reads_open_q;
  int reads_open_id_q[IdCount];
  int writes_open_id_q[IdCount];
  int w_beats_q;
  int client_waiting_q[IdCount];
  int aw_lens[$];
  int client_open_q[RD_CLIENT_COUNT];
  int w_lens[$];

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // bursts of each client from its request transfer to its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
        client_open_q[client] <= 0;
      end
    end else begin
      for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
        client_open_q[client] <= client_open_q[client] +
            int'(rd_req_valid[client] && rd_req_ready[client]) -
            int'(rd_beat_valid[client] && rd_beat[client].last);
      end
    end
  end

  // outstanding bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      reads_open_q <= 0;
      for (int id = 0; id < IdCount; id++) begin
        reads_open_id_q[id]  <= 0;
        writes_open_id_q[id] <= 0;
      end
    end else begin
      started_q    <= 1'b1;
      reads_open_q <= reads_open_q + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      for (int id = 0; id < IdCount; id++) begin
        reads_open_id_q[id] <= reads_open_id_q[id] + int'(ar_fire && m_axi_arid == AXI_ID_W'(id))
            - int'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_W'(id));
        writes_open_id_q[id] <= writes_open_id_q[id] + int'(aw_fire && m_axi_awid == AXI_ID_W'(id))
            - int'(b_fire && m_axi_bid == AXI_ID_W'(id));
      end
    end
  end

  // client requests taken and not yet on the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IdCount; id++) begin
        client_waiting_q[id] <= 0;
      end
    end else begin
      for (int id = 0; id < IdCount; id++) begin
        client_waiting_q[id] <= client_waiting_q[id] - int'(ar_fire && m_axi_arid == AXI_ID_W'(id))
            + ((id < RD_CLIENT_COUNT) ? int'(rd_req_valid[id%RD_CLIENT_COUNT] &&
                                            rd_req_ready[id%RD_CLIENT_COUNT]) : 0);
      end
    end
  end

  // W bursts against AW lengths, in either arrival order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats_q <= 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (aw_fire) aw_lens.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beats_q + 1);
          w_beats_q <= 0;
        end else begin
          w_beats_q <= w_beats_q + 1;
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        axi_w_beats_match_a :
        assert (aw_lens[0] == w_lens[0])
        else $error("axi: W burst of %0d beats for AW length %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (w_fire && !m_axi_wlast && aw_lens.size() > 0) begin
        axi_wlast_due_a :
        assert (w_beats_q + 1 < aw_lens[0])
        else $error("axi: wlast missing on beat %0d", w_beats_q + 1);
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // stable while stalled
  axi_ar_held_a :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("axi: AR changed while stalled");

  axi_aw_held_a :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("axi: AW changed while stalled");

  axi_w_held_a :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("axi: W changed while stalled");

  axi_r_ready_a :
  assert property (started_q |-> m_axi_rready)
  else $error("axi: rready low outside reset");

  axi_b_ready_a :
  assert property (started_q |-> m_axi_bready)
  else $error("axi: bready low outside reset");

  // responses only for open bursts
  axi_r_expected_a :
  assert property (r_fire |-> reads_open_id_q[m_axi_rid] > 0)
  else $error("axi: R beat for ID %0d with no read open", m_axi_rid);

  axi_b_expected_a :
  assert property (b_fire |-> writes_open_id_q[m_axi_bid] > 0)
  else $error("axi: B for ID %0d with no write open", m_axi_bid);

  axi_reads_bounded_a :
  assert property (reads_open_q <= READS_OUTSTANDING_MAX)
  else $error("axi: %0d reads outstanding", reads_open_q);

  // burst shape
  axi_ar_in_page_a :
  assert property (m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 5'd0}) < 13'd4096)
  else $error("axi: read burst at %h crosses 4 KB", m_axi_araddr);

  axi_aw_in_page_a :
  assert property (m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen, 5'd0}) < 13'd4096)
  else $error("axi: write burst at %h crosses 4 KB", m_axi_awaddr);

  axi_len_bounded_a :
  assert property ((m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(BURST_BEATS_MAX))
                   and (m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(BURST_BEATS_MAX)))
  else $error("axi: burst longer than %0d beats", BURST_BEATS_MAX);

  // client handshakes
  axi_ar_requested_a :
  assert property (ar_fire |-> client_waiting_q[m_axi_arid] > 0)
  else $error("axi: read address for client %0d with no request waiting", m_axi_arid);

  // The window's landing queues learn of a burst in the cycle after its transfer, so no
  // client may see the first beat of a burst in that cycle.
  for (genvar client = 0; client < RD_CLIENT_COUNT; client++) begin : g_client_gap
    axi_no_beat_after_request_a :
    assert property (rd_req_valid[client] && rd_req_ready[client] |=>
                     !(rd_beat_valid[client] && client_open_q[client] == 1))
    else $error("axi: first beat of a burst on client %0d in the cycle after its request", client);
  end

  axi_client_controls_known_a :
  assert property (!$isunknown(
      {rd_req_valid, rd_req_ready, wr_aw_valid, wr_w_valid, wr_aw_ready, wr_w_ready}
  ))
  else $error("axi: unknown client handshake");

  axi_reads_full_c :
  cover property (reads_open_q == READS_OUTSTANDING_MAX);

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
