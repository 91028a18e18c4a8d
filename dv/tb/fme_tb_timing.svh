  // reconfiguration cost and same-cycle requests

`ifdef FME_NETLIST
  // A netlist carries no bound checkers, so the timing hooks read a record of zeros there,
  // and no timing case runs on a netlist.
  struct {
    logic                          cover_alloc;
    int                            cover_alloc_ctx;
    int                            job_reg_cpl_count;
    logic                          job_reg_cpl_error;
    logic                          reg_job_cpl_pop;
    int                            hits_commit_at_dispatch_check;
    int                            hits_commit_at_last_ctu_retire;
    int                            hits_doorbell_during_abort;
    int                            hits_partial_strobe;
    int                            hits_pop_at_post;
    int                            hits_table_write_at_dispatch_read;
    int                            hits_w1c_with_event;
  } timing_cover_none = '{default: 0};
`define TIMING_COVER timing_cover_none
`else
`define TIMING_COVER dut.u_top.u_fme_cover_timing
`endif

  localparam int TIMING_TARGET_OWN = 64;
  localparam int TIMING_TARGET_OTHER = 0;
  localparam int TIMING_SOURCE_ID = 1;

  typedef struct {
    logic [15:0] offset;
    bit          per_context;
    logic [31:0] mask;
    logic [31:0] old_value;
    logic [31:0] new_value;
  } timing_register_t;

  // Port events are sampled at the falling edge. A task woken at a rising edge then
  // finds the cycle that just ended already counted, with no race between processes.
  longint unsigned timing_cycle = 0;
  longint unsigned timing_ctu_start[string];
  longint unsigned timing_record_acked[string];
  string           timing_source_burst[addr_t];
  string           timing_record_tail[addr_t];
  string           timing_descriptor_picture[addr_t];
  longint unsigned timing_descriptor_landed[string];
  addr_t           timing_descriptor_reads[$];
  addr_t           timing_aw_queue[1<<AXI_ID_W][$];
  longint unsigned timing_error_cycle = 0;
  longint unsigned timing_post_cycle = 0;
  longint unsigned timing_pop_cycle = 0;
  bit              timing_pop_q = 1'b0;
  int              timing_count_q = 0;
  bit              timing_debug = $test$plusargs("timing_debug");

  function automatic string timing_key(int ctx, longint poc, int ctu);
    return $sformatf("%0d:%0d:%0d", ctx, poc, ctu);
  endfunction

  always @(negedge clk) begin
    timing_cycle++;
    if (dut_in_reset) begin
      foreach (timing_aw_queue[id]) timing_aw_queue[id].delete();
      timing_descriptor_reads.delete();
      timing_pop_q = 1'b0;
      timing_count_q = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_W'(TIMING_SOURCE_ID) &&
          timing_source_burst.exists(m_axi_araddr)) begin
        string key;
        key = timing_source_burst[m_axi_araddr];
        if (!timing_ctu_start.exists(key)) begin
          timing_ctu_start[key] = timing_cycle;
          if (timing_debug) $display("timing: cycle %0d source read of CTU %s", timing_cycle, key);
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == '0) timing_descriptor_reads.push_back(m_axi_araddr);
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == '0 && m_axi_rlast && timing_descriptor_reads.size() > 0) begin
        addr_t address;
        address = timing_descriptor_reads.pop_front();
        if (timing_descriptor_picture.exists(address))
          timing_descriptor_landed[timing_descriptor_picture[address]] = timing_cycle;
      end
      if (m_axi_awvalid && m_axi_awready) timing_aw_queue[m_axi_awid].push_back(m_axi_awaddr);
      if (m_axi_bvalid && m_axi_bready && timing_aw_queue[m_axi_bid].size() > 0) begin
        addr_t address;
        address = timing_aw_queue[m_axi_bid].pop_front();
        if (timing_record_tail.exists(address)) timing_record_acked[timing_record_tail[address]] = timing_cycle;
      end

      // completion events at the job unit's outputs
      if (`TIMING_COVER.job_reg_cpl_error) timing_error_cycle = timing_cycle;
      if (int'(`TIMING_COVER.job_reg_cpl_count) != timing_count_q - int'(timing_pop_q && timing_count_q > 0))
        timing_post_cycle = timing_cycle - 1;
      if (`TIMING_COVER.reg_job_cpl_pop) timing_pop_cycle = timing_cycle;
      timing_pop_q = `TIMING_COVER.reg_job_cpl_pop;
      timing_count_q = int'(`TIMING_COVER.job_reg_cpl_count);
      if (timing_debug && `TIMING_COVER.cover_alloc)
        $display("timing: cycle %0d slot allocated to context %0d", timing_cycle, `TIMING_COVER.cover_alloc_ctx);
    end
  end

  // source bursts and the last record burst of every CTU of a submitted picture
  function automatic void timing_note_picture(int ctx, longint poc, addr_t descriptor, addr_t src, addr_t out,
                                              int ctus);
    timing_descriptor_picture[descriptor] = picture_key(ctx, poc);
    for (int ctu = 0; ctu < ctus; ctu++) begin
      addr_t record = out + RECORD_BYTES * addr_t'(ctu);
      for (int burst = 0; burst < 16; burst++)
        timing_source_burst[src + 8192 * addr_t'(ctu) + 512 * addr_t'(burst)] = timing_key(ctx, poc, ctu);
      if (expected.exists(record >> 5)) begin
        int leaves = int'(expected[record>>5][31:24]);
        timing_record_tail[record + 512 * addr_t'(leaves / 16)] = timing_key(ctx, poc, ctu);
      end
    end
  endfunction

  // register write whose W handshake falls in a chosen cycle, address sent ahead
  task automatic timing_write_open(logic [15:0] address);
    while (lite_busy) @(posedge clk);
    lite_busy = 1'b1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= address;
    s_axil_awprot <= '0;
    do @(posedge clk); while (!(s_axil_awvalid && s_axil_awready));
    s_axil_awvalid <= 1'b0;
  endtask

  task automatic timing_write_close(logic [31:0] data, logic [3:0] strobe, longint unsigned target,
                                    output longint unsigned w_cycle);
    while (timing_cycle + 1 < target) @(posedge clk);
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= strobe;
    do @(posedge clk); while (!(s_axil_wvalid && s_axil_wready));
    w_cycle = timing_cycle;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
    check(s_axil_bresp == 2'b00, $sformatf("register write response %0d", s_axil_bresp));
    s_axil_bready <= 1'b0;
    lite_busy = 1'b0;
  endtask

  // event cycle of a picture: 0 the source read of its last CTU, 1 the write response of
  // its last CTU's last record burst (its retirement), 2 the landing of its descriptor
  task automatic timing_wait_event(int ctx, longint poc, int kind, output longint unsigned event_cycle);
    /* verilator no_inline_task */
    string picture = picture_key(ctx, poc);
    string key = picture;
    event_cycle = 0;
    if (!pictures.exists(picture) || kind < 0 || kind > 2) begin
      check(1'b0, $sformatf("steered write names context %0d POC %0d event %0d, which cannot happen", ctx, poc, kind));
      return;
    end
    if (kind < 2) key = timing_key(ctx, poc, pictures[picture].ctus - 1);
    host_waiting++;
    while (!(kind == 0 ? timing_ctu_start.exists(key) : kind == 1 ? timing_record_acked.exists(key) :
             timing_descriptor_landed.exists(key))) begin
      @(posedge clk);
      if (host_abort) return;
    end
    host_waiting--;
    event_cycle = kind == 0 ? timing_ctu_start[key] : kind == 1 ? timing_record_acked[key] :
        timing_descriptor_landed[key];
  endtask

  function automatic int timing_hits(bit table_write, int kind);
    if (table_write) return `TIMING_COVER.hits_table_write_at_dispatch_read;
    return kind == 1 ? `TIMING_COVER.hits_commit_at_last_ctu_retire : `TIMING_COVER.hits_commit_at_dispatch_check;
  endfunction

  // commit, or a write of one table row, with its W handshake a set number of cycles after
  // a picture's event
  task automatic timing_steer(bit table_write, int ctx, longint poc, int offset, int kind, int qp,
                              int thr_homogeneous, int thr_flat);
    /* verilator no_inline_task */
    longint unsigned event_cycle;
    longint unsigned w_cycle;
    int hits_before = timing_hits(table_write, kind);
    string outcome;
    string what = "commit";
    string event_names[3] = '{"last source read", "last record response", "descriptor landing"};
    logic [31:0] status;
    int active = -1;
    if (!table_write) begin
      wait_copy_done(ctx, status);
      commit_active_epoch(ctx, status, active);
      if (host_abort) return;
    end
    timing_write_open(table_write ? context_register(ctx, CTX_QP_THR + 16'(8 * qp)) : context_register(ctx, CTX_COMMIT));
    timing_wait_event(ctx, poc, kind, event_cycle);
    if (host_abort) return;
    timing_write_close(table_write ? (32'(thr_flat) << 16) | 32'(thr_homogeneous & 16'hffff) : 32'h1, 4'hf,
                       event_cycle + longint'(offset), w_cycle);
    if (!table_write && config_valid(edit_config[ctx])) begin
      committed_config[ctx] = edit_config[ctx];
      note_commit(ctx, active);
    end
    idle(8);
    outcome = "missed";
    if (timing_hits(table_write, kind) > hits_before) outcome = "hit";
    if (table_write) what = "table write";
    $display("steer: %s of context %0d, W %0d cycles after the %s of POC %0d, cover %s",
             what, ctx, w_cycle - event_cycle, event_names[kind], poc, outcome);
  endtask

  // every byte lane alone and in pairs, read back against the byte rule
  task automatic timing_strobe_check(int ctx);
    timing_register_t registers[$];
    logic [3:0] strobes[10] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h5, 4'h6, 4'h9, 4'hA, 4'hC};
    logic [31:0] value;
    int failures = 0;
    registers.push_back('{REG_CTRL, 1'b0, 32'h0000_0001, 32'h0000_0001, 32'h0000_0000});
    registers.push_back('{REG_IRQ_ENABLE, 1'b0, 32'h0000_000F, 32'h0000_0005, 32'h0000_000A});
    registers.push_back('{CTX_RING_BASE_LO, 1'b1, 32'hFFFF_FFC0, 32'h1234_5640, 32'hEDCB_A980});
    registers.push_back('{CTX_RING_BASE_HI, 1'b1, 32'h0000_00FF, 32'h0000_0012, 32'h0000_00ED});
    registers.push_back('{CTX_RING_SIZE, 1'b1, 32'h0000_1FFF, 32'h0000_0101, 32'h0000_0A02});
    registers.push_back('{CTX_CFG_SIZE, 1'b1, 32'h0FFF_0FFF, 32'h0123_0456, 32'h0ABC_0DE8});
    registers.push_back('{CTX_CFG_SEARCH, 1'b1, 32'h037F_00FF, 32'h0115_0022, 32'h026A_00DD});
    registers.push_back('{CTX_CFG_TEMPORAL, 1'b1, 32'h0000_FFFF, 32'h0000_1234, 32'h0000_ABCD});
    registers.push_back('{CTX_QP_THR + 16'(8 * 17), 1'b1, 32'hFFFF_FFFF, 32'h1122_3344, 32'hAABB_CCDD});
    registers.push_back('{CTX_QP_LAMBDA + 16'(8 * 17), 1'b1, 32'h0000_FFFF, 32'h0000_5566, 32'h0000_99AA});
    foreach (registers[index]) begin
      timing_register_t entry = registers[index];
      logic [15:0] address = entry.per_context ? context_register(ctx, entry.offset) : entry.offset;
      foreach (strobes[strobe_index]) begin
        logic [3:0] strobe = strobes[strobe_index];
        logic [31:0] lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
        logic [31:0] wanted = ((entry.old_value & ~lanes) | (entry.new_value & lanes)) & entry.mask;
        lite_write(address, entry.old_value);
        lite_write(address, entry.new_value, strobe);
        lite_read(address, value);
        if ((value & entry.mask) != wanted) failures++;
        check((value & entry.mask) == wanted,
              $sformatf("register 0x%04h after a write of 0x%08h over 0x%08h with strobe 0x%0h reads 0x%08h, expected 0x%08h",
                        address, entry.new_value, entry.old_value, strobe, value & entry.mask, wanted));
      end
    end
    lite_write(REG_IRQ_ENABLE, use_irq ? 32'h1 : 32'h0);
    lite_write(REG_CTRL, 32'h1);
    $display("strobe: %0d registers, %0d strobes each, %0d read-backs wrong", registers.size(), 10, failures);
  endtask

  // a malformed descriptor (wrong context field), retired with DESC_ERROR
  function automatic void timing_bad_descriptor(int ctx, addr_t base, int index, longint poc);
    addr_t descriptor = base + 64 * addr_t'(index);
    timing_descriptor_picture[descriptor] = $sformatf("race:%0d", poc);
    write_bytes(descriptor, longint'((ctx + 1) & 7) | (longint'(30) << 8) | (longint'(poc) << 32), 8);
    for (int word = 1; word < 8; word++) write_bytes(descriptor + 8 * addr_t'(word), 0, 8);
  endfunction

  task automatic timing_ring(int ctx, addr_t base, int size);
    lite_write(context_register(ctx, CTX_RING_BASE_HI), 32'((base >> 32) & 8'hff));
    lite_write(context_register(ctx, CTX_RING_SIZE), 32'(size));
    lite_write(context_register(ctx, CTX_RING_BASE_LO), 32'(base));
  endtask

  task automatic timing_doorbell(int ctx, int tail, output longint unsigned w_cycle);
    timing_write_open(context_register(ctx, CTX_RING_TAIL));
    timing_write_close(32'(tail), 4'hf, 0, w_cycle);
  endtask

  task automatic timing_wait_landing(string key, output longint unsigned landing_cycle);
    /* verilator no_inline_task */
    longint unsigned start = timing_cycle;
    while (!timing_descriptor_landed.exists(key) && timing_cycle - start < 20000) @(posedge clk);
    check(timing_descriptor_landed.exists(key), $sformatf("descriptor %s landed", key));
    landing_cycle = timing_descriptor_landed.exists(key) ? timing_descriptor_landed[key] : timing_cycle;
  endtask

  task automatic timing_wait_count(int count);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      lite_read(REG_CPL_COUNT, value);
      if (int'(value[5:0]) < count) idle(4);
    end while (int'(value[5:0]) < count && cycle - start < 20000);
    check(int'(value[5:0]) >= count, $sformatf("completion queue holds %0d entries, expected %0d", value[5:0], count));
  endtask

  task automatic timing_pop_expect(int ctx, longint poc);
    logic [31:0] word;
    logic [31:0] value;
    lite_read(REG_CPL_WORD, word);
    lite_read(REG_CPL_POC, value);
    check(word[31] && int'(word[2:0]) == ctx && word[7:4] == 4'd3 && longint'(value) == poc,
          $sformatf("completion head 0x%08h POC %0d, expected context %0d POC %0d DESC_ERROR", word, value, ctx, poc));
    lite_write(REG_CPL_POP, 32'h1);
  endtask

  // W1C of IRQ_STATUS bit 1 swept around the error completion it clears
  task automatic timing_race_w1c(int ctx, addr_t base, int trials);
    int delay = 400;
    int latency = 0;
    int hits_before = `TIMING_COVER.hits_w1c_with_event;
    timing_ring(ctx, base, 16);
    for (int trial = 0; trial < trials; trial++) begin
      longint unsigned doorbell_cycle;
      longint unsigned w_cycle;
      longint unsigned error_cycle;
      longint unsigned landing_cycle;
      logic [31:0] status;
      bit wanted;
      longint poc = 1000 + trial;
      if (trial > 0) delay = latency + ((trial % 2) != 0 ? (trial - 1) / 2 : -(trial / 2));
      timing_bad_descriptor(ctx, base, trial % 16, poc);
      lite_write(REG_IRQ_STATUS, 32'h2);
      timing_error_cycle = 0;
      timing_doorbell(ctx, (trial + 1) % 16, doorbell_cycle);
      timing_write_open(REG_IRQ_STATUS);
      timing_wait_landing($sformatf("race:%0d", poc), landing_cycle);
      timing_write_close(32'h2, 4'hf, landing_cycle + longint'(delay), w_cycle);
      timing_wait_count(1);
      error_cycle = timing_error_cycle;
      check(error_cycle > landing_cycle, "error completion event seen at the job unit's outputs");
      if (trial == 0) latency = int'(error_cycle - landing_cycle);
      lite_read(REG_IRQ_STATUS, status);
      wanted = w_cycle + 1 <= error_cycle;
      check(status[1] == wanted,
            $sformatf("IRQ_STATUS bit 1 reads %0d after a W1C in cycle %0d and an error completion in cycle %0d",
                      status[1], w_cycle, error_cycle));
      timing_pop_expect(ctx, poc);
    end
    lite_write(REG_IRQ_STATUS, 32'h2);
    $display("race: W1C against error completions, %0d trials, cover %0d hits", trials,
             `TIMING_COVER.hits_w1c_with_event - hits_before);
  endtask

  // pop swept around a post, with one older entry queued, so both must take effect
  task automatic timing_race_pop(int ctx, addr_t base, int trials);
    int delay = 400;
    int latency = 0;
    int hits_before = `TIMING_COVER.hits_pop_at_post;
    timing_ring(ctx, base, 16);
    for (int trial = 0; trial < trials; trial++) begin
      longint unsigned doorbell_cycle;
      longint unsigned w_cycle;
      longint unsigned landing_cycle;
      logic [31:0] count;
      longint first_poc = 2000 + 2 * trial;
      if (trial > 0) delay = latency + ((trial % 2) != 0 ? (trial - 1) / 2 : -(trial / 2));
      timing_bad_descriptor(ctx, base, (2 * trial) % 16, first_poc);
      timing_bad_descriptor(ctx, base, (2 * trial + 1) % 16, first_poc + 1);
      timing_doorbell(ctx, (2 * trial + 1) % 16, doorbell_cycle);
      timing_wait_count(1);
      timing_post_cycle = 0;
      timing_doorbell(ctx, (2 * trial + 2) % 16, doorbell_cycle);
      timing_write_open(REG_CPL_POP);
      timing_wait_landing($sformatf("race:%0d", first_poc + 1), landing_cycle);
      timing_write_close(32'h1, 4'hf, landing_cycle + longint'(delay), w_cycle);
      while (timing_post_cycle == 0 && timing_cycle - landing_cycle < 20000) @(posedge clk);
      check(timing_post_cycle > landing_cycle, "completion post seen at the job unit's outputs");
      // the pop reaches the job unit some cycles after its W handshake
      if (trial == 0) latency = int'(timing_post_cycle - landing_cycle) - int'(timing_pop_cycle - w_cycle);
      idle(4);
      lite_read(REG_CPL_COUNT, count);
      if (timing_debug) $display("timing: trial %0d pop W in cycle %0d, post in cycle %0d", trial, w_cycle, timing_post_cycle);
      check(count[5:0] == 1, $sformatf("CPL_COUNT reads %0d after a pop in cycle %0d and a post in cycle %0d, expected 1",
                                       count[5:0], w_cycle, timing_post_cycle));
      if (count[5:0] == 1) timing_pop_expect(ctx, first_poc + 1);
      else while (count[5:0] > 0) begin
        lite_write(REG_CPL_POP, 32'h1);
        lite_read(REG_CPL_COUNT, count);
      end
    end
    $display("race: pops against posts, %0d trials, cover %0d hits", trials, `TIMING_COVER.hits_pop_at_post - hits_before);
  endtask

  // abort done with a doorbell kept, so no fence goes up on the pictures that follow
  task automatic timing_abort_kept(int ctx);
    logic [31:0] status;
    host_waiting++;
    do begin
      lite_read(context_register(ctx, CTX_STATUS), status);
      if (!status[1]) idle(8);
    end while (!status[1] && !host_abort);
    host_waiting--;
    check(!status[0], $sformatf("context %0d: abort pending still set with abort done", ctx));
    lite_write(context_register(ctx, CTX_STATUS), 32'h2);
    lite_write(REG_IRQ_STATUS, 32'h4);
    $display("abort: context %0d abort done at cycle %0d with a doorbell kept, cover %0d hits", ctx, cycle,
             `TIMING_COVER.hits_doorbell_during_abort);
  endtask

  function automatic bit timing_arity(string command, int count);
    case (command)
      "steer_commit": return count == 4;
      "steer_table": return count == 8;
      "strobe_check": return count == 1;
      "race_w1c", "race_pop": return count == 3;
      "abort_kept": return count == 1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic timing_run(string command, longint numbers[$]);
    if (numbers[0] < 0 || numbers[0] >= BUILD_CONTEXTS) begin
      check(1'b0, $sformatf("%s names context %0d, past the build", command, numbers[0]));
      return;
    end
    case (command)
      "steer_commit": timing_steer(1'b0, int'(numbers[0]), numbers[1], int'(numbers[2]), int'(numbers[3]), 0, 0, 0);
      "steer_table": timing_steer(1'b1, int'(numbers[0]), numbers[1], int'(numbers[2]), int'(numbers[3]),
                                  int'(numbers[4]), int'(numbers[5]), int'(numbers[6]));
      "strobe_check": timing_strobe_check(int'(numbers[0]));
      "race_w1c": timing_race_w1c(int'(numbers[0]), addr_t'(numbers[1]), int'(numbers[2]));
      "race_pop": timing_race_pop(int'(numbers[0]), addr_t'(numbers[1]), int'(numbers[2]));
      "abort_kept": timing_abort_kept(int'(numbers[0]));
      default: ;
    endcase
  endtask

  // reconfiguration cost against a run of the same case without the retune
  function automatic void timing_measure();
    string reference_path;
    string output_path;
    longint unsigned reference[string];
    string words[$];
    string line;
    int file;
    int ctx;
    longint poc;
    string first;
    string last;
    longint own;
    longint other = 0;
    int compared = 0;
    bit ok0;
    bit ok1;

    if ($value$plusargs("timing_out=%s", output_path)) begin
      file = $fopen(output_path, "w");
      check(file != 0, $sformatf("%s opens for writing", output_path));
      if (file != 0) begin
        foreach (timing_ctu_start[key]) $fdisplay(file, "%s %0d", key, timing_ctu_start[key]);
        $fclose(file);
      end
    end
    if (!$value$plusargs("timing_ref=%s", reference_path)) return;

    if (!info.exists("retune")) begin
      check(1'b0, "a reference run is given but the case names no retuned picture");
      return;
    end
    split_words(info["retune"], words);
    if (words.size() == 2) begin
      ctx = int'(parse_number(words[0], ok0));
      poc = parse_number(words[1], ok1);
    end
    if (words.size() != 2 || !ok0 || !ok1) begin
      check(1'b0, $sformatf("info.txt retune line cannot be parsed: %s", info["retune"]));
      return;
    end
    file = $fopen(reference_path, "r");
    check(file != 0, $sformatf("reference timing %s opens", reference_path));
    if (file == 0) return;
    while ($fgets(line, file) > 0) begin
      bit ok;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() == 2) reference[words[0]] = longint'(parse_number(words[1], ok));
      check(words.size() == 2 && ok, $sformatf("reference timing line cannot be parsed: %s", line));
    end
    $fclose(file);

    // own context: delay of the first CTU of the new epoch
    first = timing_key(ctx, poc, 0);
    last = timing_key(ctx, poc - 1, pictures.exists(picture_key(ctx, poc - 1)) ?
                      pictures[picture_key(ctx, poc - 1)].ctus - 1 : 0);
    if (!reference.exists(first) || !timing_ctu_start.exists(first) || !timing_ctu_start.exists(last) ||
        !reference.exists(last)) begin
      $display("measure: retune_own_cycles=unavailable");
      check(1'b0, $sformatf("source reads of CTU %s or %s missing from one of the two runs", last, first));
      return;
    end
    own = longint'(timing_ctu_start[first]) - longint'(reference[first]);
    $display("measure: retune_gap_cycles=%0d", longint'(timing_ctu_start[first]) - longint'(timing_ctu_start[last]));
    $display("measure: reference_gap_cycles=%0d", longint'(reference[first]) - longint'(reference[last]));
    $display("measure: retune_own_cycles=%0d", own);
    check(own <= TIMING_TARGET_OWN,
          $sformatf("the retune costs context %0d %0d cycles, the target is %0d", ctx, own, TIMING_TARGET_OWN));

    // other contexts: largest delay of a CTU started before the new epoch's first
    foreach (reference[key]) begin
      int key_ctx = int'(parse_number(key.substr(0, 0), ok0));
      if (key_ctx == ctx || reference[key] >= reference[first]) continue;
      compared++;
      if (!timing_ctu_start.exists(key)) begin
        check(1'b0, $sformatf("CTU %s started in the reference run only", key));
        continue;
      end
      if (longint'(timing_ctu_start[key]) - longint'(reference[key]) > other)
        other = longint'(timing_ctu_start[key]) - longint'(reference[key]);
    end
    $display("measure: retune_other_cycles=%0d", other);
    $display("measure: retune_other_ctus_compared=%0d", compared);
    check(compared > 0, "no CTU of another context started before the new epoch, so their cost cannot be measured");
    check(other <= TIMING_TARGET_OTHER,
          $sformatf("the retune delays other contexts by %0d cycles, the target is %0d", other, TIMING_TARGET_OTHER));
  endfunction

  function automatic void timing_report();
    string names[7] = '{"cov_commit_at_dispatch_check", "cov_commit_at_last_ctu_retire", "cov_doorbell_during_abort",
                        "cov_w1c_with_event", "cov_table_write_at_dispatch_read", "cov_pop_at_post",
                        "cov_partial_strobe"};
    int hits[7] = '{`TIMING_COVER.hits_commit_at_dispatch_check, `TIMING_COVER.hits_commit_at_last_ctu_retire,
                    `TIMING_COVER.hits_doorbell_during_abort, `TIMING_COVER.hits_w1c_with_event,
                    `TIMING_COVER.hits_table_write_at_dispatch_read, `TIMING_COVER.hits_pop_at_post,
                    `TIMING_COVER.hits_partial_strobe};
    string required;
    foreach (names[index]) $display("cover: %s hit %0d", names[index], hits[index]);
    if ($value$plusargs("require_cover=%s", required)) begin
      string words[$];
      for (int index = 0; index < required.len(); index++) if (required.getc(index) == ",") required.putc(index, " ");
      split_words(required, words);
      foreach (words[word_index]) begin
        bit known = 1'b0;
        foreach (names[index])
          if (names[index] == words[word_index]) begin
            known = 1'b1;
            check(hits[index] > 0, $sformatf("cover point %s was never hit", names[index]));
          end
        check(known, $sformatf("required cover point %s does not exist", words[word_index]));
      end
    end
    timing_measure();
  endfunction
