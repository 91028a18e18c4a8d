module tb_fme_axi_manager;
  import fme_pkg::*;

  localparam int RequestsPerClient = 300;
  localparam int WriteBursts = 200;
  localparam int CycleLimit = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic [RD_CLIENT_COUNT-1:0] rd_req_valid;
  logic [RD_CLIENT_COUNT-1:0] rd_req_ready;
  rd_req_t [RD_CLIENT_COUNT-1:0] rd_req;
  logic [RD_CLIENT_COUNT-1:0] rd_beat_valid;
  rd_beat_t [RD_CLIENT_COUNT-1:0] rd_beat;
  logic wr_aw_valid;
  logic wr_aw_ready;
  logic [AXI_ID_W-1:0] wr_aw_id;
  axi_addr_t wr_aw_addr;
  logic [BURST_LEN_W-1:0] wr_aw_len;
  logic wr_w_valid;
  logic wr_w_ready;
  logic [AXI_DATA_W-1:0] wr_w_data;
  logic wr_w_last;
  logic wr_b_valid;
  logic [AXI_ID_W-1:0] wr_b_id;
  logic wr_b_err;
  logic axi_cnt_rd_beat;
  logic axi_cnt_wr_beat;

  fme_axi_manager u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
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

  // A slow R channel lets the outstanding limit be reached.
  fme_tb_axi_memory #(
      .READY_PERCENT (60),
      .RVALID_PERCENT(40)
  ) u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  typedef struct {
    longint unsigned addr;
    int beats;
  } expect_t;

  expect_t expected[RD_CLIENT_COUNT][$];
  int beat_index[RD_CLIENT_COUNT];
  int issued[RD_CLIENT_COUNT];
  int completed[RD_CLIENT_COUNT];
  int outstanding = 0;
  int outstanding_max = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  int grants_in_row[RD_CLIENT_COUNT];
  int waiting[RD_CLIENT_COUNT];

  function automatic rd_req_t random_request();
    rd_req_t request;
    int start_beat;
    start_beat = $urandom_range(15);
    request.addr = {$urandom_range(255), 15'd0} +
        AXI_ADDR_W'($urandom_range(15) * 512 + start_beat * 32);
    request.len = BURST_LEN_W'($urandom_range(15 - start_beat));
    return request;
  endfunction

  // read clients
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
        issued[client] = 0;
        completed[client] = 0;
        beat_index[client] = 0;
      end
    end else begin
      cycle++;
      for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          expected[client].push_back('{addr: rd_req[client].addr,
                                     beats: int'(rd_req[client].len) + 1});
          issued[client]++;
          rd_req_valid[client] <= 1'b0;
        end
        if ((!rd_req_valid[client] || rd_req_ready[client]) && issued[client] + 1 < RequestsPerClient + 1
            && issued[client] + (rd_req_valid[client] ? 1 : 0) < RequestsPerClient && $urandom_range(
                99
            ) < 60) begin
          rd_req_valid[client] <= 1'b1;
          rd_req[client] <= random_request();
        end
        if (rd_beat_valid[client]) begin
          expect_t head;
          if (expected[client].size() == 0) begin
            $error("tb: client %0d beat with nothing expected", client);
            errors++;
          end else begin
            head = expected[client][0];
            if (rd_beat[client].data !== u_memory.line(head.addr + 32 * beat_index[client])) begin
              $error("tb: client %0d beat %0d of %h has wrong data", client, beat_index[client],
                     head.addr);
              errors++;
            end
            if (rd_beat[client].last !== (beat_index[client] == head.beats - 1) || rd_beat[client].err !== 1'b0) begin
              $error("tb: client %0d beat %0d last or err wrong", client, beat_index[client]);
              errors++;
            end
            beat_index[client]++;
            if (beat_index[client] == head.beats) begin
              void'(expected[client].pop_front());
              beat_index[client] = 0;
              completed[client]++;
              outstanding--;
            end
          end
        end
      end
      // Round robin, seen on the read address channel: a client with a request taken and
      // not yet sent is passed over at most once by every other client, plus the three
      // requests that may already sit between the arbiter and the bus.
      if (arvalid && arready) begin
        for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
          if (client == int'(arid)) begin
            grants_in_row[client] = 0;
          end else if (waiting[client] > 0) begin
            grants_in_row[client]++;
            if (grants_in_row[client] > RD_CLIENT_COUNT + 2) begin
              $error("tb: client %0d passed over %0d times", client, grants_in_row[client]);
              errors++;
            end
          end
        end
        waiting[arid]--;
        outstanding++;
      end
      for (int client = 0; client < RD_CLIENT_COUNT; client++) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          waiting[client]++;
        end
      end
      if (outstanding > outstanding_max) outstanding_max = outstanding;
      if (cycle > 2 && rready !== 1'b1) begin
        $error("tb: rready low after reset");
        errors++;
      end
    end
  end

  // write client
  typedef struct {
    longint unsigned addr;
    int beats;
    logic [AXI_ID_W-1:0] id;
  } write_t;

  write_t write_plan[$];
  write_t write_data_plan[$];
  logic [AXI_DATA_W-1:0] written[longint unsigned];
  int writes_issued = 0;
  int write_beat = 0;
  int responses = 0;
  int response_count[1 << AXI_ID_W];
  int aw_sent_count[1 << AXI_ID_W];
  int writes_open = 0;
  int writes_open_peak = 0;
  int write_held = 0;
  bit aw_stalled_q = 1'b0;
  bit w_stalled_q = 1'b0;

  function automatic logic [AXI_DATA_W-1:0] write_value(longint unsigned addr, int serial);
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++)
    value[32*word+:32] = 32'(addr) ^ 32'(serial * 7919 + word);
    return value;
  endfunction

  int write_serial = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_aw_valid <= 1'b0;
      wr_w_valid  <= 1'b0;
    end else begin
      if (wr_aw_valid && wr_aw_ready) begin
        wr_aw_valid <= 1'b0;
        aw_sent_count[wr_aw_id]++;
      end
      if ((!wr_aw_valid || wr_aw_ready) && write_plan.size() > 0 && $urandom_range(99) < 50) begin
        write_t next;
        next = write_plan.pop_front();
        wr_aw_valid <= 1'b1;
        wr_aw_id <= next.id;
        wr_aw_addr <= next.addr;
        wr_aw_len <= BURST_LEN_W'(next.beats - 1);
      end
      if (wr_w_valid && wr_w_ready) begin
        written[(write_data_plan[0].addr>>5)+write_beat] = wr_w_data;
        write_beat++;
        if (write_beat == write_data_plan[0].beats) begin
          void'(write_data_plan.pop_front());
          write_beat = 0;
        end
        wr_w_valid <= 1'b0;
      end
      if ((!wr_w_valid || wr_w_ready) && write_data_plan.size() > 0 && $urandom_range(
              99
          ) < 70) begin
        wr_w_valid <= 1'b1;
        wr_w_data  <= write_value(write_data_plan[0].addr + 32 * write_beat, write_serial);
        wr_w_last  <= (write_beat == write_data_plan[0].beats - 1);
        write_serial++;
      end
      // Writes open on the bus, and cycles in which the write client waits though its bus
      // channel stalled neither in this cycle nor the one before, which fills the skid.
      // The write path keeps no count of open writes, so the response latency must never
      // hold it.
      writes_open = writes_open + int'(awvalid && awready) - int'(bvalid && bready);
      if (writes_open > writes_open_peak) writes_open_peak = writes_open;
      if ((wr_aw_valid && !wr_aw_ready && !(awvalid && !awready) && !aw_stalled_q) ||
          (wr_w_valid && !wr_w_ready && !(wvalid && !wready) && !w_stalled_q)) begin
        write_held++;
      end
      aw_stalled_q = awvalid && !awready;
      w_stalled_q  = wvalid && !wready;
      if (wr_b_valid) begin
        responses++;
        response_count[wr_b_id]++;
        if (wr_b_err !== 1'b0) begin
          $error("tb: write error response");
          errors++;
        end
      end
    end
  end

  initial begin
    int start_beat;
    write_t plan;
    for (int burst = 0; burst < WriteBursts; burst++) begin
      start_beat = $urandom_range(15);
      plan.addr = 64'h10_0000_0000 + longint'(burst) * 512 + start_beat * 32;
      plan.beats = $urandom_range(16 - start_beat, 1);
      plan.id = AXI_ID_W'($urandom_range(3));
      write_plan.push_back(plan);
      write_data_plan.push_back(plan);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < CycleLimit) begin
      @(posedge clk);
      if (responses == WriteBursts && completed[0] == RequestsPerClient && completed[1] == RequestsPerClient
          && completed[2] == RequestsPerClient && completed[3] == RequestsPerClient)
        break;
    end
    if (cycle >= CycleLimit) begin
      $error("tb: watchdog after %0d cycles, reads done %0d %0d %0d %0d, writes %0d", cycle,
             completed[0], completed[1], completed[2], completed[3], responses);
      errors++;
    end
    foreach (written[line]) begin
      if (u_memory.mem[line] !== written[line]) begin
        $error("tb: memory line %h differs from the written data", line);
        errors++;
      end
    end
    if (outstanding_max != READS_OUTSTANDING_MAX) begin
      $error("tb: outstanding reads peaked at %0d, expected %0d", outstanding_max,
             READS_OUTSTANDING_MAX);
      errors++;
    end
    if (write_held != 0) begin
      $error("tb: write client held %0d cycles with the bus ready", write_held);
      errors++;
    end
    $display("tb_fme_axi_manager: peak writes open %0d, write client held %0d cycles",
             writes_open_peak, write_held);
    $display(
        "tb_fme_axi_manager: %0d reads, %0d writes, peak outstanding %0d, %0d cycles, %0d errors",
        4 * RequestsPerClient, responses, outstanding_max, cycle, errors);
    if (errors != 0) $fatal(1, "tb_fme_axi_manager: FAIL");
    $display("tb_fme_axi_manager: PASS");
    $finish;
  end

endmodule
