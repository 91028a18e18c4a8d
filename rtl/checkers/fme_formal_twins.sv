`ifndef SYNTHESIS
// The three twin checkers share one file, so the checker list takes a single line.
// verilator lint_off DECLFILENAME

module fme_fifo_twin #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fifo_in_valid_i,
    input logic                  fifo_in_ready_o,
    input logic [     WIDTH-1:0] fifo_in_data_i,
    input logic                  fifo_out_valid_o,
    input logic                  fifo_out_ready_i,
    input logic [     WIDTH-1:0] fifo_out_data_o,
    input logic [CountWidth-1:0] fifo_count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic             twin_push;
  logic             twin_pop;
  logic             twin_head_valid;
  logic [WIDTH-1:0] twin_head;
  logic [WIDTH-1:0] twin_words_q    [$];

  assign twin_push = fifo_in_valid_i && fifo_in_ready_o;
  assign twin_pop  = fifo_out_valid_o && fifo_out_ready_i;

  // reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_words_q.delete();
    end else begin
      if (twin_pop && twin_words_q.size() > 0) void'(twin_words_q.pop_front());
      if (twin_push) twin_words_q.push_back(fifo_in_data_i);
    end
  end

  always_comb begin
    twin_head_valid = twin_words_q.size() > 0;
    twin_head = twin_head_valid ? twin_words_q[0] : '0;
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); fifo_twin_count_a :
  assert property (32'(fifo_count_o) == twin_words_q.size() && twin_words_q.size() <= DEPTH)
  else $error("fifo twin: count %0d, queue holds %0d", fifo_count_o, twin_words_q.size());

  fifo_twin_flags_a :
  assert property (fifo_in_ready_o == (fifo_count_o != FullCount)
                   && fifo_out_valid_o == (fifo_count_o != '0))
  else $error("fifo twin: flags disagree with count %0d", fifo_count_o);

  fifo_twin_order_a :
  assert property (twin_pop |-> twin_head_valid && fifo_out_data_o == twin_head)
  else $error("fifo twin: popped %h, expected %h", fifo_out_data_o, twin_head);

  // verilator lint_on SYNCASYNCNET

endmodule

module fme_skid_twin #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             skid_in_valid_i,
    input logic             skid_in_ready_o,
    input logic [WIDTH-1:0] skid_in_data_i,
    input logic             skid_out_valid_o,
    input logic             skid_out_ready_i,
    input logic [WIDTH-1:0] skid_out_data_o
);

  logic                    twin_push;
  logic                    twin_pop;
  logic                    twin_started_q;
  logic                    twin_head_valid;
  logic        [WIDTH-1:0] twin_head;
  int unsigned             twin_count_q;
  logic        [WIDTH-1:0] twin_words_q    [$];

  assign twin_push = skid_in_valid_i && skid_in_ready_o;
  assign twin_pop  = skid_out_valid_o && skid_out_ready_i;

  // reference queue, and a count that only changes at the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_started_q <= 1'b0;
      twin_count_q   <= 0;
      twin_words_q.delete();
    end else begin
      twin_started_q <= 1'b1;
      twin_count_q   <= twin_count_q + 32'(twin_push) - 32'(twin_pop);
      if (twin_pop && twin_words_q.size() > 0) void'(twin_words_q.pop_front());
      if (twin_push) twin_words_q.push_back(skid_in_data_i);
    end
  end

  always_comb begin
    twin_head_valid = twin_words_q.size() > 0;
    twin_head = twin_head_valid ? twin_words_q[0] : '0;
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); skid_twin_count_a :
  assert property (twin_count_q <= 2 && skid_out_valid_o == (twin_count_q != 0))
  else $error("skid twin: holds %0d words", twin_count_q);

  // Ready must follow the registered count, so it cannot depend on this cycle's inputs.
  skid_twin_ready_a :
  assert property (skid_in_ready_o == (twin_started_q && twin_count_q < 2))
  else $error("skid twin: ready %0d with %0d words held", skid_in_ready_o, twin_count_q);

  skid_twin_order_a :
  assert property (twin_pop |-> twin_head_valid && skid_out_data_o == twin_head)
  else $error("skid twin: popped %h, expected %h", skid_out_data_o, twin_head);

  // verilator lint_on SYNCASYNCNET

endmodule

module fme_axi_manager_twin
  import fme_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic     [      AXI_LEN_W-1:0] m_axi_awlen,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic                           m_axi_bready,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic     [       AXI_ID_W-1:0] m_axi_rid,
    input logic     [     AXI_DATA_W-1:0] m_axi_rdata,
    input logic                           m_axi_rresp_error,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic     [RD_CLIENT_COUNT-1:0] rd_req_valid,
    input logic     [RD_CLIENT_COUNT-1:0] rd_req_ready,
    input logic     [RD_CLIENT_COUNT-1:0] rd_beat_valid,
    input rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat,
    input logic                           wr_aw_valid,
    input logic                           wr_aw_ready,
    input logic     [    BURST_LEN_W-1:0] wr_aw_len,
    input logic                           wr_w_valid,
    input logic                           wr_w_ready,
    input logic                           wr_w_last
);

  localparam int ClientW = $clog2(RD_CLIENT_COUNT);

  logic                           twin_started_q;
  int                             twin_grants;
  logic                           twin_ar_fire;
  logic                           twin_r_fire;
  logic                           twin_r_retire;
  logic                           twin_client_aw_fire;
  logic                           twin_client_w_fire;
  logic                           twin_bus_aw_fire;
  logic                           twin_bus_w_fire;
  int                             twin_client_open_q;
  int                             twin_bus_open_q;
  logic                           twin_beat_expected_q;
  logic     [        ClientW-1:0] twin_beat_client_q;
  logic     [RD_CLIENT_COUNT-1:0] twin_beat_onehot_q;
  rd_beat_t                       twin_beat_q;
  int                             twin_client_w_beats_q;
  int                             twin_bus_w_beat_q;
  int                             twin_aw_lens_q        [$];
  int                             twin_w_lens_q         [$];
  logic                           twin_aw_expected;
  int                             twin_aw_len;
  logic                           twin_w_expected;
  int                             twin_w_len;

  assign twin_grants = $countones(rd_req_valid & rd_req_ready);
  assign twin_ar_fire = m_axi_arvalid && m_axi_arready;
  assign twin_r_fire = m_axi_rvalid && m_axi_rready;
  assign twin_r_retire = twin_r_fire && m_axi_rlast;
  assign twin_client_aw_fire = wr_aw_valid && wr_aw_ready;
  assign twin_client_w_fire = wr_w_valid && wr_w_ready;
  assign twin_bus_aw_fire = m_axi_awvalid && m_axi_awready;
  assign twin_bus_w_fire = m_axi_wvalid && m_axi_wready;

  // open reads, counted from the client handshakes and from the address handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_started_q       <= 1'b0;
      twin_client_open_q   <= 0;
      twin_bus_open_q      <= 0;
      twin_beat_expected_q <= 1'b0;
    end else begin
      twin_started_q       <= 1'b1;
      twin_client_open_q   <= twin_client_open_q + twin_grants - int'(twin_r_retire);
      twin_bus_open_q      <= twin_bus_open_q + int'(twin_ar_fire) - int'(twin_r_retire);
      twin_beat_expected_q <= twin_r_fire;
    end
  end

  // R beat due at its client one cycle later
  always_ff @(posedge clk) begin
    if (twin_r_fire) begin
      twin_beat_client_q <= m_axi_rid[ClientW-1:0];
      twin_beat_onehot_q <= RD_CLIENT_COUNT'(1) << m_axi_rid;
      twin_beat_q <= '{data: m_axi_rdata, last: m_axi_rlast, err: m_axi_rresp_error};
    end
  end

  // burst lengths taken from the client, expected on the bus in the same order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_client_w_beats_q <= 0;
      twin_bus_w_beat_q     <= 0;
      twin_aw_lens_q.delete();
      twin_w_lens_q.delete();
    end else begin
      if (twin_bus_aw_fire && twin_aw_lens_q.size() > 0) void'(twin_aw_lens_q.pop_front());
      if (twin_client_aw_fire) twin_aw_lens_q.push_back(int'(wr_aw_len));
      if (twin_bus_w_fire) begin
        twin_bus_w_beat_q <= m_axi_wlast ? 0 : twin_bus_w_beat_q + 1;
        if (m_axi_wlast && twin_w_lens_q.size() > 0) void'(twin_w_lens_q.pop_front());
      end
      if (twin_client_w_fire) begin
        twin_client_w_beats_q <= wr_w_last ? 0 : twin_client_w_beats_q + 1;
        if (wr_w_last) twin_w_lens_q.push_back(twin_client_w_beats_q);
      end
    end
  end

  always_comb begin
    twin_aw_expected = twin_aw_lens_q.size() > 0;
    twin_aw_len = twin_aw_expected ? twin_aw_lens_q[0] : 0;
    twin_w_expected = twin_w_lens_q.size() > 0;
    twin_w_len = twin_w_expected ? twin_w_lens_q[0] : 0;
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reads outstanding, where each client may hold two more in its own buffer
  axi_twin_reads_bounded_a :
  assert property (twin_bus_open_q <= READS_OUTSTANDING_MAX
                   && twin_bus_open_q <= twin_client_open_q
                   && twin_client_open_q <= READS_OUTSTANDING_MAX + 2 * RD_CLIENT_COUNT)
  else $error("axi twin: %0d reads taken, %0d issued", twin_client_open_q, twin_bus_open_q);

  axi_twin_ar_room_a :
  assert property (twin_ar_fire |-> twin_bus_open_q < READS_OUTSTANDING_MAX)
  else $error("axi twin: AR with %0d reads open", twin_bus_open_q);

  // routing of R beats by ID
  axi_twin_route_a :
  assert property (rd_beat_valid == (twin_beat_expected_q ? twin_beat_onehot_q : '0))
  else $error("axi twin: beat valid %b for ID %0d", rd_beat_valid, twin_beat_client_q);

  axi_twin_beat_a :
  assert property (twin_beat_expected_q |-> rd_beat[twin_beat_client_q] == twin_beat_q)
  else $error("axi twin: beat contents differ at client %0d", twin_beat_client_q);

  // response channels
  axi_twin_ready_a :
  assert property (twin_started_q |-> m_axi_rready && m_axi_bready)
  else $error("axi twin: rready or bready low outside reset");

  // W bursts in AW order
  axi_twin_aw_order_a :
  assert property (twin_bus_aw_fire |-> twin_aw_expected && int'(m_axi_awlen) == twin_aw_len)
  else $error("axi twin: AW length %0d, expected %0d", m_axi_awlen, twin_aw_len);

  axi_twin_w_last_a :
  assert property (twin_bus_w_fire && twin_w_expected
                   |-> m_axi_wlast == (twin_bus_w_beat_q == twin_w_len))
  else
    $error(
        "axi twin: wlast %0d on beat %0d of a %0d-beat burst",
        m_axi_wlast,
        twin_bus_w_beat_q,
        twin_w_len + 1
    );

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_fifo fme_fifo_twin #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fme_fifo_twin (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_in_valid_i(fifo_in_valid_i),
    .fifo_in_ready_o(fifo_in_ready_o),
    .fifo_in_data_i(fifo_in_data_i),
    .fifo_out_valid_o(fifo_out_valid_o),
    .fifo_out_ready_i(fifo_out_ready_i),
    .fifo_out_data_o(fifo_out_data_o),
    .fifo_count_o(fifo_count_o)
);

bind fme_skid fme_skid_twin #(
    .WIDTH(WIDTH)
) u_fme_skid_twin (
    .clk(clk),
    .rst_n(rst_n),
    .skid_in_valid_i(skid_in_valid_i),
    .skid_in_ready_o(skid_in_ready_o),
    .skid_in_data_i(skid_in_data_i),
    .skid_out_valid_o(skid_out_valid_o),
    .skid_out_ready_i(skid_out_ready_i),
    .skid_out_data_o(skid_out_data_o)
);

bind fme_axi_manager fme_axi_manager_twin u_fme_axi_manager_twin (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp_error(m_axi_rresp[1]),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_beat_valid(rd_beat_valid),
    .rd_beat(rd_beat),
    .wr_aw_valid(wr_aw_valid),
    .wr_aw_ready(wr_aw_ready),
    .wr_aw_len(wr_aw_len),
    .wr_w_valid(wr_w_valid),
    .wr_w_ready(wr_w_ready),
    .wr_w_last(wr_w_last)
);

// verilator lint_on DECLFILENAME
`endif
