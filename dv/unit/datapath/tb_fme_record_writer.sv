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

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [CTU_INDEX_W-1:0] index;
    int leaves;
    bit error;
    longint unsigned last_burst_addr;
  } ctu_t;

  ctu_t ctus[$];
  ctu_t done_expect[$];
  ctu_t notify_expect[$];
  int notify_wanted;
  wr_beat_t beats[$];
  logic [AXI_DATA_W-1:0] expected_mem[longint unsigned];
  bit acked[longint unsigned];
  longint unsigned open_bursts[1 << AXI_ID_W][$];
  int errors = 0;
  int notified = 0;
  longint unsigned cycle = 0;
  int stall_phase = 0;

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  // stimulus and expected memory, computed from the output buffer layout
  initial begin
    int next_index[SLOT_COUNT];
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
      next_index[slot] = $urandom_range(20);
    end
    for (int count = 0; count < CtuCount; count++) begin
      ctu_t ctu;
      ctu_tag_t tag;
      wr_beat_t beat;
      longint unsigned record_base;
      ctu.slot  = SLOT_W'($urandom_range(SLOT_COUNT - 1));
      ctu.index = CTU_INDEX_W'(next_index[ctu.slot]);
      next_index[ctu.slot] += $urandom_range(2, 1);
      ctu.leaves = ($urandom_range(3) == 0) ? 64 : $urandom_range(64, 1);
      ctu.error = 1'b0;
      tag = '0;
      tag.slot = ctu.slot;
      tag.index = ctu.index;
      record_base = job_slot_cfg[ctu.slot].record_addr + 2560 * longint'(ctu.index);
      for (int k = 0; k < MFIELD_BEATS; k++) begin
        beat = '{tag: tag, kind: BEAT_MFIELD, last: 1'b0, data: random_data()};
        beats.push_back(beat);
        expected_mem[(job_slot_cfg[ctu.slot].mfield_addr + 512 * longint'(ctu.index) + 32 * k) >> 5] = beat.data;
      end
      for (int k = 0; k < DEC_BEATS; k++) begin
        beat = '{tag: tag, kind: BEAT_DEC, last: 1'b0, data: random_data()};
        beats.push_back(beat);
        expected_mem[(job_slot_cfg[ctu.slot].dec_addr+512*longint'(ctu.index)+32*k)>>5] = beat.data;
      end
      for (int k = 0; k <= ctu.leaves; k++) begin
        beat = '{tag: tag, kind: BEAT_RECORD, last: (k == ctu.leaves), data: random_data()};
        if (k == 0) beat.data[31:24] = 8'(ctu.leaves);
        beats.push_back(beat);
        expected_mem[(record_base+32*k)>>5] = beat.data;
      end
      ctu.last_burst_addr = record_base + 512 * (ctu.leaves / 16);
      // a few record bursts answer with an error
      if ($urandom_range(9) == 0) begin
        u_memory.mark_error(record_base + 32 * $urandom_range(ctu.leaves));
        ctu.error = 1'b1;
      end
      ctus.push_back(ctu);
      done_expect.push_back(ctu);
      // a CTU whose write failed has no record in memory and gets no notify beat
      if (!ctu.error) notify_expect.push_back(ctu);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    notify_wanted = notify_expect.size();
    while (cycle < CycleLimit && (notified < notify_wanted || done_expect.size() != 0)) @(posedge clk);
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
    $display("tb_fme_record_writer: %0d CTUs, %0d cycles, %0d errors", notified, cycle, errors);
    if (errors != 0) $fatal(1, "tb_fme_record_writer: FAIL");
    $display("tb_fme_record_writer: PASS");
    $finish;
  end

  // decision-side driver with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_rw_beat_valid <= 1'b0;
    end else begin
      cycle++;
      if (dec_rw_beat_valid && dec_rw_beat_ready) dec_rw_beat_valid <= 1'b0;
      if ((!dec_rw_beat_valid || dec_rw_beat_ready) && beats.size() > 0 && $urandom_range(
              99
          ) < 85) begin
        dec_rw_beat_valid <= 1'b1;
        dec_rw_beat <= beats.pop_front();
      end
    end
  end

  // notify backpressure in long and short spells
  always @(posedge clk) begin
    if (!rst_n) begin
      notify_ready <= 1'b0;
    end else begin
      stall_phase = (stall_phase + 1) % 3000;
      notify_ready <= (stall_phase < 1500) ? ($urandom_range(99) < 70) : ($urandom_range(99) < 3);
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
        notified++;
      end
    end
  end

endmodule
