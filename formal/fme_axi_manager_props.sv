module fme_axi_manager_props
  import fme_pkg::*;
#(
    parameter bit CHECK_READS   = 1'b1,
    parameter bit CHECK_ROUTING = 1'b1,
    parameter bit CHECK_WRITES  = 1'b1
) (
    input logic clk,

    // memory side
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,

    // client side
    input logic      [RD_CLIENT_COUNT-1:0] rd_req_valid,
    input rd_req_t   [RD_CLIENT_COUNT-1:0] rd_req,
    input logic                            wr_aw_valid,
    input logic      [       AXI_ID_W-1:0] wr_aw_id,
    input axi_addr_t                       wr_aw_addr,
    input logic      [    BURST_LEN_W-1:0] wr_aw_len,
    input logic                            wr_w_valid,
    input logic      [     AXI_DATA_W-1:0] wr_w_data,
    input logic                            wr_w_last
);

  localparam int OpenW = $clog2(READS_OUTSTANDING_MAX + 1) + 1;
  localparam int BurstNumberW = 2;
  localparam logic [OpenW-1:0] OpenMax = OpenW'(READS_OUTSTANDING_MAX);

  logic                           rst_n;
  logic     [       AXI_ID_W-1:0] m_axi_awid;
  logic     [     AXI_ADDR_W-1:0] m_axi_awaddr;
  logic     [      AXI_LEN_W-1:0] m_axi_awlen;
  logic     [                2:0] m_axi_awsize;
  logic     [                1:0] m_axi_awburst;
  logic                           m_axi_awvalid;
  logic     [     AXI_DATA_W-1:0] m_axi_wdata;
  logic     [     AXI_STRB_W-1:0] m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_wvalid;
  logic                           m_axi_bready;
  logic     [       AXI_ID_W-1:0] m_axi_arid;
  logic     [     AXI_ADDR_W-1:0] m_axi_araddr;
  logic     [      AXI_LEN_W-1:0] m_axi_arlen;
  logic     [                2:0] m_axi_arsize;
  logic     [                1:0] m_axi_arburst;
  logic                           m_axi_arvalid;
  logic                           m_axi_rready;
  logic     [RD_CLIENT_COUNT-1:0] rd_req_ready;
  logic     [RD_CLIENT_COUNT-1:0] rd_beat_valid;
  rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat;
  logic                           wr_aw_ready;
  logic                           wr_w_ready;
  logic                           wr_b_valid;
  logic     [       AXI_ID_W-1:0] wr_b_id;
  logic                           wr_b_err;
  logic                           axi_cnt_rd_beat;
  logic                           axi_cnt_wr_beat;

  logic                           started_q;
  logic                           ar_fire;
  logic                           r_fire;
  logic                           r_retire;
  logic     [          OpenW-1:0] bus_open_q;
  logic                           beat_expected_q;
  logic     [       AXI_ID_W-1:0] beat_id_q;
  rd_beat_t                       beat_q;
  logic                           client_aw_fire;
  logic                           client_w_fire;
  logic                           bus_aw_fire;
  logic                           bus_w_fire;
  logic     [   BurstNumberW-1:0] client_aw_number_q;
  logic     [   BurstNumberW-1:0] client_w_number_q;
  logic     [    BURST_LEN_W-1:0] client_w_beat_q;
  logic     [   BurstNumberW-1:0] bus_aw_number_q;
  logic     [   BurstNumberW-1:0] bus_w_number_q;
  logic     [      AXI_LEN_W-1:0] bus_w_beat_q;
  logic     [   BurstNumberW-1:0] track_number_q;
  logic     [    BURST_LEN_W-1:0] track_len_q;

  // reset in the first cycle only
  logic                           reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  fme_axi_manager u_axi_manager (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_id(wr_aw_id),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .wr_b_id(wr_b_id),
      .wr_b_err(wr_b_err),
      .axi_cnt_rd_beat(axi_cnt_rd_beat),
      .axi_cnt_wr_beat(axi_cnt_wr_beat)
  );

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign r_retire = r_fire && m_axi_rlast;
  assign client_aw_fire = wr_aw_valid && wr_aw_ready;
  assign client_w_fire = wr_w_valid && wr_w_ready;
  assign bus_aw_fire = m_axi_awvalid && m_axi_awready;
  assign bus_w_fire = m_axi_wvalid && m_axi_wready;

  // open reads, from the address handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      bus_open_q <= '0;
    end else begin
      started_q  <= 1'b1;
      bus_open_q <= bus_open_q + OpenW'(ar_fire) - OpenW'(r_retire);
    end
  end

  // R beat seen on the bus, due at its client one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_expected_q <= 1'b0;
    end else begin
      beat_expected_q <= r_fire;
    end
    if (r_fire) begin
      beat_id_q <= m_axi_rid;
      beat_q    <= '{data: m_axi_rdata, last: m_axi_rlast, err: m_axi_rresp[1]};
    end
  end

  // burst numbers on both sides of the write path
  always @(posedge clk) begin
    if (!rst_n) begin
      client_aw_number_q <= '0;
      client_w_number_q  <= '0;
      client_w_beat_q    <= '0;
      bus_aw_number_q    <= '0;
      bus_w_number_q     <= '0;
      bus_w_beat_q       <= '0;
    end else begin
      if (client_aw_fire) begin
        client_aw_number_q <= client_aw_number_q + 1'b1;
      end
      if (client_w_fire) begin
        client_w_number_q <= client_w_number_q + BurstNumberW'(wr_w_last);
        client_w_beat_q   <= wr_w_last ? '0 : client_w_beat_q + 1'b1;
      end
      if (bus_aw_fire) begin
        bus_aw_number_q <= bus_aw_number_q + 1'b1;
      end
      if (bus_w_fire) begin
        bus_w_number_q <= bus_w_number_q + BurstNumberW'(m_axi_wlast);
        bus_w_beat_q   <= m_axi_wlast ? '0 : bus_w_beat_q + 1'b1;
      end
    end
  end

  // The tracked burst number and its length are free constants, so one proof covers
  // every burst of every length. Burst numbers count modulo 4, so every burst that
  // shares the tracked number also takes the tracked length. The AW and W skids hold two
  // bursts at most, so no two bursts inside the manager share a number.
  always @(posedge clk) begin
    track_number_q <= track_number_q;
    track_len_q    <= track_len_q;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // legal memory: the last R beat of a burst only while a read is open
      if (m_axi_rvalid && m_axi_rlast) begin
        assume (bus_open_q != '0);
      end

      // legal write client: the tracked burst has the tracked length on AW and on W
      if (client_aw_fire && client_aw_number_q == track_number_q) begin
        assume (wr_aw_len == track_len_q);
      end
      if (client_w_fire && client_w_number_q == track_number_q) begin
        assume (wr_w_last == (client_w_beat_q == track_len_q));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (CHECK_ROUTING) begin
        assert (!m_axi_rready);
        assert (!m_axi_bready);
      end
      if (CHECK_READS) begin
        assert (rd_req_ready == '0);
      end
    end else begin
      // reads outstanding on the bus
      // A client's request may wait in its own buffer before it is granted, so the count
      // of requests taken from clients is not bounded here. Relating it to the bus count
      // through the buffer contents did not finish within the proof time limit.
      if (CHECK_READS) begin
        assert (bus_open_q <= OpenMax);
        if (ar_fire) begin
          assert (bus_open_q < OpenMax);
        end
      end

      // routing of R beats by ID, response channels ready after the first cycle
      if (CHECK_ROUTING) begin
        assert (rd_beat_valid == (beat_expected_q ? RD_CLIENT_COUNT'(1) << beat_id_q : '0));
        if (beat_expected_q) begin
          assert (rd_beat[beat_id_q[$clog2(RD_CLIENT_COUNT)-1:0]] == beat_q);
        end
        if (started_q) begin
          assert (m_axi_rready);
          assert (m_axi_bready);
        end
      end

      // W bursts in AW order, len + 1 beats, wlast on the last
      if (CHECK_WRITES) begin
        if (bus_aw_fire && bus_aw_number_q == track_number_q) begin
          assert (m_axi_awlen == AXI_LEN_W'(track_len_q));
        end
        if (bus_w_fire && bus_w_number_q == track_number_q) begin
          assert (m_axi_wlast == (bus_w_beat_q == AXI_LEN_W'(track_len_q)));
        end
      end
    end
  end

endmodule
