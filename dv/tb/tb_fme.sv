module tb_fme;
  import fme_pkg::*;
  import fme_tb_pkg::*;

`ifdef FME_SMALL
  localparam int BUILD_CONTEXTS = 4;
  localparam int BUILD_MAX_WIDTH = 1920;
  localparam int BUILD_MAX_HEIGHT = 1080;
  localparam string BUILD_NAME = "small";
`else
  localparam int BUILD_CONTEXTS = 8;
  localparam int BUILD_MAX_WIDTH = 3840;
  localparam int BUILD_MAX_HEIGHT = 2160;
  localparam string BUILD_NAME = "large";
`endif

  // register map
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CTRL = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h01C;
  localparam logic [15:0] REG_CPL_COUNT = 16'h020;
  localparam logic [15:0] REG_CPL_WORD = 16'h024;
  localparam logic [15:0] REG_CPL_POC = 16'h028;
  localparam logic [15:0] REG_CPL_CYCLES = 16'h02C;
  localparam logic [15:0] REG_CPL_POP = 16'h030;
  localparam logic [15:0] CTX_RING_BASE_LO = 16'h000;
  localparam logic [15:0] CTX_RING_BASE_HI = 16'h004;
  localparam logic [15:0] CTX_RING_SIZE = 16'h008;
  localparam logic [15:0] CTX_RING_HEAD = 16'h00C;
  localparam logic [15:0] CTX_RING_TAIL = 16'h010;
  localparam logic [15:0] CTX_CFG_SIZE = 16'h020;
  localparam logic [15:0] CTX_CFG_SEARCH = 16'h024;
  localparam logic [15:0] CTX_CFG_TEMPORAL = 16'h028;
  localparam logic [15:0] CTX_COMMIT = 16'h030;
  localparam logic [15:0] CTX_EPOCH = 16'h034;
  localparam logic [15:0] CTX_ABORT = 16'h038;
  localparam logic [15:0] CTX_STATUS = 16'h03C;
  localparam logic [15:0] CTX_SUBMIT_EPOCH = 16'h040;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h018;
  localparam logic [15:0] REG_CNT_WR_BEATS = 16'h044;
  localparam logic [15:0] REG_CNT_CTUS = 16'h050;
  localparam logic [15:0] REG_CNT_CLEAR = 16'h05C;
  localparam logic [15:0] CTX_UNMAPPED = 16'h02C;
  localparam logic [15:0] CTX_QP_THR = 16'h200;
  localparam logic [15:0] CTX_QP_LAMBDA = 16'h204;
  localparam logic [31:0] ID_VALUE = 32'h464D_4531;

  localparam longint unsigned RECORD_BYTES = 2560;
  localparam longint unsigned OUTPUT_BYTES_PER_CTU = 3584;
  localparam int STATUS_WRITE_ERROR = 6;
  localparam int STATUS_DEPENDENCY = 7;
  localparam int EPOCH_VALUES = 65536;
  localparam int ACCESS_SLACK = 2;
  localparam int PAIR_READS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0]             s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0]             s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0]             s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0]             s_axil_rresp;

  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_ID_W-1:0]   m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0]            m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]            m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [AXI_ID_W-1:0]   m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0]            m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [AXI_ID_W-1:0]   m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;

  logic                   notify_valid;
  logic                   notify_ready;
  logic [CTX_W-1:0]       notify_ctx;
  logic [POC_W-1:0]       notify_poc;
  logic [CTU_INDEX_W-1:0] notify_ctu;
  logic                   irq;

  always #2 clk = ~clk;

  // reset release count, two synchronizer stages inside the block
  logic [1:0] release_count;
  logic       dut_in_reset;
  logic       dut_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= '0;
    else if (release_count != 2'd3) release_count <= release_count + 2'd1;
  end

  assign dut_in_reset = !rst_n || release_count < 2'd2;
  assign dut_settled = rst_n && release_count == 2'd3;

  // block under test
`ifdef FME_SMALL
  fme_top_small dut (
`else
  fme_top_large dut (
`endif
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .notify_valid  (notify_valid),
    .notify_ready  (notify_ready),
    .notify_ctx    (notify_ctx),
    .notify_poc    (notify_poc),
    .notify_ctu    (notify_ctu),
    .irq           (irq)
  );

  fme_tb_axi_mem memory_model (
    .clk          (clk),
    .rst_n        (rst_n),
    .dut_settled  (dut_settled),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast)
  );

  fme_tb_perf_monitor perf_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .notify_valid (notify_valid),
    .notify_ready (notify_ready),
    .notify_ctx   (notify_ctx),
    .notify_poc   (notify_poc),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready)
  );

  // The window holds only readers that outlast a refinement run or a coarse search, so the
  // motion search must never see a hold. The netlist keeps none of these names, so the
  // gate-level run leaves the counts out.
  int full_reads_held = 0;
  int dec_reads_held = 0;

`ifndef FME_NETLIST
  always @(posedge clk) begin
    if (rst_n && dut.u_top.core_rst_n && dut.u_top.u_motion.me_win_full_req_valid &&
        !dut.u_top.u_motion.win_me_full_req_ready)
      full_reads_held++;
    if (rst_n && dut.u_top.core_rst_n && dut.u_top.u_motion.me_win_dec_req_valid &&
        !dut.u_top.u_motion.win_me_dec_req_ready)
      dec_reads_held++;
  end
`endif

  // pictures, keyed by "ctx:poc"
  typedef struct {
    int              ctx;
    longint          poc;
    int              epoch;
    addr_t           out;
    int              ctus;
    int              width;
    int              height;
    int              status;
    int              ctus_done;
    bit              completed;
  } picture_t;

  typedef struct {
    int     ctx;
    longint poc;
    int     status;
    int     ctus_done;
  } completion_t;

  typedef struct {
    int width;
    int height;
    int refs;
    int range_x;
    int range_y;
    int thr_h;
    int thr_v;
  } config_t;

  typedef struct {
    int     ctx;
    longint poc;
    int     ctu;
  } notify_beat_t;

  picture_t     pictures[string];
  completion_t  completions[CONTEXT_COUNT_MAX][$];
  config_t      edit_config[CONTEXT_COUNT_MAX];
  config_t      committed_config[CONTEXT_COUNT_MAX];
  addr_t        ring_base[CONTEXT_COUNT_MAX];
  int           ring_size[CONTEXT_COUNT_MAX];
  int           ring_tail[CONTEXT_COUNT_MAX];
  notify_beat_t notify_seen[CONTEXT_COUNT_MAX][$];
  notify_beat_t notify_expected[CONTEXT_COUNT_MAX][$];
  beat_t        expected[addr_t];
  string        info[string];
  addr_t        span_lo[CONTEXT_COUNT_MAX][$];
  addr_t        span_hi[CONTEXT_COUNT_MAX][$];
  int           picture_notifies[string];

  // epoch of the latest accepted commit of each context, -1 before the first
  int           commit_epoch[CONTEXT_COUNT_MAX];
  int           commits_accepted[CONTEXT_COUNT_MAX];

  // counter references since reset or CNT_CLEAR
  longint unsigned bus_write_beats = 0;
  longint unsigned last_write_beat_cycle = 0;
  longint unsigned completed_ctus = 0;
  longint unsigned counters_base_ctus = 0;
  longint unsigned counters_base_beats = 0;
  string           counters_unknown = "";

  // run settings
  string           case_dir = "";
  string           host_path = "";
  string           host_after_reset_path = "";
  int              notify_ready_percent = 70;
  int              notify_stall_cycles = 0;
  longint unsigned watchdog_limit = 200000;
  longint unsigned reset_at = 0;
  int              reset_cycles = 20;
  bit              use_irq = 1'b0;
  bit              verbose = 1'b0;
  longint unsigned lite_timeout = 100000;

  // run state
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  longint unsigned last_notify_cycle = 0;
  int              pictures_outstanding = 0;
  int              host_waiting = 0;
  bit              host_abort = 1'b0;
  int              notify_count = 0;
  int              beat_failures_printed = 0;
  int              notify_waited = 0;
  int              notify_stalled_responses = 0;
  int              register_read_write_cycles = 0;

  // CTUs whose records rest on the data of a failed read
  string           undefined_key = "";
  int              undefined_ctu = -1;
  int              undefined_records = 0;

  function automatic string picture_key(int ctx, longint poc);
    return $sformatf("%0d:%0d", ctx, poc);
  endfunction

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int status_code(string word, output bit ok);
    string names[8] = '{"OK", "ABORTED", "EPOCH_ERROR", "DESC_ERROR", "DESC_READ", "READ_ERROR", "WRITE_ERROR",
                        "DEPENDENCY"};
    foreach (names[code]) if (word.toupper() == names[code]) begin
      ok = 1'b1;
      return code;
    end
    return int'(parse_number(word, ok));
  endfunction

  // one status or several joined by "|", where timing decides which event reaches a picture first
  function automatic int status_set(string word, output bit ok);
    int set = 0;
    int first = 0;
    ok = word.len() > 0;
    for (int index = 0; index <= word.len(); index++)
      if (index == word.len() || word.getc(index) == "|") begin
        bit part_ok;
        int code = status_code(word.substr(first, index - 1), part_ok);
        if (!part_ok || code < 0 || code > 15) ok = 1'b0;
        else set |= 1 << code;
        first = index + 1;
      end
    return set;
  endfunction

  function automatic string status_names(int set);
    string text = "";
    for (int code = 0; code < 16; code++)
      if (set[code]) text = text == "" ? $sformatf("%0d", code) : $sformatf("%s|%0d", text, code);
    return text;
  endfunction

  function automatic bit config_valid(config_t config_value);
    return config_value.width % 8 == 0 && config_value.height % 8 == 0 && config_value.width >= 64 &&
           config_value.height >= 64 && config_value.width <= BUILD_MAX_WIDTH &&
           config_value.height <= BUILD_MAX_HEIGHT && config_value.range_x % 4 == 0 && config_value.range_x <= 128 &&
           config_value.range_y % 4 == 0 && config_value.range_y <= 64 && config_value.refs <= 2;
  endfunction

  // cycle count, reset checks and watchdog
  always @(posedge clk) begin
    cycle++;
    if (dut_in_reset) begin
      expect_that(!s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid,
            "register port ready or valid high during reset");
      expect_that(!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready && !m_axi_bready,
            "memory port ready or valid high during reset");
      expect_that(!notify_valid && !irq, "notify_valid or irq high during reset");
    end else begin
      expect_that(!$isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                               m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready,
                               notify_valid, irq}),
                  "control output unknown out of reset");
    end
    if (!(pictures_outstanding > 0 || host_waiting > 0) || dut_in_reset) last_progress = cycle;
    if (cycle - last_progress > watchdog_limit) begin
      $display("FAIL: watchdog, no notify beat and no completion for %0d cycles (%0d pictures outstanding)",
               watchdog_limit, pictures_outstanding);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // register handshakes at the falling edge, where the port holds what the next rising edge takes
  longint unsigned register_ar_cycle = 0;
  longint unsigned register_w_cycle = 0;

  always @(negedge clk) begin
    if (!dut_in_reset) begin
      if (s_axil_arvalid && s_axil_arready) register_ar_cycle = cycle;
      if (s_axil_wvalid && s_axil_wready) register_w_cycle = cycle;
      if (s_axil_arvalid && s_axil_arready && s_axil_wvalid && s_axil_wready) register_read_write_cycles++;
    end
  end

  // W handshakes on the bus, the reference of CNT_WR_BEATS
  always @(posedge clk) begin
    if (dut_in_reset) begin
      bus_write_beats = 0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      bus_write_beats++;
      last_write_beat_cycle = cycle;
    end
  end

  // register port stability
  logic       lite_b_hold;
  logic [1:0] lite_b_previous;
  logic       lite_r_hold;
  logic [33:0] lite_r_previous;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_b_hold <= 1'b0;
      lite_r_hold <= 1'b0;
    end else begin
      if (lite_b_hold) expect_that(s_axil_bvalid && s_axil_bresp == lite_b_previous, "register B changed while waiting");
      if (lite_r_hold)
        expect_that(s_axil_rvalid && {s_axil_rresp, s_axil_rdata} == lite_r_previous, "register R changed while waiting");
      lite_b_hold <= s_axil_bvalid && !s_axil_bready;
      lite_b_previous <= s_axil_bresp;
      lite_r_hold <= s_axil_rvalid && !s_axil_rready;
      lite_r_previous <= {s_axil_rresp, s_axil_rdata};
    end
  end

  // downstream stage on the notify stream
  logic                   notify_hold;
  logic [CTX_W+POC_W+CTU_INDEX_W-1:0] notify_previous;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_ready <= 1'b0;
      notify_hold <= 1'b0;
    end else begin
      if (notify_hold)
        expect_that(notify_valid && {notify_ctx, notify_poc, notify_ctu} == notify_previous,
              "notify beat changed or dropped while stalled");
      notify_hold <= notify_valid && !notify_ready;
      notify_previous <= {notify_ctx, notify_poc, notify_ctu};
      if (notify_valid && notify_ready) begin
        notify_beat_t beat;
        beat.ctx = int'(notify_ctx);
        beat.poc = longint'(notify_poc);
        beat.ctu = int'(notify_ctu);
        if (memory_model.trace)
          $display("trace: cycle %0d notify context %0d POC %0d CTU %0d", memory_model.cycle, beat.ctx, beat.poc, beat.ctu);
        notify_seen[beat.ctx].push_back(beat);
        notify_count++;
        last_progress = cycle;
        last_notify_cycle = memory_model.cycle;
        begin
          automatic string key = picture_key(beat.ctx, beat.poc);
          picture_notifies[key] = picture_notifies.exists(key) ? picture_notifies[key] + 1 : 1;
        end
        check_record(beat);
      end
      if (notify_valid && !notify_ready && m_axi_bvalid) notify_stalled_responses++;
      // with a stall set, every beat waits that many cycles before ready is drawn
      if (notify_stall_cycles > 0) begin
        notify_waited = notify_valid && !notify_ready ? notify_waited + 1 : 0;
        notify_ready <= !dut_in_reset && notify_waited >= notify_stall_cycles &&
                        ($urandom % 100) < notify_ready_percent;
      end else begin
        notify_ready <= dut_in_reset ? 1'b0 : ($urandom % 100) < notify_ready_percent;
      end
    end
  end

  // record checks at the notify beat
  function automatic int z_index(int x, int y);
    int value = 0;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      value |= ((x >> bit_index) & 1) << (2 * bit_index);
      value |= ((y >> bit_index) & 1) << (2 * bit_index + 1);
    end
    return value;
  endfunction

  // A picture that ends with DEPENDENCY has no exact record, and its status is known only at
  // its completion, so a mismatch found at a notify beat is held until the end of the run.
  string held_mismatches[string][$];

  function automatic void compare_beats(string key, string what, addr_t first, int count);
    for (int index = 0; index < count; index++) begin
      addr_t address = first + 32 * addr_t'(index);
      if (!expected.exists(address >> 5)) begin
        held_mismatches[key].push_back($sformatf("%s beat %0d at 0x%0h has no expected value", what, index, address));
      end else begin
        beat_t actual = read_beat(address);
        if (actual == expected[address>>5]) checks_passed++;
        else
          held_mismatches[key].push_back($sformatf("%s beat %0d at 0x%0h: memory %064h expected %064h", what, index,
                                                   address, actual, expected[address>>5]));
      end
    end
  endfunction

  function automatic void release_held_mismatches();
    int excused = 0;
    foreach (held_mismatches[key])
      if (pictures.exists(key) && pictures[key].completed && pictures[key].status == STATUS_DEPENDENCY)
        excused += held_mismatches[key].size();
      else
        foreach (held_mismatches[key][index]) check_limited(1'b0, held_mismatches[key][index], beat_failures_printed);
    if (excused > 0)
      $display("note: %0d beats of pictures that ended with DEPENDENCY differ from the model at their notify beat",
               excused);
  endfunction

  function automatic void check_record(notify_beat_t beat);
    string key = picture_key(beat.ctx, beat.poc);
    picture_t picture;
    addr_t record;
    beat_t header;
    int leaves;
    int cols;
    int cx;
    int cy;
    int width_in;
    int height_in;
    int coverage[8][8];
    int next_z = 0;
    string what;
    if (!pictures.exists(key)) begin
      check(1'b0, $sformatf("notify for context %0d POC %0d CTU %0d, a picture never submitted", beat.ctx,
                            beat.poc, beat.ctu));
      return;
    end
    picture = pictures[key];
    what = $sformatf("context %0d POC %0d CTU %0d", beat.ctx, beat.poc, beat.ctu);
    if (beat.ctu >= picture.ctus) begin
      check(1'b0, $sformatf("%s: CTU index past the picture's %0d CTUs", what, picture.ctus));
      return;
    end

    // header fields
    record = picture.out + RECORD_BYTES * addr_t'(beat.ctu);
    header = read_beat(record);
    cols = ceil_div(picture.width, 64);
    cx = beat.ctu % cols;
    cy = beat.ctu / cols;
    leaves = int'(header[31:24]);
    check(int'(header[7:0]) == beat.ctx, $sformatf("%s: record context %0d", what, header[7:0]));
    check(int'(header[127:112]) == picture.epoch,
          $sformatf("%s: record epoch %0d, submitted %0d", what, header[127:112], picture.epoch));
    check(header[15:8] == '0, $sformatf("%s: record header bits 15:8 read 0x%02h, not 0", what, header[15:8]));
    check(longint'(header[63:32]) == (beat.poc & 64'hffff_ffff), $sformatf("%s: record POC %0d", what, header[63:32]));
    check(int'(header[74:64]) == beat.ctu, $sformatf("%s: record CTU index %0d", what, header[74:64]));
    check(int'(header[85:80]) == cx && int'(header[93:88]) == cy,
          $sformatf("%s: record cx %0d cy %0d, expected %0d %0d", what, header[85:80], header[93:88], cx, cy));
    check(leaves >= 1 && leaves <= 64, $sformatf("%s: leaf count %0d", what, leaves));
    if (leaves < 1 || leaves > 64) return;

    // against the model, except where the specification leaves the record undefined
    if (key == undefined_key && beat.ctu >= undefined_ctu) begin
      undefined_records++;
    end else begin
      compare_beats(key, {what, " record"}, record, 1 + leaves);
      compare_beats(key, {what, " motion field"},
                    picture.out + 2560 * addr_t'(picture.ctus) + 512 * addr_t'(beat.ctu), 16);
      compare_beats(key, {what, " decimated tile"},
                    picture.out + 3072 * addr_t'(picture.ctus) + 512 * addr_t'(beat.ctu), 16);
    end

    // quadtree coverage, independent of the model
    width_in = picture.width - 64 * cx < 64 ? picture.width - 64 * cx : 64;
    height_in = picture.height - 64 * cy < 64 ? picture.height - 64 * cy : 64;
    foreach (coverage[by, bx]) coverage[by][bx] = 0;
    for (int leaf = 0; leaf < leaves; leaf++) begin
      beat_t value = read_beat(record + 32 * addr_t'(leaf + 1));
      int x = int'(value[2:0]);
      int y = int'(value[5:3]);
      int span = 1 << int'(value[7:6]);
      int z = z_index(x, y);
      bit aligned = x % span == 0 && y % span == 0;
      check(aligned, $sformatf("%s: leaf %0d at (%0d,%0d) not aligned to its size %0d", what, leaf, x * 8, y * 8,
                               span * 8));
      check(z >= next_z, $sformatf("%s: leaf %0d at (%0d,%0d) out of z-order", what, leaf, x * 8, y * 8));
      next_z = z + span * span;
      if (aligned) for (int by = y; by < y + span; by++) for (int bx = x; bx < x + span; bx++) coverage[by][bx]++;
    end
    begin
      bit exact = 1'b1;
      for (int by = 0; by < 8; by++)
        for (int bx = 0; bx < 8; bx++) begin
          bit in_picture = 8 * bx < width_in && 8 * by < height_in;
          if (coverage[by][bx] != (in_picture ? 1 : 0)) exact = 1'b0;
        end
      check(exact, $sformatf("%s: leaves do not cover the %0dx%0d in-picture part exactly once", what, width_in,
                             height_in));
    end
  endfunction

  // register port transfers
  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
  end

  task automatic lite_drop();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b0;
  endtask

  task automatic lite_timeout_check(longint unsigned start, string what);
    if (cycle - start > lite_timeout) begin
      $display("FAIL: register %s got no response in %0d cycles", what, lite_timeout);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "register port timeout");
    end
  endtask

  // one register transfer at a time, because host threads share the port
  bit lite_busy = 1'b0;
  bit completion_busy = 1'b0;

  task automatic lite_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hf);
    while (lite_busy) begin
      @(posedge clk);
      if (host_abort) return;
    end
    lite_busy = 1'b1;
    lite_write_transfer(address, data, strobe);
    lite_busy = 1'b0;
  endtask

  task automatic lite_read(logic [15:0] address, output logic [31:0] data);
    data = '0;
    while (lite_busy) begin
      @(posedge clk);
      if (host_abort) return;
    end
    lite_busy = 1'b1;
    lite_read_transfer(address, data);
    lite_busy = 1'b0;
  endtask

  task automatic lite_write_transfer(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    int address_delay = int'($urandom % 3);
    int data_delay = int'($urandom % 3);
    int response_delay = int'($urandom % 3);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    bit response_done = 1'b0;
    longint unsigned start = cycle;
    int step = 0;
    while (!response_done) begin
      if (step == address_delay) begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr <= address;
        s_axil_awprot <= 3'(($urandom % 8));
      end
      if (step == data_delay) begin
        s_axil_wvalid <= 1'b1;
        s_axil_wdata <= data;
        s_axil_wstrb <= strobe;
      end
      if (step == response_delay) s_axil_bready <= 1'b1;
      @(posedge clk);
      step++;
      if (host_abort) return;
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        check(address_done && data_done, $sformatf("register write 0x%0h responded before address and data", address));
        check(s_axil_bresp == 2'b00, $sformatf("register write 0x%0h response %0d", address, s_axil_bresp));
        response_done = 1'b1;
        s_axil_bready <= 1'b0;
      end
      lite_timeout_check(start, $sformatf("write 0x%0h", address));
    end
  endtask

  task automatic lite_read_transfer(logic [15:0] address, output logic [31:0] data);
    int response_delay = int'($urandom % 3);
    bit address_done = 1'b0;
    bit response_done = 1'b0;
    longint unsigned start = cycle;
    int step = 0;
    data = '0;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= address;
    s_axil_arprot <= 3'(($urandom % 8));
    while (!response_done) begin
      if (step == response_delay) s_axil_rready <= 1'b1;
      @(posedge clk);
      step++;
      if (host_abort) return;
      if (s_axil_arvalid && s_axil_arready) begin
        address_done = 1'b1;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        check(address_done, $sformatf("register read 0x%0h responded before its address", address));
        check(s_axil_rresp == 2'b00, $sformatf("register read 0x%0h response %0d", address, s_axil_rresp));
        data = s_axil_rdata;
        response_done = 1'b1;
        s_axil_rready <= 1'b0;
      end
      lite_timeout_check(start, $sformatf("read 0x%0h", address));
    end
  endtask

  function automatic logic [15:0] context_register(int ctx, logic [15:0] offset);
    return 16'(16'h1000 + 16'h400 * ctx) + offset;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (host_abort) return;
    end
  endtask

  // one completion entry from the block into its context queue
  task automatic pop_completion(output bit popped);
    popped = 1'b0;
    while (completion_busy) begin
      @(posedge clk);
      if (host_abort) return;
    end
    completion_busy = 1'b1;
    pop_completion_entry(popped);
    completion_busy = 1'b0;
  endtask

  task automatic pop_completion_entry(output bit popped);
    logic [31:0] count;
    logic [31:0] word;
    logic [31:0] poc;
    logic [31:0] cycles;
    completion_t entry;
    popped = 1'b0;
    if (use_irq) begin
      longint unsigned start = cycle;
      while (irq !== 1'b1) begin
        @(posedge clk);
        if (host_abort) return;
        if (cycle - start > 64) return;
      end
    end
    lite_read(REG_CPL_COUNT, count);
    if (host_abort || count[5:0] == 0) return;
    if (use_irq) begin
      idle(4);
      if (host_abort) return;
      check(irq === 1'b1, "irq low while the completion queue holds entries and IRQ_ENABLE[0] is set");
    end
    lite_read(REG_CPL_WORD, word);
    lite_read(REG_CPL_POC, poc);
    lite_read(REG_CPL_CYCLES, cycles);
    lite_write(REG_CPL_POP, 32'h1);
    if (host_abort) return;
    check(word[31], "completion head entry not valid while CPL_COUNT is not zero");
    entry.ctx = int'(word[2:0]);
    entry.poc = longint'(poc);
    entry.status = int'(word[7:4]);
    entry.ctus_done = int'(word[27:16]);
    completions[entry.ctx].push_back(entry);
    completed_ctus += longint'(entry.ctus_done);
    last_progress = cycle;
    popped = 1'b1;
  endtask

  // CTU whose entry in one of the three output regions holds the address, -1 outside the buffer
  function automatic int output_ctu(picture_t picture, addr_t address);
    addr_t offset;
    if (address < picture.out || address >= picture.out + OUTPUT_BYTES_PER_CTU * addr_t'(picture.ctus)) return -1;
    offset = address - picture.out;
    if (offset < 2560 * addr_t'(picture.ctus)) return int'(offset / 2560);
    return int'(((offset - 2560 * addr_t'(picture.ctus)) % (512 * addr_t'(picture.ctus))) / 512);
  endfunction

  // earliest CTU of a picture with a write answered by an error, -1 when none
  function automatic int first_failed_ctu(string key);
    int first = -1;
    foreach (failed_writes[index]) begin
      int ctu = output_ctu(pictures[key], failed_writes[index]);
      if (ctu >= 0 && (first < 0 || ctu < first)) first = ctu;
    end
    return first;
  endfunction

  // Whatever the status, the CTUs done end before the first CTU with a failed write. After a
  // write error every CTU before that one has finished, so they are exactly the CTUs done.
  function automatic void check_failed_writes(string key, int status, int ctus_done);
    int first = first_failed_ctu(key);
    if (status == STATUS_WRITE_ERROR) begin
      check(first >= 0, $sformatf("picture %s ended with WRITE_ERROR, but none of its writes got an error response", key));
      if (first >= 0)
        check(ctus_done == first, $sformatf("picture %s ended with WRITE_ERROR at %0d CTUs done, its first failed write is of CTU %0d",
                                            key, ctus_done, first));
    end else if (first >= 0) begin
      check(ctus_done <= first, $sformatf("picture %s ended with status %0d at %0d CTUs done, past its failed write of CTU %0d",
                                          key, status, ctus_done, first));
    end
  endfunction

  // Tasks inlined by Verilator keep their string variables in the module, so host threads
  // waiting in one task at the same time would share them. Every task that holds a string
  // across a wait is kept out of line.
  task automatic wait_completion(int ctx, longint poc, int statuses, int ctus, bit any_ctus, int ctus_least);
    /* verilator no_inline_task */
    completion_t entry;
    string key = picture_key(ctx, poc);
    host_waiting++;
    while (completions[ctx].size() == 0) begin
      bit popped;
      pop_completion(popped);
      if (host_abort) return;
      if (!popped) idle(8);
      if (host_abort) return;
    end
    host_waiting--;
    entry = completions[ctx].pop_front();
    if (entry.status != 0)
      $display("completion: context %0d POC %0d status %0d with %0d CTUs done at cycle %0d", ctx, entry.poc,
               entry.status, entry.ctus_done, cycle);
    check(entry.poc == poc && statuses[entry.status] &&
          (any_ctus ? ctus < 0 || entry.ctus_done < ctus : entry.ctus_done == ctus) && entry.ctus_done >= ctus_least,
          $sformatf("completion of context %0d: POC %0d status %0d CTUs %0d, expected POC %0d status %0s CTUs %0s",
                    ctx, entry.poc, entry.status, entry.ctus_done, poc, status_names(statuses),
                    !any_ctus ? $sformatf("%0d", ctus) : ctus < 0 ? "any" :
                    ctus_least > 0 ? $sformatf("%0d to %0d", ctus_least, ctus - 1) : $sformatf("below %0d", ctus)));
    if (pictures.exists(key) && !pictures[key].completed && entry.poc == poc)
      check_failed_writes(key, entry.status, entry.ctus_done);
    if (pictures.exists(key) && !pictures[key].completed) begin
      pictures[key].completed = 1'b1;
      pictures[key].status = entry.status;
      pictures[key].ctus_done = entry.ctus_done;
      pictures_outstanding--;
    end
  endtask

  // A held read keeps its picture in flight. The host waits until the hold has caught a burst,
  // or until a read of a given range is outstanding behind it.
  longint unsigned hold_write_errors = 0;

  task automatic wait_read_held();
    host_waiting++;
    while (memory_model.reads_held() == 0) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
    $display("memory: read held at cycle %0d", cycle);
  endtask

  task automatic wait_read_issued(addr_t lo, addr_t hi);
    host_waiting++;
    while (!memory_model.reads_outstanding_at(lo, hi)) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
    $display("memory: read of 0x%0h issued at cycle %0d", lo, cycle);
  endtask

  // The record writer reports a failed CTU after the response of its last record burst, so
  // the host waits for a write error response and then for the write channels to go quiet.
  task automatic wait_write_error_quiet(int cycles);
    host_waiting++;
    while (memory_model.write_errors_sent <= hold_write_errors ||
           memory_model.cycle - memory_model.last_write_activity < longint'(cycles)) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
    $display("memory: write error answered and writes quiet for %0d cycles at cycle %0d", cycles, cycle);
  endtask

  function automatic void release_held_reads();
    int released = memory_model.release_reads();
    check(released > 0, "a held read is released");
    $display("memory: %0d held read bursts released at cycle %0d", released, cycle);
  endfunction

  // first record of a picture has landed
  task automatic wait_notified(int ctx, longint poc);
    /* verilator no_inline_task */
    string key = picture_key(ctx, poc);
    host_waiting++;
    while (!picture_notifies.exists(key)) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
  endtask

  // abort done, then no read of the context may be outstanding and no write may reach its output buffers
  task automatic wait_abort_done(int ctx);
    logic [31:0] status;
    logic [31:0] irq_status;
    int outstanding;
    host_waiting++;
    do begin
      lite_read(context_register(ctx, CTX_STATUS), status);
      if (host_abort) return;
      if (!status[1]) idle(8);
      if (host_abort) return;
    end while (!status[1]);
    host_waiting--;
    outstanding = memory_model.reads_outstanding_in(span_lo[ctx], span_hi[ctx]);
    begin
      int others = 0;
      foreach (notify_seen[other]) if (other != ctx) others += notify_seen[other].size();
      $display("abort: context %0d abort done at cycle %0d, other contexts have %0d notify beats so far", ctx, cycle,
               others);
    end
    check(!status[0], $sformatf("context %0d: abort pending still set with abort done", ctx));
    check(status[9:8] == 0, $sformatf("context %0d: %0d pictures in flight at abort done", ctx, status[9:8]));
    check(outstanding == 0, $sformatf("context %0d: %0d read bursts outstanding at abort done", ctx, outstanding));
    foreach (pictures[key])
      if (pictures[key].ctx == ctx) begin
        write_fence_lo.push_back(pictures[key].out);
        write_fence_hi.push_back(pictures[key].out + OUTPUT_BYTES_PER_CTU * addr_t'(pictures[key].ctus) - 1);
      end
    foreach (span_lo[ctx][index]) begin
      read_fence_lo.push_back(span_lo[ctx][index]);
      read_fence_hi.push_back(span_hi[ctx][index]);
      read_fence_ctx.push_back(ctx);
    end
    lite_read(REG_IRQ_STATUS, irq_status);
    check(irq_status[2], $sformatf("IRQ_STATUS 0x%08h lacks abort done with context %0d abort done", irq_status, ctx));
    lite_write(context_register(ctx, CTX_STATUS), 32'h2);
    lite_write(REG_IRQ_STATUS, 32'h4);
    lite_read(context_register(ctx, CTX_STATUS), status);
    check(!status[1], $sformatf("context %0d: abort done still set after its W1C write", ctx));
  endtask

  // reads of an aborted context are allowed again once software submits to it
  function automatic void lift_read_fence(int ctx);
    for (int index = read_fence_ctx.size() - 1; index >= 0; index--)
      if (read_fence_ctx[index] == ctx) begin
        read_fence_ctx.delete(index);
        read_fence_lo.delete(index);
        read_fence_hi.delete(index);
      end
  endfunction

  // CNT_CTUS against the CTUs done of the completions, CNT_WR_BEATS against the W handshakes
  task automatic check_counters();
    logic [31:0] value;
    longint unsigned start = cycle;
    longint unsigned ctus;
    longint unsigned beats;
    check(counters_unknown == "", $sformatf("counters can be checked (%s)", counters_unknown));
    check(pictures_outstanding == 0,
          $sformatf("counters checked with %0d pictures still without a completion", pictures_outstanding));

    // pictures that ended on a write error may still be writing
    host_waiting++;
    while ((memory_model.writes_pending() || m_axi_awvalid || m_axi_wvalid || cycle - last_write_beat_cycle < 16) &&
           cycle - start < lite_timeout) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
    check(!memory_model.writes_pending(), $sformatf("writes still pending %0d cycles into the counters check",
                                                    lite_timeout));

    ctus = completed_ctus - counters_base_ctus;
    beats = bus_write_beats - counters_base_beats;
    lite_read(REG_CNT_CTUS, value);
    if (host_abort) return;
    check(value == 32'(ctus), $sformatf("CNT_CTUS reads %0d, %0d CTUs done by the completions", value, ctus));
    lite_read(REG_CNT_WR_BEATS, value);
    if (host_abort) return;
    check(value == 32'(beats), $sformatf("CNT_WR_BEATS reads %0d, %0d W handshakes on the bus", value, beats));
    $display("counters: %0d CTUs done, %0d W handshakes, %0d write bursts answered with an error", ctus, beats,
             memory_model.write_errors);
  endtask

  // a clear is exact only while no CTU can retire and no W beat is near
  task automatic clear_counters(logic [31:0] data);
    longint unsigned beats_before = bus_write_beats;
    bit quiet = cycle - last_write_beat_cycle > 16 || bus_write_beats == 0;
    lite_write(REG_CNT_CLEAR, data);
    if (host_abort) return;
    counters_base_ctus = completed_ctus;
    counters_base_beats = bus_write_beats;
    counters_unknown = "";
    if (pictures_outstanding > 0)
      counters_unknown = $sformatf("CNT_CLEAR was written with %0d pictures in flight", pictures_outstanding);
    else if (!quiet || bus_write_beats != beats_before)
      counters_unknown = "CNT_CLEAR was written beside W beats";
  endtask

  // completions left in the queue until it holds its depth, which it must then keep
  task automatic fill_completions(int depth);
    logic [31:0] count;
    host_waiting++;
    do begin
      lite_read(REG_CPL_COUNT, count);
      if (host_abort) return;
      if (int'(count[5:0]) < depth) idle(64);
    end while (int'(count[5:0]) < depth && !host_abort);
    host_waiting--;
    check(int'(count[5:0]) == depth, $sformatf("CPL_COUNT reads %0d as the queue fills, its depth is %0d", count[5:0],
                                               depth));
    $display("completion: queue full at cycle %0d", cycle);
    idle(1000);
    lite_read(REG_CPL_COUNT, count);
    check(int'(count[5:0]) == depth, $sformatf("CPL_COUNT reads %0d 1000 cycles after the queue filled, expected %0d",
                                               count[5:0], depth));
  endtask

  // AR and W handshakes of one register steered towards one cycle, the write's address sent
  // ahead. A read whose handshake is not after the write's must return the old value.
  task automatic register_read_write(int ctx, int trials);
    logic [15:0] address = context_register(ctx, CTX_CFG_TEMPORAL);
    int same_before = register_read_write_cycles;
    for (int trial = 0; trial < trials; trial++) begin
      logic [31:0] old_value = 32'(16'h0101 * (2 * trial + 1));
      logic [31:0] new_value = 32'(16'h0101 * (2 * trial + 2));
      logic [31:0] read_value = '0;
      logic [31:0] value;
      int w_delay = trial % 3 == 1 ? 1 : 0;
      int ar_delay = trial % 3 == 2 ? 1 : 0;
      lite_write(address, old_value);
      while (lite_busy) @(posedge clk);
      lite_busy = 1'b1;
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr <= address;
      s_axil_awprot <= '0;
      do @(posedge clk); while (!(s_axil_awvalid && s_axil_awready));
      s_axil_awvalid <= 1'b0;
      register_ar_cycle = 0;
      register_w_cycle = 0;
      fork
        begin
          repeat (w_delay) @(posedge clk);
          s_axil_wvalid <= 1'b1;
          s_axil_wdata <= new_value;
          s_axil_wstrb <= 4'hf;
          do @(posedge clk); while (!(s_axil_wvalid && s_axil_wready));
          s_axil_wvalid <= 1'b0;
          s_axil_bready <= 1'b1;
          do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
          check(s_axil_bresp == 2'b00, $sformatf("register write 0x%0h response %0d", address, s_axil_bresp));
          s_axil_bready <= 1'b0;
        end
        begin
          repeat (ar_delay) @(posedge clk);
          s_axil_arvalid <= 1'b1;
          s_axil_araddr <= address;
          s_axil_arprot <= '0;
          do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
          s_axil_arvalid <= 1'b0;
          s_axil_rready <= 1'b1;
          do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
          check(s_axil_rresp == 2'b00, $sformatf("register read 0x%0h response %0d", address, s_axil_rresp));
          read_value = s_axil_rdata;
          s_axil_rready <= 1'b0;
        end
      join
      lite_busy = 1'b0;
      if (register_ar_cycle != 0 && register_ar_cycle <= register_w_cycle)
        check((read_value & 32'hFFFF) == old_value,
              $sformatf("register 0x%0h read 0x%08h with its AR handshake in cycle %0d and the W handshake of 0x%08h in cycle %0d, expected the old 0x%08h",
                        address, read_value, register_ar_cycle, new_value, register_w_cycle, old_value));
      else
        check((read_value & 32'hFFFF) == old_value || (read_value & 32'hFFFF) == new_value,
              $sformatf("register 0x%0h read 0x%08h beside a write of 0x%08h over 0x%08h", address, read_value,
                        new_value, old_value));
      idle(16);
      lite_read(address, value);
      check((value & 32'hFFFF) == new_value,
            $sformatf("register 0x%0h reads 0x%08h after the write of 0x%08h", address, value, new_value));
    end
    $display("register: %0d trials, %0d with the read and the write handshake in one cycle", trials,
             register_read_write_cycles - same_before);
  endtask

  // SUBMIT_EPOCH gives the staged epoch if one is staged, else the active one, in one read.
  // On a mismatch with the accepted commits the descriptor takes the epoch they give, so one
  // fault of the register fails its check without turning every later picture into EPOCH_ERROR.
  task automatic read_submit_epoch(int ctx, output int epoch);
    logic [31:0] value;
    lite_read(context_register(ctx, CTX_SUBMIT_EPOCH), value);
    epoch = int'(value[15:0]);
    if (host_abort) return;
    check(value[16] == (commit_epoch[ctx] >= 0),
          $sformatf("context %0d: SUBMIT_EPOCH 0x%08h after %0d accepted commits", ctx, value, commits_accepted[ctx]));
    if (commit_epoch[ctx] >= 0) begin
      check(epoch == commit_epoch[ctx],
            $sformatf("context %0d: SUBMIT_EPOCH 0x%08h, the latest accepted commit took epoch %0d", ctx, value,
                      commit_epoch[ctx]));
      epoch = commit_epoch[ctx];
    end
  endtask

  // epoch of an accepted commit: the next value, skipping the active epoch
  function automatic void note_commit(int ctx, int active);
    int next = commit_epoch[ctx] < 0 ? 0 : (commit_epoch[ctx] + 1) % EPOCH_VALUES;
    if (next == active) next = (next + 1) % EPOCH_VALUES;
    commit_epoch[ctx] = next;
    commits_accepted[ctx]++;
  endfunction

  // firmware's commit: wait for the table copy of the previous one, then write COMMIT
  task automatic wait_copy_done(int ctx, output logic [31:0] status);
    host_waiting++;
    do begin
      lite_read(context_register(ctx, CTX_STATUS), status);
      if (host_abort) return;
      if (status[11]) idle(4);
      if (host_abort) return;
    end while (status[11]);
    host_waiting--;
  endtask

  // Only a context with 65,535 accepted commits can meet its active epoch again, so EPOCH is
  // read for the skip only then.
  task automatic commit_active_epoch(int ctx, logic [31:0] status, output int active);
    logic [31:0] epoch_word;
    active = -1;
    if (commits_accepted[ctx] < EPOCH_VALUES - 1 || !status[17]) return;
    lite_read(context_register(ctx, CTX_EPOCH), epoch_word);
    active = int'(epoch_word[15:0]);
  endtask

  task automatic commit(int ctx);
    logic [31:0] status;
    int active;
    wait_copy_done(ctx, status);
    commit_active_epoch(ctx, status, active);
    if (host_abort) return;
    lite_write(context_register(ctx, CTX_COMMIT), 32'h1);
    if (host_abort) return;
    if (config_valid(edit_config[ctx])) begin
      committed_config[ctx] = edit_config[ctx];
      note_commit(ctx, active);
    end
  endtask

  // the same register traffic as a commit, to an unmapped context offset, for reference runs
  task automatic dummy_commit(int ctx);
    logic [31:0] status;
    int active;
    wait_copy_done(ctx, status);
    commit_active_epoch(ctx, status, active);
    if (host_abort) return;
    lite_write(context_register(ctx, CTX_UNMAPPED), 32'h1);
  endtask

  // Transfers with every ready of the host high from the start and no random delay, so the
  // cycles they count are those of the port alone. The caller holds the port.
  task automatic lite_read_measured(logic [15:0] address, output logic [31:0] data, output int cycles);
    longint unsigned start = cycle;
    bit address_done = 1'b0;
    bit response_done = 1'b0;
    data = '0;
    cycles = 0;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= address;
    s_axil_arprot <= '0;
    s_axil_rready <= 1'b1;
    while (!response_done) begin
      @(posedge clk);
      cycles++;
      if (host_abort) return;
      if (s_axil_arvalid && s_axil_arready) begin
        address_done = 1'b1;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        check(address_done, $sformatf("register read 0x%0h responded before its address", address));
        check(s_axil_rresp == 2'b00, $sformatf("register read 0x%0h response %0d", address, s_axil_rresp));
        data = s_axil_rdata;
        response_done = 1'b1;
        s_axil_rready <= 1'b0;
      end
      lite_timeout_check(start, $sformatf("read 0x%0h", address));
    end
  endtask

  task automatic lite_write_measured(logic [15:0] address, logic [31:0] data, output int cycles);
    longint unsigned start = cycle;
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    bit response_done = 1'b0;
    cycles = 0;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= address;
    s_axil_awprot <= '0;
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hf;
    s_axil_bready <= 1'b1;
    while (!response_done) begin
      @(posedge clk);
      cycles++;
      if (host_abort) return;
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        check(address_done && data_done, $sformatf("register write 0x%0h responded before address and data", address));
        check(s_axil_bresp == 2'b00, $sformatf("register write 0x%0h response %0d", address, s_axil_bresp));
        response_done = 1'b1;
        s_axil_bready <= 1'b0;
      end
      lite_timeout_check(start, $sformatf("write 0x%0h", address));
    end
  endtask

  // Two COMMITs back to back, the second inside the table copy of the first, with reads of
  // another context right behind the second. A rejected COMMIT must leave the port free, so
  // no read may take longer than on the idle port.
  task automatic commit_pair(int ctx, int other);
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] epoch_word;
    int active;
    int idle_cycles;
    int worst = 0;
    int first_write;
    int second_write;
    int read_cycles[PAIR_READS];
    bit valid = config_valid(edit_config[ctx]);
    wait_copy_done(ctx, status);
    commit_active_epoch(ctx, status, active);
    while (lite_busy) begin
      @(posedge clk);
      if (host_abort) return;
    end
    lite_busy = 1'b1;

    // idle figure, then the pair with the reads behind it
    lite_read_measured(context_register(other, CTX_STATUS), value, idle_cycles);
    lite_write_measured(context_register(ctx, CTX_COMMIT), 32'h1, first_write);
    fork
      lite_write_measured(context_register(ctx, CTX_COMMIT), 32'h1, second_write);
      begin
        @(posedge clk);
        for (int index = 0; index < PAIR_READS; index++)
          lite_read_measured(context_register(other, CTX_STATUS), value, read_cycles[index]);
      end
    join
    lite_busy = 1'b0;
    if (host_abort) return;
    if (valid) begin
      committed_config[ctx] = edit_config[ctx];
      note_commit(ctx, active);
    end

    foreach (read_cycles[index]) begin
      if (read_cycles[index] > worst) worst = read_cycles[index];
      check(read_cycles[index] <= idle_cycles + ACCESS_SLACK,
            $sformatf("read %0d of context %0d behind back-to-back commits of context %0d took %0d cycles, idle %0d",
                      index, other, ctx, read_cycles[index], idle_cycles));
    end
    check(second_write <= first_write + ACCESS_SLACK,
          $sformatf("the second COMMIT of context %0d took %0d cycles to its response, the first %0d", ctx,
                    second_write, first_write));
    $display("timing: register access of context %0d behind back-to-back commits: idle %0d cycles, worst %0d cycles",
             other, idle_cycles, worst);
    $display("timing: COMMIT of context %0d answered in %0d cycles, the rejected one in %0d cycles", ctx, first_write,
             second_write);
    $display("measure: register_access_idle_cycles=%0d", idle_cycles);
    $display("measure: register_access_behind_commits_cycles=%0d", worst);

    // the first commit staged, the second rejected
    lite_read(context_register(ctx, CTX_STATUS), status);
    lite_read(context_register(ctx, CTX_EPOCH), epoch_word);
    lite_read(REG_IRQ_STATUS, value);
    if (host_abort) return;
    check(status[2], $sformatf("context %0d: CTX_STATUS 0x%08h lacks commit rejected after a COMMIT during its copy",
                               ctx, status));
    check(value[3], $sformatf("IRQ_STATUS 0x%08h lacks commit rejected after a COMMIT during a copy", value));
    if (valid)
      check(status[16] && int'(epoch_word[31:16]) == commit_epoch[ctx],
            $sformatf("context %0d: EPOCH 0x%08h with CTX_STATUS 0x%08h after the pair, expected staged epoch %0d", ctx,
                      epoch_word, status, commit_epoch[ctx]));
    lite_write(context_register(ctx, CTX_STATUS), 32'h4);
    lite_write(REG_IRQ_STATUS, 32'h8);
    lite_read(context_register(ctx, CTX_STATUS), status);
    lite_read(REG_IRQ_STATUS, value);
    check(!status[2], $sformatf("context %0d: commit rejected still set after its W1C write", ctx));
    check(!value[3], "IRQ_STATUS commit rejected still set after its W1C write");
  endtask

  task automatic submit(int ctx, longint poc, int qp, int flags, addr_t src, addr_t ref0, addr_t ref1,
                        addr_t ref0_dec, addr_t ref1_dec, addr_t colmv, addr_t out);
    logic [31:0] head;
    longint unsigned header;
    int epoch;
    addr_t descriptor;
    picture_t picture;
    int next_tail;
    config_t config_value = committed_config[ctx];

    // room in the ring
    if (ring_size[ctx] < 2) begin
      check(1'b0, $sformatf("submit to context %0d, which has no usable ring", ctx));
      return;
    end
    next_tail = (ring_tail[ctx] + 1) % ring_size[ctx];
    host_waiting++;
    do begin
      lite_read(context_register(ctx, CTX_RING_HEAD), head);
      if (host_abort) return;
      if (int'(head[12:0]) == next_tail) idle(16);
    end while (int'(head[12:0]) == next_tail && !host_abort);
    host_waiting--;

    read_submit_epoch(ctx, epoch);
    if (host_abort) return;

    header = longint'(ctx & 7) | (longint'(flags & 7) << 3) | (longint'(qp & 63) << 8) | (longint'(epoch) << 16) |
             (longint'(poc & 64'hffff_ffff) << 32);
    descriptor = ring_base[ctx] + 64 * addr_t'(ring_tail[ctx]);
    write_bytes(descriptor + 0, header, 8);
    write_bytes(descriptor + 8, src, 8);
    write_bytes(descriptor + 16, ref0, 8);
    write_bytes(descriptor + 24, ref1, 8);
    write_bytes(descriptor + 32, ref0_dec, 8);
    write_bytes(descriptor + 40, ref1_dec, 8);
    write_bytes(descriptor + 48, colmv, 8);
    write_bytes(descriptor + 56, out, 8);

    picture.ctx = ctx;
    picture.poc = poc;
    picture.epoch = epoch;
    picture.out = out;
    picture.width = config_value.width;
    picture.height = config_value.height;
    picture.ctus = ceil_div(config_value.width, 64) * ceil_div(config_value.height, 64);
    picture.status = -1;
    picture.ctus_done = 0;
    picture.completed = 1'b0;
    pictures[picture_key(ctx, poc)] = picture;
    timing_note_picture(ctx, poc, descriptor, src, out, picture.ctus);
    pictures_outstanding++;
    lift_read_fence(ctx);

    ring_tail[ctx] = next_tail;
    lite_write(context_register(ctx, CTX_RING_TAIL), 32'(next_tail));
  endtask

  // host script, read whole so that "parallel" sections can run their threads together
  string script_lines[$];
  int    script_threads_done;

  task automatic run_script(string path);
    int file;
    string line;
    script_lines.delete();
    file = $fopen(path, "r");
    check(file != 0, $sformatf("host script %s opens", path));
    if (file == 0) return;
    while ($fgets(line, file) > 0) script_lines.push_back(line);
    $fclose(file);
    run_lines(path, 0, script_lines.size());
  endtask

  task automatic run_lines(string path, int first, int last);
    string words[$];
    int index = first;
    bit ended = 1'b0;
    while (!host_abort && !ended && index < last) begin
      split_words(script_lines[index], words);
      if (words.size() == 1 && words[0] == "parallel") begin
        int starts[$];
        int stops[$];
        int join_line = -1;
        for (int scan = index + 1; scan < last && join_line < 0; scan++) begin
          string scan_words[$];
          split_words(script_lines[scan], scan_words);
          if (scan_words.size() == 1 && scan_words[0] == "thread") begin
            if (starts.size() > 0) stops.push_back(scan);
            starts.push_back(scan + 1);
          end else if (scan_words.size() == 1 && scan_words[0] == "join") begin
            join_line = scan;
          end
        end
        if (join_line < 0 || starts.size() == 0) begin
          check(1'b0, $sformatf("host script %s line %0d: parallel section without thread or join", path, index + 1));
          return;
        end
        stops.push_back(join_line);
        script_threads_done = 0;
        foreach (starts[thread_index]) begin
          automatic int thread_first = starts[thread_index];
          automatic int thread_last = stops[thread_index];
          fork
            begin
              run_lines(path, thread_first, thread_last);
              script_threads_done++;
            end
          join_none
        end
        while (script_threads_done < starts.size() && !host_abort) @(posedge clk);
        index = join_line + 1;
        continue;
      end
      run_line(path, index + 1, script_lines[index], ended);
      index++;
    end
  endtask

  // position of ".." in a count range, 0 when there is none
  function automatic int range_split(string word);
    for (int index = 1; index + 2 < word.len(); index++)
      if (word.getc(index) == "." && word.getc(index + 1) == ".") return index;
    return 0;
  endfunction

  task automatic run_line(string path, int line_number, string line, output bit ended);
    string words[$];
    longint numbers[$];
    ended = 1'b0;
    split_words(line, words);
    if (words.size() == 0) return;
    begin
      string command;
      bit ok = 1'b1;
      bit any_ctus = 1'b0;
      int ctus_least = 0;
      int status = 0;
      command = words[0];
      if (verbose) $display("host: cycle %0d: %s", cycle, line.substr(0, line.len() - 2));
      numbers.delete();
      for (int index = 1; index < words.size(); index++) begin
        bit number_ok;
        longint value;
        if (command == "wait" && index == 3) begin
          value = longint'(status_set(words[index], number_ok));
        end else if (command == "wait" && index == 4 && words[index] inside {"*", "-", "x", "any"}) begin
          any_ctus = 1'b1;
          number_ok = 1'b1;
          value = -1;
        end else if (command == "wait" && index == 4 && range_split(words[index]) > 0) begin
          // "a..b": any count from a to b
          int split = range_split(words[index]);
          bit low_ok;
          any_ctus = 1'b1;
          ctus_least = int'(parse_number(words[index].substr(0, split - 1), low_ok));
          value = parse_number(words[index].substr(split + 2, words[index].len() - 1), number_ok) + 1;
          number_ok &= low_ok && ctus_least >= 0 && value > ctus_least;
        end else if (command == "wait" && index == 4 && words[index].len() > 1 && words[index].getc(0) == "<") begin
          // "<n": any count below n, for pictures cut short
          any_ctus = 1'b1;
          value = parse_number(words[index].substr(1, words[index].len() - 1), number_ok);
        end else begin
          value = parse_number(words[index], number_ok);
        end
        if (!number_ok) ok = 1'b0;
        numbers.push_back(value);
      end

      case (command)
        "write":  ok &= numbers.size() == 2;
        "read":   ok &= numbers.size() == 3;
        "cfg":    ok &= numbers.size() == 8;
        "qp":     ok &= numbers.size() == 5;
        "commit": ok &= numbers.size() == 1;
        "commit_pair": ok &= numbers.size() == 2;
        "dummy_commit": ok &= numbers.size() == 1;
        "ring":   ok &= numbers.size() == 3;
        "enable": ok &= numbers.size() == 0;
        "submit": ok &= numbers.size() == 11;
        "wait":   ok &= numbers.size() == 4;
        "slverr": ok &= numbers.size() == 2;
        "wslverr": ok &= numbers.size() == 2;
        "idle":   ok &= numbers.size() == 1;
        "cpl_fill": ok &= numbers.size() == 1;
        "read_write": ok &= numbers.size() == 2;
        "abort":  ok &= numbers.size() == 1;
        "reset":  ok &= numbers.size() == 1;
        "notified": ok &= numbers.size() == 2;
        "abort_done": ok &= numbers.size() == 1;
        "span":   ok &= numbers.size() == 3;
        "counters": ok &= numbers.size() == 0;
        "slverr_once": ok &= numbers.size() == 2;
        "slverr_beat_once": ok &= numbers.size() == 1;
        "rhold":  ok &= numbers.size() == 2;
        "rheld":  ok &= numbers.size() == 0;
        "read_issued": ok &= numbers.size() == 2;
        "write_error_quiet": ok &= numbers.size() == 1;
        "rrelease": ok &= numbers.size() == 0;
        "end":    ok &= numbers.size() == 0;
        default:  ok = timing_arity(command, numbers.size());
      endcase
      if (ok && command inside {"cfg", "qp", "commit", "commit_pair", "dummy_commit", "ring", "submit", "wait", "abort",
                                "notified", "abort_done", "span"})
        ok = numbers[0] >= 0 && numbers[0] < BUILD_CONTEXTS;
      if (ok && command == "commit_pair") ok = numbers[1] >= 0 && numbers[1] < BUILD_CONTEXTS && numbers[1] != numbers[0];
      if (!ok) begin
        check(1'b0, $sformatf("host script %s line %0d cannot be parsed: %s", path, line_number, line));
        return;
      end

      case (command)
        "write":
          if (16'(numbers[0]) == REG_CNT_CLEAR) clear_counters(32'(numbers[1]));
          else lite_write(16'(numbers[0]), 32'(numbers[1]));
        "read": begin
          logic [31:0] value;
          lite_read(16'(numbers[0]), value);
          if (!host_abort)
            check((value & 32'(numbers[2])) == (32'(numbers[1]) & 32'(numbers[2])),
                  $sformatf("register 0x%0h read 0x%08h, expected 0x%08h under mask 0x%08h", numbers[0], value,
                            32'(numbers[1]), 32'(numbers[2])));
        end
        "cfg": begin
          int ctx = int'(numbers[0]);
          edit_config[ctx].width = int'(numbers[1]);
          edit_config[ctx].height = int'(numbers[2]);
          edit_config[ctx].refs = int'(numbers[3]);
          edit_config[ctx].range_x = int'(numbers[4]);
          edit_config[ctx].range_y = int'(numbers[5]);
          edit_config[ctx].thr_h = int'(numbers[6]);
          edit_config[ctx].thr_v = int'(numbers[7]);
          lite_write(context_register(ctx, CTX_CFG_SIZE), (32'(numbers[2]) << 16) | 32'(numbers[1]));
          lite_write(context_register(ctx, CTX_CFG_SEARCH),
                     (32'(numbers[3]) << 24) | (32'(numbers[5]) << 16) | 32'(numbers[4]));
          lite_write(context_register(ctx, CTX_CFG_TEMPORAL), (32'(numbers[7]) << 8) | 32'(numbers[6]));
        end
        "qp": begin
          int ctx = int'(numbers[0]);
          logic [15:0] row = 16'(8 * numbers[1]);
          lite_write(context_register(ctx, CTX_QP_THR + row), (32'(numbers[3]) << 16) | 32'(numbers[2] & 16'hffff));
          lite_write(context_register(ctx, CTX_QP_LAMBDA + row), 32'(numbers[4] & 16'hffff));
        end
        "commit": commit(int'(numbers[0]));
        "commit_pair": commit_pair(int'(numbers[0]), int'(numbers[1]));
        "dummy_commit": dummy_commit(int'(numbers[0]));
        "ring": begin
          int ctx = int'(numbers[0]);
          ring_base[ctx] = addr_t'(numbers[1]);
          ring_size[ctx] = int'(numbers[2]);
          ring_tail[ctx] = 0;
          lite_write(context_register(ctx, CTX_RING_BASE_HI), 32'((numbers[1] >> 32) & 8'hff));
          lite_write(context_register(ctx, CTX_RING_SIZE), 32'(numbers[2]));
          lite_write(context_register(ctx, CTX_RING_BASE_LO), 32'(numbers[1]));
        end
        "enable": begin
          if (use_irq) lite_write(REG_IRQ_ENABLE, 32'h1);
          lite_write(REG_CTRL, 32'h1);
        end
        "submit":
          submit(int'(numbers[0]), numbers[1], int'(numbers[2]), int'(numbers[3]), addr_t'(numbers[4]),
                 addr_t'(numbers[5]), addr_t'(numbers[6]), addr_t'(numbers[7]), addr_t'(numbers[8]),
                 addr_t'(numbers[9]), addr_t'(numbers[10]));
        "wait": wait_completion(int'(numbers[0]), numbers[1], int'(numbers[2]), int'(numbers[3]), any_ctus,
                                ctus_least);
        "slverr": begin
          read_error_lo.push_back(addr_t'(numbers[0]));
          read_error_hi.push_back(addr_t'(numbers[1]));
        end
        "wslverr": begin
          write_error_lo.push_back(addr_t'(numbers[0]));
          write_error_hi.push_back(addr_t'(numbers[1]));
        end
        "idle": idle(int'(numbers[0]));
        "cpl_fill": fill_completions(int'(numbers[0]));
        "read_write": register_read_write(int'(numbers[0]), int'(numbers[1]));
        "abort": lite_write(context_register(int'(numbers[0]), CTX_ABORT), 32'h1);
        "reset": apply_reset(int'(numbers[0]));
        "notified": wait_notified(int'(numbers[0]), numbers[1]);
        "abort_done": wait_abort_done(int'(numbers[0]));
        "span": begin
          span_lo[int'(numbers[0])].push_back(addr_t'(numbers[1]));
          span_hi[int'(numbers[0])].push_back(addr_t'(numbers[2]));
        end
        "counters": check_counters();
        "slverr_once": begin
          read_error_once_lo.push_back(addr_t'(numbers[0]));
          read_error_once_hi.push_back(addr_t'(numbers[1]));
        end
        "slverr_beat_once": read_error_beat_once.push_back(addr_t'(numbers[0]));
        "rhold": begin
          read_hold_lo.push_back(addr_t'(numbers[0]));
          read_hold_hi.push_back(addr_t'(numbers[1]));
          hold_write_errors = memory_model.write_errors_sent;
        end
        "rheld": wait_read_held();
        "read_issued": wait_read_issued(addr_t'(numbers[0]), addr_t'(numbers[1]));
        "write_error_quiet": wait_write_error_quiet(int'(numbers[0]));
        "rrelease": release_held_reads();
        "end": ended = 1'b1;
        default: timing_run(command, numbers);
      endcase
    end
  endtask

  // reset in the middle of traffic
  function automatic void clear_run_state();
    pictures.delete();
    foreach (completions[ctx]) completions[ctx].delete();
    foreach (notify_seen[ctx]) notify_seen[ctx].delete();
    foreach (ring_tail[ctx]) begin
      ring_tail[ctx] = 0;
      ring_size[ctx] = 0;
      ring_base[ctx] = 0;
    end
    foreach (span_lo[ctx]) begin
      span_lo[ctx].delete();
      span_hi[ctx].delete();
    end
    write_fence_lo.delete();
    write_fence_hi.delete();
    read_fence_lo.delete();
    read_fence_hi.delete();
    read_fence_ctx.delete();
    read_hold_lo.delete();
    read_hold_hi.delete();
    picture_notifies.delete();
    dut_written.delete();
    failed_writes.delete();
    foreach (commit_epoch[ctx]) begin
      commit_epoch[ctx] = -1;
      commits_accepted[ctx] = 0;
    end
    completed_ctus = 0;
    counters_base_ctus = 0;
    counters_base_beats = 0;
    counters_unknown = "";
    pictures_outstanding = 0;
    host_waiting = 0;
    lite_busy = 1'b0;
    completion_busy = 1'b0;
    notify_count = 0;
  endfunction

  task automatic apply_reset(int cycles);
    logic [31:0] id;
    check(pictures_outstanding > 0, "reset is applied while pictures are in flight");
    $display("reset: rst_n asserted at cycle %0d for %0d cycles with %0d pictures outstanding", cycle, cycles,
             pictures_outstanding);
    rst_n <= 1'b0;
    lite_drop();
    repeat (cycles) @(posedge clk);
    clear_run_state();
    host_abort = 1'b0;

    // first access as rst_n rises, refused until the synchronizer lets go
    rst_n <= 1'b1;
    lite_read(REG_ID, id);
    check(id == ID_VALUE, $sformatf("ID after reset reads 0x%08h", id));
  endtask

  // case files
  task automatic load_case();
    int count;
    bit ok;
    int file;
    string line;
    string words[$];

    count = load_beats({case_dir, "/memory.hex"}, memory, ok);
    check(ok, $sformatf("%s/memory.hex loads", case_dir));
    $display("case: %0d memory beats", count);
    count = load_beats({case_dir, "/expected.hex"}, expected, ok);
    check(ok && count > 0, $sformatf("%s/expected.hex loads", case_dir));
    $display("case: %0d expected beats", count);

    file = $fopen({case_dir, "/notify.txt"}, "r");
    check(file != 0, $sformatf("%s/notify.txt opens", case_dir));
    if (file != 0) begin
      while ($fgets(line, file) > 0) begin
        notify_beat_t beat;
        bit ok_ctx;
        bit ok_poc;
        bit ok_ctu;
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words.size() == 3) begin
          beat.ctx = int'(parse_number(words[0], ok_ctx));
          beat.poc = parse_number(words[1], ok_poc);
          beat.ctu = int'(parse_number(words[2], ok_ctu));
        end
        if (words.size() != 3 || !ok_ctx || !ok_poc || !ok_ctu || beat.ctx < 0 || beat.ctx >= CONTEXT_COUNT_MAX) begin
          check(1'b0, $sformatf("notify.txt line cannot be parsed: %s", line));
          continue;
        end
        notify_expected[beat.ctx].push_back(beat);
      end
      $fclose(file);
    end

    file = $fopen({case_dir, "/info.txt"}, "r");
    check(file != 0, $sformatf("%s/info.txt opens", case_dir));
    if (file != 0) begin
      while ($fgets(line, file) > 0) begin
        int split = -1;
        string text = line;
        while (text.len() > 0 && (text.getc(text.len() - 1) inside {"\n", 8'd13, " "})) text = text.substr(0, text.len() - 2);
        if (text.len() == 0 || text.getc(0) == "#") continue;
        for (int index = 0; index < text.len(); index++) if (text.getc(index) == "=" && split < 0) split = index;
        if (split <= 0) begin
          check(1'b0, $sformatf("info.txt line cannot be parsed: %s", line));
          continue;
        end
        info[text.substr(0, split - 1)] = text.substr(split + 1, text.len() - 1);
      end
      $fclose(file);
    end
  endtask

  function automatic bit undefined_output(addr_t address);
    if (undefined_ctu < 0 || !pictures.exists(undefined_key)) return 1'b0;
    return output_ctu(pictures[undefined_key], address) >= undefined_ctu;
  endfunction

  // end of run: the picture and CTU of an output address
  function automatic bit output_owner(addr_t address, output string owner, output int ctu);
    owner = "";
    ctu = -1;
    foreach (pictures[key]) begin
      ctu = output_ctu(pictures[key], address);
      if (ctu >= 0) begin
        owner = key;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a CTU that is not done in a picture that ended early, or any CTU of a picture with no exact record
  function automatic bit not_exact(addr_t address);
    string key;
    int ctu;
    if (!output_owner(address, key, ctu) || !pictures[key].completed || pictures[key].status == 0) return 1'b0;
    return pictures[key].status == STATUS_DEPENDENCY || ctu >= pictures[key].ctus_done;
  endfunction

  function automatic void final_checks();
    int skipped = 0;
    int mismatches = 0;
    int stray = 0;
    int tail_written = 0;
    int after_write_error = 0;
    string key;
    int ctu;

    // memory against the model
    foreach (expected[beat_index]) begin
      addr_t address = beat_index << 5;
      beat_t actual = read_beat(address);
      if (actual != expected[beat_index]) begin
        if (not_exact(address) || undefined_output(address)) begin
          skipped++;
        end else begin
          mismatches++;
          if (mismatches <= 10)
            $display("FAIL: end of run: 0x%0h holds %064h, expected %064h", address, actual, expected[beat_index]);
        end
      end
    end
    check(mismatches == 0, $sformatf("end of run: %0d of %0d expected beats differ", mismatches, expected.size()));
    check(full_reads_held == 0, $sformatf("end of run: %0d full-resolution reads held by the window", full_reads_held));
    check(dec_reads_held == 0, $sformatf("end of run: %0d decimated reads held by the window", dec_reads_held));
    check(memory_model.reads_held() == 0,
          $sformatf("end of run: %0d read bursts still held by the memory", memory_model.reads_held()));
    if (undefined_records > 0)
      $display("note: %0d records rest on the data of a failed read and were not compared", undefined_records);
    if (skipped > 0)
      $display("note: %0d expected beats belong to CTUs not done or to pictures that ended with DEPENDENCY", skipped);
    release_held_mismatches();

    // Writes outside the model's beats, and writes to CTUs a picture never finished. CTUs that
    // finish after a failed write still write, into entries left undefined.
    foreach (dut_written[beat_index])
      if (output_owner(beat_index << 5, key, ctu) && pictures[key].completed && pictures[key].status != 0 &&
          ctu >= pictures[key].ctus_done) begin
        if (first_failed_ctu(key) >= 0 && ctu >= first_failed_ctu(key)) begin
          after_write_error++;
        end else begin
          tail_written++;
          if (tail_written <= 10)
            $display("FAIL: write to 0x%0h, a CTU at or past the CTUs done of its picture", beat_index << 5);
        end
      end else if (!expected.exists(beat_index) && !undefined_output(beat_index << 5)) begin
        stray++;
        if (stray <= 10) $display("FAIL: write to 0x%0h, which the model does not expect", beat_index << 5);
      end
    check(stray == 0, $sformatf("end of run: %0d beats written outside the expected regions", stray));
    check(tail_written == 0,
          $sformatf("end of run: %0d beats written to CTUs past the CTUs done of their picture", tail_written));
    if (after_write_error > 0)
      $display("note: %0d beats written to CTUs at or past a failed write, whose entries are undefined",
               after_write_error);

    // no notify beat for a CTU that is not done
    foreach (notify_seen[ctx])
      foreach (notify_seen[ctx][index]) begin
        notify_beat_t beat = notify_seen[ctx][index];
        string key = picture_key(beat.ctx, beat.poc);
        if (pictures.exists(key) && pictures[key].completed && pictures[key].status != 0)
          check(beat.ctu < pictures[key].ctus_done,
                $sformatf("notify beat for CTU %0d of picture %s, which ended with status %0d at %0d CTUs done",
                          beat.ctu, key, pictures[key].status, pictures[key].ctus_done));
      end

    // notify beats, per context in order
    for (int ctx = 0; ctx < CONTEXT_COUNT_MAX; ctx++) begin
      notify_beat_t wanted[$];
      for (int index = 0; index < notify_expected[ctx].size(); index++) begin
        notify_beat_t beat = notify_expected[ctx][index];
        string key = picture_key(beat.ctx, beat.poc);
        if (pictures.exists(key) && pictures[key].completed && pictures[key].status != 0 &&
            beat.ctu >= pictures[key].ctus_done)
          continue;
        wanted.push_back(beat);
      end
      check(wanted.size() == notify_seen[ctx].size(),
            $sformatf("context %0d: %0d notify beats, expected %0d", ctx, notify_seen[ctx].size(), wanted.size()));
      foreach (wanted[index]) begin
        if (index >= notify_seen[ctx].size()) break;
        if (wanted[index] != notify_seen[ctx][index]) begin
          check(1'b0, $sformatf("context %0d notify beat %0d is POC %0d CTU %0d, expected POC %0d CTU %0d", ctx, index,
                                notify_seen[ctx][index].poc, notify_seen[ctx][index].ctu, wanted[index].poc,
                                wanted[index].ctu));
          break;
        end
      end
    end

    // completions
    foreach (pictures[key]) check(pictures[key].completed, $sformatf("picture %s has a completion entry", key));
    for (int ctx = 0; ctx < CONTEXT_COUNT_MAX; ctx++)
      check(completions[ctx].size() == 0,
            $sformatf("context %0d: %0d completion entries the script never waited for", ctx, completions[ctx].size()));
  endfunction

  function automatic void print_measures();
    real ctus = notify_count > 0 ? real'(notify_count) : 1.0;
    if (notify_count > 0 && memory_model.descriptor_read_seen) begin
      $display("measure: cycles_per_ctu=%0.2f", real'(last_notify_cycle - memory_model.first_descriptor_read) / ctus);
      $display("measure: read_bytes_per_ctu=%0.1f", 32.0 * real'(memory_model.read_beats) / ctus);
      $display("measure: write_bytes_per_ctu=%0.1f", 32.0 * real'(memory_model.write_beats) / ctus);
    end else begin
      $display("measure: cycles_per_ctu=unavailable");
      $display("measure: read_bytes_per_ctu=unavailable");
      $display("measure: write_bytes_per_ctu=unavailable");
    end
    measure_sustained();
    measure_true_displacement();
    if (notify_stall_cycles > 0)
      $display("notify: %0d cycles with a beat stalled while a write response arrived", notify_stalled_responses);
  endfunction

  // Pictures after the first of each context, so the pipeline fill and the first picture of a
  // geometry, which searches nothing, are left out. Two-reference cases skip two pictures.
  function automatic void measure_sustained();
    int limit;
    int skip = 1;
    real sustained;
    bit limited = $value$plusargs("max_cycles_per_ctu=%d", limit);
    void'($value$plusargs("sustained_after=%d", skip));
    sustained = perf_monitor.summarize(skip);
    if (sustained < 0.0) begin
      check(!limited, $sformatf("sustained cycles per CTU requested but no beat follows the first %0d pictures", skip));
      return;
    end
    if (limited)
      check(sustained <= real'(limit),
            $sformatf("sustained %0.1f cycles per CTU, the limit is %0d", sustained, limit));
  endfunction

  // share of the listed blocks whose reference-0 vector is the pan (algorithm specification, true displacement)
  function automatic void measure_true_displacement();
    int file;
    string line;
    string words[$];
    int total = 0;
    int hits = 0;
    int minimum;
    bit requested = $test$plusargs("require_true_displacement") ||
                    (info.exists("true_displacement_required") && info["true_displacement_required"] != "0");
    file = $fopen({case_dir, "/textured.txt"}, "r");
    if (file == 0) begin
      $display("measure: true_displacement_share=unavailable");
      check(!requested, "true displacement share requested but textured.txt is missing");
      return;
    end
    while ($fgets(line, file) > 0) begin
      bit ok0;
      bit ok1;
      bit ok2;
      bit ok3;
      bit ok4;
      bit ok5;
      int ctx;
      longint poc;
      int ctu;
      int block;
      int dx;
      int dy;
      string key;
      beat_t entry;
      logic signed [15:0] vx;
      logic signed [15:0] vy;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 6) begin
        check(1'b0, $sformatf("textured.txt line cannot be parsed: %s", line));
        continue;
      end
      ctx = int'(parse_number(words[0], ok0));
      poc = parse_number(words[1], ok1);
      ctu = int'(parse_number(words[2], ok2));
      block = int'(parse_number(words[3], ok3));
      dx = int'(parse_number(words[4], ok4));
      dy = int'(parse_number(words[5], ok5));
      key = picture_key(ctx, poc);
      if (!(ok0 && ok1 && ok2 && ok3 && ok4 && ok5) || !pictures.exists(key) || block < 0 || block > 63) begin
        check(1'b0, $sformatf("textured.txt line names no submitted picture: %s", line));
        continue;
      end
      entry = read_beat(pictures[key].out + 2560 * addr_t'(pictures[key].ctus) + 512 * addr_t'(ctu) +
                        8 * addr_t'(block));
      vx = entry[64*((block % 4))+:16];
      vy = entry[64*((block % 4))+16+:16];
      total++;
      if (int'(vx) == dx && int'(vy) == dy) hits++;
    end
    $fclose(file);
    if (total == 0) begin
      $display("measure: true_displacement_share=unavailable");
      check(!requested, "true displacement share requested but textured.txt lists no block");
    end else begin
      $display("measure: true_displacement_share=%0.4f", real'(hits) / real'(total));
      if ($value$plusargs("min_true_displacement=%d", minimum))
        check(100.0 * real'(hits) >= real'(minimum) * real'(total),
              $sformatf("true displacement on %0d of %0d textured blocks, below %0d%%", hits, total, minimum));
    end
  endfunction

`include "fme_tb_timing.svh"

  // main sequence
  initial begin
    int value;
    longint unsigned quiet_start;
    int expected_notify;
    logic [31:0] id;

    if ($value$plusargs("case=%s", case_dir)) ;
    if (!$value$plusargs("host=%s", host_path)) host_path = {case_dir, "/host.txt"};
    if (!$value$plusargs("host_after_reset=%s", host_after_reset_path)) host_after_reset_path = host_path;
    if ($value$plusargs("notify_ready=%d", value)) notify_ready_percent = value;
    if ($value$plusargs("notify_stall=%d", value)) notify_stall_cycles = value;
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = longint'(value);
    if ($value$plusargs("reset_at=%d", value)) reset_at = longint'(value);
    if ($value$plusargs("reset_cycles=%d", value)) reset_cycles = value;
    if ($value$plusargs("junk_seed=%d", value)) junk_seed = longint'(value);
    begin
      string undefined_arg;
      int undefined_ctx;
      int undefined_poc;
      if ($value$plusargs("undefined_from=%s", undefined_arg) &&
          $sscanf(undefined_arg, "%d:%d:%d", undefined_ctx, undefined_poc, undefined_ctu) == 3)
        undefined_key = picture_key(undefined_ctx, undefined_poc);
    end
    if ($value$plusargs("seed=%d", value)) void'($urandom(value));
    use_irq = $test$plusargs("irq");
    verbose = $test$plusargs("verbose");
    foreach (ring_base[ctx]) begin
      ring_base[ctx] = 0;
      ring_size[ctx] = 0;
      ring_tail[ctx] = 0;
      edit_config[ctx] = '{default: 0};
      committed_config[ctx] = '{default: 0};
      commit_epoch[ctx] = -1;
      commits_accepted[ctx] = 0;
    end
    $display("tb_fme: %s build, case %s, notify ready %0d%%, watchdog %0d cycles", BUILD_NAME, case_dir,
             notify_ready_percent, watchdog_limit);
    if (case_dir == "") begin
      check(1'b0, "no +case=<folder> given");
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "no case");
    end
    load_case();

    // power-up reset
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    lite_read(REG_ID, id);
    check(id == ID_VALUE, $sformatf("ID reads 0x%08h", id));

    if (reset_at > 0) begin
      fork
        run_script(host_path);
        begin
          while (cycle < reset_at) @(posedge clk);
          host_abort = 1'b1;
        end
      join
      apply_reset(reset_cycles);
      run_script(host_after_reset_path);
    end else begin
      run_script(host_path);
    end

    // let the last notify beats drain
    expected_notify = 0;
    foreach (notify_expected[ctx]) expected_notify += notify_expected[ctx].size();
    quiet_start = cycle;
    while (cycle - quiet_start < 2000 + longint'(notify_stall_cycles) && notify_count < expected_notify) begin
      automatic int previous_count = notify_count;
      @(posedge clk);
      if (notify_count != previous_count) quiet_start = cycle;
    end
    repeat (50) @(posedge clk);

    final_checks();
    print_measures();
    timing_report();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "testbench checks failed");
    $finish;
  end

endmodule
