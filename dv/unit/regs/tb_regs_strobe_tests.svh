localparam longint unsigned POINTER_RING_BASE = 64'h0A_0000_0000;
localparam longint unsigned SUBMIT_RING_BASE = 64'h0B_0000_0000;
localparam int POINTER_CTX = 0;
localparam int STROBE_CTX = DOORBELL_CTX;
localparam int RANDOM_STROBES = 10;
localparam int POLL_LIMIT = 400;

// 2,613 entries puts the limit inside lane 1, so lane merges land on both sides of it
localparam int POINTER_RING_SIZE = 2613;
localparam int SUBMIT_RING_SIZE = 260;

typedef logic [3:0] strobe_list_t[$];

function automatic logic [31:0] strobe_lanes(input logic [3:0] strobe);
  return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
endfunction

function automatic logic [31:0] strobe_merge(input logic [31:0] old_value, input logic [31:0] data,
                                             input logic [3:0] strobe);
  return (old_value & ~strobe_lanes(strobe)) | (data & strobe_lanes(strobe));
endfunction

// no lane, each lane alone, every lane, then random patterns
function automatic strobe_list_t strobe_patterns();
  strobe_list_t patterns;
  patterns = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'hF};
  repeat (RANDOM_STROBES) patterns.push_back(4'($urandom_range(0, 15)));
  return patterns;
endfunction

function automatic string strobe_write(input string register, input logic [31:0] data,
                                       input logic [3:0] strobe);
  return $sformatf("%s write of 0x%08h with strobe 0x%0h", register, data, strobe);
endfunction

function automatic int ring_distance(input int from, input int to, input int size);
  return (to - from + size) % size;
endfunction

task automatic wait_ctx_status(input int ctx_index, input logic [31:0] mask, input string what);
  logic [31:0] value;
  int polls;
  polls = 0;
  do begin
    axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
    polls++;
  end while ((value & mask) != mask && polls < POLL_LIMIT);
  check((value & mask) == mask, what);
endtask

task automatic clear_status(input int ctx_index);
  axil_write(ctx_reg(ctx_index, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_W1C_MASK")));
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK")));
endtask

// pops exactly count entries of one context and status, then expects the queue to stay empty
task automatic drain_completions(input int ctx_index, input int status, input int count,
                                 input string what);
  logic [31:0] word;
  logic [31:0] queued;
  int popped;
  int polls;
  popped = 0;
  polls = 0;
  while (popped < count && polls < POLL_LIMIT * 4) begin
    axil_read(16'(hdr("FME_CPL_COUNT")), queued);
    polls++;
    repeat (int'(queued)) begin
      if (popped == count) break;
      axil_read(16'(hdr("FME_CPL_WORD")), word);
      check_value(word & 32'(hdr("FME_CPL_WORD_VALID") | hdr("FME_CPL_WORD_CTX_MASK") | hdr(
                  "FME_CPL_WORD_STATUS_MASK")), 32'(hdr("FME_CPL_WORD_VALID") | (ctx_index << hdr(
                  "FME_CPL_WORD_CTX_SHIFT")) | (status << hdr("FME_CPL_WORD_STATUS_SHIFT"))), {
                  what, ", completion"});
      axil_write(16'(hdr("FME_CPL_POP")), 32'h0);
      popped++;
      polls = 0;
    end
  end
  check_value(32'(popped), 32'(count), {what, ", completions"});
  repeat (100) @(posedge clk);
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'h0, {what, ", no further completion"});
endtask

// pops whatever is queued once the context's abort is done
task automatic drain_aborted(input int ctx_index, input string what);
  logic [31:0] word;
  logic [31:0] queued;
  axil_read(16'(hdr("FME_CPL_COUNT")), queued);
  repeat (int'(queued)) begin
    axil_read(16'(hdr("FME_CPL_WORD")), word);
    check_value(word & 32'(hdr("FME_CPL_WORD_CTX_MASK") | hdr("FME_CPL_WORD_STATUS_MASK")), 32'((
                ctx_index << hdr("FME_CPL_WORD_CTX_SHIFT")) | (status_aborted << hdr(
                "FME_CPL_WORD_STATUS_SHIFT"))), {what, ", aborted entry"});
    axil_write(16'(hdr("FME_CPL_POP")), 32'h0);
  end
endtask

task automatic check_ring_idle(input int ctx_index, input string what);
  logic [31:0] value;
  axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_INFLIGHT_MASK") | hdr("FME_CTX_STATUS_ABORT_PENDING")))
        == 0, {what, ", no picture in flight"});
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'h0, {what, ", completion queue empty"});
  axil_read(ctx_reg(ctx_index, "FME_RING_HEAD"), value);
  expect_read(ctx_reg(ctx_index, "FME_RING_TAIL"), value, {what, ", no descriptor pending"});
endtask

task automatic place_ring(input int ctx_index, input longint unsigned base, input int size);
  axil_write(ctx_reg(ctx_index, "FME_RING_BASE_HI"), 32'(base >> 32));
  axil_write(ctx_reg(ctx_index, "FME_RING_SIZE"), 32'(size));
  axil_write(ctx_reg(ctx_index, "FME_RING_BASE_LO"), 32'(base));
endtask

// one partial doorbell over a tail set by a full write, with the tail and reject bit it leaves
task automatic strobe_doorbell(input int ctx_index, input int size, input logic [31:0] old_tail,
                               input logic [31:0] data, input logic [3:0] strobe,
                               output logic [31:0] tail, output bit accepted, input string what);
  logic [31:0] merged;
  logic [31:0] value;
  merged = strobe_merge(old_tail, data, strobe) & 32'(hdr("FME_RING_INDEX_MASK"));
  accepted = merged < 32'(size);
  tail = accepted ? merged : old_tail;
  axil_write(ctx_reg(ctx_index, "FME_RING_TAIL"), data, strobe);
  expect_read(ctx_reg(ctx_index, "FME_RING_TAIL"), tail, $sformatf("%s over tail %0d, tail", what,
              old_tail));
  axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
  check_value(value & 32'(hdr("FME_CTX_STATUS_DOORBELL_REJECT")), accepted ? 32'h0 : 32'(hdr(
              "FME_CTX_STATUS_DOORBELL_REJECT")), $sformatf(
              "%s over tail %0d, doorbell reject bit", what, old_tail));
  axil_write(ctx_reg(ctx_index, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_DOORBELL_REJECT")));
endtask

// RING_TAIL with dispatch off, so only the descriptor at the head is read ahead and held
task automatic test_strobe_ring_tail();
  strobe_list_t patterns;
  logic [31:0] old_tail;
  logic [31:0] data;
  logic [31:0] tail;
  logic [31:0] head;
  bit accepted;
  int accepted_count;
  int rejected_count;

  check_ring_idle(POINTER_CTX, "ring tail test");
  axil_write(16'(hdr("FME_CTRL")), 32'h0);
  place_ring(POINTER_CTX, POINTER_RING_BASE, POINTER_RING_SIZE);
  accepted_count = 0;
  rejected_count = 0;
  patterns = strobe_patterns();
  foreach (patterns[i]) begin
    repeat (4) begin
      old_tail = 32'($urandom_range(0, POINTER_RING_SIZE - 1));
      data = $urandom();
      axil_write(ctx_reg(POINTER_CTX, "FME_RING_TAIL"), old_tail);
      strobe_doorbell(POINTER_CTX, POINTER_RING_SIZE, old_tail, data, patterns[i], tail, accepted,
                      strobe_write("RING_TAIL", data, patterns[i]));
      if (accepted) accepted_count++;
      else rejected_count++;
    end
  end
  $display("strobe: RING_TAIL, %0d patterns, %0d doorbells taken, %0d rejected", patterns.size(),
           accepted_count, rejected_count);
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'h0, "nothing retired while dispatch is off");

  // the held descriptor leaves through an abort
  axil_read(ctx_reg(POINTER_CTX, "FME_RING_HEAD"), head);
  axil_write(ctx_reg(POINTER_CTX, "FME_RING_TAIL"), head);
  axil_write(ctx_reg(POINTER_CTX, "FME_ABORT"), 32'h0);
  wait_ctx_status(POINTER_CTX, 32'(hdr("FME_CTX_STATUS_ABORT_DONE")),
                  "abort done after the ring tail test");
  drain_aborted(POINTER_CTX, "ring tail test");
  clear_status(POINTER_CTX);
  axil_write(16'(hdr("FME_CTRL")), 32'(hdr("FME_CTRL_ENABLE")));
endtask

// Partial doorbells with dispatch on. The ring holds zeros, whose context field differs
// from the ring's, so every submitted descriptor retires with DESC_ERROR and the
// completions count the descriptors the doorbell submitted.
task automatic test_strobe_doorbell_submit();
  strobe_list_t patterns;
  logic [31:0] tail;
  logic [31:0] old_tail;
  logic [31:0] data;
  logic [31:0] new_tail;
  bit accepted;
  string what;

  check_ring_idle(STROBE_CTX, "doorbell submit test");
  place_ring(STROBE_CTX, SUBMIT_RING_BASE, SUBMIT_RING_SIZE);
  tail = 0;
  patterns = strobe_patterns();
  foreach (patterns[i]) begin
    if (i < 6) begin
      old_tail = 32'h0102;
      data = 32'h1E0F_0005;
    end else begin
      old_tail = 32'($urandom_range(0, SUBMIT_RING_SIZE - 1));
      data = $urandom();
      if ($urandom_range(0, 1) == 1) data[12:8] = 5'($urandom_range(0, 1));
    end
    what = strobe_write("RING_TAIL", data, patterns[i]);
    axil_write(ctx_reg(STROBE_CTX, "FME_RING_TAIL"), old_tail);
    drain_completions(STROBE_CTX, status_desc, ring_distance(int'(tail), int'(old_tail),
                      SUBMIT_RING_SIZE), $sformatf("full doorbell of %0d", old_tail));
    strobe_doorbell(STROBE_CTX, SUBMIT_RING_SIZE, old_tail, data, patterns[i], new_tail, accepted,
                    what);
    drain_completions(STROBE_CTX, status_desc, ring_distance(int'(old_tail), int'(new_tail),
                      SUBMIT_RING_SIZE), $sformatf("%s over tail %0d", what, old_tail));
    expect_read(ctx_reg(STROBE_CTX, "FME_RING_HEAD"), new_tail, $sformatf(
                "%s over tail %0d, head reaches the tail", what, old_tail));
    tail = new_tail;
  end
  clear_status(STROBE_CTX);
endtask

// W1C bits of IRQ_STATUS and CTX_STATUS, all set before each write
task automatic raise_status_events(input int ctx_index, inout int tail);
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'(hdr("FME_IRQ_MASK")));

  // error completion, abort done, commit rejected, doorbell rejected
  tail = (tail + 1) % SUBMIT_RING_SIZE;
  axil_write(ctx_reg(ctx_index, "FME_RING_TAIL"), 32'(tail));
  drain_completions(ctx_index, status_desc, 1, "error completion for the W1C test");
  axil_write(ctx_reg(ctx_index, "FME_ABORT"), 32'h0);
  wait_ctx_status(ctx_index, 32'(hdr("FME_CTX_STATUS_ABORT_DONE")), "abort done for the W1C test");
  axil_write(ctx_reg(ctx_index, "FME_CFG_SIZE"), 32'h0);
  axil_write(ctx_reg(ctx_index, "FME_COMMIT"), 32'h0);
  wait_ctx_status(ctx_index, 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")),
                  "commit rejected for the W1C test");
  axil_write(ctx_reg(ctx_index, "FME_RING_TAIL"), 32'(SUBMIT_RING_SIZE));

  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK") & ~hdr("FME_IRQ_CPL_PENDING")),
              "IRQ_STATUS bits 3:1 set for the W1C test");
  irq_check(1'b1, "irq high for the W1C test");
endtask

task automatic test_strobe_w1c();
  strobe_list_t patterns;
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] previous;
  logic [31:0] expected;
  logic [31:0] irq_bits;
  logic [31:0] ctx_bits;
  int tail;
  string what;

  irq_bits = 32'(hdr("FME_IRQ_MASK") & ~hdr("FME_IRQ_CPL_PENDING"));
  ctx_bits = 32'(hdr("FME_CTX_STATUS_W1C_MASK"));
  axil_read(ctx_reg(STROBE_CTX, "FME_RING_TAIL"), value);
  tail = int'(value);
  patterns = strobe_patterns();
  foreach (patterns[i]) begin
    data = (i < 6) ? 32'hFFFF_FFFF : $urandom();

    // IRQ_STATUS, with irq following the bits left
    raise_status_events(STROBE_CTX, tail);
    what = strobe_write("IRQ_STATUS", data, patterns[i]);
    expected = irq_bits & ~(data & strobe_lanes(patterns[i]));
    axil_write(16'(hdr("FME_IRQ_STATUS")), data, patterns[i]);
    expect_read(16'(hdr("FME_IRQ_STATUS")), expected, what);
    irq_check(expected != 0, {what, ", irq"});

    // CTX_STATUS, whose RO bits must not move
    axil_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), previous);
    check_value(previous & ctx_bits, ctx_bits, "CTX_STATUS bits 3:1 set for the W1C test");
    data = (i < 6) ? 32'hFFFF_FFFF : $urandom();
    what = strobe_write("CTX_STATUS", data, patterns[i]);
    expected = previous & ~(data & strobe_lanes(patterns[i]) & ctx_bits);
    axil_write(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), data, patterns[i]);
    expect_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), expected, what);
    clear_status(STROBE_CTX);
  end

  // every lane but the one holding the W1C bits
  raise_status_events(STROBE_CTX, tail);
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'hFFFF_FFFF, 4'hE);
  expect_read(16'(hdr("FME_IRQ_STATUS")), irq_bits,
              strobe_write("IRQ_STATUS", 32'hFFFF_FFFF, 4'hE));
  axil_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), previous);
  axil_write(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), 32'hFFFF_FFFF, 4'hE);
  expect_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), previous,
              strobe_write("CTX_STATUS", 32'hFFFF_FFFF, 4'hE));
  clear_status(STROBE_CTX);
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'h0);
  irq_check(1'b0, "irq low after the W1C test");
endtask

// write-only registers act on every write, whatever the data and strobes
task automatic test_strobe_commands();
  strobe_list_t patterns;
  config_t cfg;
  epoch_state_t state;
  logic [31:0] data;
  logic [31:0] value;
  int tail;
  string what;

  patterns = strobe_patterns();
  axil_read(ctx_reg(STROBE_CTX, "FME_RING_TAIL"), value);
  tail = int'(value);

  // CNT_CLEAR
  foreach (patterns[i]) begin
    data = $urandom();
    what = strobe_write("CNT_CLEAR", data, patterns[i]);
    repeat (3) begin
      @(negedge clk);
      axi_cnt_rd_beat = 1'b1;
      axi_cnt_wr_beat = 1'b1;
      @(negedge clk);
      axi_cnt_rd_beat = 1'b0;
      axi_cnt_wr_beat = 1'b0;
    end
    axil_read(16'(hdr("FME_CNT_RD_BEATS")), value);
    check(value >= 3, {what, ", read beats counted before it"});
    axil_write(16'(hdr("FME_CNT_CLEAR")), data, patterns[i]);
    expect_read(16'(hdr("FME_CNT_RD_BEATS")), 32'h0, {what, ", CNT_RD_BEATS"});
    expect_read(16'(hdr("FME_CNT_WR_BEATS")), 32'h0, {what, ", CNT_WR_BEATS"});
    expect_read(16'(hdr("FME_CNT_BUSY")), 32'h0, {what, ", CNT_BUSY"});
    expect_read(16'(hdr("FME_CNT_CTUS")), 32'h0, {what, ", CNT_CTUS"});
    axil_read(16'(hdr("FME_CNT_CYCLES")), value);
    check(value < 100, {what, ", CNT_CYCLES"});
  end

  // CPL_POP, with two entries queued
  foreach (patterns[i]) begin
    data = $urandom();
    what = strobe_write("CPL_POP", data, patterns[i]);
    tail = (tail + 2) % SUBMIT_RING_SIZE;
    axil_write(ctx_reg(STROBE_CTX, "FME_RING_TAIL"), 32'(tail));
    wait_completions(2);
    repeat (50) @(posedge clk);
    expect_read(16'(hdr("FME_CPL_COUNT")), 32'd2, {what, ", entries before it"});
    axil_write(16'(hdr("FME_IRQ_STATUS")), 32'hFFFF_FFFF, patterns[i]);
    axil_read(16'(hdr("FME_IRQ_STATUS")), value);
    check((value & 32'(hdr("FME_IRQ_CPL_PENDING"))) != 0, {strobe_write(
          "IRQ_STATUS", 32'hFFFF_FFFF, patterns[i]), ", RO bit 0 kept"});
    axil_write(16'(hdr("FME_CPL_POP")), data, patterns[i]);
    expect_read(16'(hdr("FME_CPL_COUNT")), 32'd1, {what, ", entries after it"});
    drain_completions(STROBE_CTX, status_desc, 1, {what, ", the entry left"});
  end
  clear_status(STROBE_CTX);

  // ABORT on an idle context
  foreach (patterns[i]) begin
    data = $urandom();
    what = strobe_write("ABORT", data, patterns[i]);
    axil_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), value);
    check((value & 32'(hdr("FME_CTX_STATUS_ABORT_DONE"))) == 0,
          {what, ", abort done clear before it"});
    axil_write(ctx_reg(STROBE_CTX, "FME_ABORT"), data, patterns[i]);
    wait_ctx_status(STROBE_CTX, 32'(hdr("FME_CTX_STATUS_ABORT_DONE")), {what, ", abort done"});
    clear_status(STROBE_CTX);
  end

  // COMMIT of a valid configuration, the epoch after a full commit predicted from the rules
  cfg = '{width: 128, height: 64, range_x: 8, range_y: 4, refs: 1, thr_h: 12, thr_v: 13};
  write_config(STROBE_CTX, cfg);
  wait_copy_done(STROBE_CTX);
  commit_and_wait(STROBE_CTX);
  axil_read(ctx_reg(STROBE_CTX, "FME_EPOCH"), value);
  state.staged_valid = 1'b1;
  state.staged = int'((value & 32'(hdr("FME_EPOCH_STAGED_MASK"))) >> hdr("FME_EPOCH_STAGED_SHIFT"));
  state.active = int'((value & 32'(hdr("FME_EPOCH_ACTIVE_MASK"))) >> hdr("FME_EPOCH_ACTIVE_SHIFT"));
  state.next = (state.staged + 1) % int'(hdr("FME_EPOCH_COUNT"));
  axil_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), value);
  state.active_valid = (value & 32'(hdr("FME_CTX_STATUS_ACTIVE_VALID"))) != 0;
  check((value & 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT"))) == 0, "full COMMIT taken");
  foreach (patterns[i]) begin
    data = $urandom();
    what = strobe_write("COMMIT", data, patterns[i]);
    axil_write(ctx_reg(STROBE_CTX, "FME_COMMIT"), data, patterns[i]);
    wait_copy_done(STROBE_CTX);
    state = epoch_after_commit(state);
    expect_epoch(STROBE_CTX, state, what);
    axil_read(ctx_reg(STROBE_CTX, "FME_CTX_STATUS"), value);
    check((value & 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT"))) == 0, {what, ", not rejected"});
  end
  clear_status(STROBE_CTX);
endtask
