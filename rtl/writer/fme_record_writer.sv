module fme_record_writer
  import fme_pkg::*;
#(
    // Sixteen bursts hold about two CTUs at a 200-cycle write-response latency, which one
    // CTU per 1,400 cycles never fills, so the queue is left unsized for back-to-back CTUs.
    // The proofs shrink both queues, and every build keeps these values. BURST_DEPTH must
    // be a power of two, because the per-slot sequence numbers wrap at it.
    parameter int BURST_DEPTH = 16,
    parameter int CTU_DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    // slot table
    // Only the addresses, context and POC of a slot are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t [SLOT_COUNT-1:0] job_slot_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // beats from the decision unit
    input  logic     dec_rw_beat_valid,
    output logic     dec_rw_beat_ready,
    input  wr_beat_t dec_rw_beat,

    // write client
    output logic                        wr_aw_valid,
    input  logic                        wr_aw_ready,
    output logic      [   AXI_ID_W-1:0] wr_aw_id,
    output axi_addr_t                   wr_aw_addr,
    output logic      [BURST_LEN_W-1:0] wr_aw_len,
    output logic                        wr_w_valid,
    input  logic                        wr_w_ready,
    output logic      [ AXI_DATA_W-1:0] wr_w_data,
    output logic                        wr_w_last,
    input  logic                        wr_b_valid,
    // Write IDs carry the slot in their low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   AXI_ID_W-1:0] wr_b_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        wr_b_err,

    // CTU acknowledgement
    output logic              rw_job_ctu_done_valid,
    output logic [SLOT_W-1:0] rw_job_ctu_done_slot,
    output logic              rw_job_ctu_done_error,

    // notify stream
    output logic                   notify_valid,
    input  logic                   notify_ready,
    output logic [      CTX_W-1:0] notify_ctx,
    output logic [      POC_W-1:0] notify_poc,
    output logic [CTU_INDEX_W-1:0] notify_ctu
);

  localparam int BurstDepth = BURST_DEPTH;
  localparam int SeqW = $clog2(BurstDepth);
  localparam int CtuDepth = CTU_DEPTH;
  localparam int CtuCountW = $clog2(CtuDepth + 1);
  localparam int BeatW = 7;
  localparam int OffsetW = CTU_INDEX_W + 12;
  localparam int AddrFifoDepth = 2;
  localparam int DataFifoDepth = 4;

  typedef struct packed {
    logic              picture_first;
    logic [SLOT_W-1:0] slot;
    logic [SeqW-1:0]   seq;
    logic              ctu_end;
  } burst_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    beat_kind_e             kind;
    logic [OffsetW-1:0]     offset;
    logic [BURST_LEN_W-1:0] len;
  } aw_plan_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    axi_addr_t              addr;
    logic [BURST_LEN_W-1:0] len;
  } aw_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } w_cmd_t;

  logic                                       in_valid;
  logic                                       in_ready;
  wr_beat_t                                   in_beat;
  logic                                       in_take;
  logic         [                  BeatW-1:0] in_beat_count_q;
  logic         [                  BeatW-1:0] in_record_leaves_q;
  logic                                       in_burst_first;
  logic                                       in_burst_last;
  logic                                       in_segment_last;
  logic                                       in_ctu_first;
  logic         [                  BeatW-1:0] in_record_leaves;
  logic         [                  BeatW-1:0] in_record_left;
  logic                                       in_record_final;
  logic         [            BURST_LEN_W-1:0] in_burst_len;
  logic         [                OffsetW-1:0] in_offset;
  logic                                       in_room;

  logic                                       plan_valid_q;
  logic                                       plan_aw_q;
  aw_plan_t                                   plan_aw_data_q;
  w_cmd_t                                     plan_w_q;
  logic                                       plan_move;
  logic                                       plan_load;
  aw_cmd_t                                    plan_aw_cmd;

  logic                                       aw_fifo_ready;
  aw_cmd_t                                    aw_fifo_out;
  logic                                       w_fifo_ready;
  w_cmd_t                                     w_fifo_out;

  logic         [                   SeqW-1:0] issue_seq_q        [SLOT_COUNT];
  logic         [                   SeqW-1:0] response_seq_q     [SLOT_COUNT];
  logic         [             BurstDepth-1:0] response_done_q    [SLOT_COUNT];
  logic         [             BurstDepth-1:0] response_err_q     [SLOT_COUNT];
  logic                                       burst_push;
  burst_entry_t                               burst_push_data;
  logic                                       burst_fifo_ready;
  logic                                       burst_head_valid;
  burst_entry_t                               burst_head;
  logic                                       burst_retire;
  logic                                       burst_head_err;
  logic                                       ctu_err_q;
  logic                                       ctu_error;
  logic         [             SLOT_COUNT-1:0] slot_failed_q;
  logic         [                 SLOT_W-1:0] b_slot;

  logic                                       ctu_push;
  notify_t                                    ctu_push_data;
  logic                                       ctu_fifo_ready;
  logic                                       ctu_fifo_valid;
  notify_t                                    ctu_head;
  logic                                       done_fifo_valid;
  logic                                       done_head_error;
  logic                                       ctu_pop;

  // Occupancies are not needed here, and the FIFO checker covers them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(AddrFifoDepth+1)-1:0] aw_fifo_count;
  logic         [$clog2(DataFifoDepth+1)-1:0] w_fifo_count;
  logic         [   $clog2(BurstDepth+1)-1:0] burst_fifo_count;
  logic         [              CtuCountW-1:0] ctu_fifo_count;
  logic         [              CtuCountW-1:0] done_fifo_count;
  // The done FIFO holds no more entries than the CTU FIFO, so it never fills.
  logic                                       done_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // input register
  fme_skid #(
      .WIDTH($bits(wr_beat_t))
  ) u_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(dec_rw_beat_valid),
      .skid_in_ready_o(dec_rw_beat_ready),
      .skid_in_data_i(dec_rw_beat),
      .skid_out_valid_o(in_valid),
      .skid_out_ready_i(in_ready),
      .skid_out_data_o(in_beat)
  );

  // beat position within its segment
  assign in_burst_first = (in_beat_count_q[3:0] == '0);
  assign in_segment_last = (in_beat.kind == BEAT_RECORD) ? in_beat.last : (in_beat_count_q == BeatW'(15));
  assign in_burst_last = in_segment_last || (in_beat_count_q[3:0] == 4'hf);
  assign in_ctu_first = (in_beat.kind == BEAT_MFIELD) && (in_beat_count_q == '0);
  assign in_record_leaves = in_beat.data[24+:BeatW];

  // Record bursts take their length from the leaf count of the header beat.
  assign in_record_left = (in_beat_count_q == '0) ? in_record_leaves : in_record_leaves_q - in_beat_count_q;
  assign in_record_final = (in_record_left <= 7'd15);

  always_comb begin
    if (in_beat.kind != BEAT_RECORD || !in_record_final) begin
      in_burst_len = 4'hf;
    end else begin
      in_burst_len = in_record_left[BURST_LEN_W-1:0];
    end
  end

  // offset from the region base
  always_comb begin
    if (in_beat.kind == BEAT_RECORD) begin
      in_offset = OffsetW'({in_beat.tag.index, 11'd0}) + OffsetW'({in_beat.tag.index, 9'd0})
          + OffsetW'({in_beat_count_q, 5'd0});
    end else begin
      in_offset = OffsetW'({in_beat.tag.index, 9'd0});
    end
  end

  // a burst reserves its response entry and a CTU its notify entry
  assign in_room   = (!in_burst_first || burst_fifo_ready) && (!in_ctu_first || ctu_fifo_ready);
  assign plan_move = plan_valid_q && (!plan_aw_q || aw_fifo_ready) && w_fifo_ready;
  assign in_ready  = in_room && (!plan_valid_q || plan_move);
  assign in_take   = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_count_q    <= '0;
      in_record_leaves_q <= '0;
    end else if (in_take) begin
      in_beat_count_q <= in_segment_last ? '0 : in_beat_count_q + 1'b1;
      if (in_beat.kind == BEAT_RECORD && in_beat_count_q == '0) begin
        in_record_leaves_q <= in_record_leaves;
      end
    end
  end

  // burst plan register
  assign plan_load = in_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (plan_load || plan_move) begin
      plan_valid_q <= plan_load;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      plan_aw_q <= in_burst_first;
      plan_aw_data_q <= '{
          slot: in_beat.tag.slot,
          kind: in_beat.kind,
          offset: in_offset,
          len: in_burst_len
      };
      plan_w_q <= '{data: in_beat.data, last: in_burst_last};
    end
  end

  // address add
  always_comb begin
    axi_addr_t base;
    unique case (plan_aw_data_q.kind)
      BEAT_MFIELD: base = job_slot_cfg[plan_aw_data_q.slot].mfield_addr;
      BEAT_DEC: base = job_slot_cfg[plan_aw_data_q.slot].dec_addr;
      default: base = job_slot_cfg[plan_aw_data_q.slot].record_addr;
    endcase
    plan_aw_cmd = '{
        id: AXI_ID_W'(plan_aw_data_q.slot),
        addr: base + AXI_ADDR_W'(plan_aw_data_q.offset),
        len: plan_aw_data_q.len
    };
  end

  fme_fifo #(
      .WIDTH($bits(aw_cmd_t)),
      .DEPTH(AddrFifoDepth)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(plan_move && plan_aw_q),
      .fifo_in_ready_o(aw_fifo_ready),
      .fifo_in_data_i(plan_aw_cmd),
      .fifo_out_valid_o(wr_aw_valid),
      .fifo_out_ready_i(wr_aw_ready),
      .fifo_out_data_o(aw_fifo_out),
      .fifo_count_o(aw_fifo_count)
  );

  assign wr_aw_id   = aw_fifo_out.id;
  assign wr_aw_addr = aw_fifo_out.addr;
  assign wr_aw_len  = aw_fifo_out.len;

  fme_fifo #(
      .WIDTH($bits(w_cmd_t)),
      .DEPTH(DataFifoDepth)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(plan_move),
      .fifo_in_ready_o(w_fifo_ready),
      .fifo_in_data_i(plan_w_q),
      .fifo_out_valid_o(wr_w_valid),
      .fifo_out_ready_i(wr_w_ready),
      .fifo_out_data_o(w_fifo_out),
      .fifo_count_o(w_fifo_count)
  );

  assign wr_w_data = w_fifo_out.data;
  assign wr_w_last = w_fifo_out.last;

  // response bookkeeping, one entry per burst in AW order
  assign burst_push = in_take && in_burst_first;
  assign burst_push_data = '{
          picture_first: (in_beat.tag.index == '0),
          slot: in_beat.tag.slot,
          seq: issue_seq_q[in_beat.tag.slot],
          ctu_end: (in_beat.kind == BEAT_RECORD) && in_record_final
      };

  // Write IDs of one slot respond in order, so a per-slot sequence number names the burst
  // and the done bits are indexed without a search.
  assign b_slot = wr_b_id[SLOT_W-1:0];
  assign burst_head_err = response_err_q[burst_head.slot][burst_head.seq];
  assign burst_retire = burst_head_valid && response_done_q[burst_head.slot][burst_head.seq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        issue_seq_q[slot]     <= '0;
        response_seq_q[slot]  <= '0;
        response_done_q[slot] <= '0;
        response_err_q[slot]  <= '0;
      end
    end else begin
      if (burst_push) begin
        issue_seq_q[in_beat.tag.slot] <= issue_seq_q[in_beat.tag.slot] + 1'b1;
      end
      if (burst_retire) begin
        response_done_q[burst_head.slot][burst_head.seq] <= 1'b0;
      end
      if (wr_b_valid) begin
        response_seq_q[b_slot] <= response_seq_q[b_slot] + 1'b1;
        response_done_q[b_slot][response_seq_q[b_slot]] <= 1'b1;
        response_err_q[b_slot][response_seq_q[b_slot]] <= wr_b_err;
      end
    end
  end

  fme_fifo #(
      .WIDTH($bits(burst_entry_t)),
      .DEPTH(BurstDepth)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(burst_push),
      .fifo_in_ready_o(burst_fifo_ready),
      .fifo_in_data_i(burst_push_data),
      .fifo_out_valid_o(burst_head_valid),
      .fifo_out_ready_i(burst_retire),
      .fifo_out_data_o(burst_head),
      .fifo_count_o(burst_fifo_count)
  );

  // CTU acknowledgement
  // A failed CTU fails every later CTU of its picture, so the CTUs done never depend on how
  // many had started. CTU 0 of the slot's next picture clears the mark, which needs no word
  // from the job unit because a slot is reused only after its last acknowledgement.
  assign ctu_error = ctu_err_q || burst_head_err ||
      (slot_failed_q[burst_head.slot] && !burst_head.picture_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctu_err_q             <= 1'b0;
      slot_failed_q         <= '0;
      rw_job_ctu_done_valid <= 1'b0;
      rw_job_ctu_done_slot  <= '0;
      rw_job_ctu_done_error <= 1'b0;
    end else begin
      rw_job_ctu_done_valid <= burst_retire && burst_head.ctu_end;
      if (burst_retire) begin
        ctu_err_q <= burst_head.ctu_end ? 1'b0 : (ctu_err_q || burst_head_err);
        rw_job_ctu_done_slot <= burst_head.slot;
        rw_job_ctu_done_error <= ctu_error;
      end
      if (burst_retire && burst_head.ctu_end) begin
        slot_failed_q[burst_head.slot] <= ctu_error;
      end
    end
  end

  // notify entries, taken at the first beat of a CTU and sent once its record is written
  assign ctu_push = in_take && in_ctu_first;
  assign ctu_push_data = '{
          ctx: job_slot_cfg[in_beat.tag.slot].ctx,
          poc: job_slot_cfg[in_beat.tag.slot].poc,
          index: in_beat.tag.index
      };
  // A CTU acknowledged with an error leaves without a beat.
  assign notify_valid = ctu_fifo_valid && done_fifo_valid && !done_head_error;
  assign ctu_pop = ctu_fifo_valid && done_fifo_valid && (done_head_error || notify_ready);

  fme_fifo #(
      .WIDTH($bits(notify_t)),
      .DEPTH(CtuDepth)
  ) u_ctu_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(ctu_push),
      .fifo_in_ready_o(ctu_fifo_ready),
      .fifo_in_data_i(ctu_push_data),
      .fifo_out_valid_o(ctu_fifo_valid),
      .fifo_out_ready_i(ctu_pop),
      .fifo_out_data_o(ctu_head),
      .fifo_count_o(ctu_fifo_count)
  );

  // acknowledged CTUs in order, never more than the entries above
  fme_fifo #(
      .WIDTH(1),
      .DEPTH(CtuDepth)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(rw_job_ctu_done_valid),
      .fifo_in_ready_o(done_fifo_ready),
      .fifo_in_data_i(rw_job_ctu_done_error),
      .fifo_out_valid_o(done_fifo_valid),
      .fifo_out_ready_i(ctu_pop),
      .fifo_out_data_o(done_head_error),
      .fifo_count_o(done_fifo_count)
  );

  assign notify_ctx = ctu_head.ctx;
  assign notify_poc = ctu_head.poc;
  assign notify_ctu = ctu_head.index;

endmodule
