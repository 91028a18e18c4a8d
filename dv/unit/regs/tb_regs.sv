module tb_regs
  import fme_pkg::*;
  import fme_job_pkg::*;
#(
    parameter int CONTEXTS = 8,
    parameter int ENGINES = 4,
    parameter int MAX_WIDTH = 3840,
    parameter int MAX_HEIGHT = 2160
);

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WRAP_WATCHDOG_CYCLES = 8000000;
  localparam int ABORT_CTX = CONTEXTS - 1;
  localparam int RING_CTX = CONTEXTS - 2;
  localparam int DOORBELL_CTX = CONTEXTS - 3;

  import "DPI-C" function int fme_regs_known(input string name);
  import "DPI-C" function longint fme_regs_value(input string name);
  import "DPI-C" function int fme_regs_ctx_base(input int ctx_index);
  import "DPI-C" function int fme_regs_qp_thr(input int qp);
  import "DPI-C" function int fme_regs_qp_lambda(input int qp);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // register port
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;

  // register bus and side signals
  logic reg_job_req_valid;
  logic reg_job_req_write;
  logic [REG_ADDR_W-1:0] reg_job_req_addr;
  logic [REG_DATA_W-1:0] reg_job_req_wdata;
  logic [REG_STRB_W-1:0] reg_job_req_wstrb;
  logic job_reg_req_ready;
  logic job_reg_rsp_valid;
  logic [REG_DATA_W-1:0] job_reg_rsp_rdata;
  logic reg_job_enable;
  logic reg_job_cpl_pop;
  logic job_reg_cpl_valid;
  completion_t job_reg_cpl_entry;
  logic [COMPLETION_COUNT_W-1:0] job_reg_cpl_count;
  logic job_reg_cpl_error;
  logic job_reg_abort_done;
  logic job_reg_commit_reject;
  logic job_busy;
  logic job_ctu_done;
  logic irq;

  // descriptor client
  logic job_rd_req_valid;
  logic job_rd_req_ready = 1'b0;
  rd_req_t job_rd_req;
  logic job_rd_beat_valid = 1'b0;
  rd_beat_t job_rd_beat = '0;

  // slot table and pipeline
  slot_t [SLOT_COUNT-1:0] job_slot_cfg;
  slot_state_t [SLOT_COUNT-1:0] job_slot_state;
  logic job_sf_pic_valid;
  logic job_sf_pic_ready = 1'b0;
  logic [SLOT_W-1:0] job_sf_pic_slot;
  logic job_win_pic_valid;
  logic job_win_pic_ready = 1'b1;
  logic [SLOT_W-1:0] job_win_pic_slot;
  logic sf_job_ctu_start_valid = 1'b0;
  logic [SLOT_W-1:0] sf_job_ctu_start_slot = '0;
  logic [CTU_INDEX_W-1:0] sf_job_ctu_start_index = '0;
  logic sf_job_pic_started_valid = 1'b0;
  logic [SLOT_W-1:0] sf_job_pic_started_slot = '0;
  logic sf_job_err_valid = 1'b0;
  logic [SLOT_W-1:0] sf_job_err_slot = '0;
  logic win_job_err_valid = 1'b0;
  logic [SLOT_W-1:0] win_job_err_slot = '0;
  logic rw_job_ctu_done_valid = 1'b0;
  logic [SLOT_W-1:0] rw_job_ctu_done_slot = '0;
  logic rw_job_ctu_done_error = 1'b0;
  logic [SLOT_COUNT-1:0] unit_job_slot_reading = '0;
  logic axi_cnt_rd_beat = 1'b0;
  logic axi_cnt_wr_beat = 1'b0;

  int errors = 0;
  int checks = 0;

  fme_regfile #(
      .CONTEXTS  (CONTEXTS),
      .ENGINES   (ENGINES),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_regfile (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_awprot        (3'b000),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_arprot        (3'b000),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .reg_job_req_valid    (reg_job_req_valid),
      .reg_job_req_write    (reg_job_req_write),
      .reg_job_req_addr     (reg_job_req_addr),
      .reg_job_req_wdata    (reg_job_req_wdata),
      .reg_job_req_wstrb    (reg_job_req_wstrb),
      .job_reg_req_ready    (job_reg_req_ready),
      .job_reg_rsp_valid    (job_reg_rsp_valid),
      .job_reg_rsp_rdata    (job_reg_rsp_rdata),
      .reg_job_enable       (reg_job_enable),
      .reg_job_cpl_pop      (reg_job_cpl_pop),
      .job_reg_cpl_valid    (job_reg_cpl_valid),
      .job_reg_cpl_entry    (job_reg_cpl_entry),
      .job_reg_cpl_count    (job_reg_cpl_count),
      .job_reg_cpl_error    (job_reg_cpl_error),
      .job_reg_abort_done   (job_reg_abort_done),
      .job_reg_commit_reject(job_reg_commit_reject),
      .job_busy             (job_busy),
      .job_ctu_done         (job_ctu_done),
      .axi_cnt_rd_beat      (axi_cnt_rd_beat),
      .axi_cnt_wr_beat      (axi_cnt_wr_beat),
      .irq                  (irq)
  );

  fme_job #(
      .CONTEXTS  (CONTEXTS),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_job (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_job_req_valid       (reg_job_req_valid),
      .reg_job_req_write       (reg_job_req_write),
      .reg_job_req_addr        (reg_job_req_addr),
      .reg_job_req_wdata       (reg_job_req_wdata),
      .reg_job_req_wstrb       (reg_job_req_wstrb),
      .job_reg_req_ready       (job_reg_req_ready),
      .job_reg_rsp_valid       (job_reg_rsp_valid),
      .job_reg_rsp_rdata       (job_reg_rsp_rdata),
      .reg_job_enable          (reg_job_enable),
      .reg_job_cpl_pop         (reg_job_cpl_pop),
      .job_reg_cpl_valid       (job_reg_cpl_valid),
      .job_reg_cpl_entry       (job_reg_cpl_entry),
      .job_reg_cpl_count       (job_reg_cpl_count),
      .job_reg_cpl_error       (job_reg_cpl_error),
      .job_reg_abort_done      (job_reg_abort_done),
      .job_reg_commit_reject   (job_reg_commit_reject),
      .job_rd_req_valid        (job_rd_req_valid),
      .job_rd_req_ready        (job_rd_req_ready),
      .job_rd_req              (job_rd_req),
      .job_rd_beat_valid       (job_rd_beat_valid),
      .job_rd_beat             (job_rd_beat),
      .job_slot_cfg            (job_slot_cfg),
      .job_slot_state          (job_slot_state),
      .job_sf_pic_valid        (job_sf_pic_valid),
      .job_sf_pic_ready        (job_sf_pic_ready),
      .job_sf_pic_slot         (job_sf_pic_slot),
      .job_win_pic_valid       (job_win_pic_valid),
      .job_win_pic_ready       (job_win_pic_ready),
      .job_win_pic_slot        (job_win_pic_slot),
      .sf_job_ctu_start_valid  (sf_job_ctu_start_valid),
      .sf_job_ctu_start_slot   (sf_job_ctu_start_slot),
      .sf_job_ctu_start_index  (sf_job_ctu_start_index),
      .sf_job_pic_started_valid(sf_job_pic_started_valid),
      .sf_job_pic_started_slot (sf_job_pic_started_slot),
      .sf_job_err_valid        (sf_job_err_valid),
      .sf_job_err_slot         (sf_job_err_slot),
      .win_job_err_valid       (win_job_err_valid),
      .win_job_err_slot        (win_job_err_slot),
      .rw_job_ctu_done_valid   (rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot    (rw_job_ctu_done_slot),
      .rw_job_ctu_done_error   (rw_job_ctu_done_error),
      .unit_job_slot_reading   (unit_job_slot_reading),
      .job_busy                (job_busy),
      .job_ctu_done            (job_ctu_done)
  );

  // header constants through DPI, each looked up once
  longint unsigned header_values[string];

  function automatic longint unsigned hdr(input string name);
    if (!header_values.exists(name)) begin
      if (!fme_regs_known(name)) begin
        $fatal(1, "register header has no %s", name);
      end
      header_values[name] = longint'(fme_regs_value(name));
    end
    return header_values[name];
  endfunction

  function automatic logic [15:0] ctx_reg(input int ctx_index, input string name);
    return 16'(fme_regs_ctx_base(ctx_index)) + 16'(hdr(name));
  endfunction

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic check_value(input logic [31:0] got, input logic [31:0] expected,
                             input string what);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: read 0x%08h, expected 0x%08h", what, got, expected);
    end
  endtask

  // cycle count, sampled at the rising edge
  longint unsigned cycle_count = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // watchdog, restarted by each test with its own budget
  longint unsigned watchdog_start = 0;
  longint unsigned watchdog_budget = WATCHDOG_CYCLES;
  string test_name = "reset";

  task automatic start_test(input string name, input int budget = WATCHDOG_CYCLES);
    $display("test: %s", name);
    test_name = name;
    watchdog_start = cycle_count;
    watchdog_budget = longint'(budget);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (cycle_count - watchdog_start > watchdog_budget) begin
        $fatal(1, "watchdog: test %s did not finish in %0d cycles", test_name, watchdog_budget);
      end
    end
  end

  // AXI4-Lite manager, address and data in a random order
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF);
    int order;
    bit address_done;
    bit data_done;
    order = $urandom_range(0, 2);
    address_done = 1'b0;
    data_done = 1'b0;
    @(negedge clk);
    if (order != 2) begin
      awvalid = 1'b1;
      awaddr  = address;
    end
    if (order != 1) begin
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strobe;
    end
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1'b1;
      if (wvalid && wready) data_done = 1'b1;
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
      if (!address_done && !awvalid) begin
        awvalid = 1'b1;
        awaddr  = address;
      end
      if (!data_done && !wvalid) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
      end
    end
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == 2'b00, "write response OKAY");
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == 2'b00, "read response OKAY");
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    axil_read(address, data);
    check_value(data, expected, what);
  endtask

  // descriptor memory, 64-bit words by byte address
  logic [63:0] memory[longint unsigned];
  bit memory_error[longint unsigned];

  function automatic logic [63:0] memory_word(input longint unsigned address);
    return memory.exists(address) ? memory[address] : 64'h0;
  endfunction

  typedef struct {
    longint unsigned address;
    int beats;
  } read_t;
  read_t read_queue[$];

  // descriptor client responder, random acceptance and latency
  initial begin
    forever begin
      @(negedge clk);
      job_rd_req_ready = ($urandom_range(0, 3) != 0);
      @(posedge clk);
      if (job_rd_req_valid && job_rd_req_ready) begin
        read_t read;
        read.address = 64'(job_rd_req.addr);
        read.beats   = int'(job_rd_req.len) + 1;
        check(job_rd_req.addr[5:0] == 6'b0, "descriptor read 64-byte aligned");
        check(read.beats == 2, "descriptor read is two beats");
        read_queue.push_back(read);
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      job_rd_beat_valid = 1'b0;
      if (read_queue.size() != 0) begin
        read_t read;
        read = read_queue.pop_front();
        repeat ($urandom_range(1, 4)) @(negedge clk);
        for (int beat = 0; beat < read.beats; beat++) begin
          longint unsigned beat_address;
          beat_address = read.address + 64'(32 * beat);
          job_rd_beat_valid = 1'b1;
          job_rd_beat.last = (beat == read.beats - 1);
          job_rd_beat.err = memory_error.exists(read.address);
          for (int w = 0; w < 4; w++) begin
            job_rd_beat.data[64*w+:64] = memory_word(beat_address + 64'(8 * w));
          end
          @(negedge clk);
        end
        job_rd_beat_valid = 1'b0;
      end
    end
  end

  // picture queues and slot snapshots
  int slot_queue[$];
  slot_t picture_cfg[$];
  int win_queue[$];

  initial begin
    forever begin
      @(posedge clk);
      if (job_sf_pic_valid && job_sf_pic_ready) begin
        slot_queue.push_back(int'(job_sf_pic_slot));
        picture_cfg.push_back(job_slot_cfg[job_sf_pic_slot]);
        check(job_slot_state[job_sf_pic_slot].busy, "queued slot is busy");
      end
      if (job_win_pic_valid && job_win_pic_ready) begin
        win_queue.push_back(int'(job_win_pic_slot));
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      job_sf_pic_ready = ($urandom_range(0, 1) == 1);
    end
  end

  // stand-in for the source fetch and the record writer
  bit hold_picture[int];
  int start_gate[int];
  int ack_error_at[int];
  int pictures_run = 0;
  int pipeline_slots[$];

  initial begin
    forever begin
      int slot;
      int started;
      @(negedge clk);
      if (pipeline_slots.size() == 0) continue;
      slot = pipeline_slots.pop_front();
      started = 0;
      while (started < int'(job_slot_state[slot].ctu_limit)) begin
        if (start_gate.exists(pictures_run) && started >= start_gate[pictures_run]) begin
          @(negedge clk);
          continue;
        end
        sf_job_ctu_start_valid = 1'b1;
        sf_job_ctu_start_slot  = SLOT_W'(slot);
        sf_job_ctu_start_index = CTU_INDEX_W'(started);
        started++;
        @(negedge clk);
        sf_job_ctu_start_valid = 1'b0;
        @(negedge clk);
      end
      sf_job_pic_started_valid = 1'b1;
      sf_job_pic_started_slot  = SLOT_W'(slot);
      @(negedge clk);
      sf_job_pic_started_valid = 1'b0;
      while (hold_picture.exists(pictures_run) && hold_picture[pictures_run]) @(negedge clk);
      for (int k = 0; k < started; k++) begin
        rw_job_ctu_done_valid = 1'b1;
        rw_job_ctu_done_slot = SLOT_W'(slot);
        rw_job_ctu_done_error = ack_error_at.exists(pictures_run) &&
            (ack_error_at[pictures_run] == k);
        @(negedge clk);
        rw_job_ctu_done_valid = 1'b0;
        rw_job_ctu_done_error = 1'b0;
      end
      pictures_run++;
    end
  end

  // slots go to the stand-in pipeline as they are queued
  int slots_seen = 0;
  always @(negedge clk) begin
    while (slots_seen < slot_queue.size()) begin
      pipeline_slots.push_back(slot_queue[slots_seen]);
      slots_seen++;
    end
  end

  // software model of a context
  typedef struct {
    int width;
    int height;
    int range_x;
    int range_y;
    int refs;
    int thr_h;
    int thr_v;
  } config_t;

  function automatic logic [31:0] table_thr(input int qp, input int salt);
    return {16'(qp * 5 + 2 + salt), 16'(qp * 3 + 1 + salt)};
  endfunction

  function automatic logic [31:0] table_lambda(input int qp, input int salt);
    return 32'(16'(qp * 7 + 3 + salt));
  endfunction

  task automatic write_config(input int ctx_index, input config_t cfg);
    axil_write(ctx_reg(ctx_index, "FME_CFG_SIZE"), 32'((cfg.height << hdr("FME_CFG_HEIGHT_SHIFT"
               )) | (cfg.width << hdr("FME_CFG_WIDTH_SHIFT"))));
    axil_write(ctx_reg(ctx_index, "FME_CFG_SEARCH"), 32'((cfg.refs << hdr("FME_CFG_REFS_SHIFT"
               )) | (cfg.range_y << hdr("FME_CFG_RANGE_Y_SHIFT")) | (cfg.range_x << hdr(
               "FME_CFG_RANGE_X_SHIFT"))));
    axil_write(ctx_reg(ctx_index, "FME_CFG_TEMPORAL"), 32'((cfg.thr_v << hdr("FME_CFG_THR_V_SHIFT"
               )) | (cfg.thr_h << hdr("FME_CFG_THR_H_SHIFT"))));
  endtask

  task automatic write_table(input int ctx_index, input int salt);
    for (int qp = 0; qp < int'(hdr("FME_QP_COUNT")); qp++) begin
      axil_write(16'(fme_regs_ctx_base(ctx_index) + fme_regs_qp_thr(qp)), table_thr(qp, salt));
      axil_write(16'(fme_regs_ctx_base(ctx_index) + fme_regs_qp_lambda(qp)), table_lambda(qp, salt
                 ));
    end
  endtask

  typedef struct {
    int ctx_index;
    int epoch;
    int qp;
    bit [1:0] ref_supplied;
    bit colmv_supplied;
    int poc;
    longint unsigned src;
    longint unsigned ref_luma[2];
    longint unsigned ref_dec[2];
    longint unsigned colmv;
    longint unsigned out;
  } descriptor_t;

  task automatic store_descriptor(input longint unsigned base, input int index,
                                  input descriptor_t d);
    longint unsigned address;
    logic [63:0] header;
    address = base + 64'(64 * index);
    header = (64'(d.ctx_index) << hdr("FME_DESC_CTX_SHIFT")) |
        (64'(d.epoch) << hdr("FME_DESC_EPOCH_SHIFT")) | (64'(d.qp) << hdr("FME_DESC_QP_SHIFT")) |
        (d.ref_supplied[0] ? hdr("FME_DESC_REF0_SUPPLIED") : 64'h0) |
        (d.ref_supplied[1] ? hdr("FME_DESC_REF1_SUPPLIED") : 64'h0) |
        (d.colmv_supplied ? hdr("FME_DESC_COLMV_SUPPLIED") : 64'h0) |
        (64'(unsigned'(d.poc)) << hdr("FME_DESC_POC_SHIFT"));
    memory[address+8*hdr("FME_DESC_HEADER")] = header;
    memory[address+8*hdr("FME_DESC_SRC")] = d.src;
    memory[address+8*hdr("FME_DESC_REF0")] = d.ref_luma[0];
    memory[address+8*hdr("FME_DESC_REF1")] = d.ref_luma[1];
    memory[address+8*hdr("FME_DESC_REF0_DEC")] = d.ref_dec[0];
    memory[address+8*hdr("FME_DESC_REF1_DEC")] = d.ref_dec[1];
    memory[address+8*hdr("FME_DESC_COLMV")] = d.colmv;
    memory[address+8*hdr("FME_DESC_OUT")] = d.out;
  endtask

  // expected slot contents, from the interface rules
  // field_unusable: the previous picture failed or searched no reference
  function automatic slot_t expected_slot(
      input descriptor_t d, input config_t cfg, input logic [31:0] thr, input logic [31:0] lambda,
      input bit first, input bit field_unusable, input bit predecessor, input int predecessor_slot,
      input slot_t predecessor_cfg);
    slot_t s;
    int cols;
    int rows;
    int n;
    s = '0;
    cols = (cfg.width + 63) / 64;
    rows = (cfg.height + 63) / 64;
    n = cols * rows;
    s.ctx = CTX_W'(d.ctx_index);
    s.poc = POC_W'(d.poc);
    s.epoch = EPOCH_W'(d.epoch);
    s.qp = QP_W'(d.qp);
    s.cfg.width = PIC_DIM_W'(cfg.width);
    s.cfg.height = PIC_DIM_W'(cfg.height);
    s.cfg.refs = REFS_W'(cfg.refs);
    s.cfg.range_x = RANGE_X_W'(cfg.range_x);
    s.cfg.range_y = RANGE_Y_W'(cfg.range_y);
    s.cfg.temporal_thr_h = TEMPORAL_THR_W'(cfg.thr_h);
    s.cfg.temporal_thr_v = TEMPORAL_THR_W'(cfg.thr_v);
    s.qp_row.thr_homogeneous = thr[15:0];
    s.qp_row.thr_flat = thr[31:16];
    s.qp_row.lambda = lambda[15:0];
    for (int r = 0; r < REF_COUNT; r++) begin
      s.ref_use[r] = d.ref_supplied[r] && (r < cfg.refs) && !first;
      s.ref_luma_addr[r] = AXI_ADDR_W'(d.ref_luma[r]);
      s.ref_dec_addr[r] = AXI_ADDR_W'(d.ref_dec[r]);
    end
    s.colmv_use = d.colmv_supplied && !first && !field_unusable;
    s.src_addr = AXI_ADDR_W'(d.src);
    s.colmv_addr = AXI_ADDR_W'(d.colmv);
    s.record_addr = AXI_ADDR_W'(d.out);
    s.mfield_addr = AXI_ADDR_W'(d.out + 64'(2560 * n));
    s.dec_addr = AXI_ADDR_W'(d.out + 64'(3072 * n));
    s.ctu_cols = CTU_COORD_W'(cols);
    s.ctu_rows = CTU_COORD_W'(rows);
    s.ctu_count = CTU_COUNT_W'(n);
    s.dep_valid = predecessor;
    s.dep_slot = predecessor ? SLOT_W'(predecessor_slot) : '0;
    for (int r = 0; r < REF_COUNT; r++) begin
      s.dep_ref_dec[r] = predecessor && s.ref_use[r] &&
          (s.ref_dec_addr[r] == predecessor_cfg.dec_addr);
    end
    s.dep_colmv = predecessor && s.colmv_use && (s.colmv_addr == predecessor_cfg.mfield_addr);
    return s;
  endfunction

  task automatic compare_slot(input slot_t got, input slot_t expected, input string what);
    checks++;
    if (!expected.dep_valid) begin
      got.dep_slot = '0;
    end
    if (got !== expected) begin
      errors++;
      $error("%s: slot contents differ\n  got      %p\n  expected %p", what, got, expected);
    end
  endtask

  // completion entries
  task automatic pop_completion(output int ctx_index, output int status, output int ctus,
                                output int poc, output int cycles);
    logic [31:0] word;
    logic [31:0] value;
    axil_read(16'(hdr("FME_CPL_WORD")), word);
    check((word & 32'(hdr("FME_CPL_WORD_VALID"))) != 0, "completion entry valid");
    ctx_index = int'((word & 32'(hdr("FME_CPL_WORD_CTX_MASK"))) >> hdr("FME_CPL_WORD_CTX_SHIFT"));
    status =
        int'((word & 32'(hdr("FME_CPL_WORD_STATUS_MASK"))) >> hdr("FME_CPL_WORD_STATUS_SHIFT"));
    ctus = int'((word & 32'(hdr("FME_CPL_WORD_CTUS_MASK"))) >> hdr("FME_CPL_WORD_CTUS_SHIFT"));
    axil_read(16'(hdr("FME_CPL_POC")), value);
    poc = int'(value);
    axil_read(16'(hdr("FME_CPL_CYCLES")), value);
    cycles = int'(value);
    axil_write(16'(hdr("FME_CPL_POP")), 32'h0);
  endtask

  task automatic wait_completions(input int count);
    logic [31:0] value;
    int polls;
    polls = 0;
    do begin
      axil_read(16'(hdr("FME_CPL_COUNT")), value);
      polls++;
      if (polls > 2000) begin
        $fatal(1, "timed out waiting for %0d completions, %0d queued", count, value);
      end
    end while (int'(value) < count);
  endtask

  task automatic expect_completion(input int ctx_index, input int status, input int ctus,
                                   input int poc, input string what);
    int got_context;
    int got_status;
    int got_ctus;
    int got_poc;
    int got_cycles;
    pop_completion(got_context, got_status, got_ctus, got_poc, got_cycles);
    check_value(32'(got_context), 32'(ctx_index), {what, " context"});
    check_value(32'(got_status), 32'(status), {what, " status"});
    check_value(32'(got_ctus), 32'(ctus), {what, " CTUs done"});
    check_value(32'(got_poc), 32'(poc), {what, " POC"});
    if (status == int'(hdr("FME_STATUS_OK"))) begin
      check(got_cycles > 0, {what, " cycles counted"});
    end
  endtask

  // dispatch reads of context 0 served from its edit table while a copy runs
  int copy_dispatch_reads = 0;

  always @(posedge clk) begin
    if (u_job.g_context[0].u_context.sched_from_edit_q) begin
      copy_dispatch_reads++;
    end
  end

  `include "tb_regs_tests.svh"
  `include "tb_regs_copy_tests.svh"
  `include "tb_regs_strobe_tests.svh"

endmodule
