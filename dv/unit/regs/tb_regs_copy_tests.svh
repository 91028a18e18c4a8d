localparam int COPY_CTX = 2;
localparam int TIMED_CTX = 1;
localparam longint unsigned RING2_BASE = 64'h03_8000_0000;
localparam longint unsigned OUT_COPY = 64'h07_0000_0000;

// register write with address and data in one cycle, returning the cycle of bvalid
task automatic timed_write(input logic [15:0] address, input logic [31:0] data,
                           output longint unsigned b_cycle);
  @(negedge clk);
  awvalid = 1'b1;
  awaddr  = address;
  wvalid  = 1'b1;
  wdata   = data;
  wstrb   = 4'hF;
  bready  = 1'b1;
  fork
    begin
      do @(posedge clk); while (!awready);
      @(negedge clk);
      awvalid = 1'b0;
    end
    begin
      do @(posedge clk); while (!wready);
      @(negedge clk);
      wvalid = 1'b0;
    end
  join
  while (!bvalid) @(posedge clk);
  b_cycle = cycle_count;
  @(negedge clk);
  bready = 1'b0;
endtask

// register read returning the cycles from arvalid to the rvalid handshake
task automatic timed_read(input logic [15:0] address, output logic [31:0] data,
                          output int latency);
  longint unsigned start;
  @(negedge clk);
  arvalid = 1'b1;
  araddr  = address;
  rready  = 1'b1;
  start   = cycle_count;
  do @(posedge clk); while (!arready);
  @(negedge clk);
  arvalid = 1'b0;
  while (!rvalid) @(posedge clk);
  data = rdata;
  latency = int'(cycle_count - start);
  @(negedge clk);
  rready = 1'b0;
endtask

// address of a write sent ahead, its data later in a chosen cycle
task automatic open_write_address(input logic [15:0] address);
  @(negedge clk);
  awvalid = 1'b1;
  awaddr  = address;
  do @(posedge clk); while (!awready);
  @(negedge clk);
  awvalid = 1'b0;
endtask

task automatic close_write_data(input logic [31:0] data, input longint unsigned target,
                                output longint unsigned w_cycle);
  @(negedge clk);
  while (cycle_count < target) @(negedge clk);
  wvalid = 1'b1;
  wdata  = data;
  wstrb  = 4'hF;
  do @(posedge clk); while (!wready);
  w_cycle = cycle_count;
  @(negedge clk);
  wvalid = 1'b0;
  bready = 1'b1;
  while (!bvalid) @(posedge clk);
  @(negedge clk);
  bready = 1'b0;
endtask

function automatic int staged_epoch_of(input logic [31:0] epoch_value);
  return int'((epoch_value & 32'(hdr("FME_EPOCH_STAGED_MASK"))) >> hdr("FME_EPOCH_STAGED_SHIFT"));
endfunction

function automatic qp_row_t table_row(input int qp, input int salt);
  qp_row_t row;
  logic [31:0] thr;
  logic [31:0] lambda;
  thr = table_thr(qp, salt);
  lambda = table_lambda(qp, salt);
  row.thr_homogeneous = thr[15:0];
  row.thr_flat = thr[31:16];
  row.lambda = lambda[15:0];
  return row;
endfunction

// copy progress of the copy context, for steering only
function automatic bit copy_running();
  return u_job.g_context[COPY_CTX].u_context.copy_busy_q;
endfunction

function automatic int copy_row();
  return int'(u_job.g_context[COPY_CTX].u_context.copy_row_q);
endfunction

function automatic bit timed_copy_running();
  return u_job.g_context[TIMED_CTX].u_context.copy_busy_q;
endfunction

// returns early if the copy has ended
task automatic wait_copy_row(input int row, input bit starting);
  int cycles = 0;
  while (starting && !copy_running()) begin
    @(negedge clk);
    cycles++;
    if (cycles > 200) $fatal(1, "copy of context %0d did not start", COPY_CTX);
  end
  while (copy_running() && copy_row() < row) @(negedge clk);
endtask

descriptor_t copy_descriptors[$];
qp_row_t copy_rows[$];
int copy_ring_index = 0;

function automatic descriptor_t copy_descriptor(input int epoch, input int qp, input int poc);
  descriptor_t d;
  d = '{
      ctx_index: COPY_CTX,
      epoch: epoch,
      qp: qp,
      ref_supplied: 2'b00,
      colmv_supplied: 1'b0,
      poc: poc,
      src: 64'h07_8000_0000 + 64'(poc) * 64'h1_0000,
      ref_luma: '{0, 0},
      ref_dec: '{0, 0},
      colmv: 0,
      out: OUT_COPY + 64'(poc) * 64'h1_0000
  };
  return d;
endfunction

// descriptors with the rows each must be given, run and completed in groups of 16
task automatic run_copy_batch(input descriptor_t list[$], input qp_row_t rows[$], input int ctus,
                              input string what);
  int index = 0;
  while (index < list.size()) begin
    int first;
    int count;
    first = picture_cfg.size();
    count = (list.size() - index > 16) ? 16 : list.size() - index;
    for (int k = 0; k < count; k++) begin
      store_descriptor(RING2_BASE, copy_ring_index, list[index+k]);
      copy_ring_index = (copy_ring_index + 1) % 64;
    end
    axil_write(ctx_reg(COPY_CTX, "FME_RING_TAIL"), 32'(copy_ring_index));
    wait_completions(count);
    for (int k = 0; k < count; k++) begin
      descriptor_t d;
      d = list[index+k];
      expect_completion(COPY_CTX, status_ok, ctus, d.poc, $sformatf("%s, POC %0d", what, d.poc));
      check(picture_cfg[first+k].epoch == EPOCH_W'(d.epoch) && picture_cfg[first+k].qp == QP_W'(d.qp),
            $sformatf("%s, POC %0d dispatched in ring order", what, d.poc));
      checks++;
      if (picture_cfg[first+k].qp_row !== rows[index+k]) begin
        errors++;
        $error("%s, POC %0d epoch %0d QP %0d: row %p, expected %p", what, d.poc, d.epoch, d.qp,
               picture_cfg[first+k].qp_row, rows[index+k]);
      end
    end
    index += count;
  end
endtask

// A descriptor of the next epoch is held while the context's picture waits for its
// first start, it binds at copy row 10, and a second commit sent at copy row 18 is
// rejected. Every row given at dispatch under the bound epoch must be the row committed
// with it. The second commit is then sent again once the copy has ended.
task automatic test_copy_binding();
  config_t cfg_a;
  config_t cfg_b;
  descriptor_t d0;
  descriptor_t d1;
  descriptor_t list[$];
  qp_row_t rows[$];
  logic [31:0] value;
  int epoch0;
  int epoch1;
  int epoch2;
  int epoch3;
  int first;
  int bind_row;
  int commit_row;
  int late_write_row;

  cfg_a = '{width: 64, height: 64, range_x: 16, range_y: 8, refs: 0, thr_h: 5, thr_v: 6};
  cfg_b = '{width: 128, height: 64, range_x: 32, range_y: 16, refs: 0, thr_h: 7, thr_v: 8};
  axil_write(16'(hdr("FME_CTRL")), 32'(hdr("FME_CTRL_ENABLE")));
  axil_write(ctx_reg(COPY_CTX, "FME_RING_BASE_HI"), 32'(RING2_BASE >> 32));
  axil_write(ctx_reg(COPY_CTX, "FME_RING_SIZE"), 32'd64);
  axil_write(ctx_reg(COPY_CTX, "FME_RING_BASE_LO"), 32'(RING2_BASE));
  copy_ring_index = 0;

  write_table(COPY_CTX, 70);
  write_config(COPY_CTX, cfg_a);
  commit_and_wait(COPY_CTX);
  axil_read(ctx_reg(COPY_CTX, "FME_EPOCH"), value);
  epoch0 = staged_epoch_of(value);
  repeat (80) @(negedge clk);

  // picture 0 in flight with no CTU started, so the context is not eligible
  first = picture_cfg.size();
  start_gate[first] = 0;
  d0 = copy_descriptor(epoch0, 5, 800);
  store_descriptor(RING2_BASE, 0, d0);
  axil_write(ctx_reg(COPY_CTX, "FME_RING_TAIL"), 32'd1);
  wait_pictures(first + 1);
  check(picture_cfg[first].qp_row === table_row(5, 70), "picture before the retune, row 5");

  // new rows and fields, and a held descriptor of the next epoch
  write_table(COPY_CTX, 80);
  write_config(COPY_CTX, cfg_b);
  epoch1 = (epoch0 + 1) % int'(hdr("FME_EPOCH_COUNT"));
  d1 = copy_descriptor(epoch1, 40, 801);
  store_descriptor(RING2_BASE, 1, d1);
  axil_write(ctx_reg(COPY_CTX, "FME_RING_TAIL"), 32'd2);
  copy_ring_index = 2;
  repeat (40) @(negedge clk);
  expect_read(ctx_reg(COPY_CTX, "FME_RING_HEAD"), 32'd2, "next-epoch descriptor held");
  check(picture_cfg.size() == first + 1, "next-epoch descriptor not dispatched before the commit");

  commit(COPY_CTX);
  wait_copy_row(10, 1'b1);
  bind_row = copy_row();
  start_gate.delete(first);
  wait_pictures(first + 2);
  check(picture_cfg[first+1].epoch == EPOCH_W'(epoch1), "held descriptor bound the new epoch");
  wait_copy_row(18, 1'b0);
  commit_row = copy_running() ? copy_row() : 52;
  check(commit_row < 52, "second commit sent while the copy runs");
  commit(COPY_CTX);
  $display("copy: binding at copy row %0d, second commit sent at copy row %0d", bind_row,
           commit_row);
  axil_read(ctx_reg(COPY_CTX, "FME_CTX_STATUS"), value);
  check_value(value & 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT") | epoch_valid_mask()), 32'(hdr(
              "FME_CTX_STATUS_COMMIT_REJECT") | hdr("FME_CTX_STATUS_ACTIVE_VALID")),
              "second commit during the copy rejected, nothing staged");
  expect_read(ctx_reg(COPY_CTX, "FME_EPOCH"), 32'(epoch1 << hdr("FME_EPOCH_ACTIVE_SHIFT")),
              "rejected commit leaves the bound epoch alone");
  axil_write(ctx_reg(COPY_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")));
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")));

  // sent again after the copy
  wait_copy_done(COPY_CTX);
  commit(COPY_CTX);
  axil_read(ctx_reg(COPY_CTX, "FME_EPOCH"), value);
  epoch2 = staged_epoch_of(value);
  axil_read(ctx_reg(COPY_CTX, "FME_CTX_STATUS"), value);
  check((value & 32'(hdr("FME_CTX_STATUS_STAGED_VALID"))) != 0, "second commit staged");
  check(epoch2 == (epoch1 + 1) % int'(hdr("FME_EPOCH_COUNT")), "second commit takes the next epoch");

  // Rows 45 and 3 change while the second commit's copy runs, one before and one after
  // the copy has passed it, so neither may reach the slot of the second commit.
  late_write_row = -1;
  if (copy_running()) late_write_row = copy_row();
  axil_write(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_thr(45)), table_thr(45, 90));
  axil_write(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_lambda(45)), table_lambda(45, 90));
  axil_write(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_thr(3)), table_thr(3, 90));
  axil_write(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_lambda(3)), table_lambda(3, 90));
  $display("copy: table writes sent at copy row %0d of the second copy", late_write_row);
  expect_read(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_thr(45)), table_thr(45, 90),
              "row 45 written during the copy");
  expect_read(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_lambda(3)), table_lambda(3, 90),
              "row 3 written during the copy");

  // pictures 0 and 1
  wait_completions(2);
  expect_completion(COPY_CTX, status_ok, 1, 800, "picture before the retune");
  expect_completion(COPY_CTX, status_ok, 2, 801, "held picture of the next epoch");
  checks++;
  if (picture_cfg[first+1].qp_row !== table_row(40, 80)) begin
    errors++;
    $error("held picture bound in mid-copy: row %p, expected %p", picture_cfg[first+1].qp_row,
           table_row(40, 80));
  end

  // every row under the bound epoch
  for (int qp = 0; qp < 52; qp++) begin
    list.push_back(copy_descriptor(epoch1, qp, 810 + qp));
    rows.push_back(table_row(qp, 80));
  end
  run_copy_batch(list, rows, 2, "bound epoch");

  // the second commit's rows, without the writes made during its copy
  list.delete();
  rows.delete();
  begin
    int qp_list[4] = '{3, 45, 20, 51};
    foreach (qp_list[i]) begin
      list.push_back(copy_descriptor(epoch2, qp_list[i], 870 + i));
      rows.push_back(table_row(qp_list[i], 80));
    end
  end
  run_copy_batch(list, rows, 2, "second commit");

  // a third commit takes them
  repeat (80) @(negedge clk);
  commit_and_wait(COPY_CTX);
  axil_read(ctx_reg(COPY_CTX, "FME_EPOCH"), value);
  epoch3 = staged_epoch_of(value);
  list.delete();
  rows.delete();
  list.push_back(copy_descriptor(epoch3, 3, 880));
  rows.push_back(table_row(3, 90));
  list.push_back(copy_descriptor(epoch3, 45, 881));
  rows.push_back(table_row(45, 90));
  list.push_back(copy_descriptor(epoch3, 44, 882));
  rows.push_back(table_row(44, 80));
  run_copy_batch(list, rows, 2, "third commit");
endtask

// QP_THR and QP_LAMBDA reads started in successive cycles of a copy return the edit
// rows and take no longer than without a copy.
task automatic test_copy_reads();
  logic [31:0] thr_expected[52];
  logic [31:0] lambda_expected[52];
  logic [31:0] value;
  longint unsigned b_cycle;
  int latency;
  int idle_latency;
  int slow_reads = 0;
  int worst = 0;
  int reads = 0;

  for (int qp = 0; qp < 52; qp++) begin
    thr_expected[qp] = table_thr(qp, 0);
    lambda_expected[qp] = table_lambda(qp, 0);
  end
  thr_expected[5] = 32'h5555_AAAA;
  repeat (80) @(negedge clk);
  timed_read(16'(fme_regs_ctx_base(TIMED_CTX) + fme_regs_qp_thr(9)), value, idle_latency);
  check_value(value, thr_expected[9], "row 9 without a copy");

  for (int offset = 0; offset < 6; offset++) begin
    int k = 0;
    timed_write(ctx_reg(TIMED_CTX, "FME_COMMIT"), 32'h1, b_cycle);
    repeat (offset) @(negedge clk);
    while (timed_copy_running() || k < 2) begin
      int qp = (7 * k + 3 * offset + 1) % 52;
      bit lambda = (k % 2) == 1;
      timed_read(16'(fme_regs_ctx_base(TIMED_CTX) + (lambda ? fme_regs_qp_lambda(qp) :
                 fme_regs_qp_thr(qp))), value, latency);
      check_value(value, lambda ? lambda_expected[qp] : thr_expected[qp], $sformatf(
                  "%s row %0d read during a copy", lambda ? "QP_LAMBDA" : "QP_THR", qp));
      if (latency > idle_latency) slow_reads++;
      if (latency > worst) worst = latency;
      reads++;
      k++;
    end
  end
  $display("copy: %0d table reads during copies, %0d slower than the %0d cycles without one, worst %0d",
           reads, slow_reads, idle_latency, worst);
  check(slow_reads == 0, "table reads during a copy take as long as without one");
endtask

// A commit that starts a copy, then a second commit, a write of one row of the same
// context, a write and a read of another context, against the same sequence with an
// unmapped context offset in place of the second commit. The second commit is rejected
// and nothing behind it waits for the copy.
task automatic test_copy_port_hold();
  longint unsigned start;
  longint unsigned second_done;
  longint unsigned own_done;
  longint unsigned other_done;
  longint unsigned second_cycles[2];
  longint unsigned own_cycles[2];
  longint unsigned other_cycles[2];
  int read_cycles[2];
  bit copy_behind[2];
  logic [31:0] value;
  logic [31:0] epoch_after[2];
  logic [31:0] status_after[2];

  for (int retune = 0; retune < 2; retune++) begin
    repeat (80) @(negedge clk);
    wait_copy_done(TIMED_CTX);
    timed_write(ctx_reg(TIMED_CTX, "FME_COMMIT"), 32'h1, start);
    timed_write(retune ? ctx_reg(TIMED_CTX, "FME_COMMIT") : ctx_reg(TIMED_CTX, "FME_RING_BASE_LO"
                ) + 16'h0100, 32'h1, second_done);
    timed_write(16'(fme_regs_ctx_base(TIMED_CTX) + fme_regs_qp_thr(40)), 32'h4040_0404, own_done);
    timed_write(ctx_reg(0, "FME_CFG_TEMPORAL"), 32'h0000_0102, other_done);
    timed_read(ctx_reg(0, "FME_CFG_TEMPORAL"), value, read_cycles[retune]);
    copy_behind[retune] = timed_copy_running();
    check_value(value, 32'h0000_0102, "other context read behind the commits");
    second_cycles[retune] = second_done - start;
    own_cycles[retune] = own_done - start;
    other_cycles[retune] = other_done - start;
    wait_copy_done(TIMED_CTX);
    axil_read(ctx_reg(TIMED_CTX, "FME_EPOCH"), epoch_after[retune]);
    axil_read(ctx_reg(TIMED_CTX, "FME_CTX_STATUS"), status_after[retune]);
    axil_read(16'(hdr("FME_IRQ_STATUS")), value);
    check_value(value & 32'(hdr("FME_IRQ_COMMIT_REJECT")), retune ? 32'(hdr("FME_IRQ_COMMIT_REJECT")
                ) : 32'h0, $sformatf("IRQ_STATUS commit rejected, run %0d", retune));
    axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_COMMIT_REJECT")));
    axil_write(ctx_reg(TIMED_CTX, "FME_CTX_STATUS"), 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")));
  end
  $display("copy: second commit answered after %0d cycles (reference %0d), table write after %0d (reference %0d), next context write after %0d (reference %0d), its read took %0d (reference %0d)",
           second_cycles[1], second_cycles[0], own_cycles[1], own_cycles[0], other_cycles[1],
           other_cycles[0], read_cycles[1], read_cycles[0]);
  check(second_cycles[1] == second_cycles[0], "a commit during the copy is answered at once");
  check(own_cycles[1] == own_cycles[0], "a table write during the copy is not held");
  check(other_cycles[1] == other_cycles[0], "another context's write is not delayed by the copy");
  check(read_cycles[1] == read_cycles[0], "another context's read is not delayed by the copy");
  check(copy_behind[0] && copy_behind[1], "the accesses behind the commit ended before the copy");
  check_value(status_after[1] & 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")), 32'(hdr(
              "FME_CTX_STATUS_COMMIT_REJECT")), "commit during the copy rejected");
  check_value(status_after[0] & 32'(hdr("FME_CTX_STATUS_COMMIT_REJECT")), 32'h0,
              "reference run has no rejected commit");
  check_value(status_after[1] & epoch_valid_mask(), status_after[0] & epoch_valid_mask(),
              "rejected commit leaves the valid bits as one commit does");
  check_value(epoch_after[1] - epoch_after[0], 32'(1 << hdr("FME_EPOCH_STAGED_SHIFT")),
              "rejected commit takes no epoch");
  expect_read(16'(fme_regs_ctx_base(TIMED_CTX) + fme_regs_qp_thr(40)), 32'h4040_0404,
              "row written during the copy");
endtask

// The CTU-done and error pulses reach the register file one cycle after the job unit
// retires the CTU or posts the completion. A CNT_CLEAR in the pulse cycle wins, and a W1C
// of IRQ_STATUS bit 1 in that cycle loses, so the bit stays set.
longint unsigned race_retire_cycle = 0;
longint unsigned race_post_cycle = 0;
longint unsigned race_clear_at = 0;
longint unsigned race_pulse_at = 0;
bit race_watch = 1'b0;
bit race_model = 1'b0;
int race_irq_errors = 0;
int race_epoch;

always @(posedge clk) begin
  if (rw_job_ctu_done_valid && !rw_job_ctu_done_error) race_retire_cycle <= cycle_count;
  if (u_job.cpl_push && (u_job.cpl_push_entry.status != STATUS_OK)) race_post_cycle <= cycle_count;
end

// irq against the rule, with only bit 1 enabled: the clear first, then the event one
// cycle after the post
always @(posedge clk) begin
  if (race_watch) begin
    if (irq !== race_model) begin
      race_irq_errors++;
      $error("irq %b in cycle %0d, expected %b (clear in %0d, pulse in %0d)", irq, cycle_count,
             race_model, race_clear_at, race_pulse_at);
    end
    if (cycle_count == race_clear_at) race_model = 1'b0;
    if (cycle_count == race_pulse_at) race_model = 1'b1;
    if (wvalid && wready) race_clear_at = cycle_count + 1;
    if (u_job.cpl_push && (u_job.cpl_push_entry.status != STATUS_OK)) begin
      race_pulse_at = cycle_count + 1;
    end
  end
end

task automatic race_picture(input int error_picture, input int delay, input int poc,
                            output longint unsigned clear_cycle, output longint unsigned event_cycle);
  descriptor_t d;
  int first;
  longint unsigned base;
  longint unsigned w_cycle;
  logic [31:0] value;
  d = copy_descriptor(0, 10, poc);
  d.epoch = race_epoch;
  first = picture_cfg.size();
  hold_picture[first] = 1'b1;
  if (error_picture) ack_error_at[first] = 0;
  store_descriptor(RING2_BASE, copy_ring_index, d);
  copy_ring_index = (copy_ring_index + 1) % 64;
  axil_write(ctx_reg(COPY_CTX, "FME_RING_TAIL"), 32'(copy_ring_index));
  wait_pictures(first + 1);
  while (pictures_run != first) @(negedge clk);
  repeat (30) @(negedge clk);
  if (error_picture) begin
    axil_read(16'(hdr("FME_IRQ_STATUS")), value);
    @(negedge clk);
    race_model = value[1];
    race_clear_at = 0;
    race_pulse_at = 0;
    race_watch = 1'b1;
  end
  open_write_address(16'(hdr(error_picture ? "FME_IRQ_STATUS" : "FME_CNT_CLEAR")));
  base = cycle_count + 6;
  fork
    begin
      while (cycle_count < base) @(posedge clk);
      #1 hold_picture[first] = 1'b0;
    end
    begin
      close_write_data(32'(hdr("FME_IRQ_CPL_ERROR")), longint'(base) + longint'(delay), w_cycle);
    end
  join
  while (pictures_run <= first) @(negedge clk);
  wait_completions(1);
  repeat (4) @(negedge clk);
  race_watch = 1'b0;
  clear_cycle = w_cycle + 1;
  event_cycle = error_picture ? race_post_cycle : race_retire_cycle;
  expect_completion(COPY_CTX, error_picture ? int'(hdr("FME_STATUS_WRITE_ERROR")) : status_ok,
                    error_picture ? 0 : 1, poc, "race picture");
  ack_error_at.delete(first);
endtask

task automatic test_event_races();
  config_t cfg;
  logic [31:0] value;
  longint unsigned clear_cycle;
  longint unsigned event_cycle;
  int latency[2];
  int hits[2][int];
  string names[2] = '{"CNT_CLEAR against a CTU retirement", "W1C against an error completion"};

  cfg = '{width: 64, height: 64, range_x: 16, range_y: 8, refs: 0, thr_h: 5, thr_v: 6};
  write_config(COPY_CTX, cfg);
  commit_and_wait(COPY_CTX);
  axil_read(ctx_reg(COPY_CTX, "FME_EPOCH"), value);
  race_epoch = staged_epoch_of(value);
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'(hdr("FME_IRQ_CPL_ERROR")));
  race_irq_errors = 0;

  for (int kind = 0; kind < 2; kind++) begin
    // the first run finds the event's cycle from the release, the rest sweep around it
    for (int trial = 0; trial < 10; trial++) begin
      int delay;
      int offset;
      bit expected;
      if (trial == 0) delay = 30;
      else delay = latency[kind] + trial - 5;
      race_picture(kind, delay, 900 + 20 * kind + trial, clear_cycle, event_cycle);
      if (trial == 0) latency[kind] = int'(event_cycle) - int'(clear_cycle) + 31;
      // offset 0 is the cycle in which the pulse reaches the register file
      offset = int'(clear_cycle) - int'(event_cycle) - 1;
      if (hits[kind].exists(offset)) hits[kind][offset]++;
      else hits[kind][offset] = 1;
      if (kind == 0) begin
        expected = event_cycle >= clear_cycle;
        axil_read(16'(hdr("FME_CNT_CTUS")), value);
        check_value(value, 32'(expected), $sformatf(
                    "CNT_CTUS after a clear in cycle %0d and a retirement in cycle %0d", clear_cycle,
                    event_cycle));
      end else begin
        expected = clear_cycle <= event_cycle + 1;
        axil_read(16'(hdr("FME_IRQ_STATUS")), value);
        check_value(value & 32'(hdr("FME_IRQ_CPL_ERROR")), expected ? 32'(hdr("FME_IRQ_CPL_ERROR")) :
                    32'h0, $sformatf("IRQ_STATUS bit 1 after a W1C in cycle %0d and a post in cycle %0d",
                                     clear_cycle, event_cycle));
      end
    end
    for (int offset = -1; offset <= 1; offset++) begin
      check(hits[kind].exists(offset), $sformatf("%s swept to offset %0d", names[kind], offset));
    end
    begin
      string offsets = "";
      foreach (hits[kind][offset]) offsets = {offsets, $sformatf(" %0d", offset)};
      $display("race: %s, clear at offsets%s from the pulse", names[kind], offsets);
    end
  end
  checks++;
  if (race_irq_errors != 0) begin
    errors++;
    $error("irq differed from IRQ_STATUS rule in %0d cycles", race_irq_errors);
  end
  axil_write(16'(hdr("FME_IRQ_STATUS")), 32'(hdr("FME_IRQ_MASK")));
  axil_write(16'(hdr("FME_IRQ_ENABLE")), 32'h0);
endtask

// A table write to a row the copy has not reached, timed so that its request reaches the
// context in the cycle the context would be checked for dispatch, with a read of another
// context right behind it. The context sits out that cycle, and neither access may take
// longer than the same pair with a write to a row the copy has passed.
bit save_watch = 1'b0;
longint unsigned save_request_cycle;
longint unsigned save_fire_cycle;
longint unsigned save_check_cycle;
bit save_met_check;

// dispatch eligibility of the copy context, leaving out a pending save
function automatic bit copy_context_checkable();
  return u_job.g_context[COPY_CTX].u_context.desc_valid_q &&
      (u_job.g_context[COPY_CTX].u_context.desc_status_q == STATUS_OK) &&
      !u_job.g_context[COPY_CTX].u_context.desc_epoch_error_q &&
      !u_job.g_context[COPY_CTX].u_context.abort_pending_q && reg_job_enable &&
      u_job.u_dispatch.slot_free_any && ((u_job.u_dispatch.inflight_q[COPY_CTX] == 2'd0) ||
      ((u_job.u_dispatch.inflight_q[COPY_CTX] == 2'd1) &&
      u_job.u_dispatch.last_started_q[COPY_CTX]));
endfunction

always @(posedge clk) begin
  if (save_watch) begin
    if (u_job.g_context[COPY_CTX].u_context.reg_ctx_req_valid_i &&
        u_job.g_context[COPY_CTX].u_context.req_table_write && save_request_cycle == 0) begin
      save_request_cycle = cycle_count;
    end
    if (u_job.g_context[COPY_CTX].u_context.save_fire) begin
      save_fire_cycle = cycle_count;
      save_met_check  = copy_context_checkable();
    end
    if (u_job.u_dispatch.sched_ctx_check_o[COPY_CTX] && save_check_cycle == 0) begin
      save_check_cycle = cycle_count;
    end
  end
end

task automatic save_trial(input int row, input int delay, output int write_cycles,
                          output int read_cycles, output int check_offset,
                          output int request_offset);
  descriptor_t d;
  logic [31:0] value;
  longint unsigned commit_done;
  longint unsigned base;
  longint unsigned w_cycle;
  longint unsigned b_cycle;
  int first;

  axil_read(ctx_reg(COPY_CTX, "FME_SUBMIT_EPOCH"), value);
  check((value & 32'(hdr("FME_SUBMIT_EPOCH_VALID"))) != 0, "copy context has an epoch to submit");
  d = copy_descriptor(int'((value & 32'(hdr("FME_SUBMIT_EPOCH_MASK"))) >> hdr(
                      "FME_SUBMIT_EPOCH_SHIFT")), 12, 0);

  // the first picture waits for its first start, the second is held behind it
  first = picture_cfg.size();
  start_gate[first] = 0;
  for (int k = 0; k < 2; k++) begin
    d.poc = 950 + first + k;
    d.out = OUT_COPY + 64'(d.poc) * 64'h1_0000;
    store_descriptor(RING2_BASE, copy_ring_index, d);
    copy_ring_index = (copy_ring_index + 1) % 64;
  end
  axil_write(ctx_reg(COPY_CTX, "FME_RING_TAIL"), 32'(copy_ring_index));
  wait_pictures(first + 1);
  repeat (40) @(negedge clk);
  check(u_job.g_context[COPY_CTX].u_context.desc_valid_q, "second picture held for dispatch");

  timed_write(ctx_reg(COPY_CTX, "FME_COMMIT"), 32'h1, commit_done);
  open_write_address(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_thr(row)));
  save_request_cycle = 0;
  save_fire_cycle = 0;
  save_check_cycle = 0;
  save_met_check = 1'b0;
  save_watch = 1'b1;
  base = cycle_count + 4;
  fork
    begin
      while (cycle_count < base) @(posedge clk);
      #1 start_gate.delete(first);
    end
    begin
      close_write_data(table_thr(row, 60), longint'(base) + longint'(delay), w_cycle);
      b_cycle = cycle_count;
    end
    begin
      while (cycle_count < longint'(base) + longint'(delay) + 1) @(negedge clk);
      timed_read(ctx_reg(0, "FME_CFG_TEMPORAL"), value, read_cycles);
    end
  join
  wait_pictures(first + 2);
  save_watch = 1'b0;
  write_cycles = int'(b_cycle - w_cycle);
  check_offset = int'(save_check_cycle) - int'(base);
  request_offset = int'(save_request_cycle) - int'(base) - delay;

  wait_completions(2);
  expect_completion(COPY_CTX, status_ok, 1, 950 + first, "picture ahead of the saving write");
  expect_completion(COPY_CTX, status_ok, 1, 951 + first, "picture checked around the saving write");
  wait_copy_done(COPY_CTX);
  expect_read(16'(fme_regs_ctx_base(COPY_CTX) + fme_regs_qp_thr(row)), table_thr(row, 60),
              $sformatf("row %0d written during the copy", row));
endtask

task automatic test_save_against_dispatch();
  int write_cycles;
  int read_cycles;
  int check_offset;
  int request_offset;
  int aligned;
  int reference_write[3];
  int reference_read[3];
  int hits = 0;

  // the first trial finds the cycles of the check and of the request's arrival
  save_trial(0, 20, write_cycles, read_cycles, check_offset, request_offset);
  aligned = check_offset - request_offset;
  $display("save: context checked %0d cycles after the release, a write request arrives %0d cycles after its data",
           check_offset, request_offset);
  for (int k = 0; k < 3; k++) begin
    save_trial(0, aligned + k - 1, reference_write[k], reference_read[k], check_offset,
               request_offset);
    check(save_fire_cycle == 0, "write to a copied row saves nothing");
    save_trial(51, aligned + k - 1, write_cycles, read_cycles, check_offset, request_offset);
    check(save_fire_cycle != 0, "write to row 51 saves it");
    if (save_met_check) begin
      hits++;
      check(save_check_cycle > save_fire_cycle, "context not checked in the cycle of its save");
    end
    $display("save: offset %0d, save %s the check, write %0d cycles (reference %0d), read behind it %0d (reference %0d)",
             k - 1, save_met_check ? "met" : "missed", write_cycles, reference_write[k],
             read_cycles, reference_read[k]);
    check(write_cycles == reference_write[k], "a saving write is answered as fast as any other");
    check(read_cycles == reference_read[k], "a read of another context behind a saving write is not delayed");
  end
  check(hits > 0, "a saving write met its context's dispatch check");
endtask
