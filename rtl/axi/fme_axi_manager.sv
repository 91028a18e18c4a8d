module fme_axi_manager
  import fme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write address
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,

    // write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // write response
    // Only bit 1 of a response is used, because SLVERR and DECERR both count as errors.
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // read address
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,

    // read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // read clients
    input  logic     [RD_CLIENT_COUNT-1:0] rd_req_valid,
    output logic     [RD_CLIENT_COUNT-1:0] rd_req_ready,
    input  rd_req_t  [RD_CLIENT_COUNT-1:0] rd_req,
    output logic     [RD_CLIENT_COUNT-1:0] rd_beat_valid,
    output rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat,

    // write client
    input  logic                        wr_aw_valid,
    output logic                        wr_aw_ready,
    input  logic      [   AXI_ID_W-1:0] wr_aw_id,
    input  axi_addr_t                   wr_aw_addr,
    input  logic      [BURST_LEN_W-1:0] wr_aw_len,
    input  logic                        wr_w_valid,
    output logic                        wr_w_ready,
    input  logic      [ AXI_DATA_W-1:0] wr_w_data,
    input  logic                        wr_w_last,
    output logic                        wr_b_valid,
    output logic      [   AXI_ID_W-1:0] wr_b_id,
    output logic                        wr_b_err,

    // counters
    output logic axi_cnt_rd_beat,
    output logic axi_cnt_wr_beat
);

  localparam int ClientW = $clog2(RD_CLIENT_COUNT);
  localparam int OutstandingW = $clog2(READS_OUTSTANDING_MAX + 1);
  localparam logic [OutstandingW-1:0] OutstandingFull = OutstandingW'(READS_OUTSTANDING_MAX);
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    axi_addr_t              addr;
    logic [BURST_LEN_W-1:0] len;
  } addr_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } write_cmd_t;

  logic                             ready_enable_q;
  logic       [RD_CLIENT_COUNT-1:0] client_valid;
  logic       [RD_CLIENT_COUNT-1:0] client_ready;
  rd_req_t    [RD_CLIENT_COUNT-1:0] client_req;
  logic       [        ClientW-1:0] arb_last_grant_q;
  logic       [RD_CLIENT_COUNT-1:0] arb_grant;
  logic       [        ClientW-1:0] arb_grant_index;
  logic                             arb_any;
  logic       [   OutstandingW-1:0] rd_outstanding_q;
  logic                             rd_issue_allowed;
  logic                             rd_issue;
  logic                             rd_retire;
  addr_cmd_t                        ar_cmd_in;
  addr_cmd_t                        ar_cmd_out;
  logic                             ar_skid_ready;
  addr_cmd_t                        aw_cmd_in;
  addr_cmd_t                        aw_cmd_out;
  write_cmd_t                       w_cmd_in;
  write_cmd_t                       w_cmd_out;
  logic                             r_valid_q;
  logic       [       AXI_ID_W-1:0] r_id_q;
  rd_beat_t                         r_beat_q;
  logic                             b_valid_q;
  logic       [       AXI_ID_W-1:0] b_id_q;
  logic                             b_err_q;
  logic                             wr_beat_q;

  // ready outputs stay low while reset is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
    end
  end

  // Each client request lands in its own skid buffer, so a client's ready is a register
  // and no path runs from its valid to its ready. Back-to-back requests still pass one
  // a cycle.
  for (genvar client = 0; client < RD_CLIENT_COUNT; client++) begin : g_client
    fme_skid #(
        .WIDTH($bits(rd_req_t))
    ) u_req_skid (
        .clk             (clk),
        .rst_n           (rst_n),
        .skid_in_valid_i (rd_req_valid[client]),
        .skid_in_ready_o (rd_req_ready[client]),
        .skid_in_data_i  (rd_req[client]),
        .skid_out_valid_o(client_valid[client]),
        .skid_out_ready_i(client_ready[client]),
        .skid_out_data_o (client_req[client])
    );
  end

  // round-robin read arbitration, starting after the last grant
  always_comb begin
    arb_grant = '0;
    arb_grant_index = arb_last_grant_q;
    arb_any = 1'b0;
    for (int step = 1; step <= RD_CLIENT_COUNT; step++) begin
      logic [ClientW-1:0] candidate;
      candidate = arb_last_grant_q + ClientW'(step);
      if (!arb_any && client_valid[candidate]) begin
        arb_any = 1'b1;
        arb_grant_index = candidate;
      end
    end
    if (arb_any) begin
      arb_grant[arb_grant_index] = 1'b1;
    end
  end

  assign rd_issue_allowed = ready_enable_q && ar_skid_ready && (rd_outstanding_q != OutstandingFull);
  assign client_ready = rd_issue_allowed ? arb_grant : '0;
  assign rd_issue = rd_issue_allowed && arb_any;
  assign rd_retire = r_valid_q && r_beat_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_grant_q <= ClientW'(RD_CLIENT_COUNT - 1);
      rd_outstanding_q <= '0;
    end else begin
      if (rd_issue) begin
        arb_last_grant_q <= arb_grant_index;
      end
      if (rd_issue != rd_retire) begin
        rd_outstanding_q <= rd_issue ? rd_outstanding_q + 1'b1 : rd_outstanding_q - 1'b1;
      end
    end
  end

  // read address register
  assign ar_cmd_in = '{
          id: AXI_ID_W'(arb_grant_index),
          addr: client_req[arb_grant_index].addr,
          len: client_req[arb_grant_index].len
      };

  fme_skid #(
      .WIDTH($bits(addr_cmd_t))
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(rd_issue),
      .skid_in_ready_o(ar_skid_ready),
      .skid_in_data_i(ar_cmd_in),
      .skid_out_valid_o(m_axi_arvalid),
      .skid_out_ready_i(m_axi_arready),
      .skid_out_data_o(ar_cmd_out)
  );

  assign m_axi_arid = ar_cmd_out.id;
  assign m_axi_araddr = ar_cmd_out.addr;
  assign m_axi_arlen = AXI_LEN_W'(ar_cmd_out.len);
  assign m_axi_arsize = BeatSize;
  assign m_axi_arburst = BurstIncr;

  // read data register, rready held high
  assign m_axi_rready = ready_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id_q   <= m_axi_rid;
      r_beat_q <= '{data: m_axi_rdata, last: m_axi_rlast, err: m_axi_rresp[1]};
    end
  end

  always_comb begin
    for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
      rd_beat_valid[client] = r_valid_q && (r_id_q == AXI_ID_W'(client));
      rd_beat[client] = r_beat_q;
    end
  end

  // write address register
  assign aw_cmd_in = '{id: wr_aw_id, addr: wr_aw_addr, len: wr_aw_len};

  fme_skid #(
      .WIDTH($bits(addr_cmd_t))
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(wr_aw_valid),
      .skid_in_ready_o(wr_aw_ready),
      .skid_in_data_i(aw_cmd_in),
      .skid_out_valid_o(m_axi_awvalid),
      .skid_out_ready_i(m_axi_awready),
      .skid_out_data_o(aw_cmd_out)
  );

  assign m_axi_awid = aw_cmd_out.id;
  assign m_axi_awaddr = aw_cmd_out.addr;
  assign m_axi_awlen = AXI_LEN_W'(aw_cmd_out.len);
  assign m_axi_awsize = BeatSize;
  assign m_axi_awburst = BurstIncr;

  // write data register
  assign w_cmd_in = '{data: wr_w_data, last: wr_w_last};

  fme_skid #(
      .WIDTH($bits(write_cmd_t))
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(wr_w_valid),
      .skid_in_ready_o(wr_w_ready),
      .skid_in_data_i(w_cmd_in),
      .skid_out_valid_o(m_axi_wvalid),
      .skid_out_ready_i(m_axi_wready),
      .skid_out_data_o(w_cmd_out)
  );

  assign m_axi_wdata  = w_cmd_out.data;
  assign m_axi_wlast  = w_cmd_out.last;
  assign m_axi_wstrb  = '1;

  // write response register, bready held high
  assign m_axi_bready = ready_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q  <= m_axi_bid;
      b_err_q <= m_axi_bresp[1];
    end
  end

  assign wr_b_valid = b_valid_q;
  assign wr_b_id = b_id_q;
  assign wr_b_err = b_err_q;

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beat_q <= 1'b0;
    end else begin
      wr_beat_q <= m_axi_wvalid && m_axi_wready;
    end
  end

  assign axi_cnt_rd_beat = r_valid_q;
  assign axi_cnt_wr_beat = wr_beat_q;

endmodule
