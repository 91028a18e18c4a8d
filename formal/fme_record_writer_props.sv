module fme_record_writer_props
  import fme_pkg::*;
#(
    parameter bit CHECK_BURSTS = 1'b1,
    parameter bit CHECK_BEATS  = 1'b1,
    parameter bit CHECK_ACKS   = 1'b1,
    parameter bit CHECK_NOTIFY = 1'b1,
    parameter bit CUT_RETIRE   = 1'b0,
    parameter bit LEMMAS       = 1'b1,
    parameter bit COVER_REACH  = 1'b0,
    parameter int LEAVES_MAX   = 64,
    parameter int SLOTS_USED   = SLOT_COUNT,
    parameter int INDEX_W      = CTU_INDEX_W,
    parameter int BURST_DEPTH  = 16,
    parameter int CTU_DEPTH    = 8,
    parameter int OPEN_W       = 7
) (
    input logic clk,

    // beat stream, one field at a time
    input logic                   dec_rw_beat_valid,
    input logic [     SLOT_W-1:0] beat_slot,
    input logic [CTU_INDEX_W-1:0] beat_index,
    input logic [            6:0] beat_leaves,
    input logic [            3:0] beat_data,

    // slot table, small values chosen in the reset cycle
    input logic [SLOT_COUNT-1:0][CTX_W-1:0]      slot_ctx,
    input logic [SLOT_COUNT-1:0][      1:0]      slot_poc,
    input logic [SLOT_COUNT-1:0][      2:0][1:0] slot_region,

    // memory and notify sides
    input logic                wr_aw_ready,
    input logic                wr_w_ready,
    input logic                wr_b_valid,
    input logic [AXI_ID_W-1:0] wr_b_id,
    input logic                wr_b_err,
    input logic                notify_ready,

    // tracked items, each chosen freely once
    input logic track_burst_i,
    input logic track_beat_i,
    input logic track_ctu_i
);

  localparam int BeatW = 7;
  localparam int OpenW = OPEN_W;
  localparam int BurstPtrW = $clog2(BURST_DEPTH);
  localparam int CtuPtrW = $clog2(CTU_DEPTH);
  localparam int SlotLsb = 1 + BurstPtrW;
  localparam int FirstBit = SlotLsb + SLOT_W;

  typedef enum logic [1:0] {
    PHASE_MFIELD,
    PHASE_DEC,
    PHASE_RECORD
  } phase_e;

  logic                        rst_n;
  logic                        dec_rw_beat_ready;
  wr_beat_t                    dec_rw_beat;
  logic                        wr_aw_valid;
  logic      [   AXI_ID_W-1:0] wr_aw_id;
  axi_addr_t                   wr_aw_addr;
  logic      [BURST_LEN_W-1:0] wr_aw_len;
  logic                        wr_w_valid;
  logic      [ AXI_DATA_W-1:0] wr_w_data;
  logic                        wr_w_last;
  logic                        rw_job_ctu_done_valid;
  logic      [     SLOT_W-1:0] rw_job_ctu_done_slot;
  logic                        rw_job_ctu_done_error;
  logic                        notify_valid;
  logic      [      CTX_W-1:0] notify_ctx;
  logic      [      POC_W-1:0] notify_poc;
  logic      [CTU_INDEX_W-1:0] notify_ctu;

  slot_t     [ SLOT_COUNT-1:0] cfg_q;
  slot_t     [ SLOT_COUNT-1:0] job_slot_cfg;

  // stream generator state
  phase_e                      phase_q;
  logic      [      BeatW-1:0] beat_q;
  logic      [      BeatW-1:0] leaves_q;
  logic      [     SLOT_W-1:0] slot_q;
  logic      [CTU_INDEX_W-1:0] index_q;
  logic                        port_fire;
  logic      [      BeatW-1:0] gen_leaves;
  logic      [     SLOT_W-1:0] gen_slot;
  logic      [CTU_INDEX_W-1:0] gen_index;
  logic                        gen_ctu_first;
  logic                        gen_burst_first;
  logic                        gen_burst_last;
  logic                        gen_ctu_last;
  logic      [BURST_LEN_W-1:0] gen_len;
  axi_addr_t                   gen_addr;

  // handshakes
  logic                        aw_fire;
  logic                        w_fire;
  logic                        notify_fire;
  logic                        ack_error;
  logic      [     SLOT_W-1:0] b_slot;

  // open counts seen at the ports
  logic      [      OpenW-1:0] bursts_open_q;
  logic      [      OpenW-1:0] beats_open_q;
  logic      [      OpenW-1:0] ctus_unacked_q;
  logic      [      OpenW-1:0] ctus_unnotified_q;
  logic      [      OpenW-1:0] good_unnotified_q;
  logic      [      OpenW-1:0] slot_unanswered_q     [SLOT_COUNT];
  logic      [      OpenW-1:0] slot_complete_q       [SLOT_COUNT];
  logic                        slot_failed_q         [SLOT_COUNT];

  // tracked burst
  logic                        burst_armed_q;
  logic                        burst_done_q;
  logic      [      OpenW-1:0] burst_ahead_q;
  logic      [   AXI_ID_W-1:0] burst_id_q;
  logic      [BURST_LEN_W-1:0] burst_len_q;
  axi_addr_t                   burst_addr_q;
  logic                        burst_start;

  // tracked beat
  logic                        beat_armed_q;
  logic                        beat_done_q;
  logic      [      OpenW-1:0] beat_ahead_q;
  logic      [            3:0] beat_data_q;
  logic                        beat_last_q;
  logic                        beat_start;

  // tracked CTU
  logic                        ctu_armed_q;
  logic                        ctu_done_q;
  logic                        ctu_start;
  logic                        ctu_in_q;
  logic                        ctu_acked_q;
  logic                        ctu_ack_error_q;
  logic      [      OpenW-1:0] ctu_pos_q;
  logic                        ctu_open_q;
  logic      [      OpenW-1:0] done_errors;
  logic      [      OpenW-1:0] done_errors_ahead;
  logic      [      OpenW-1:0] ctu_ends;
  logic      [      OpenW-1:0] ctu_bpos_q;
  logic      [      OpenW-1:0] ctu_pushed_q;
  logic      [      OpenW-1:0] ctu_left_q;
  logic                        burst_valid           [BURST_DEPTH];
  logic      [     SLOT_W-1:0] burst_slot            [BURST_DEPTH];
  logic      [  BurstPtrW-1:0] burst_seq             [BURST_DEPTH];
  logic                        burst_end             [BURST_DEPTH];
  logic      [      OpenW-1:0] burst_older_same      [BURST_DEPTH];
  logic                        burst_answered        [BURST_DEPTH];
  logic      [      OpenW-1:0] slot_entries          [SLOT_COUNT];
  logic      [      OpenW-1:0] ahead_unanswered;
  logic      [      OpenW-1:0] own_unanswered;
  logic      [      OpenW-1:0] ends_ahead;
  logic                        own_errors;
  logic                        own_slot_ok;
  logic                        own_end_ok;
  logic                        own_first_ok;
  logic                        ctu_err_q;
  logic      [     SLOT_W-1:0] ctu_slot_q;
  logic      [CTU_INDEX_W-1:0] ctu_index_q;
  logic      [      OpenW-1:0] ctu_ack_ahead_q;
  logic      [      OpenW-1:0] ctu_notify_ahead_q;
  logic      [      OpenW-1:0] ctu_b_before_q;
  logic      [      OpenW-1:0] ctu_b_own_q;
  logic                        ctu_is_beat;
  logic                        ctu_b_hit;
  logic      [      OpenW-1:0] open_pushed;
  logic      [      OpenW-1:0] burst_tail;
  logic      [      OpenW-1:0] head_retired_q;
  logic                        burst_runs_ok;
  logic                        ctu_mark_failed;
  logic                        mark_failed_q;

  // reset in the first cycle only
  logic                        reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  always_comb begin
    dec_rw_beat = '0;
    dec_rw_beat.tag.slot = gen_slot;
    dec_rw_beat.tag.index = gen_index;
    dec_rw_beat.kind = (phase_q == PHASE_MFIELD) ? BEAT_MFIELD :
        (phase_q == PHASE_DEC) ? BEAT_DEC : BEAT_RECORD;
    dec_rw_beat.last = (phase_q == PHASE_RECORD) && (beat_q == gen_leaves);
    dec_rw_beat.data[3:0] = beat_data;
    dec_rw_beat.data[24+:BeatW] = beat_leaves;
  end

  fme_record_writer #(
      .BURST_DEPTH(BURST_DEPTH),
      .CTU_DEPTH  (CTU_DEPTH)
  ) u_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_slot_cfg         (job_slot_cfg),
      .dec_rw_beat_valid    (dec_rw_beat_valid),
      .dec_rw_beat_ready    (dec_rw_beat_ready),
      .dec_rw_beat          (dec_rw_beat),
      .wr_aw_valid          (wr_aw_valid),
      .wr_aw_ready          (wr_aw_ready),
      .wr_aw_id             (wr_aw_id),
      .wr_aw_addr           (wr_aw_addr),
      .wr_aw_len            (wr_aw_len),
      .wr_w_valid           (wr_w_valid),
      .wr_w_ready           (wr_w_ready),
      .wr_w_data            (wr_w_data),
      .wr_w_last            (wr_w_last),
      .wr_b_valid           (wr_b_valid),
      .wr_b_id              (wr_b_id),
      .wr_b_err             (wr_b_err),
      .rw_job_ctu_done_valid(rw_job_ctu_done_valid),
      .rw_job_ctu_done_slot (rw_job_ctu_done_slot),
      .rw_job_ctu_done_error(rw_job_ctu_done_error),
      .notify_valid         (notify_valid),
      .notify_ready         (notify_ready),
      .notify_ctx           (notify_ctx),
      .notify_poc           (notify_poc),
      .notify_ctu           (notify_ctu)
  );

  // beat stream: 16 motion-field beats, 16 decimated-tile beats, then the header and one
  // beat a leaf
  assign port_fire = dec_rw_beat_valid && dec_rw_beat_ready;
  assign gen_ctu_first = (phase_q == PHASE_MFIELD) && (beat_q == '0);
  assign gen_slot = gen_ctu_first ? beat_slot : slot_q;
  assign gen_index = gen_ctu_first ? beat_index : index_q;
  assign gen_leaves = (phase_q == PHASE_RECORD && beat_q == '0) ? beat_leaves : leaves_q;
  assign gen_ctu_last = (phase_q == PHASE_RECORD) && (beat_q == gen_leaves);
  assign gen_burst_first = (beat_q[3:0] == '0);
  assign gen_burst_last = (beat_q[3:0] == 4'hf) || ((phase_q != PHASE_RECORD) ? 1'b0 :
      gen_ctu_last);

  always_comb begin
    gen_len  = 4'hf;
    gen_addr = '0;
    unique case (phase_q)
      PHASE_MFIELD: gen_addr = job_slot_cfg[gen_slot].mfield_addr + AXI_ADDR_W'({gen_index, 9'd0});
      PHASE_DEC: gen_addr = job_slot_cfg[gen_slot].dec_addr + AXI_ADDR_W'({gen_index, 9'd0});
      default: begin
        gen_addr = job_slot_cfg[gen_slot].record_addr + AXI_ADDR_W'({gen_index, 11'd0}) +
            AXI_ADDR_W'({gen_index, 9'd0}) + AXI_ADDR_W'({beat_q, 5'd0});
        if (gen_leaves - beat_q < BeatW'(16)) begin
          gen_len = BURST_LEN_W'(gen_leaves - beat_q);
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_MFIELD;
      beat_q  <= '0;
      slot_q  <= '0;
      index_q <= '0;
    end else if (port_fire) begin
      slot_q   <= gen_slot;
      index_q  <= gen_index;
      leaves_q <= gen_leaves;
      beat_q   <= beat_q + 1'b1;
      if (phase_q != PHASE_RECORD && beat_q == BeatW'(15)) begin
        phase_q <= (phase_q == PHASE_MFIELD) ? PHASE_DEC : PHASE_RECORD;
        beat_q  <= '0;
      end else if (gen_ctu_last) begin
        phase_q <= PHASE_MFIELD;
        beat_q  <= '0;
      end
    end
  end

  // environment
  assign aw_fire = wr_aw_valid && wr_aw_ready;
  assign w_fire = wr_w_valid && wr_w_ready;
  assign notify_fire = notify_valid && notify_ready;
  assign ack_error = rw_job_ctu_done_valid && rw_job_ctu_done_error;
  assign b_slot = wr_b_id[SLOT_W-1:0];

  // Regions are 512-byte aligned, and their bases sit below 2 KB here.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        cfg_q[s]             <= '0;
        cfg_q[s].ctx         <= slot_ctx[s];
        cfg_q[s].poc         <= POC_W'(slot_poc[s]);
        cfg_q[s].mfield_addr <= AXI_ADDR_W'({slot_region[s][0], 9'd0});
        cfg_q[s].dec_addr    <= AXI_ADDR_W'({slot_region[s][1], 9'd0});
        cfg_q[s].record_addr <= AXI_ADDR_W'({slot_region[s][2], 9'd0});
      end
    end
  end

  assign job_slot_cfg = cfg_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      assume (!dec_rw_beat_valid);
      assume (!wr_b_valid);
    end else begin
      assume (32'(beat_slot) < SLOTS_USED);
      assume (32'(beat_index) < (1 << INDEX_W));
      if (phase_q == PHASE_RECORD && beat_q == '0) begin
        assume (beat_leaves != '0 && beat_leaves <= BeatW'(LEAVES_MAX));
      end
      // With the retirement cut free, a burst still retires only from the head.
      if (CUT_RETIRE) begin
        assume (!u_writer.burst_retire || u_writer.burst_head_valid);
      end
      // A write response comes only for a burst of its slot whose last beat was taken
      // at the input. This allows more than the memory can do, which leaves the proof
      // stronger.
      if (wr_b_valid) begin
        assume (wr_b_id[AXI_ID_W-1:SLOT_W] == '0);
        assume (slot_complete_q[b_slot] != '0);
      end
    end
  end

  // open counts
  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_open_q     <= '0;
      beats_open_q      <= '0;
      ctus_unacked_q    <= '0;
      ctus_unnotified_q <= '0;
      good_unnotified_q <= '0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        slot_unanswered_q[s] <= '0;
        slot_complete_q[s]   <= '0;
      end
    end else begin
      bursts_open_q <= bursts_open_q + OpenW'(port_fire && gen_burst_first) - OpenW'(aw_fire);
      beats_open_q <= beats_open_q + OpenW'(port_fire) - OpenW'(w_fire);
      ctus_unacked_q <= ctus_unacked_q + OpenW'(port_fire && gen_ctu_first) -
          OpenW'(rw_job_ctu_done_valid);
      ctus_unnotified_q <= ctus_unnotified_q + OpenW'(port_fire && gen_ctu_first) -
          OpenW'(notify_fire) - OpenW'(ack_error);
      good_unnotified_q <= good_unnotified_q + OpenW'(rw_job_ctu_done_valid && !ack_error) -
          OpenW'(notify_fire);
      for (int s = 0; s < SLOT_COUNT; s++) begin
        slot_unanswered_q[s] <= slot_unanswered_q[s] +
            OpenW'(port_fire && gen_burst_first && gen_slot == SLOT_W'(s)) -
            OpenW'(wr_b_valid && b_slot == SLOT_W'(s));
        slot_complete_q[s] <= slot_complete_q[s] +
            OpenW'(port_fire && gen_burst_last && gen_slot == SLOT_W'(s)) -
            OpenW'(wr_b_valid && b_slot == SLOT_W'(s));
      end
    end
  end

  // The last acknowledgement of each slot. An acknowledgement after an error of its slot
  // carries an error too, unless it is CTU 0 of the slot's next picture.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        slot_failed_q[s] <= 1'b0;
      end
    end else if (rw_job_ctu_done_valid) begin
      slot_failed_q[rw_job_ctu_done_slot] <= rw_job_ctu_done_error;
    end
  end

  // tracked burst, from its first beat at the input to its address at the output
  assign burst_start = track_burst_i && port_fire && gen_burst_first && !burst_armed_q &&
      !burst_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_armed_q <= 1'b0;
      burst_done_q  <= 1'b0;
      burst_ahead_q <= '0;
    end else if (burst_start) begin
      burst_armed_q <= 1'b1;
      burst_ahead_q <= bursts_open_q - OpenW'(aw_fire);
      burst_id_q    <= AXI_ID_W'(gen_slot);
      burst_len_q   <= gen_len;
      burst_addr_q  <= gen_addr;
    end else if (burst_armed_q && aw_fire) begin
      if (burst_ahead_q == '0) begin
        burst_armed_q <= 1'b0;
        burst_done_q  <= 1'b1;
      end else begin
        burst_ahead_q <= burst_ahead_q - 1'b1;
      end
    end
  end

  // tracked beat, from the input to the W channel
  assign beat_start = track_beat_i && port_fire && !beat_armed_q && !beat_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_armed_q <= 1'b0;
      beat_done_q  <= 1'b0;
      beat_ahead_q <= '0;
    end else if (beat_start) begin
      beat_armed_q <= 1'b1;
      beat_ahead_q <= beats_open_q - OpenW'(w_fire);
      beat_data_q  <= beat_data;
      beat_last_q  <= gen_burst_last;
    end else if (beat_armed_q && w_fire) begin
      if (beat_ahead_q == '0) begin
        beat_armed_q <= 1'b0;
        beat_done_q  <= 1'b1;
      end else begin
        beat_ahead_q <= beat_ahead_q - 1'b1;
      end
    end
  end

  // Tracked CTU. Responses of its slot first answer the bursts taken before it, then its
  // own, because the bursts of one slot respond in order.
  assign ctu_start   = track_ctu_i && port_fire && gen_ctu_first && !ctu_armed_q && !ctu_done_q;
  assign ctu_is_beat = notify_fire && (ctu_notify_ahead_q == '0);
  assign ctu_b_hit   = wr_b_valid && (b_slot == ctu_slot_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_armed_q        <= 1'b0;
      ctu_done_q         <= 1'b0;
      ctu_in_q           <= 1'b0;
      ctu_acked_q        <= 1'b0;
      ctu_err_q          <= 1'b0;
      ctu_ack_ahead_q    <= '0;
      ctu_notify_ahead_q <= '0;
      ctu_b_before_q     <= '0;
      ctu_b_own_q        <= '0;
    end else if (ctu_start) begin
      ctu_armed_q        <= 1'b1;
      ctu_in_q           <= 1'b0;
      ctu_acked_q        <= 1'b0;
      ctu_err_q          <= 1'b0;
      ctu_slot_q         <= gen_slot;
      ctu_index_q        <= gen_index;
      ctu_ack_ahead_q    <= ctus_unacked_q - OpenW'(rw_job_ctu_done_valid);
      ctu_notify_ahead_q <= ctus_unnotified_q - OpenW'(notify_fire) - OpenW'(ack_error);
      ctu_b_before_q     <= slot_unanswered_q[gen_slot] - OpenW'(wr_b_valid && b_slot == gen_slot);
      ctu_b_own_q        <= 1;
    end else if (ctu_armed_q) begin
      if (port_fire && !ctu_in_q && gen_burst_first) begin
        ctu_b_own_q <= ctu_b_own_q + 1'b1 - OpenW'(ctu_b_hit && ctu_b_before_q == '0 && ctu_b_own_q != '0);
      end else if (ctu_b_hit && ctu_b_before_q == '0 && ctu_b_own_q != '0) begin
        ctu_b_own_q <= ctu_b_own_q - 1'b1;
      end
      if (ctu_b_hit && ctu_b_before_q != '0) begin
        ctu_b_before_q <= ctu_b_before_q - 1'b1;
      end
      if (ctu_b_hit && ctu_b_before_q == '0 && ctu_b_own_q != '0 && wr_b_err) begin
        ctu_err_q <= 1'b1;
      end
      if (port_fire && gen_ctu_last) begin
        ctu_in_q <= 1'b1;
      end
      if (rw_job_ctu_done_valid) begin
        if (ctu_ack_ahead_q == '0 && !ctu_acked_q) begin
          ctu_acked_q     <= 1'b1;
          ctu_ack_error_q <= rw_job_ctu_done_error;
        end else if (!ctu_acked_q) begin
          ctu_ack_ahead_q <= ctu_ack_ahead_q - 1'b1;
        end
      end
      // an error acknowledgement ahead and a beat can meet in one cycle
      ctu_notify_ahead_q <= ctu_notify_ahead_q -
          OpenW'(rw_job_ctu_done_valid && ack_error && ctu_ack_ahead_q != '0 && !ctu_acked_q) -
          OpenW'(notify_fire && !ctu_is_beat);
      // an acknowledged CTU with an error is dropped, and the beat ends the others
      if (ctu_is_beat || (rw_job_ctu_done_valid && ctu_ack_ahead_q == '0 && !ctu_acked_q &&
                          ack_error)) begin
        ctu_armed_q <= 1'b0;
        ctu_done_q  <= 1'b1;
      end
    end
  end

  // Reach cover: a CTU failed by its slot's mark alone, then a CTU of the slot's next
  // picture acknowledged without an error. The stream is pinned so that the cover is found
  // fast, and any trace of it is a trace of the acks task.
  assign ctu_mark_failed = ctu_armed_q && !ctu_acked_q && rw_job_ctu_done_valid &&
      ctu_ack_ahead_q == '0 && rw_job_ctu_done_error && !ctu_err_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_failed_q <= 1'b0;
    end else if (ctu_mark_failed) begin
      mark_failed_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && COVER_REACH) begin
      assume (dec_rw_beat_valid && notify_ready);
      assume (u_writer.aw_fifo_ready && u_writer.w_fifo_ready);
      assume (wr_b_valid == (slot_complete_q[0] != '0) && wr_b_id == '0);
      cover (mark_failed_q && rw_job_ctu_done_valid && rw_job_ctu_done_slot == ctu_slot_q &&
             !rw_job_ctu_done_error);
    end
  end

  // Helpers of the notify lemmas: the tracked CTU's place in the notify queue, a CTU
  // whose last burst is not yet planned, and counts over the queues.
  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_pos_q  <= '0;
      ctu_open_q <= 1'b0;
    end else begin
      if (ctu_start) begin
        ctu_pos_q <= OpenW'(u_writer.ctu_fifo_count) - OpenW'(u_writer.ctu_pop);
      end else if (ctu_armed_q && u_writer.ctu_pop && ctu_pos_q != '0) begin
        ctu_pos_q <= ctu_pos_q - 1'b1;
      end
      if (port_fire && gen_ctu_first) begin
        ctu_open_q <= 1'b1;
      end else if (port_fire && gen_burst_first && phase_q == PHASE_RECORD &&
                   gen_leaves - beat_q < BeatW'(16)) begin
        ctu_open_q <= 1'b0;
      end
    end
  end

  // Tracked CTU's entries in the burst queue: those ahead of it, those it pushed, and
  // those still held.
  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_bpos_q   <= '0;
      ctu_pushed_q <= '0;
      ctu_left_q   <= '0;
    end else if (ctu_start) begin
      ctu_bpos_q   <= OpenW'(u_writer.u_burst_fifo.fifo_count_q) - OpenW'(u_writer.burst_retire);
      ctu_pushed_q <= 1;
      ctu_left_q   <= 1;
    end else if (ctu_armed_q) begin
      ctu_pushed_q <= ctu_pushed_q + OpenW'(port_fire && !ctu_in_q && gen_burst_first);
      ctu_left_q <= ctu_left_q + OpenW'(port_fire && !ctu_in_q && gen_burst_first) -
          OpenW'(u_writer.burst_retire && ctu_bpos_q == '0 && ctu_left_q != '0);
      if (u_writer.burst_retire && ctu_bpos_q != '0) begin
        ctu_bpos_q <= ctu_bpos_q - 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      slot_entries[s] = '0;
    end
    for (int i = 0; i < BURST_DEPTH; i++) begin
      logic [FirstBit:0] entry;
      entry = u_writer.u_burst_fifo.fifo_entry_q[BurstPtrW'(u_writer.u_burst_fifo.fifo_read_ptr_q +
                                                           BurstPtrW'(i))];
      burst_valid[i] = i < 32'(u_writer.u_burst_fifo.fifo_count_q);
      burst_slot[i] = entry[SlotLsb+:SLOT_W];
      burst_seq[i] = entry[1+:BurstPtrW];
      burst_end[i] = entry[0];
      burst_older_same[i] = slot_entries[entry[SlotLsb+:SLOT_W]];
      if (burst_valid[i]) begin
        slot_entries[entry[SlotLsb+:SLOT_W]] = slot_entries[entry[SlotLsb+:SLOT_W]] + 1'b1;
      end
    end
    ahead_unanswered = '0;
    own_unanswered = '0;
    ends_ahead = '0;
    own_errors = 1'b0;
    own_slot_ok = 1'b1;
    own_end_ok = 1'b1;
    own_first_ok = 1'b1;
    for (int i = 0; i < BURST_DEPTH; i++) begin
      burst_answered[i] = burst_older_same[i] <
          slot_entries[burst_slot[i]] - slot_unanswered_q[burst_slot[i]];
      if (burst_valid[i] && i < 32'(ctu_bpos_q)) begin
        if (burst_slot[i] == ctu_slot_q && !burst_answered[i]) begin
          ahead_unanswered = ahead_unanswered + 1'b1;
        end
        if (burst_end[i]) begin
          ends_ahead = ends_ahead + 1'b1;
        end
      end
      if (burst_valid[i] && i >= 32'(ctu_bpos_q) && i < 32'(ctu_bpos_q) + 32'(ctu_left_q)) begin
        if (!burst_answered[i]) begin
          own_unanswered = own_unanswered + 1'b1;
        end else if (u_writer.response_err_q[burst_slot[i]][burst_seq[i]]) begin
          own_errors = 1'b1;
        end
        if (burst_slot[i] != ctu_slot_q) begin
          own_slot_ok = 1'b0;
        end
        if (u_writer.u_burst_fifo.fifo_entry_q[BurstPtrW'(u_writer.u_burst_fifo.fifo_read_ptr_q +
                                                          BurstPtrW'(i))][FirstBit] !=
            (ctu_index_q == '0)) begin
          own_first_ok = 1'b0;
        end
        if (burst_end[i] != ((ctu_in_q || !ctu_open_q) &&
                             i == 32'(ctu_bpos_q) + 32'(ctu_left_q) - 1)) begin
          own_end_ok = 1'b0;
        end
      end
    end
  end

  // Bursts of the open CTU, trailing entries of the burst queue that end no CTU, and
  // bursts of the head CTU already retired.
  always_comb begin
    if (!ctu_open_q) begin
      open_pushed = '0;
    end else if (phase_q == PHASE_MFIELD) begin
      open_pushed = 1;
    end else if (phase_q == PHASE_DEC) begin
      open_pushed = 1 + OpenW'(beat_q != '0);
    end else begin
      open_pushed = 2 + ((beat_q == '0) ? '0 : OpenW'((beat_q - 1'b1) >> 4) + 1'b1);
    end
  end

  always_comb begin
    logic trailing;
    burst_tail = '0;
    trailing = 1'b1;
    for (int i = BURST_DEPTH - 1; i >= 0; i--) begin
      if (burst_valid[i] && trailing) begin
        if (burst_end[i]) begin
          trailing = 1'b0;
        end else begin
          burst_tail = burst_tail + 1'b1;
        end
      end
    end
  end

  // every CTU in the queue has from three bursts to the most its leaves allow
  always_comb begin
    logic [OpenW-1:0] run;
    burst_runs_ok = 1'b1;
    run = head_retired_q;
    for (int i = 0; i < BURST_DEPTH; i++) begin
      if (burst_valid[i]) begin
        run = run + 1'b1;
        if (burst_end[i]) begin
          if (run < OpenW'(3) || run > OpenW'(2 + (LEAVES_MAX + 16) / 16)) begin
            burst_runs_ok = 1'b0;
          end
          run = '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_retired_q <= '0;
    end else if (u_writer.burst_retire) begin
      head_retired_q <= u_writer.burst_head.ctu_end ? '0 : head_retired_q + 1'b1;
    end
  end

  always_comb begin
    done_errors = '0;
    done_errors_ahead = '0;
    for (int i = 0; i < CTU_DEPTH; i++) begin
      if (i < 32'(u_writer.u_done_fifo.fifo_count_q)) begin
        if (u_writer.u_done_fifo.fifo_entry_q[CtuPtrW'(u_writer.u_done_fifo.fifo_read_ptr_q +
                                                      CtuPtrW'(i))]) begin
          done_errors = done_errors + 1'b1;
          if (i < 32'(ctu_pos_q)) begin
            done_errors_ahead = done_errors_ahead + 1'b1;
          end
        end
      end
    end
    ctu_ends = '0;
    for (int i = 0; i < BURST_DEPTH; i++) begin
      if (i < 32'(u_writer.u_burst_fifo.fifo_count_q)) begin
        if (u_writer.u_burst_fifo.fifo_entry_q[BurstPtrW'(u_writer.u_burst_fifo.fifo_read_ptr_q +
                                                          BurstPtrW'(i))][0]) begin
          ctu_ends = ctu_ends + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Lemmas for the induction on the generator's position. They and the lemmas below
      // name the writer's registers, so they change with it. Bounded runs leave them out.
      if (LEMMAS) begin
        assert (phase_q == PHASE_MFIELD || phase_q == PHASE_DEC || phase_q == PHASE_RECORD);
        assert (u_writer.in_beat_count_q == beat_q);
        assert (32'(slot_q) < SLOTS_USED && 32'(index_q) < (1 << INDEX_W));
        if (phase_q == PHASE_RECORD && beat_q != '0) begin
          assert (u_writer.in_record_leaves_q == leaves_q);
        end
        if (phase_q != PHASE_RECORD) begin
          assert (beat_q <= BeatW'(15));
        end else begin
          assert (beat_q == '0 || (leaves_q != '0 && leaves_q <= BeatW'(LEAVES_MAX) &&
                             beat_q <= leaves_q));
        end
      end

      if (CHECK_BURSTS) begin
        // every burst leaves once, in order, with its own address and length
        if (aw_fire) begin
          assert (bursts_open_q != '0);
        end
        if (burst_armed_q) begin
          assert (burst_ahead_q < bursts_open_q);
        end
        if (burst_armed_q && aw_fire && burst_ahead_q == '0) begin
          assert (wr_aw_id == burst_id_q);
          assert (wr_aw_len == burst_len_q);
          assert (wr_aw_addr == burst_addr_q);
        end

        // lemmas on the AW queue and the plan register
        assert (32'(bursts_open_q) == 32'(u_writer.plan_valid_q && u_writer.plan_aw_q) +
                32'(u_writer.aw_fifo_count));
        assert (u_writer.u_aw_fifo.fifo_count_q <= 2'd2);
        assert (u_writer.u_aw_fifo.fifo_write_ptr_q ==
                u_writer.u_aw_fifo.fifo_read_ptr_q + u_writer.u_aw_fifo.fifo_count_q[0]);
        if (burst_armed_q) begin
          if (32'(burst_ahead_q) == 32'(u_writer.aw_fifo_count)) begin
            assert (u_writer.plan_valid_q && u_writer.plan_aw_q);
            assert (u_writer.plan_aw_cmd == {burst_id_q, burst_addr_q, burst_len_q});
          end else begin
            assert (u_writer.u_aw_fifo.fifo_entry_q[u_writer.u_aw_fifo.fifo_read_ptr_q +
                                                    burst_ahead_q[0]] ==
                    {burst_id_q, burst_addr_q, burst_len_q});
          end
        end
      end

      if (CHECK_BEATS) begin
        // every beat leaves once, in order, with last on the final beat of its burst
        if (w_fire) begin
          assert (beats_open_q != '0);
        end
        if (beat_armed_q) begin
          assert (beat_ahead_q < beats_open_q);
        end
        if (beat_armed_q && w_fire && beat_ahead_q == '0) begin
          assert (wr_w_data[3:0] == beat_data_q);
          assert (wr_w_last == beat_last_q);
        end

        // lemmas on the W queue and the plan register
        assert (32'(beats_open_q) == 32'(u_writer.plan_valid_q) + 32'(u_writer.w_fifo_count));
        assert (u_writer.u_w_fifo.fifo_count_q <= 3'd4);
        assert (u_writer.u_w_fifo.fifo_write_ptr_q ==
                u_writer.u_w_fifo.fifo_read_ptr_q + u_writer.u_w_fifo.fifo_count_q[1:0]);
        if (beat_armed_q) begin
          if (32'(beat_ahead_q) == 32'(u_writer.w_fifo_count)) begin
            assert (u_writer.plan_valid_q);
            assert (u_writer.plan_w_q.data[3:0] == beat_data_q);
            assert (u_writer.plan_w_q.last == beat_last_q);
          end else begin
            assert (u_writer.u_w_fifo.fifo_entry_q[u_writer.u_w_fifo.fifo_read_ptr_q +
                                                   beat_ahead_q[1:0]][4:1] == beat_data_q);
            assert (u_writer.u_w_fifo.fifo_entry_q[u_writer.u_w_fifo.fifo_read_ptr_q +
                                                   beat_ahead_q[1:0]][0] == beat_last_q);
          end
        end
      end

      if (CHECK_ACKS) begin
        // acknowledgements in CTU order, each after every response of the CTU
        if (rw_job_ctu_done_valid) begin
          assert (ctus_unacked_q != '0);
        end
        if (ctu_armed_q && !ctu_acked_q) begin
          assert (ctu_ack_ahead_q < ctus_unacked_q);
        end
        if (ctu_armed_q && !ctu_acked_q && rw_job_ctu_done_valid && ctu_ack_ahead_q == '0) begin
          assert (rw_job_ctu_done_slot == ctu_slot_q);
          assert (ctu_in_q && ctu_b_before_q == '0 && ctu_b_own_q == '0);
          assert (rw_job_ctu_done_error ==
                  (ctu_err_q || (slot_failed_q[ctu_slot_q] && ctu_index_q != '0)));
        end
      end

      if (CHECK_ACKS && LEMMAS) begin
        // lemmas on the burst queue, the response bits and the failed marks
        for (int slot = 0; slot < SLOT_COUNT; slot++) begin
          assert (u_writer.slot_failed_q[slot] ==
                  ((rw_job_ctu_done_valid && rw_job_ctu_done_slot == SLOT_W'(slot)) ?
                   rw_job_ctu_done_error : slot_failed_q[slot]));
          assert (slot_unanswered_q[slot] <= slot_entries[slot]);
          if (slot >= SLOTS_USED) begin
            assert (slot_unanswered_q[slot] == '0 && slot_entries[slot] == '0);
            assert (u_writer.response_done_q[slot] == '0);
          end
          assert (32'(slot_complete_q[slot]) + 32'((beat_q[3:0] != '0) && slot_q == SLOT_W'(slot) &&
                                                  !(phase_q == PHASE_MFIELD && beat_q == '0)) ==
                  32'(slot_unanswered_q[slot]));
          assert (u_writer.response_seq_q[slot] ==
                  u_writer.issue_seq_q[slot] - BurstPtrW'(slot_unanswered_q[slot]));
          assert (32'($countones(
              u_writer.response_done_q[slot]
          )) == 32'(slot_entries[slot]) - 32'(slot_unanswered_q[slot]));
        end
        for (int i = 0; i < BURST_DEPTH; i++) begin
          if (burst_valid[i]) begin
            assert (burst_seq[i] == u_writer.issue_seq_q[burst_slot[i]] -
                    BurstPtrW'(slot_entries[burst_slot[i]] - burst_older_same[i]));
            assert (u_writer.response_done_q[burst_slot[i]][burst_seq[i]] == burst_answered[i]);
          end
        end
        // the open CTU's bursts trail the queue, behind the last CTU end
        if (ctu_ends == '0) begin
          assert (32'(u_writer.u_burst_fifo.fifo_count_q) + 32'(head_retired_q) ==
                  32'(open_pushed));
        end else begin
          assert (burst_tail == open_pushed);
        end
        if (u_writer.ctu_err_q) begin
          assert (head_retired_q != '0);
        end
        assert (head_retired_q < OpenW'(2 + (LEAVES_MAX + 16) / 16));
        assert (burst_runs_ok);
        if (ctu_armed_q && !ctu_acked_q) begin
          assert (32'(ctu_bpos_q) + 32'(ctu_left_q) <= 32'(u_writer.u_burst_fifo.fifo_count_q));
          assert (ctu_left_q <= ctu_pushed_q && ctu_pushed_q <= OpenW'(2 + (LEAVES_MAX + 16) / 16));
          assert (ctu_left_q != '0 || (ctu_open_q && !ctu_in_q) ||
                  (rw_job_ctu_done_valid && ctu_ack_ahead_q == '0));
          assert (own_slot_ok && own_end_ok && own_first_ok);
          if (!ctu_in_q) begin
            assert (slot_q == ctu_slot_q && index_q == ctu_index_q);
            assert (32'(ctu_bpos_q) + 32'(ctu_left_q) == 32'(u_writer.u_burst_fifo.fifo_count_q));
            assert (!(phase_q == PHASE_MFIELD && beat_q == '0));
            assert (32'(ctu_pushed_q) == ((phase_q == PHASE_MFIELD) ? 1 :
                    (phase_q == PHASE_DEC) ? 1 + 32'(beat_q != '0) :
                    2 + ((beat_q == '0) ? 0 : 32'((beat_q - 1'b1) >> 4) + 1)));
          end
          if (ctu_in_q) begin
            assert (ctu_pushed_q >= OpenW'(3));
          end
          assert (32'(slot_unanswered_q[ctu_slot_q]) >= 32'(ctu_b_before_q) + 32'(ctu_b_own_q));
          assert (32'(ctu_slot_q) < SLOTS_USED);
          if (ctu_bpos_q != '0) begin
            assert (burst_end[ctu_bpos_q-1'b1]);
          end else if (ctu_left_q == ctu_pushed_q) begin
            assert (!u_writer.ctu_err_q);
          end
          assert (ctu_b_before_q == ahead_unanswered);
          assert (ctu_b_own_q == own_unanswered);
          assert (ctu_ack_ahead_q == ends_ahead + OpenW'(rw_job_ctu_done_valid &&
                                                         !(ctu_left_q == '0 &&
                                                           (ctu_in_q || !ctu_open_q))));
          if (!(ctu_left_q == '0 && (ctu_in_q || !ctu_open_q))) begin
            assert (ctu_err_q == (own_errors || (ctu_left_q != ctu_pushed_q && u_writer.ctu_err_q)));
          end
          if (ctu_left_q != ctu_pushed_q) begin
            assert (ctu_bpos_q == '0);
          end
          if (!ctu_in_q) begin
            assert (ctu_left_q == ctu_pushed_q || ctu_bpos_q == '0);
          end
        end
      end

      if (CHECK_NOTIFY) begin
        // notify beats in CTU order, only for CTUs acknowledged without an error
        if (notify_fire) begin
          assert (good_unnotified_q != '0);
          assert (ctus_unnotified_q != '0);
        end
        if (ctu_armed_q) begin
          assert (ctu_notify_ahead_q < ctus_unnotified_q);
        end
        if (ctu_armed_q && ctu_is_beat) begin
          assert (ctu_acked_q && !ctu_ack_error_q);
          assert (notify_ctx == cfg_q[ctu_slot_q].ctx);
          assert (notify_poc == cfg_q[ctu_slot_q].poc);
          assert (notify_ctu == ctu_index_q);
        end

      end

      if ((CHECK_NOTIFY || CHECK_ACKS) && LEMMAS) begin
        // lemmas on the notify and done queues
        assert (32'(u_writer.u_ctu_fifo.fifo_count_q) <= CTU_DEPTH);
        assert (u_writer.u_done_fifo.fifo_count_q <= u_writer.u_ctu_fifo.fifo_count_q);
        assert (32'(u_writer.u_burst_fifo.fifo_count_q) <= BURST_DEPTH);
        assert (u_writer.u_ctu_fifo.fifo_write_ptr_q ==
                u_writer.u_ctu_fifo.fifo_read_ptr_q + CtuPtrW'(u_writer.u_ctu_fifo.fifo_count_q));
        assert (u_writer.u_done_fifo.fifo_write_ptr_q ==
                u_writer.u_done_fifo.fifo_read_ptr_q + CtuPtrW'(u_writer.u_done_fifo.fifo_count_q));
        assert (u_writer.u_burst_fifo.fifo_write_ptr_q ==
                u_writer.u_burst_fifo.fifo_read_ptr_q +
                BurstPtrW'(u_writer.u_burst_fifo.fifo_count_q));
        assert (32'(ctus_unnotified_q) == 32'(u_writer.ctu_fifo_count) - 32'(done_errors));
        assert (32'(good_unnotified_q) == 32'(u_writer.done_fifo_count) - 32'(done_errors));
        assert (32'(ctus_unacked_q) == 32'(u_writer.ctu_fifo_count) -
                32'(u_writer.done_fifo_count));
        assert (32'(u_writer.ctu_fifo_count) - 32'(u_writer.done_fifo_count) ==
                32'(ctu_ends) + 32'(rw_job_ctu_done_valid) + 32'(ctu_open_q));
        assert (ctu_open_q == ((phase_q != PHASE_MFIELD || beat_q != '0) &&
                               !(phase_q == PHASE_RECORD && beat_q != '0 &&
                                 leaves_q - ((beat_q - 1'b1) & 7'h70) < BeatW'(16))));
        if (ctu_armed_q) begin
          assert (32'(ctu_pos_q) < 32'(u_writer.ctu_fifo_count));
          assert (u_writer.u_ctu_fifo.fifo_entry_q[CtuPtrW'(u_writer.u_ctu_fifo.fifo_read_ptr_q +
                                                      CtuPtrW'(ctu_pos_q))] ==
                  {cfg_q[ctu_slot_q].ctx, cfg_q[ctu_slot_q].poc, ctu_index_q});
          assert (ctu_notify_ahead_q == ctu_pos_q - done_errors_ahead);
          assert (ctu_acked_q == (32'(ctu_pos_q) < 32'(u_writer.done_fifo_count)));
          if (ctu_acked_q) begin
            assert (!ctu_ack_error_q);
            assert (ctu_ack_error_q == u_writer.u_done_fifo.fifo_entry_q[CtuPtrW'(
                    u_writer.u_done_fifo.fifo_read_ptr_q + CtuPtrW'(ctu_pos_q))]);
          end else begin
            assert (32'(ctu_ack_ahead_q) == 32'(ctu_pos_q) - 32'(u_writer.done_fifo_count));
          end
        end
      end
    end
  end

endmodule
