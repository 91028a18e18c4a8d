module tb_fme_record_writer;
  import fme_pkg::*;

  localparam int CtuCount = 120;
  localparam int CycleLimit = 400000;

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


  slot_t [SLOT_COUNT-1:0] job_slot_cfg;
  logic dec_rw_beat_valid;
  logic dec_rw_beat_ready;
  wr_beat_t dec_rw_beat;
  logic rw_job_ctu_done_valid;
  logic [SLOT_W-1:0] rw_job_ctu_done_slot;
  logic rw_job_ctu_done_error;
  logic notify_valid;
  logic notify_ready;
  logic [CTX_W-1:0] notify_ctx;
  logic [POC_W-1:0] notify_poc;
  logic [CTU_INDEX_W-1:0] notify_ctu;

  assign rd_req_valid = '0;
  assign rd_req = '0;

  fme_record_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .job_slot_cfg(job_slot_cfg),
      .dec_rw_beat_valid(dec_rw_beat_valid),
      .dec_rw_beat_ready(dec_rw_beat_ready),
      .dec_rw_beat(dec_rw_beat),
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
      .rw_job_ctu_done_valid(rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot(rw_job_ctu_done_slot),
      .rw_job_ctu_done_error(rw_job_ctu_done_error),
      .notify_valid(notify_valid),
      .notify_ready(notify_ready),
      .notify_ctx(notify_ctx),
      .notify_poc(notify_poc),
      .notify_ctu(notify_ctu)
  );

  typedef enum int {
    FAIL_NONE,
    FAIL_MFIELD,
    FAIL_DEC,
    FAIL_RECORD
  } fail_e;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [CTU_INDEX_W-1:0] index;
    int picture;
    int leaves;
    bit error;
    longint unsigned last_burst_addr;
  } ctu_t;

  ctu_t ctus[$];
  ctu_t done_expect[$];
  ctu_t notify_expect[$];
  int notify_wanted;
  wr_beat_t beats[$];
  int ctu_of_beat[$];
  logic [AXI_DATA_W-1:0] expected_mem[longint unsigned];
  int line_writes[longint unsigned];
  bit acked[longint unsigned];
  longint unsigned open_bursts[1 << AXI_ID_W][$];
  int errors = 0;
  int notified = 0;
  longint unsigned cycle = 0;
  int stall_phase = 0;

  // pictures and their CTUs done, expected from the first failed CTU and seen at the port
  int picture_count = 0;
  int picture_of_slot[SLOT_COUNT];
  bit picture_failed[SLOT_COUNT];
  int picture_done_expect[int];
  int picture_done_seen[int];
  int picture_notified[int];

  // measurement mode: +ctu_interval=N starts a CTU every N cycles at full beat rate, and
  // +notify_percent=P replaces the long notify stalls by a ready of P percent
  int ctu_interval = 0;
  int notify_percent = 0;
  longint unsigned next_ctu_cycle = 0;
  int ctu_offered = -1;
  longint unsigned stall_burst = 0;
  longint unsigned stall_ctu = 0;
  longint unsigned stall_port = 0;
  int burst_peak = 0;
  int beat_total = 0;
  int ctu_peak = 0;

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  // one beat to the stimulus and the expected memory; returns the line's write count
  function automatic int add_beat(wr_beat_t beat, longint unsigned addr, int ctu);
    beats.push_back(beat);
    ctu_of_beat.push_back(ctu);
    expected_mem[addr>>5] = beat.data;
    line_writes[addr>>5]++;
    return line_writes[addr>>5];
  endfunction

  // One CTU with an optional failed write on beat fail_beat of the region fail. The CTUs
  // done of a picture end at its first failed CTU, and CTU 0 starts a new picture.
  task automatic add_ctu(logic [SLOT_W-1:0] slot, int index, int leaves, fail_e fail,
                         int fail_beat);
    ctu_t ctu;
    ctu_tag_t tag;
    wr_beat_t beat;
    longint unsigned record_base;
    longint unsigned addr;
    int count;
    if (index == 0) begin
      picture_of_slot[slot] = picture_count++;
      picture_failed[slot] = 1'b0;
      picture_done_expect[picture_of_slot[slot]] = 0;
    end
    ctu.slot = slot;
    ctu.index = CTU_INDEX_W'(index);
    ctu.picture = picture_of_slot[slot];
    ctu.leaves = leaves;
    ctu.error = 1'b0;
    tag = '0;
    tag.slot = slot;
    tag.index = ctu.index;
    record_base = job_slot_cfg[slot].record_addr + 2560 * longint'(index);
    for (int k = 0; k < MFIELD_BEATS; k++) begin
      beat  = '{tag: tag, kind: BEAT_MFIELD, last: 1'b0, data: random_data()};
      addr  = job_slot_cfg[slot].mfield_addr + 512 * longint'(index) + 32 * k;
      count = add_beat(beat, addr, ctus.size());
      if (fail == FAIL_MFIELD && k == fail_beat) begin
        u_memory.mark_error_write(addr, count);
        ctu.error = 1'b1;
      end
    end
    for (int k = 0; k < DEC_BEATS; k++) begin
      beat  = '{tag: tag, kind: BEAT_DEC, last: 1'b0, data: random_data()};
      addr  = job_slot_cfg[slot].dec_addr + 512 * longint'(index) + 32 * k;
      count = add_beat(beat, addr, ctus.size());
      if (fail == FAIL_DEC && k == fail_beat) begin
        u_memory.mark_error_write(addr, count);
        ctu.error = 1'b1;
      end
    end
    for (int k = 0; k <= leaves; k++) begin
      beat = '{tag: tag, kind: BEAT_RECORD, last: (k == leaves), data: random_data()};
      if (k == 0) beat.data[31:24] = 8'(leaves);
      addr  = record_base + 32 * k;
      count = add_beat(beat, addr, ctus.size());
      if (fail == FAIL_RECORD && k == fail_beat) begin
        u_memory.mark_error_write(addr, count);
        ctu.error = 1'b1;
      end
    end
    ctu.last_burst_addr = record_base + 512 * (leaves / 16);
    ctu.error = ctu.error || picture_failed[slot];
    picture_failed[slot] = ctu.error;
    if (!ctu.error) picture_done_expect[ctu.picture]++;
    ctus.push_back(ctu);
    done_expect.push_back(ctu);
    if (!ctu.error) notify_expect.push_back(ctu);
  endtask

  // stimulus and expected memory, computed from the output buffer layout
  initial begin
    int next_index  [SLOT_COUNT];
    int picture_left[SLOT_COUNT];
    void'($value$plusargs("ctu_interval=%d", ctu_interval));
    void'($value$plusargs("notify_percent=%d", notify_percent));
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      longint unsigned out_addr;
      out_addr = 64'h20_0000_0000 + longint'(slot) * 64'h100_0000 +
          longint'($urandom_range(1023)) * 512;
      job_slot_cfg[slot] = '0;
      job_slot_cfg[slot].ctx = CTX_W'($urandom());
      job_slot_cfg[slot].poc = $urandom();
      job_slot_cfg[slot].record_addr = out_addr;
      job_slot_cfg[slot].mfield_addr = out_addr + 2560 * 400;
      job_slot_cfg[slot].dec_addr = out_addr + 3072 * 400;
    end

    // Directed pictures on slot 1, each failing at one CTU in one region, while slot 2 runs
    // a clean picture alongside and a last clean picture of slot 1 follows.
    for (int index = 0; index < 6; index++) begin
      add_ctu(1, index, 20 + index, (index == 2) ? FAIL_MFIELD : FAIL_NONE, 5);
      add_ctu(2, index, 40, FAIL_NONE, 0);
    end
    for (int index = 0; index < 5; index++) begin
      add_ctu(1, index, 64, (index == 1) ? FAIL_DEC : FAIL_NONE, 15);
      add_ctu(2, index + 6, 3, FAIL_NONE, 0);
    end
    for (int index = 0; index < 5; index++) begin
      add_ctu(1, index, 33, (index == 3) ? FAIL_RECORD : FAIL_NONE, 33);
      add_ctu(2, index + 11, 17, FAIL_NONE, 0);
    end
    for (int index = 0; index < 3; index++) begin
      add_ctu(1, index, 8, FAIL_NONE, 0);
    end

    // random pictures on every slot, a few of their writes failing
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      next_index[slot]   = 0;
      picture_left[slot] = $urandom_range(12, 2);
    end
    for (int count = 0; count < CtuCount; count++) begin
      logic [SLOT_W-1:0] slot;
      int leaves;
      fail_e fail;
      int fail_beat;
      slot = SLOT_W'($urandom_range(SLOT_COUNT - 1));
      if (picture_left[slot] == 0) begin
        next_index[slot]   = 0;
        picture_left[slot] = $urandom_range(12, 2);
      end
      leaves = ($urandom_range(3) == 0) ? 64 : $urandom_range(64, 1);
      fail = FAIL_NONE;
      fail_beat = 0;
      if ($urandom_range(11) == 0) begin
        fail = fail_e'($urandom_range(3, 1));
        fail_beat = (fail == FAIL_RECORD) ? $urandom_range(leaves) : $urandom_range(15);
      end
      add_ctu(slot, next_index[slot], leaves, fail, fail_beat);
      next_index[slot]++;
      picture_left[slot]--;
    end

    beat_total = beats.size();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    notify_wanted = notify_expect.size();
    while (cycle < CycleLimit + longint'(ctu_interval) * ctus.size() &&
           (notified < notify_wanted || done_expect.size() != 0))
    @(posedge clk);
    repeat (50) @(posedge clk);
    if (notified != notify_wanted || notify_expect.size() != 0) begin
      $error("tb: watchdog after %0d cycles with %0d of %0d CTUs notified", cycle, notified,
             notify_wanted);
      errors++;
    end
    foreach (expected_mem[line]) begin
      if (u_memory.mem[line] !== expected_mem[line]) begin
        $error("tb: memory line %h differs", line << 5);
        errors++;
      end
    end
    if (u_memory.mem.size() != expected_mem.size()) begin
      $error("tb: %0d lines written, %0d expected", u_memory.mem.size(), expected_mem.size());
      errors++;
    end

    // CTUs done and notify beats of every picture, the directed ones first
    foreach (picture_done_expect[picture]) begin
      if (!picture_done_seen.exists(picture)) picture_done_seen[picture] = 0;
      if (!picture_notified.exists(picture)) picture_notified[picture] = 0;
      if (picture_done_seen[picture] != picture_done_expect[picture] ||
          picture_notified[picture] != picture_done_expect[picture]) begin
        $error("tb: picture %0d has %0d CTUs done and %0d notify beats, expected %0d", picture,
               picture_done_seen[picture], picture_notified[picture], picture_done_expect[picture]);
        errors++;
      end
    end
    $display(
        "tb_fme_record_writer: directed pictures with %0d %0d %0d %0d %0d CTUs done, expected 2 16 1 3 3",
        picture_done_seen[0], picture_done_seen[1], picture_done_seen[2], picture_done_seen[3],
        picture_done_seen[4]);
    if (picture_done_expect[0] != 2 || picture_done_expect[1] != 16 || picture_done_expect[2] != 1 ||
        picture_done_expect[3] != 3 || picture_done_expect[4] != 3) begin
      $error("tb: directed pictures built wrong");
      errors++;
    end
    $display(
        "tb_fme_record_writer: stall cycles at the input: %0d for burst room, %0d for CTU room, %0d at the decision port; peak bursts %0d, peak CTUs %0d",
        stall_burst, stall_ctu, stall_port, burst_peak, ctu_peak);
    $display("tb_fme_record_writer: %0d CTUs, %0d beats, %0d cycles, %0d errors", notified,
             beat_total, cycle, errors);
    if (errors != 0) $fatal(1, "tb_fme_record_writer: FAIL");
    $display("tb_fme_record_writer: PASS");
    $finish;
  end

  // Decision-side driver with random gaps, or in the measurement mode a CTU every
  // ctu_interval cycles at one beat a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_rw_beat_valid <= 1'b0;
    end else begin
      bit offer;
      cycle++;
      if (dec_rw_beat_valid && dec_rw_beat_ready) dec_rw_beat_valid <= 1'b0;
      if (ctu_interval == 0) begin
        offer = ($urandom_range(99) < 85);
      end else begin
        offer = (beats.size() > 0) && (ctu_of_beat[0] == ctu_offered || cycle >= next_ctu_cycle);
      end
      if ((!dec_rw_beat_valid || dec_rw_beat_ready) && beats.size() > 0 && offer) begin
        if (ctu_of_beat[0] != ctu_offered) begin
          ctu_offered = ctu_of_beat[0];
          next_ctu_cycle = cycle + longint'(ctu_interval);
        end
        dec_rw_beat_valid <= 1'b1;
        dec_rw_beat <= beats.pop_front();
        void'(ctu_of_beat.pop_front());
      end
    end
  end

  // notify backpressure in long and short spells
  always @(posedge clk) begin
    if (!rst_n) begin
      notify_ready <= 1'b0;
    end else if (notify_percent != 0) begin
      notify_ready <= ($urandom_range(99) < notify_percent);
    end else begin
      stall_phase = (stall_phase + 1) % 3000;
      notify_ready <= (stall_phase < 1500) ? ($urandom_range(99) < 70) : ($urandom_range(99) < 3);
    end
  end

  // stalls of the decision unit and the tracking queues' peaks
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_writer.in_valid && u_writer.in_burst_first && !u_writer.burst_fifo_ready) stall_burst++;
      if (u_writer.in_valid && u_writer.in_ctu_first && !u_writer.ctu_fifo_ready) stall_ctu++;
      if (dec_rw_beat_valid && !dec_rw_beat_ready) stall_port++;
      if (int'(u_writer.burst_fifo_count) > burst_peak)
        burst_peak = int'(u_writer.burst_fifo_count);
      if (int'(u_writer.ctu_fifo_count) > ctu_peak) ctu_peak = int'(u_writer.ctu_fifo_count);
    end
  end

  // write responses seen at the memory port, bursts of one ID answered in order
  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) open_bursts[awid].push_back(awaddr);
      if (bvalid && bready) begin
        acked[open_bursts[bid][0]] = 1'b1;
        void'(open_bursts[bid].pop_front());
      end
    end
  end

  // acknowledgements and notify beats, in CTU order
  always @(posedge clk) begin
    if (rst_n) begin
      if (rw_job_ctu_done_valid) begin
        ctu_t head;
        head = done_expect.pop_front();
        if (rw_job_ctu_done_slot !== head.slot || rw_job_ctu_done_error !== head.error) begin
          $error("tb: CTU done slot %0d error %0d, expected slot %0d index %0d error %0d",
                 rw_job_ctu_done_slot, rw_job_ctu_done_error, head.slot, head.index, head.error);
          errors++;
        end
        if (rw_job_ctu_done_error === 1'b0) begin
          if (!picture_done_seen.exists(head.picture)) picture_done_seen[head.picture] = 0;
          picture_done_seen[head.picture]++;
        end
      end
      if (notify_valid && notify_ready) begin
        ctu_t head;
        head = notify_expect.pop_front();
        if (notify_ctx !== job_slot_cfg[head.slot].ctx || notify_poc !== job_slot_cfg[head.slot].poc
            || notify_ctu !== head.index) begin
          $error("tb: notify %0d %0d %0d, expected slot %0d index %0d", notify_ctx, notify_poc,
                 notify_ctu, head.slot, head.index);
          errors++;
        end
        if (!acked.exists(head.last_burst_addr)) begin
          $error("tb: notify of CTU %0d before its record's write response", head.index);
          errors++;
        end
        if (!picture_notified.exists(head.picture)) picture_notified[head.picture] = 0;
        picture_notified[head.picture]++;
        notified++;
      end
    end
  end

endmodule
