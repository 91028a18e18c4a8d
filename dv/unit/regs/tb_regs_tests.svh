localparam longint unsigned RING0_BASE = 64'h01_2345_6000;
localparam longint unsigned RING7_BASE = 64'h03_0000_0000;
localparam longint unsigned OUT_A = 64'h02_0000_0000;
localparam longint unsigned OUT_B = 64'h02_1000_0000;
localparam longint unsigned OUT_C = 64'h02_2000_0000;

int status_ok;
int status_aborted;
int status_epoch;
int status_desc;
int status_read;

task automatic wait_pictures(input int count);
  int cycles;
  cycles = 0;
  while (picture_cfg.size() < count) begin
    @(posedge clk);
    cycles++;
    if (cycles > 20000) $fatal(1, "timed out waiting for picture %0d", count);
  end
endtask

function automatic logic [31:0] epoch_valid_mask();
  return 32'(hdr("FME_CTX_STATUS_STAGED_VALID") | hdr("FME_CTX_STATUS_ACTIVE_VALID"));
endfunction

// SUBMIT_EPOCH: the staged epoch if one is staged, else the active one, and its valid bit
task automatic expect_submit_epoch(input int ctx_index, input bit valid, input int epoch,
                                   input string what);
  expect_read(ctx_reg(ctx_index, "FME_SUBMIT_EPOCH"), 32'((valid ? hdr("FME_SUBMIT_EPOCH_VALID"
              ) : 0) | (epoch << hdr("FME_SUBMIT_EPOCH_SHIFT"))), what);
endtask

// active epoch and its valid bit, whatever is staged
task automatic expect_epoch_active(input int ctx_index, input int epoch, input string what);
  logic [31:0] value;
  axil_read(ctx_reg(ctx_index, "FME_EPOCH"), value);
  value &= ~32'(hdr("FME_EPOCH_STAGED_MASK"));
  check_value(value, 32'(epoch << hdr("FME_EPOCH_ACTIVE_SHIFT")), what);
  axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
  check_value(value & 32'(hdr("FME_CTX_STATUS_ACTIVE_VALID")), 32'(hdr(
              "FME_CTX_STATUS_ACTIVE_VALID")), {what, ", active valid"});
endtask

// polls CTX_STATUS until the context's table copy has ended, as software does
task automatic wait_copy_done(input int ctx_index);
  logic [31:0] value;
  int polls;
  polls = 0;
  do begin
    axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
    polls++;
    if (polls > 200) $fatal(1, "table copy of context %0d did not end", ctx_index);
  end while ((value & 32'(hdr("FME_CTX_STATUS_COPY_RUNNING"))) != 0);
endtask

task automatic commit(input int ctx_index);
  axil_write(ctx_reg(ctx_index, "FME_COMMIT"), 32'h1);
endtask

task automatic commit_and_wait(input int ctx_index);
  commit(ctx_index);
  wait_copy_done(ctx_index);
endtask

// reset values
task automatic test_reset_values();
  logic [31:0] value;
  logic [31:0] previous;
  string global_zero[$] = '{
      "FME_CTRL",
      "FME_STATUS",
      "FME_IRQ_STATUS",
      "FME_IRQ_ENABLE",
      "FME_CPL_COUNT",
      "FME_CPL_WORD",
      "FME_CPL_POC",
      "FME_CPL_CYCLES",
      "FME_CNT_RD_BEATS",
      "FME_CNT_WR_BEATS",
      "FME_CNT_BUSY",
      "FME_CNT_CTUS"
  };
  string context_zero[$] = '{
      "FME_RING_BASE_LO",
      "FME_RING_BASE_HI",
      "FME_RING_SIZE",
      "FME_RING_HEAD",
      "FME_RING_TAIL",
      "FME_CFG_SIZE",
      "FME_CFG_SEARCH",
      "FME_CFG_TEMPORAL",
      "FME_EPOCH",
      "FME_SUBMIT_EPOCH",
      "FME_CTX_STATUS"
  };
  expect_read(16'(hdr("FME_ID")), 32'(hdr("FME_ID_VALUE")), "ID");
  expect_read(16'(hdr("FME_BUILD")), 32'((CONTEXTS << hdr("FME_BUILD_CONTEXTS_SHIFT"
              )) | (ENGINES << hdr("FME_BUILD_ENGINES_SHIFT"))), "BUILD");
  expect_read(16'(hdr("FME_MAX_SIZE")), 32'((MAX_HEIGHT << hdr("FME_MAX_SIZE_HEIGHT_SHIFT"
              )) | (MAX_WIDTH << hdr("FME_MAX_SIZE_WIDTH_SHIFT"))), "MAX_SIZE");
  foreach (global_zero[i]) begin
    expect_read(16'(hdr(global_zero[i])), 32'h0, {global_zero[i], " after reset"});
  end
  for (int c = 0; c < CONTEXTS; c++) begin
    foreach (context_zero[i]) begin
      expect_read(ctx_reg(c, context_zero[i]), 32'h0, $sformatf(
                  "context %0d %s after reset", c, context_zero[i]));
    end
  end
  axil_read(16'(hdr("FME_CNT_CYCLES")), previous);
  axil_read(16'(hdr("FME_CNT_CYCLES")), value);
  check(previous > 0 && value > previous, "CNT_CYCLES counts");
  // unmapped addresses
  expect_read(16'h000C, 32'h0, "unmapped 0x00C");
  expect_read(16'h0060, 32'h0, "unmapped 0x060");
  expect_read(16'h0FFC, 32'h0, "unmapped 0xFFC");
  expect_read(16'(fme_regs_ctx_base(CONTEXTS)), 32'h0, "past the last context");
  expect_read(ctx_reg(0, "FME_RING_BASE_LO") + 16'h0100, 32'h0, "unmapped context offset");
  expect_read(16'(fme_regs_ctx_base(0) + fme_regs_qp_thr(52)), 32'h0, "QP row 52");
  irq_check(1'b0, "irq low after reset");
endtask

task automatic irq_check(input logic expected, input string what);
  @(posedge clk);
  check(irq === expected, what);
endtask

// read-write fields, read-only registers, W1C bits, doorbell
task automatic test_fields();
  logic [31:0] value;
  string read_only[$] = '{
      "FME_ID",
      "FME_BUILD",
      "FME_MAX_SIZE",
      "FME_STATUS",
      "FME_CPL_COUNT",
      "FME_CPL_WORD",
      "FME_CPL_POC",
      "FME_CPL_CYCLES",
      "FME_CNT_RD_BEATS",
      "FME_CNT_WR_BEATS",
      "FME_CNT_BUSY",
      "FME_CNT_CTUS"
  };
  logic [31:0] read_only_value[string];

  axil_write(16'(hdr("FME_CTRL")), 32'hFFFF_FFFE);
  expect_read(16'(hdr("FME_CTRL")), 32'h0, "CTRL enable cleared");
  axil_write(16'(hdr("FME_CTRL")), 32'hFFFF_FFFF, 4'b1110);
  expect_read(16'(hdr("FME_CTRL")), 32'h0, "CTRL byte 0 not strobed");
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'hFFFF_FFFF);
  expect_read(16'(hdr("FME_IRQ_ENABLE")), 32'(hdr("FME_IRQ_MASK")), "IRQ_ENABLE fields");
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'h0);

  // ring registers of one context, whose tail stays 0
  axil_write(ctx_reg(RING_CTX, "FME_RING_BASE_LO"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(RING_CTX, "FME_RING_BASE_LO"), 32'(hdr("FME_RING_BASE_LO_MASK")),
              "RING_BASE_LO fields");
  axil_write(ctx_reg(RING_CTX, "FME_RING_BASE_HI"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(RING_CTX, "FME_RING_BASE_HI"), 32'(hdr("FME_RING_BASE_HI_MASK")),
              "RING_BASE_HI fields");
  axil_write(ctx_reg(RING_CTX, "FME_RING_SIZE"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(RING_CTX, "FME_RING_SIZE"), 32'(hdr("FME_RING_INDEX_MASK")),
              "RING_SIZE fields");
  axil_write(ctx_reg(RING_CTX, "FME_RING_SIZE"), 32'h0000_1234, 4'b0001);
  expect_read(ctx_reg(RING_CTX, "FME_RING_SIZE"), 32'h0000_1F34, "RING_SIZE byte strobe");
  axil_write(ctx_reg(RING_CTX, "FME_RING_HEAD"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(RING_CTX, "FME_RING_HEAD"), 32'h0, "RING_HEAD ignores writes");

  // configuration fields of the edit bank of context 2
  axil_write(ctx_reg(2, "FME_CFG_SIZE"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(2, "FME_CFG_SIZE"), 32'(hdr("FME_CFG_WIDTH_MASK") | hdr("FME_CFG_HEIGHT_MASK"
              )), "CFG_SIZE fields");
  axil_write(ctx_reg(2, "FME_CFG_SEARCH"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(2, "FME_CFG_SEARCH"), 32'(hdr("FME_CFG_RANGE_X_MASK") | hdr(
              "FME_CFG_RANGE_Y_MASK") | hdr("FME_CFG_REFS_MASK")), "CFG_SEARCH fields");
  axil_write(ctx_reg(2, "FME_CFG_TEMPORAL"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(2, "FME_CFG_TEMPORAL"), 32'(hdr("FME_CFG_THR_H_MASK") | hdr(
              "FME_CFG_THR_V_MASK")), "CFG_TEMPORAL fields");
  axil_write(ctx_reg(2, "FME_CFG_SIZE"), 32'h0000_0000, 4'b0011);
  expect_read(ctx_reg(2, "FME_CFG_SIZE"), 32'(hdr("FME_CFG_HEIGHT_MASK")),
              "CFG_SIZE low half strobed");

  // per-QP rows with strobes
  axil_write(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(7)), 32'hA5A5_5A5A);
  axil_write(16'(fme_regs_ctx_base(2) + fme_regs_qp_lambda(7)), 32'hFFFF_1234);
  expect_read(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(7)), 32'hA5A5_5A5A, "QP_THR row 7");
  expect_read(16'(fme_regs_ctx_base(2) + fme_regs_qp_lambda(7)), 32'h0000_1234,
              "QP_LAMBDA row 7 fields");
  axil_write(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(7)), 32'h1111_2222, 4'b0100);
  expect_read(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(7)), 32'hA511_5A5A,
              "QP_THR byte 2 strobed");
  expect_read(16'(fme_regs_ctx_base(2) + fme_regs_qp_lambda(7)), 32'h0000_1234,
              "QP_LAMBDA kept by a QP_THR write");
  axil_write(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(51)), 32'h0BAD_F00D);
  expect_read(16'(fme_regs_ctx_base(2) + fme_regs_qp_thr(51)), 32'h0BAD_F00D, "QP_THR row 51");

  // read-only registers ignore writes
  foreach (read_only[i]) begin
    axil_read(16'(hdr(read_only[i])), value);
    read_only_value[read_only[i]] = value;
  end
  foreach (read_only[i]) begin
    axil_write(16'(hdr(read_only[i])), 32'hFFFF_FFFF);
  end
  foreach (read_only[i]) begin
    expect_read(16'(hdr(read_only[i])), read_only_value[read_only[i]], {
                read_only[i], " ignores writes"});
  end
  axil_write(ctx_reg(2, "FME_EPOCH"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(2, "FME_EPOCH"), 32'h0, "EPOCH ignores writes");
  axil_write(ctx_reg(2, "FME_SUBMIT_EPOCH"), 32'hFFFF_FFFF);
  expect_read(ctx_reg(2, "FME_SUBMIT_EPOCH"), 32'h0, "SUBMIT_EPOCH ignores writes");

  // counters and their clear
  repeat (3) begin
    @(negedge clk);
    axi_cnt_rd_beat = 1'b1;
    axi_cnt_wr_beat = 1'b1;
    @(negedge clk);
    axi_cnt_rd_beat = 1'b0;
  end
  axi_cnt_wr_beat = 1'b0;
  expect_read(16'(hdr("FME_CNT_RD_BEATS")), 32'd3, "CNT_RD_BEATS counts pulses");
  expect_read(16'(hdr("FME_CNT_WR_BEATS")), 32'd5, "CNT_WR_BEATS counts cycles high");
  axil_write(16'(hdr("FME_CNT_CLEAR")), 32'h0);
  expect_read(16'(hdr("FME_CNT_RD_BEATS")), 32'd0, "CNT_RD_BEATS cleared");
  expect_read(16'(hdr("FME_CNT_WR_BEATS")), 32'd0, "CNT_WR_BEATS cleared");
  axil_read(16'(hdr("FME_CNT_CYCLES")), value);
  check(value < 100, "CNT_CYCLES cleared");

  // pop of an empty queue
  axil_write(16'(hdr("FME_CPL_POP")), 32'h0);
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'h0, "pop of an empty queue ignored");
  expect_read(16'(hdr("FME_CPL_WORD")), 32'h0, "empty queue has no valid entry");

  // doorbell rejection
  axil_write(ctx_reg(DOORBELL_CTX, "FME_RING_SIZE"), 32'd4);
  axil_write(ctx_reg(DOORBELL_CTX, "FME_RING_TAIL"), 32'd4);
  expect_read(ctx_reg(DOORBELL_CTX, "FME_RING_TAIL"), 32'd0, "rejected doorbell leaves the tail");
  expect_read(ctx_reg(DOORBELL_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_DOORBELL_REJECT")),
              "doorbell rejected");
  axil_write(ctx_reg(DOORBELL_CTX, "FME_CTX_STATUS"), 32'(~hdr("FME_CTX_STATUS_DOORBELL_REJECT")));
  expect_read(ctx_reg(DOORBELL_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_DOORBELL_REJECT")),
              "W1C of other bits keeps the doorbell bit");
  axil_write(ctx_reg(DOORBELL_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_DOORBELL_REJECT")));
  expect_read(ctx_reg(DOORBELL_CTX, "FME_CTX_STATUS"), 32'h0, "doorbell bit cleared");
endtask

// commit validation, epochs and the post-commit copy on context 1
task automatic test_commit();
  config_t good;
  config_t bad[$];
  config_t edge_cfg;
  logic [31:0] value;

  good = '{width: 1920, height: 1080, range_x: 64, range_y: 32, refs: 2, thr_h: 3, thr_v: 4};
  write_table(1, 0);

  // the zero configuration is rejected
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'(hdr("FME_IRQ_COMMIT_REJECT")));
  commit_and_wait(1);
  expect_read(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")),
              "zero configuration rejected");
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")),
              "IRQ_STATUS commit rejected");
  irq_check(1'b1, "irq raised by commit rejected");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK") & ~hdr("FME_IRQ_COMMIT_REJECT")));
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")),
              "W1C of other IRQ bits");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")));
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'h0, "IRQ_STATUS cleared");
  irq_check(1'b0, "irq low after the clear");
  axil_write(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")));
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'h0);

  // each broken rule on its own
  for (int k = 0; k < 11; k++) begin
    config_t b;
    b = good;
    case (k)
      0: b.width = 60;
      1: b.width = 56;
      2: b.width = 1924;
      3: b.width = MAX_WIDTH + 8;
      4: b.height = 56;
      5: b.height = MAX_HEIGHT + 8;
      6: b.range_x = 130;
      7: b.range_x = 132;
      8: b.range_y = 66;
      9: b.range_y = 68;
      default: b.refs = 3;
    endcase
    bad.push_back(b);
  end
  foreach (bad[i]) begin
    write_config(1, bad[i]);
    commit_and_wait(1);
    expect_read(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")), $sformatf(
                "invalid configuration %0d rejected", i));
    expect_read(ctx_reg(1, "FME_EPOCH"), 32'h0, $sformatf("invalid configuration %0d no epoch", i));
    axil_write(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")));
  end

  // limits of the valid range
  edge_cfg = '{
      width: MAX_WIDTH,
      height: MAX_HEIGHT,
      range_x: 128,
      range_y: 64,
      refs: 2,
      thr_h: 255,
      thr_v: 255
  };
  write_config(1, edge_cfg);
  commit(1);
  expect_read(ctx_reg(1, "FME_EPOCH"), 32'(0 << hdr("FME_EPOCH_STAGED_SHIFT")),
              "first commit stages epoch 0");
  expect_read(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_STAGED_VALID") | hdr(
              "FME_CTX_STATUS_COPY_RUNNING")), "valid commit not rejected, its copy running");

  // the new edit bank holds a copy, and an edit during the copy lands on top of it
  axil_write(16'(fme_regs_ctx_base(1) + fme_regs_qp_thr(5)), 32'h5555_AAAA);
  expect_read(16'(fme_regs_ctx_base(1) + fme_regs_qp_thr(5)), 32'h5555_AAAA,
              "table write after commit lands in the edit bank");
  for (int qp = 0; qp < 52; qp += 17) begin
    expect_read(16'(fme_regs_ctx_base(1) + fme_regs_qp_thr(qp == 5 ? 6 : qp)), table_thr(
                qp == 5 ? 6 : qp, 0), $sformatf("row %0d copied", qp));
    expect_read(16'(fme_regs_ctx_base(1) + fme_regs_qp_lambda(qp)), table_lambda(qp, 0), $sformatf(
                "lambda row %0d copied", qp));
  end
  expect_read(16'(fme_regs_ctx_base(1) + fme_regs_qp_thr(51)), table_thr(51, 0), "row 51 copied");
  axil_read(ctx_reg(1, "FME_CFG_SIZE"), value);
  check_value(value, 32'((MAX_HEIGHT << 16) | MAX_WIDTH), "CFG_SIZE copied");
  axil_read(ctx_reg(1, "FME_CFG_SEARCH"), value);
  check_value(value, 32'((2 << 24) | (64 << 16) | 128), "CFG_SEARCH copied");

  wait_copy_done(1);
  expect_read(ctx_reg(1, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_STAGED_VALID")),
              "copy ended");
  expect_submit_epoch(1, 1'b1, 0, "SUBMIT_EPOCH gives the staged epoch 0 with none bound");

  // a second commit before binding replaces the staged epoch
  write_config(
      1, '{width: 64, height: 64, range_x: 0, range_y: 0, refs: 0, thr_h: 0, thr_v: 0});
  commit_and_wait(1);
  expect_read(ctx_reg(1, "FME_EPOCH"), 32'(1 << hdr("FME_EPOCH_STAGED_SHIFT")),
              "second commit stages epoch 1");
  expect_submit_epoch(1, 1'b1, 1, "SUBMIT_EPOCH follows the replacing commit");
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")),
              "IRQ commit rejected after the invalid commits");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK")));
endtask

// descriptors held back while dispatch is off, then aborted, on the last context
task automatic test_abort_pending();
  descriptor_t d;
  axil_write(ctx_reg(ABORT_CTX, "FME_RING_BASE_LO"), 32'(RING7_BASE));
  axil_write(ctx_reg(ABORT_CTX, "FME_RING_BASE_HI"), 32'(RING7_BASE >> 32));
  axil_write(ctx_reg(ABORT_CTX, "FME_RING_SIZE"), 32'd8);
  for (int i = 0; i < 5; i++) begin
    d = '{
        ctx_index: ABORT_CTX,
        epoch: 0,
        qp: i,
        ref_supplied: 2'b00,
        colmv_supplied: 1'b0,
        poc: 700 + i,
        src: 64'h04_0000_0000,
        ref_luma: '{0, 0},
        ref_dec: '{0, 0},
        colmv: 0,
        out: 64'h04_1000_0000
    };
    store_descriptor(RING7_BASE, i, d);
  end
  axil_write(ctx_reg(ABORT_CTX, "FME_RING_TAIL"), 32'd5);
  expect_read(ctx_reg(ABORT_CTX, "FME_RING_TAIL"), 32'd5, "RING_TAIL fields");
  repeat (50) @(posedge clk);
  expect_read(ctx_reg(ABORT_CTX, "FME_RING_HEAD"), 32'd1, "one descriptor read ahead");
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'd0, "nothing retired while dispatch is off");
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'(hdr("FME_IRQ_ABORT_DONE")));
  axil_write(ctx_reg(ABORT_CTX, "FME_ABORT"), 32'h0);
  axil_write(ctx_reg(ABORT_CTX, "FME_ABORT"), 32'h0);
  wait_completions(5);
  for (int i = 0; i < 5; i++) begin
    expect_completion(ABORT_CTX, status_aborted, 0, 700 + i, $sformatf("aborted descriptor %0d", i
                      ));
  end
  expect_read(ctx_reg(ABORT_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_ABORT_DONE")),
              "abort done, not pending");
  expect_read(ctx_reg(ABORT_CTX, "FME_RING_HEAD"), 32'd5, "head reached the tail");
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_ABORT_DONE") | hdr("FME_IRQ_CPL_ERROR")),
              "IRQ abort done and error completions");
  irq_check(1'b1, "irq raised by abort done");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK")));
  axil_write(ctx_reg(ABORT_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_W1C_MASK")));
  expect_read(ctx_reg(ABORT_CTX, "FME_CTX_STATUS"), 32'h0, "abort done cleared");
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'h0);
  irq_check(1'b0, "irq low");
endtask

// dispatch on context 0
task automatic test_dispatch();
  config_t cfg_a;
  config_t cfg_b;
  descriptor_t d[$];
  slot_t expected[$];
  int slots[$];
  logic [31:0] value;

  cfg_a = '{width: 256, height: 128, range_x: 64, range_y: 32, refs: 2, thr_h: 10, thr_v: 20};
  cfg_b = '{width: 320, height: 192, range_x: 32, range_y: 16, refs: 1, thr_h: 11, thr_v: 21};
  write_table(0, 100);
  write_config(0, cfg_a);
  commit(0);

  axil_write(ctx_reg(0, "FME_RING_BASE_LO"), 32'(RING0_BASE));
  axil_write(ctx_reg(0, "FME_RING_BASE_HI"), 32'(RING0_BASE >> 32));
  axil_write(ctx_reg(0, "FME_RING_SIZE"), 32'd4);

  d.push_back('{ctx_index: 0, epoch: 0, qp: 30, ref_supplied: 2'b11, colmv_supplied: 1'b1,
              poc: 100, src: 64'h01_0000_0000, ref_luma: '{64'h01_1000_0000, 64'h01_1100_0000},
              ref_dec: '{64'h01_2000_0000, 64'h01_2100_0000}, colmv: 64'h01_3000_0000, out: OUT_A
              });
  d.push_back('{ctx_index: 0, epoch: 0, qp: 31, ref_supplied: 2'b11, colmv_supplied: 1'b1,
              poc: 101, src: 64'h01_0100_0000, ref_luma: '{64'h01_1000_0000, 64'h01_1100_0000},
              ref_dec: '{OUT_A + 3072 * 8, 64'h01_2100_0000}, colmv: OUT_A + 2560 * 8, out: OUT_B
              });
  d.push_back('{ctx_index: 0, epoch: 1, qp: 51, ref_supplied: 2'b11, colmv_supplied: 1'b1,
              poc: 102, src: 64'h01_0200_0000, ref_luma: '{64'h01_1000_0000, 64'h01_1100_0000},
              ref_dec: '{OUT_B + 3072 * 8, 64'h01_2100_0000}, colmv: OUT_B + 2560 * 8, out: OUT_C
              });
  foreach (d[i]) store_descriptor(RING0_BASE, i, d[i]);

  hold_picture[0] = 1'b1;
  hold_picture[1] = 1'b1;
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd1);
  axil_write(16'(hdr("FME_CTRL")), 32'(hdr("FME_CTRL_ENABLE")));
  wait_pictures(1);
  expect_epoch_active(0, 0, "first picture bound epoch 0");
  expected.push_back(expected_slot(
                     d[0], cfg_a, table_thr(30, 100), table_lambda(30, 100), 1'b1, 1'b0, 1'b0, 0, '0
                     ));
  compare_slot(picture_cfg[0], expected[0], "picture 0");
  axil_read(ctx_reg(0, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_COLMV_USABLE"))) == 0,
        "co-located field not usable after a picture that searched no reference");
  expect_submit_epoch(0, 1'b1, 0, "SUBMIT_EPOCH gives the bound epoch");

  // new configuration with a changed row 51, staged while picture 0 runs
  axil_write(16'(fme_regs_ctx_base(0) + fme_regs_qp_thr(51)), table_thr(51, 200));
  axil_write(16'(fme_regs_ctx_base(0) + fme_regs_qp_lambda(51)), table_lambda(51, 200));
  write_config(0, cfg_b);
  wait_copy_done(0);
  commit(0);
  expect_submit_epoch(0, 1'b1, 1, "SUBMIT_EPOCH gives the staged epoch over the active one");
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd3);

  wait_pictures(2);
  expected.push_back(expected_slot(
                     d[1],
                     cfg_a,
                     table_thr(
                         31, 100
                     ),
                     table_lambda(
                         31, 100
                     ),
                     1'b0,
                     1'b1,
                     1'b1,
                     slot_queue[0],
                     expected[0]
                     ));
  compare_slot(picture_cfg[1], expected[1], "picture 1");
  check(picture_cfg[1].dep_ref_dec == 2'b01 && !picture_cfg[1].colmv_use &&
        !picture_cfg[1].dep_colmv,
        "picture 1 depends on picture 0's decimated output only, picture 0 searched nothing");
  axil_read(ctx_reg(0, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_COLMV_USABLE"))) != 0,
        "co-located field usable while the predecessor runs");
  axil_read(ctx_reg(0, "FME_CTX_STATUS"), value);
  check_value(value & 32'(hdr("FME_CTX_STATUS_INFLIGHT_MASK")), 32'(2 << hdr(
              "FME_CTX_STATUS_INFLIGHT_SHIFT")), "two pictures in flight");
  hold_picture[0] = 1'b0;

  wait_pictures(3);
  expected.push_back(expected_slot(
                     d[2],
                     cfg_b,
                     table_thr(
                         51, 200
                     ),
                     table_lambda(
                         51, 200
                     ),
                     1'b1,
                     1'b0,
                     1'b1,
                     slot_queue[1],
                     expected[1]
                     ));
  compare_slot(picture_cfg[2], expected[2], "picture 2, new geometry");
  hold_picture[1] = 1'b0;

  wait_completions(3);
  expect_completion(0, status_ok, 8, 100, "picture 0");
  expect_completion(0, status_ok, 8, 101, "picture 1");
  expect_completion(0, status_ok, 15, 102, "picture 2");
  check(win_queue.size() == slot_queue.size(), "window queue saw every picture");
  foreach (win_queue[i]) check(win_queue[i] == slot_queue[i], "window queue in dispatch order");
  expect_epoch_active(0, 1, "epoch 1 active");
  expect_read(16'(hdr("FME_CNT_CTUS")), 32'd31, "CNT_CTUS");
endtask

// descriptors that do not run, on context 0 (head at 3 of 4)
task automatic test_bad_descriptors();
  descriptor_t base;
  descriptor_t d;
  int pictures_before;
  base = '{
      ctx_index: 0,
      epoch: 1,
      qp: 20,
      ref_supplied: 2'b01,
      colmv_supplied: 1'b0,
      poc: 200,
      src: 64'h01_0300_0000,
      ref_luma: '{64'h01_1000_0000, 64'hFFFF_FFFF_FFFF_FFFF},
      ref_dec: '{64'h01_2000_0000, 64'h1234_5678_9ABC_DEF1},
      colmv: 64'h7,
      out: OUT_A
  };
  pictures_before = picture_cfg.size();

  // wrong epoch, QP out of range, unaligned output
  d = base;
  d.epoch = 9;
  d.poc = 200;
  store_descriptor(RING0_BASE, 3, d);
  d = base;
  d.qp = 52;
  d.poc = 201;
  store_descriptor(RING0_BASE, 0, d);
  d = base;
  d.out = OUT_A + 64'h100;
  d.poc = 202;
  store_descriptor(RING0_BASE, 1, d);
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd2);
  wait_completions(3);
  expect_completion(0, status_epoch, 0, 200, "unknown epoch");
  expect_completion(0, status_desc, 0, 201, "QP 52");
  expect_completion(0, status_desc, 0, 202, "unaligned output");
  expect_read(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_CPL_ERROR")),
              "IRQ error completion posted");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_CPL_ERROR")));

  // read error, high address bits, wrong context field
  d = base;
  d.poc = 203;
  store_descriptor(RING0_BASE, 2, d);
  memory_error[RING0_BASE+64*2] = 1'b1;
  d = base;
  d.src = 64'h0100_0000_0000_0000;
  d.poc = 204;
  store_descriptor(RING0_BASE, 3, d);
  d = base;
  d.ctx_index = 1;
  d.poc = 205;
  store_descriptor(RING0_BASE, 0, d);
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd1);
  wait_completions(3);
  expect_completion(0, status_read, 0, 203, "descriptor read error");
  expect_completion(0, status_desc, 0, 204, "address bit 56");
  expect_completion(0, status_desc, 0, 205, "context field");
  memory_error.delete(RING0_BASE + 64 * 2);

  // unsupplied references are not checked and the picture runs
  d = base;
  d.poc = 206;
  store_descriptor(RING0_BASE, 1, d);
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd2);
  wait_completions(1);
  expect_completion(0, status_ok, 15, 206, "unsupplied addresses ignored");
  check(picture_cfg.size() == pictures_before + 1, "only the good descriptor ran");
endtask

// two commits before binding: the replaced epoch is rejected
task automatic test_two_commits();
  config_t cfg_b;
  descriptor_t d;
  slot_t expected;
  logic [31:0] value;
  cfg_b = '{
      width: 320,
      height: 192,
      range_x: 32,
      range_y: 16,
      refs: 1,
      thr_h: 11,
      thr_v: 21
  };
  write_config(0, cfg_b);
  commit_and_wait(0);
  axil_write(16'(fme_regs_ctx_base(0) + fme_regs_qp_thr(9)), table_thr(9, 300));
  commit(0);
  expect_read(ctx_reg(0, "FME_EPOCH"), 32'((3 << hdr("FME_EPOCH_STAGED_SHIFT")) | (1 << hdr(
              "FME_EPOCH_ACTIVE_SHIFT"))), "epoch 3 staged over epoch 2");
  axil_read(ctx_reg(0, "FME_CTX_STATUS"), value);
  check_value(value & epoch_valid_mask(), epoch_valid_mask(), "staged and active valid");
  d = '{
      ctx_index: 0,
      epoch: 2,
      qp: 9,
      ref_supplied: 2'b11,
      colmv_supplied: 1'b0,
      poc: 300,
      src: 64'h01_0400_0000,
      ref_luma: '{64'h01_1000_0000, 64'h01_1100_0000},
      ref_dec: '{64'h01_2000_0000, 64'h01_2100_0000},
      colmv: 0,
      out: OUT_B
  };
  store_descriptor(RING0_BASE, 2, d);
  d.epoch = 3;
  d.poc   = 301;
  store_descriptor(RING0_BASE, 3, d);
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd0);
  wait_completions(2);
  expect_completion(0, status_epoch, 0, 300, "replaced epoch 2");
  expect_completion(0, status_ok, 15, 301, "epoch 3");
  expected =
      expected_slot(d, cfg_b, table_thr(9, 300), table_lambda(9, 100), 1'b0, 1'b1, 1'b0, 0, '0);
  compare_slot(picture_cfg[picture_cfg.size()-1], expected, "picture under epoch 3");
  expect_epoch_active(0, 3, "epoch 3 active");
endtask

// abort with pictures in flight on context 0 (head at 0 of 4)
task automatic test_abort_running();
  descriptor_t d;
  int first;
  d = '{
      ctx_index: 0,
      epoch: 3,
      qp: 1,
      ref_supplied: 2'b00,
      colmv_supplied: 1'b0,
      poc: 400,
      src: 64'h01_0500_0000,
      ref_luma: '{0, 0},
      ref_dec: '{0, 0},
      colmv: 0,
      out: OUT_C
  };
  store_descriptor(RING0_BASE, 0, d);
  d.poc = 401;
  store_descriptor(RING0_BASE, 1, d);
  first = picture_cfg.size();
  hold_picture[first] = 1'b1;
  hold_picture[first+1] = 1'b1;
  axil_write(ctx_reg(0, "FME_RING_TAIL"), 32'd2);
  wait_pictures(first + 2);
  axil_write(ctx_reg(0, "FME_ABORT"), 32'h0);
  expect_read(ctx_reg(0, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_ABORT_PENDING") | (2 << hdr(
              "FME_CTX_STATUS_INFLIGHT_SHIFT")) | hdr("FME_CTX_STATUS_ACTIVE_VALID")),
              "abort pending, two in flight");
  hold_picture[first]   = 1'b0;
  hold_picture[first+1] = 1'b0;
  wait_completions(2);
  expect_completion(0, status_aborted, 15, 400, "aborted after its last start");
  expect_completion(0, status_aborted, 0, 401, "aborted before its first start");
  expect_read(ctx_reg(0, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_ABORT_DONE") | hdr(
              "FME_CTX_STATUS_ACTIVE_VALID")), "abort done");
endtask

// errors reported by the pipeline and dependent pictures, on context 3
task automatic test_errors();
  localparam longint unsigned RING3_BASE = 64'h03_4000_0000;
  localparam longint unsigned OUT_D = 64'h05_0000_0000;
  localparam longint unsigned OUT_E = 64'h05_1000_0000;
  config_t cfg;
  descriptor_t a;
  descriptor_t b;
  descriptor_t c;
  descriptor_t e;
  slot_t expected_a;
  slot_t expected_b;
  int first;
  int slot;
  logic [31:0] value;

  cfg = '{width: 256, height: 128, range_x: 16, range_y: 8, refs: 2, thr_h: 1, thr_v: 2};
  write_table(3, 30);
  write_config(3, cfg);
  commit_and_wait(3);
  axil_write(ctx_reg(3, "FME_RING_BASE_LO"), 32'(RING3_BASE));
  axil_write(ctx_reg(3, "FME_RING_BASE_HI"), 32'(RING3_BASE >> 32));
  axil_write(ctx_reg(3, "FME_RING_SIZE"), 32'd4);

  a = '{
      ctx_index: 3,
      epoch: 0,
      qp: 12,
      ref_supplied: 2'b01,
      colmv_supplied: 1'b0,
      poc: 500,
      src: 64'h05_2000_0000,
      ref_luma: '{64'h05_3000_0000, 0},
      ref_dec: '{64'h05_4000_0000, 0},
      colmv: 0,
      out: OUT_D
  };
  b = a;
  b.poc = 501;
  b.ref_dec[0] = OUT_D + 3072 * 8;
  b.colmv_supplied = 1'b1;
  b.colmv = OUT_D + 2560 * 8;
  b.out = OUT_E;
  store_descriptor(RING3_BASE, 0, a);
  store_descriptor(RING3_BASE, 1, b);

  // read error after three starts, then the dependent picture fails too
  first = picture_cfg.size();
  start_gate[first] = 3;
  hold_picture[first] = 1'b1;
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd2);
  wait_pictures(first + 1);
  slot = slot_queue[first];
  expected_a =
      expected_slot(a, cfg, table_thr(12, 30), table_lambda(12, 30), 1'b1, 1'b0, 1'b0, 0, '0);
  compare_slot(picture_cfg[first], expected_a, "picture before the read error");
  repeat (40) @(negedge clk);
  sf_job_err_valid = 1'b1;
  sf_job_err_slot  = SLOT_W'(slot);
  @(negedge clk);
  sf_job_err_valid = 1'b0;
  @(negedge clk);
  check(job_slot_state[slot].failed && job_slot_state[slot].ctu_limit == 3,
        "read error lowers the limit to the CTUs started");
  start_gate.delete(first);
  wait_pictures(first + 2);
  expected_b = expected_slot(b, cfg, table_thr(12, 30), table_lambda(12, 30), 1'b0, 1'b1, 1'b1,
                             slot, expected_a);
  compare_slot(picture_cfg[first+1], expected_b, "picture reading the failed output");
  hold_picture[first] = 1'b0;
  wait_completions(2);
  expect_completion(3, int'(hdr("FME_STATUS_READ_ERROR")), 3, 500, "read error");
  expect_completion(3, int'(hdr("FME_STATUS_DEPENDENCY")), 0, 501, "dependency");
  axil_read(ctx_reg(3, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_COLMV_USABLE"))) == 0,
        "co-located field not usable after failed pictures");

  // write error, with the completion held by outstanding reads
  c = a;
  c.poc = 502;
  c.ref_dec[0] = 64'h05_4000_0000;
  store_descriptor(RING3_BASE, 2, c);
  first = picture_cfg.size();
  ack_error_at[first] = 2;
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd3);
  wait_pictures(first + 1);
  slot = slot_queue[first];
  unit_job_slot_reading[slot] = 1'b1;
  while (pictures_run <= first) @(negedge clk);
  repeat (20) @(negedge clk);
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'd0, "completion waits for outstanding reads");
  check(job_slot_state[slot].busy, "slot held while reads are outstanding");
  unit_job_slot_reading[slot] = 1'b0;
  wait_completions(1);
  expect_completion(3, int'(hdr("FME_STATUS_WRITE_ERROR")), 7, 502, "write error");

  // window read error after five starts
  e = c;
  e.poc = 503;
  store_descriptor(RING3_BASE, 3, e);
  first = picture_cfg.size();
  start_gate[first] = 5;
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd0);
  wait_pictures(first + 1);
  slot = slot_queue[first];
  repeat (40) @(negedge clk);
  win_job_err_valid = 1'b1;
  win_job_err_slot  = SLOT_W'(slot);
  @(negedge clk);
  win_job_err_valid = 1'b0;
  start_gate.delete(first);
  wait_completions(1);
  expect_completion(3, int'(hdr("FME_STATUS_READ_ERROR")), 5, 503, "window read error");
  axil_read(16'(hdr("FME_IRQ_STATUS")), value);
  check((value & 32'(hdr("FME_IRQ_CPL_ERROR"))) != 0, "IRQ error completion posted");
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK")));
endtask

// a chain behind a failed picture, on context 3 (head at 0 of 4)
task automatic test_dependency_chain();
  localparam longint unsigned RING3_BASE = 64'h03_4000_0000;
  localparam longint unsigned OUT_F = 64'h06_0000_0000;
  localparam longint unsigned OUT_G = 64'h06_1000_0000;
  localparam longint unsigned OUT_H = 64'h06_2000_0000;
  descriptor_t a;
  descriptor_t b;
  descriptor_t c;
  descriptor_t e;
  int first;
  int slot_a;
  int slot_b;
  int status_dependency;
  logic [31:0] value;

  status_dependency = int'(hdr("FME_STATUS_DEPENDENCY"));
  a = '{
      ctx_index: 3,
      epoch: 0,
      qp: 20,
      ref_supplied: 2'b01,
      colmv_supplied: 1'b0,
      poc: 600,
      src: 64'h06_4000_0000,
      ref_luma: '{64'h06_5000_0000, 0},
      ref_dec: '{64'h06_6000_0000, 0},
      colmv: 0,
      out: OUT_F
  };
  b = a;
  b.poc = 601;
  b.ref_dec[0] = OUT_F + 3072 * 8;
  b.out = OUT_G;
  c = a;
  c.poc = 602;
  c.ref_dec[0] = OUT_G + 3072 * 8;
  c.out = OUT_H;
  store_descriptor(RING3_BASE, 0, a);
  store_descriptor(RING3_BASE, 1, b);
  store_descriptor(RING3_BASE, 2, c);

  // The third picture waits for a slot of its context until the first one posts, and the
  // second, which failed at once, posts in the next cycle. The third is then picked while
  // its predecessor's slot is being released.
  first = picture_cfg.size();
  start_gate[first] = 3;
  hold_picture[first] = 1'b1;
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd3);
  wait_pictures(first + 1);
  slot_a = slot_queue[first];
  repeat (40) @(negedge clk);
  sf_job_err_valid = 1'b1;
  sf_job_err_slot  = SLOT_W'(slot_a);
  @(negedge clk);
  sf_job_err_valid = 1'b0;
  start_gate.delete(first);
  wait_pictures(first + 2);
  slot_b = slot_queue[first+1];
  repeat (20) @(negedge clk);
  check(job_slot_state[slot_b].failed && job_slot_state[slot_b].ctu_limit == 0,
        "the picture reading the failed output starts nothing");

  // the source fetch reports a picture with nothing to start as started at once
  sf_job_pic_started_valid = 1'b1;
  sf_job_pic_started_slot  = SLOT_W'(slot_b);
  @(negedge clk);
  sf_job_pic_started_valid = 1'b0;
  check(picture_cfg.size() == first + 2, "third picture waits while two are in flight");
  hold_picture[first] = 1'b0;
  wait_completions(3);
  expect_completion(3, int'(hdr("FME_STATUS_READ_ERROR")), 3, 600, "chain head");
  expect_completion(3, status_dependency, 0, 601, "chain second");
  expect_completion(3, status_dependency, 0, 602, "chain third, picked as the second posts");

  // the predecessor posted long before this picture is read from the ring
  e = a;
  e.poc = 603;
  e.ref_dec[0] = OUT_H + 3072 * 8;
  e.out = OUT_G;
  store_descriptor(RING3_BASE, 3, e);
  repeat (200) @(negedge clk);
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd0);
  wait_completions(1);
  expect_completion(3, status_dependency, 0, 603, "picture reading an output that failed earlier");
  axil_read(ctx_reg(3, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_COLMV_USABLE"))) == 0,
        "co-located field not usable after the chain");
endtask

// Two references on context 3 (head at 0 of 4): a picture whose second decimated
// reference is the output of the picture two before it ends with DEPENDENCY when that
// picture failed, here by a write error reported after its successor was dispatched, and
// runs when that picture succeeded.
task automatic test_dependency_two_back();
  localparam longint unsigned RING3_BASE = 64'h03_4000_0000;
  localparam longint unsigned OUT_P = 64'h08_0000_0000;
  localparam longint unsigned OUT_Q = 64'h08_1000_0000;
  localparam longint unsigned OUT_R = 64'h08_2000_0000;
  localparam longint unsigned OUT_S = 64'h08_3000_0000;
  localparam longint unsigned DEC_OFFSET = 3072 * 8;
  descriptor_t a;
  descriptor_t b;
  descriptor_t c;
  descriptor_t e;
  int first;
  int epoch;
  logic [31:0] value;

  axil_read(ctx_reg(3, "FME_SUBMIT_EPOCH"), value);
  check((value & 32'(hdr("FME_SUBMIT_EPOCH_VALID"))) != 0, "context 3 has an epoch to submit");
  epoch = int'((value & 32'(hdr("FME_SUBMIT_EPOCH_MASK"))) >> hdr("FME_SUBMIT_EPOCH_SHIFT"));
  a = '{
      ctx_index: 3,
      epoch: epoch,
      qp: 22,
      ref_supplied: 2'b01,
      colmv_supplied: 1'b0,
      poc: 620,
      src: 64'h08_4000_0000,
      ref_luma: '{64'h08_5000_0000, 64'h08_5100_0000},
      ref_dec: '{64'h08_6000_0000, 64'h08_6100_0000},
      colmv: 0,
      out: OUT_P
  };
  b = a;
  b.poc = 621;
  b.out = OUT_Q;
  c = a;
  c.poc = 622;
  c.ref_supplied = 2'b11;
  c.ref_dec[0] = OUT_Q + DEC_OFFSET;
  c.ref_dec[1] = OUT_P + DEC_OFFSET;
  c.out = OUT_R;
  e = c;
  e.poc = 623;
  e.ref_dec[0] = 64'h08_6000_0000;
  e.ref_dec[1] = OUT_Q + DEC_OFFSET;
  e.out = OUT_S;
  store_descriptor(RING3_BASE, 0, a);
  store_descriptor(RING3_BASE, 1, b);
  store_descriptor(RING3_BASE, 2, c);
  store_descriptor(RING3_BASE, 3, e);

  first = picture_cfg.size();
  ack_error_at[first] = 2;
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd3);
  axil_write(ctx_reg(3, "FME_RING_TAIL"), 32'd0);
  wait_completions(4);
  expect_completion(3, int'(hdr("FME_STATUS_WRITE_ERROR")), 7, 620, "picture two back, failed");
  expect_completion(3, status_ok, 8, 621, "predecessor");
  expect_completion(3, int'(hdr("FME_STATUS_DEPENDENCY")), 0, 622,
                    "picture searching the failed output of the picture two back");
  expect_completion(3, status_ok, 8, 623, "picture searching the output of a good picture two back");
  ack_error_at.delete(first);
  check(picture_cfg.size() == first + 4, "all four pictures dispatched");
  check(picture_cfg[first+2].ref_use == 2'b11 && picture_cfg[first+3].ref_use == 2'b11,
        "both references searched");
  axil_read(ctx_reg(3, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_COLMV_USABLE"))) != 0,
        "co-located field usable after a good picture that searched a reference");
endtask

// epochs predicted from the interface rules
typedef struct {
  int next;
  bit staged_valid;
  int staged;
  bit active_valid;
  int active;
} epoch_state_t;

function automatic epoch_state_t epoch_after_commit(input epoch_state_t state);
  int taken;
  int count;
  count = int'(hdr("FME_EPOCH_COUNT"));
  taken = state.next;
  if (state.active_valid && taken == state.active) begin
    taken = (taken + 1) % count;
  end
  state.staged_valid = 1'b1;
  state.staged = taken;
  state.next = (taken + 1) % count;
  return state;
endfunction

function automatic epoch_state_t epoch_after_bind(input epoch_state_t state);
  state.active_valid = 1'b1;
  state.active = state.staged;
  state.staged_valid = 1'b0;
  return state;
endfunction

task automatic expect_epoch(input int ctx_index, input epoch_state_t state, input string what);
  logic [31:0] expected;
  logic [31:0] flags;
  logic [31:0] value;
  expected = 32'(state.active << hdr("FME_EPOCH_ACTIVE_SHIFT"));
  flags = '0;
  if (state.staged_valid) begin
    expected |= 32'(state.staged << hdr("FME_EPOCH_STAGED_SHIFT"));
    flags |= 32'(hdr("FME_CTX_STATUS_STAGED_VALID"));
  end
  if (state.active_valid) begin
    flags |= 32'(hdr("FME_CTX_STATUS_ACTIVE_VALID"));
  end
  expect_read(ctx_reg(ctx_index, "FME_EPOCH"), expected, what);
  axil_read(ctx_reg(ctx_index, "FME_CTX_STATUS"), value);
  check_value(value & epoch_valid_mask(), flags, {what, ", valid bits"});
  expect_submit_epoch(ctx_index, state.staged_valid || state.active_valid,
                      state.staged_valid ? state.staged : state.active, {what, ", SUBMIT_EPOCH"});
endtask

task automatic check_bound_config(input slot_t got, input config_t cfg, input int epoch,
                                  input string what);
  check_value(32'(got.epoch), 32'(epoch), {what, " epoch"});
  check_value(32'(got.cfg.width), 32'(cfg.width), {what, " width"});
  check_value(32'(got.cfg.height), 32'(cfg.height), {what, " height"});
  check_value(32'(got.cfg.range_x), 32'(cfg.range_x), {what, " range_x"});
  check_value(32'(got.cfg.range_y), 32'(cfg.range_y), {what, " range_y"});
  check_value(32'(got.cfg.refs), 32'(cfg.refs), {what, " refs"});
  check_value(32'(got.cfg.temporal_thr_h), 32'(cfg.thr_h), {what, " thr_h"});
  check_value(32'(got.cfg.temporal_thr_v), 32'(cfg.thr_v), {what, " thr_v"});
endtask

// state of context 1 carried from one epoch test to the next
localparam longint unsigned RING1_BASE = 64'h05_8000_0000;
epoch_state_t wrap_state;
config_t wrap_cfg_bound;
int wrap_ring_index = 0;

function automatic descriptor_t wrap_descriptor(input int epoch, input int poc);
  descriptor_t d;
  d = '{
      ctx_index: 1,
      epoch: epoch,
      qp: 10,
      ref_supplied: 2'b00,
      colmv_supplied: 1'b0,
      poc: poc,
      src: 64'h05_0000_0000,
      ref_luma: '{0, 0},
      ref_dec: '{0, 0},
      colmv: 0,
      out: 64'h05_1000_0000
  };
  return d;
endfunction

// one descriptor on context 1, run or refused, with the slot it was given if it ran
task automatic run_wrap_descriptor(input int epoch, input int poc, input int status,
                                   input int ctus, input string what, output slot_t given);
  int first;
  store_descriptor(RING1_BASE, wrap_ring_index, wrap_descriptor(epoch, poc));
  wrap_ring_index = (wrap_ring_index + 1) % 4;
  first = picture_cfg.size();
  axil_write(ctx_reg(1, "FME_RING_TAIL"), 32'(wrap_ring_index));
  wait_completions(1);
  expect_completion(1, status, ctus, poc, what);
  given = '0;
  if (status == status_ok) begin
    check(picture_cfg.size() == first + 1, {what, " dispatched"});
    given = picture_cfg[first];
  end else begin
    check(picture_cfg.size() == first, {what, " not dispatched"});
  end
endtask

function automatic int ctu_count(input config_t cfg);
  return ((cfg.width + 63) / 64) * ((cfg.height + 63) / 64);
endfunction

function automatic config_t wrap_config(input int k);
  config_t cfg;
  cfg = '{width: 64 + 8 * (k % 8), height: 64, range_x: 4 * (k % 4), range_y: 0, refs: k % 3,
         thr_h: k % 256, thr_v: 7};
  return cfg;
endfunction

// A descriptor written for one commit's epoch, with 256 further commits and no binding
// after it. The staged epoch then shares its low byte, and the descriptor must still
// retire with EPOCH_ERROR.
task automatic test_epoch_reuse();
  localparam int FURTHER_COMMITS = 256;
  config_t cfg_old;
  config_t cfg_first;
  config_t cfg_last;
  slot_t given;
  int first_epoch;
  int skips;
  logic [31:0] value;

  // context 1 leaves the commit test with epoch 1 staged and none bound
  wrap_state = '{next: 2, staged_valid: 1'b1, staged: 1, active_valid: 1'b0, active: 0};
  expect_epoch(1, wrap_state, "context 1 before the epoch tests");
  expect_read(16'(hdr("FME_CPL_COUNT")), 32'd0, "no completion left before the epoch tests");
  axil_write(16'(hdr("FME_CTRL")), 32'(hdr("FME_CTRL_ENABLE")));
  axil_write(ctx_reg(1, "FME_RING_BASE_LO"), 32'(RING1_BASE));
  axil_write(ctx_reg(1, "FME_RING_BASE_HI"), 32'(RING1_BASE >> 32));
  axil_write(ctx_reg(1, "FME_RING_SIZE"), 32'd4);
  wrap_ring_index = 0;

  // bind the old configuration
  cfg_old = '{width: 128, height: 64, range_x: 16, range_y: 8, refs: 0, thr_h: 5, thr_v: 6};
  write_config(1, cfg_old);
  commit_and_wait(1);
  wrap_state = epoch_after_commit(wrap_state);
  run_wrap_descriptor(wrap_state.staged, 900, status_ok, ctu_count(cfg_old),
                      "picture under the old configuration", given);
  check_bound_config(given, cfg_old, wrap_state.staged, "picture 900");
  wrap_state = epoch_after_bind(wrap_state);
  expect_epoch(1, wrap_state, "old configuration bound");

  // the first commit, whose epoch software would write into a descriptor
  cfg_first = '{width: 192, height: 64, range_x: 8, range_y: 4, refs: 0, thr_h: 9, thr_v: 9};
  write_config(1, cfg_first);
  commit_and_wait(1);
  wrap_state = epoch_after_commit(wrap_state);
  expect_epoch(1, wrap_state, "first commit");
  axil_read(ctx_reg(1, "FME_EPOCH"), value);
  first_epoch = int'((value & 32'(hdr("FME_EPOCH_STAGED_MASK"))) >> hdr("FME_EPOCH_STAGED_SHIFT"));

  skips = 0;
  for (int k = 0; k < FURTHER_COMMITS; k++) begin
    epoch_state_t prior;
    write_config(1, wrap_config(k));
    commit_and_wait(1);
    prior = wrap_state;
    wrap_state = epoch_after_commit(wrap_state);
    if (wrap_state.staged != prior.next) skips++;
    expect_epoch(1, wrap_state, $sformatf("further commit %0d", k));
  end
  cfg_last = wrap_config(FURTHER_COMMITS - 1);
  check(skips == 0, "no further commit reached the active epoch");
  check((wrap_state.staged % 256) == (first_epoch % 256) && wrap_state.staged != first_epoch,
        "the staged epoch shares the first epoch's low byte only");

  // the first commit's descriptor matches neither bank, the staged epoch binds
  run_wrap_descriptor(first_epoch, 901, status_epoch, 0,
                      "descriptor of the first commit after 256 more", given);
  expect_epoch(1, wrap_state, "refused descriptor changes no epoch");
  run_wrap_descriptor(wrap_state.staged, 902, status_ok, ctu_count(cfg_last),
                      "descriptor of the last commit", given);
  check_bound_config(given, cfg_last, wrap_state.staged, "picture 902");
  wrap_state = epoch_after_bind(wrap_state);
  expect_epoch(1, wrap_state, "last commit bound");
  wrap_cfg_bound = cfg_last;
endtask

// Commits with no binding until the epoch count wraps past 65,535 and comes back to the
// active epoch, which the last commit skips. Each commit waits for the copy of the one
// before, as software must.
task automatic test_epoch_wrap();
  config_t cfg_new;
  slot_t given;
  int commits;
  int skips;
  int skip_at;
  int wraps;
  int count;

  count = int'(hdr("FME_EPOCH_COUNT"));
  cfg_new = '{width: 192, height: 128, range_x: 32, range_y: 16, refs: 1, thr_h: 40, thr_v: 41};
  check(wrap_state.active_valid && !wrap_state.staged_valid, "an epoch bound, none staged");
  commits = count;
  skips = 0;
  skip_at = -1;
  wraps = 0;
  for (int k = 0; k < commits; k++) begin
    epoch_state_t prior;
    if (k == commits - 1) write_config(1, cfg_new);
    commit_and_wait(1);
    prior = wrap_state;
    wrap_state = epoch_after_commit(wrap_state);
    if (wrap_state.staged != prior.next) begin
      skips++;
      skip_at = k;
    end
    if (prior.staged_valid && wrap_state.staged < prior.staged) wraps++;
    expect_epoch(1, wrap_state, $sformatf("commit %0d of the wrap", k));
  end
  check(wraps == 1, "the epoch count wrapped once");
  check(skips == 1 && skip_at == commits - 1, "only the last commit passed over the active epoch");
  check(wrap_state.staged == (wrap_state.active + 1) % count,
        "the last commit took the value after the active epoch");

  // the active epoch still runs the bound configuration, the staged one binds the new
  run_wrap_descriptor(wrap_state.active, 910, status_ok, ctu_count(wrap_cfg_bound),
                      "descriptor of the active epoch", given);
  check_bound_config(given, wrap_cfg_bound, wrap_state.active, "picture 910");
  expect_epoch(1, wrap_state, "active descriptor binds nothing");
  run_wrap_descriptor(wrap_state.staged, 911, status_ok, ctu_count(cfg_new),
                      "descriptor of the skipping commit", given);
  check_bound_config(given, cfg_new, wrap_state.staged, "picture 911");
  wrap_state = epoch_after_bind(wrap_state);
  expect_epoch(1, wrap_state, "new configuration bound");
endtask

initial begin
  status_ok = int'(hdr("FME_STATUS_OK"));
  status_aborted = int'(hdr("FME_STATUS_ABORTED"));
  status_epoch = int'(hdr("FME_STATUS_EPOCH_ERROR"));
  status_desc = int'(hdr("FME_STATUS_DESC_ERROR"));
  status_read = int'(hdr("FME_STATUS_DESC_READ"));
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  repeat (3) @(posedge clk);

  start_test("reset values");
  test_reset_values();
  start_test("fields");
  test_fields();
  start_test("commit");
  test_commit();
  start_test("abort of pending descriptors");
  test_abort_pending();
  start_test("dispatch");
  test_dispatch();
  start_test("descriptors that do not run");
  test_bad_descriptors();
  start_test("two commits before binding");
  test_two_commits();
  start_test("abort of running pictures");
  test_abort_running();

  start_test("errors and dependencies");
  test_errors();
  start_test("dependency chain");
  test_dependency_chain();
  start_test("dependency two pictures back");
  test_dependency_two_back();
  start_test("256 commits after a descriptor's epoch");
  test_epoch_reuse();
  if ($test$plusargs("epoch_wrap")) begin
    start_test("epoch wrap", WRAP_WATCHDOG_CYCLES);
    test_epoch_wrap();
  end else begin
    $display("test: epoch wrap not run, it runs with +epoch_wrap");
  end
  start_test("table reads during a copy");
  test_copy_reads();
  start_test("register port during a copy");
  test_copy_port_hold();
  start_test("binding and a second commit during a copy");
  test_copy_binding();
  start_test("clears against delayed events");
  test_event_races();
  start_test("row save against a dispatch check");
  test_save_against_dispatch();
  start_test("partial strobes on RING_TAIL");
  test_strobe_ring_tail();
  start_test("partial strobes on doorbells that submit");
  test_strobe_doorbell_submit();
  start_test("partial strobes on W1C bits");
  test_strobe_w1c();
  start_test("partial strobes on write-only registers");
  test_strobe_commands();

  check(copy_dispatch_reads > 0, "a dispatch read a bank while its copy ran");
  $display("%0d dispatch reads during a copy", copy_dispatch_reads);
  $display("%0d checks, %0d errors", checks, errors);
  if (errors != 0) begin
    $fatal(1, "FAIL");
  end
  $display("PASS");
  $finish;
end
