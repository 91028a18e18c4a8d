module fme_tb_axi_mem
  import fme_pkg::*;
  import fme_tb_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  dut_settled,

  input  logic                  m_axi_awvalid,
  output logic                  m_axi_awready,
  input  logic [AXI_ID_W-1:0]   m_axi_awid,
  input  logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  input  logic [7:0]            m_axi_awlen,
  input  logic [2:0]            m_axi_awsize,
  input  logic [1:0]            m_axi_awburst,
  input  logic                  m_axi_wvalid,
  output logic                  m_axi_wready,
  input  logic [AXI_DATA_W-1:0] m_axi_wdata,
  input  logic [AXI_STRB_W-1:0] m_axi_wstrb,
  input  logic                  m_axi_wlast,
  output logic                  m_axi_bvalid,
  input  logic                  m_axi_bready,
  output logic [AXI_ID_W-1:0]   m_axi_bid,
  output logic [1:0]            m_axi_bresp,
  input  logic                  m_axi_arvalid,
  output logic                  m_axi_arready,
  input  logic [AXI_ID_W-1:0]   m_axi_arid,
  input  logic [AXI_ADDR_W-1:0] m_axi_araddr,
  input  logic [7:0]            m_axi_arlen,
  input  logic [2:0]            m_axi_arsize,
  input  logic [1:0]            m_axi_arburst,
  output logic                  m_axi_rvalid,
  input  logic                  m_axi_rready,
  output logic [AXI_ID_W-1:0]   m_axi_rid,
  output logic [AXI_DATA_W-1:0] m_axi_rdata,
  output logic [1:0]            m_axi_rresp,
  output logic                  m_axi_rlast
);

  localparam int IDS = 1 << AXI_ID_W;

  typedef struct {
    addr_t           address;
    int              length;
    int              beat;
    longint unsigned due;
    bit              error;
    int              error_beat;
    bit              held;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          response;
    longint unsigned     due;
  } response_t;

  // settings
  int fixed_latency = 0;
  int latency_max = 40;
  int ar_ready_percent = 70;
  int aw_ready_percent = 70;
  int w_ready_percent = 75;
  int r_gap_percent = 20;
  int r_switch_percent = 25;
  int b_gap_percent = 20;
  bit error_junk = 1'b0;
  bit trace = 1'b0;

  // own random stream, so the memory's timing does not move with the host's draws
  longint unsigned random_key = 64'h6d65_6d6f_7279_0001;
  longint unsigned random_count = 0;

  // statistics
  longint unsigned cycle = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  longint unsigned write_errors = 0;
  longint unsigned write_errors_sent = 0;
  longint unsigned last_write_activity = 0;
  longint unsigned first_descriptor_read = 0;
  bit              descriptor_read_seen = 0;

  burst_t    read_queue[IDS][$];
  burst_t    write_queue[$];
  response_t write_response[IDS][$];
  int        reads_outstanding = 0;
  int        read_current = -1;
  int        write_pending_ids[$];

  // previous cycle, for stability checks
  logic                  ar_hold;
  logic [AXI_ID_W-1:0]   ar_id_previous;
  logic [AXI_ADDR_W-1:0] ar_addr_previous;
  logic [7:0]            ar_len_previous;
  logic [2:0]            ar_size_previous;
  logic [1:0]            ar_burst_previous;
  logic                  aw_hold;
  logic [AXI_ID_W-1:0]   aw_id_previous;
  logic [AXI_ADDR_W-1:0] aw_addr_previous;
  logic [7:0]            aw_len_previous;
  logic [2:0]            aw_size_previous;
  logic [1:0]            aw_burst_previous;
  logic                  w_hold;
  logic [AXI_DATA_W-1:0] w_data_previous;
  logic [AXI_STRB_W-1:0] w_strb_previous;
  logic                  w_last_previous;

  initial begin
    int value;
    if ($value$plusargs("latency=%d", value)) fixed_latency = value;
    if ($value$plusargs("latency_max=%d", value)) latency_max = value;
    if ($value$plusargs("ar_ready=%d", value)) ar_ready_percent = value;
    if ($value$plusargs("aw_ready=%d", value)) aw_ready_percent = value;
    if ($value$plusargs("w_ready=%d", value)) w_ready_percent = value;
    if ($value$plusargs("r_gap=%d", value)) r_gap_percent = value;
    if ($value$plusargs("r_switch=%d", value)) r_switch_percent = value;
    b_gap_percent = r_gap_percent;
    if ($value$plusargs("b_gap=%d", value)) b_gap_percent = value;
    if ($value$plusargs("b_delay=%d", value))
      $display("memory: +b_delay is not used, write responses take the read latency and +b_gap");
    if ($value$plusargs("seed=%d", value)) random_key = mix64(random_key ^ longint'(value));
    error_junk = $test$plusargs("error_junk");
    trace = $test$plusargs("trace");
    ar_hold = 1'b0;
    aw_hold = 1'b0;
    w_hold = 1'b0;
  end

  function automatic int unsigned draw();
    longint unsigned value = mix64(random_key + random_count);
    random_count++;
    return value[31:0];
  endfunction

  function automatic bit chance(int percent);
    return (draw() % 100) < percent;
  endfunction

  // reads from the AR handshake to the first beat, writes from the last W handshake to B
  function automatic int access_latency();
    if (fixed_latency > 0) return fixed_latency;
    return 1 + int'(draw() % latency_max);
  endfunction

  // burst rules of the interface specification
  function automatic void check_burst(string channel, logic [AXI_ADDR_W-1:0] address, logic [7:0] length,
                                      logic [2:0] size, logic [1:0] burst);
    addr_t first = addr_t'(address);
    check(burst == 2'b01, $sformatf("memory %s burst type %0d is not INCR (addr 0x%0h)", channel, burst, address));
    check(size == 3'd5, $sformatf("memory %s size %0d is not 5 (addr 0x%0h)", channel, size, address));
    check(length <= 8'd15, $sformatf("memory %s len %0d exceeds 15 (addr 0x%0h)", channel, length, address));
    check(address[4:0] == 5'd0, $sformatf("memory %s address 0x%0h not beat aligned", channel, address));
    check((first & 511) + 32 * (addr_t'(length) + 1) <= 512,
          $sformatf("memory %s burst at 0x%0h len %0d leaves its 512-byte block", channel, address, length));
    check((first & 4095) + 32 * (addr_t'(length) + 1) <= 4096,
          $sformatf("memory %s burst at 0x%0h len %0d crosses 4 KB", channel, address, length));
  endfunction

  function automatic int reads_outstanding_in(ref addr_t lo[$], ref addr_t hi[$]);
    int count = 0;
    foreach (read_queue[id])
      foreach (read_queue[id][index])
        if (in_ranges(read_queue[id][index].address,
                      read_queue[id][index].address + 32 * addr_t'(read_queue[id][index].length) - 1, lo, hi))
          count++;
    return count;
  endfunction

  function automatic bit writes_pending();
    if (write_queue.size() > 0) return 1'b1;
    foreach (write_response[id]) if (write_response[id].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int reads_held();
    int count = 0;
    foreach (read_queue[id, index]) if (read_queue[id][index].held) count++;
    return count;
  endfunction

  // every held burst gets its data, and the hold ranges are cleared
  function automatic int release_reads();
    int count = 0;
    foreach (read_queue[id, index])
      if (read_queue[id][index].held) begin
        read_queue[id][index].held = 1'b0;
        read_queue[id][index].due = cycle + longint'(access_latency());
        count++;
      end
    read_hold_lo.delete();
    read_hold_hi.delete();
    return count;
  endfunction

  function automatic bit reads_outstanding_at(addr_t lo, addr_t hi);
    foreach (read_queue[id, index])
      if (read_queue[id][index].address <= hi &&
          read_queue[id][index].address + 32 * addr_t'(read_queue[id][index].length) - 1 >= lo)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drop_all();
    foreach (read_queue[id]) read_queue[id].delete();
    foreach (write_response[id]) write_response[id].delete();
    write_queue.delete();
    reads_outstanding = 0;
    read_current = -1;
    ar_hold = 1'b0;
    aw_hold = 1'b0;
    w_hold = 1'b0;
  endfunction

  // next read beat: stay on the current burst unless a switch is drawn
  function automatic int pick_read_id();
    int ready_ids[$];
    for (int id = 0; id < IDS; id++)
      if (read_queue[id].size() > 0 && read_queue[id][0].due <= cycle && !read_queue[id][0].held)
        ready_ids.push_back(id);
    if (ready_ids.size() == 0) return -1;
    if (read_current >= 0 && read_queue[read_current].size() > 0 && read_queue[read_current][0].beat > 0 &&
        read_queue[read_current][0].due <= cycle && !read_queue[read_current][0].held && !chance(r_switch_percent))
      return read_current;
    return ready_ids[draw() % ready_ids.size()];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_rlast   <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= '0;
    end else begin
      cycle++;

      // stability while valid and not ready
      if (ar_hold) begin
        expect_that(m_axi_arvalid, "memory AR valid dropped before ready");
        expect_that(m_axi_arid == ar_id_previous && m_axi_araddr == ar_addr_previous && m_axi_arlen == ar_len_previous &&
              m_axi_arsize == ar_size_previous && m_axi_arburst == ar_burst_previous,
              "memory AR payload changed while waiting for ready");
      end
      if (aw_hold) begin
        expect_that(m_axi_awvalid, "memory AW valid dropped before ready");
        expect_that(m_axi_awid == aw_id_previous && m_axi_awaddr == aw_addr_previous && m_axi_awlen == aw_len_previous &&
              m_axi_awsize == aw_size_previous && m_axi_awburst == aw_burst_previous,
              "memory AW payload changed while waiting for ready");
      end
      if (w_hold) begin
        expect_that(m_axi_wvalid, "memory W valid dropped before ready");
        expect_that(m_axi_wdata == w_data_previous && m_axi_wstrb == w_strb_previous && m_axi_wlast == w_last_previous,
              "memory W payload changed while waiting for ready");
      end
      ar_hold = m_axi_arvalid && !m_axi_arready;
      ar_id_previous = m_axi_arid;
      ar_addr_previous = m_axi_araddr;
      ar_len_previous = m_axi_arlen;
      ar_size_previous = m_axi_arsize;
      ar_burst_previous = m_axi_arburst;
      aw_hold = m_axi_awvalid && !m_axi_awready;
      aw_id_previous = m_axi_awid;
      aw_addr_previous = m_axi_awaddr;
      aw_len_previous = m_axi_awlen;
      aw_size_previous = m_axi_awsize;
      aw_burst_previous = m_axi_awburst;
      w_hold = m_axi_wvalid && !m_axi_wready;
      w_data_previous = m_axi_wdata;
      w_strb_previous = m_axi_wstrb;
      w_last_previous = m_axi_wlast;

      // The manager keeps both response channels open outside reset. The check starts one
      // cycle after the first possible transfer, so a registered rready is accepted.
      if (dut_settled) begin
        expect_that(m_axi_rready === 1'b1, "memory rready is low outside reset");
        expect_that(m_axi_bready === 1'b1, "memory bready is low outside reset");
      end

      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        addr_t last_byte;
        check_burst("read", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst);
        burst.address = addr_t'(m_axi_araddr);
        burst.length = int'(m_axi_arlen) + 1;
        burst.beat = 0;
        burst.due = cycle + longint'(access_latency());
        last_byte = burst.address + 32 * addr_t'(burst.length) - 1;
        burst.error = read_error_at(burst.address, last_byte) || read_error_once_at(burst.address, last_byte);
        burst.error_beat = -1;
        if (!burst.error) begin
          burst.error_beat = read_error_beat_once_at(burst.address, last_byte);
          burst.error = burst.error_beat >= 0;
        end
        burst.held = read_hold_at(burst.address, last_byte);
        check(!in_ranges(burst.address, last_byte, read_fence_lo, read_fence_hi),
              $sformatf("memory read at 0x%0h from a context after its abort done", burst.address));
        if (trace) $display("trace: cycle %0d read id %0d 0x%0h %0d beats", cycle, m_axi_arid, burst.address, burst.length);
        read_queue[m_axi_arid].push_back(burst);
        reads_outstanding++;
        check(reads_outstanding <= READS_OUTSTANDING_MAX,
              $sformatf("memory has %0d read bursts outstanding", reads_outstanding));
        if (m_axi_arid == AXI_ID_W'(RD_CLIENT_JOB) && !descriptor_read_seen) begin
          descriptor_read_seen = 1'b1;
          first_descriptor_read = cycle;
        end
      end

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        read_beats++;
        read_queue[m_axi_rid][0].beat++;
        if (m_axi_rlast) begin
          void'(read_queue[m_axi_rid].pop_front());
          reads_outstanding--;
        end
      end
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        automatic int id = chance(r_gap_percent) ? -1 : pick_read_id();
        if (id >= 0) begin
          automatic burst_t burst = read_queue[id][0];
          automatic bit failed = burst.error && (burst.error_beat < 0 || burst.error_beat == burst.beat);
          read_current = id;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(id);
          // data beside an error response carries no meaning, so it can be made junk
          m_axi_rdata <= failed && error_junk ? junk_beat(~((burst.address >> 5) + addr_t'(burst.beat)))
                                              : read_beat(burst.address + 32 * addr_t'(burst.beat));
          m_axi_rresp <= failed ? 2'b10 : 2'b00;
          m_axi_rlast <= burst.beat == burst.length - 1;
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rlast <= 1'b0;
        end
      end

      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        check_burst("write", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst);
        burst.address = addr_t'(m_axi_awaddr);
        burst.length = int'(m_axi_awlen) + 1;
        burst.beat = 0;
        burst.due = longint'(m_axi_awid);
        burst.error = write_error_at(burst.address, burst.address + 32 * addr_t'(burst.length) - 1);
        burst.error_beat = -1;
        burst.held = 1'b0;
        write_queue.push_back(burst);
      end

      // write data, taken only behind an accepted address
      if (m_axi_wvalid && m_axi_wready) begin
        automatic burst_t burst = write_queue[0];
        automatic addr_t address = burst.address + 32 * addr_t'(burst.beat);
        automatic bit last = burst.beat == burst.length - 1;
        write_beats++;
        check(m_axi_wstrb == '1, $sformatf("memory write strobes 0x%0h are not all ones at 0x%0h", m_axi_wstrb, address));
        check(m_axi_wlast == last, $sformatf("memory wlast %0b on beat %0d of %0d at 0x%0h",
                                             m_axi_wlast, burst.beat + 1, burst.length, address));
        check(!in_ranges(address, address + 31, write_fence_lo, write_fence_hi),
              $sformatf("memory write at 0x%0h into an output buffer closed by an abort", address));
        if (!burst.error) begin
          write_beat(address, m_axi_wdata, m_axi_wstrb);
          dut_written[address>>5] = 1'b1;
        end
        write_queue[0].beat++;
        if (last) begin
          response_t response;
          response.id = AXI_ID_W'(burst.due);
          response.response = burst.error ? 2'b10 : 2'b00;
          response.due = cycle + longint'(access_latency());
          if (burst.error) begin
            write_errors++;
            failed_writes.push_back(burst.address);
          end
          write_response[response.id].push_back(response);
          void'(write_queue.pop_front());
        end
      end

      // write response, in order within an ID because only the head of each queue is offered
      if (m_axi_bvalid && m_axi_bready) begin
        void'(write_response[m_axi_bid].pop_front());
        if (m_axi_bresp != 2'b00) write_errors_sent++;
      end
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || writes_pending()) last_write_activity = cycle;
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        automatic int ready_ids[$];
        for (int id = 0; id < IDS; id++)
          if (write_response[id].size() > 0 && write_response[id][0].due <= cycle) ready_ids.push_back(id);
        if (ready_ids.size() > 0 && chance(b_gap_percent)) ready_ids.delete();
        if (ready_ids.size() > 0) begin
          automatic int id = ready_ids[draw() % ready_ids.size()];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= AXI_ID_W'(id);
          m_axi_bresp <= write_response[id][0].response;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // ready draws for the next cycle
      m_axi_arready <= chance(ar_ready_percent);
      m_axi_awready <= chance(aw_ready_percent);
      m_axi_wready  <= write_queue.size() > 0 && chance(w_ready_percent);
    end
  end

endmodule
