`ifndef SYNTHESIS
module fme_record_writer_twin
  import fme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_t [SLOT_COUNT-1:0] job_slot_cfg,

    input logic     dec_rw_beat_valid,
    input logic     dec_rw_beat_ready,
    input wr_beat_t dec_rw_beat,

    input logic                        wr_aw_valid,
    input logic                        wr_aw_ready,
    input logic      [   AXI_ID_W-1:0] wr_aw_id,
    input axi_addr_t                   wr_aw_addr,
    input logic      [BURST_LEN_W-1:0] wr_aw_len,
    input logic                        wr_w_valid,
    input logic                        wr_w_ready,
    input logic      [ AXI_DATA_W-1:0] wr_w_data,
    input logic                        wr_w_last,
    input logic                        wr_b_valid,
    input logic      [     SLOT_W-1:0] wr_b_slot,
    input logic                        wr_b_err,

    input logic              rw_job_ctu_done_valid,
    input logic [SLOT_W-1:0] rw_job_ctu_done_slot,
    input logic              rw_job_ctu_done_error,

    input logic                   notify_valid,
    input logic                   notify_ready,
    input logic [      CTX_W-1:0] notify_ctx,
    input logic [      POC_W-1:0] notify_poc,
    input logic [CTU_INDEX_W-1:0] notify_ctu
);

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    axi_addr_t              addr;
    logic [BURST_LEN_W-1:0] len;
  } twin_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } twin_w_t;

  typedef struct {
    logic [SLOT_W-1:0]      slot;
    logic [CTX_W-1:0]       ctx;
    logic [POC_W-1:0]       poc;
    logic [CTU_INDEX_W-1:0] index;
    int                     bursts;
    int                     answered;
    logic                   taken;
    logic                   err;
  } twin_ctu_t;

  logic                        twin_in_fire;
  logic                        twin_aw_fire;
  logic                        twin_w_fire;
  logic                        twin_notify_fire;
  logic      [            6:0] twin_beat_q;
  logic      [            6:0] twin_leaves_q;
  logic      [            6:0] twin_leaves;
  logic                        twin_ctu_first;
  logic                        twin_burst_first;
  logic                        twin_burst_last;
  logic                        twin_ctu_last;
  logic      [BURST_LEN_W-1:0] twin_len;
  axi_addr_t                   twin_addr;
  int                          twin_ctu_in_q;
  twin_aw_t                    twin_aw_q              [         $];
  twin_w_t                     twin_w_q               [         $];
  twin_ctu_t                   twin_ctus_q            [int];
  int                          twin_burst_ctu_q       [SLOT_COUNT] [$];
  int                          twin_ack_next_q;
  int                          twin_notify_q          [         $];
  int                          twin_good_unnotified_q;
  logic                        twin_slot_failed_q     [SLOT_COUNT];
  logic                        twin_ack_error;
  logic                        twin_ack_match;
  logic                        twin_notify_match;

  assign twin_in_fire = dec_rw_beat_valid && dec_rw_beat_ready;
  assign twin_aw_fire = wr_aw_valid && wr_aw_ready;
  assign twin_w_fire = wr_w_valid && wr_w_ready;
  assign twin_notify_fire = notify_valid && notify_ready;

  // burst position of the beat at the input
  assign twin_leaves = (dec_rw_beat.kind == BEAT_RECORD && twin_beat_q == '0) ?
      dec_rw_beat.data[24+:7] : twin_leaves_q;
  assign twin_ctu_first = (dec_rw_beat.kind == BEAT_MFIELD) && (twin_beat_q == '0);
  assign twin_ctu_last = (dec_rw_beat.kind == BEAT_RECORD) && dec_rw_beat.last;
  assign twin_burst_first = (twin_beat_q[3:0] == '0);
  assign twin_burst_last = (twin_beat_q[3:0] == 4'hf) || twin_ctu_last;

  always_comb begin
    twin_len = 4'hf;
    unique case (dec_rw_beat.kind)
      BEAT_MFIELD: begin
        twin_addr = job_slot_cfg[dec_rw_beat.tag.slot].mfield_addr +
            AXI_ADDR_W'(dec_rw_beat.tag.index) * 512;
      end
      BEAT_DEC: begin
        twin_addr = job_slot_cfg[dec_rw_beat.tag.slot].dec_addr +
            AXI_ADDR_W'(dec_rw_beat.tag.index) * 512;
      end
      default: begin
        twin_addr = job_slot_cfg[dec_rw_beat.tag.slot].record_addr +
            AXI_ADDR_W'(dec_rw_beat.tag.index) * 2560 + AXI_ADDR_W'(twin_beat_q) * 32;
        if (twin_leaves - twin_beat_q < 7'd16) twin_len = BURST_LEN_W'(twin_leaves - twin_beat_q);
      end
    endcase
  end

  // Expected bursts, beats and CTUs. Fields of one CTU entry change several times in a
  // cycle, so the entries are updated with blocking assignments.
  // verilator lint_off BLKSEQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twin_beat_q            <= '0;
      twin_leaves_q          <= '0;
      twin_ctu_in_q          <= 0;
      twin_ack_next_q        <= 0;
      twin_good_unnotified_q <= 0;
      twin_aw_q.delete();
      twin_w_q.delete();
      twin_ctus_q.delete();
      twin_notify_q.delete();
      for (int s = 0; s < SLOT_COUNT; s++) begin
        twin_burst_ctu_q[s].delete();
        twin_slot_failed_q[s] <= 1'b0;
      end
    end else begin
      if (twin_in_fire) begin
        twin_leaves_q <= twin_leaves;
        twin_beat_q <= (twin_ctu_last || (dec_rw_beat.kind != BEAT_RECORD && twin_beat_q == 7'd15))
            ? '0 : twin_beat_q + 1'b1;
        if (twin_ctu_first) begin
          twin_ctus_q[twin_ctu_in_q] = '{
              slot: dec_rw_beat.tag.slot,
              ctx: job_slot_cfg[dec_rw_beat.tag.slot].ctx,
              poc: job_slot_cfg[dec_rw_beat.tag.slot].poc,
              index: dec_rw_beat.tag.index,
              bursts: 0,
              answered: 0,
              taken: 1'b0,
              err: 1'b0
          };
        end
        if (twin_burst_first) begin
          twin_aw_q.push_back('{id: AXI_ID_W'(dec_rw_beat.tag.slot), addr: twin_addr,
                              len: twin_len});
          twin_burst_ctu_q[dec_rw_beat.tag.slot].push_back(twin_ctu_in_q);
          twin_ctus_q[twin_ctu_in_q].bursts++;
        end
        twin_w_q.push_back('{data: dec_rw_beat.data, last: twin_burst_last});
        if (twin_ctu_last) begin
          twin_ctus_q[twin_ctu_in_q].taken = 1'b1;
          twin_ctu_in_q <= twin_ctu_in_q + 1;
        end
      end
      if (twin_aw_fire && twin_aw_q.size() > 0) void'(twin_aw_q.pop_front());
      if (twin_w_fire && twin_w_q.size() > 0) void'(twin_w_q.pop_front());
      if (wr_b_valid && twin_burst_ctu_q[wr_b_slot].size() > 0) begin
        int ctu;
        ctu = twin_burst_ctu_q[wr_b_slot].pop_front();
        twin_ctus_q[ctu].answered++;
        twin_ctus_q[ctu].err |= wr_b_err;
      end
      if (rw_job_ctu_done_valid && twin_ctus_q.exists(twin_ack_next_q)) begin
        twin_slot_failed_q[twin_ctus_q[twin_ack_next_q].slot] <= twin_ack_error;
        if (!rw_job_ctu_done_error) begin
          twin_notify_q.push_back(twin_ack_next_q);
        end else begin
          twin_ctus_q.delete(twin_ack_next_q);
        end
        twin_ack_next_q <= twin_ack_next_q + 1;
      end
      if (twin_notify_fire && twin_notify_q.size() > 0) begin
        twin_ctus_q.delete(twin_notify_q.pop_front());
      end
      twin_good_unnotified_q <= twin_good_unnotified_q +
          int'(rw_job_ctu_done_valid && !rw_job_ctu_done_error) - int'(twin_notify_fire);
    end
  end
  // verilator lint_on BLKSEQ

  // a failed CTU fails the rest of its picture, up to CTU 0 of the slot's next picture
  always_comb begin
    twin_ack_match = 1'b0;
    twin_ack_error = 1'b0;
    if (twin_ctus_q.exists(twin_ack_next_q)) begin
      twin_ack_error = twin_ctus_q[twin_ack_next_q].err ||
          (twin_slot_failed_q[twin_ctus_q[twin_ack_next_q].slot] &&
           twin_ctus_q[twin_ack_next_q].index != '0);
      twin_ack_match = (rw_job_ctu_done_slot == twin_ctus_q[twin_ack_next_q].slot) &&
          twin_ctus_q[twin_ack_next_q].taken &&
          (twin_ctus_q[twin_ack_next_q].answered == twin_ctus_q[twin_ack_next_q].bursts) &&
          (rw_job_ctu_done_error == twin_ack_error);
    end
    twin_notify_match = 1'b0;
    if (twin_notify_q.size() > 0) begin
      twin_notify_match = (notify_ctx == twin_ctus_q[twin_notify_q[0]].ctx) &&
          (notify_poc == twin_ctus_q[twin_notify_q[0]].poc) &&
          (notify_ctu == twin_ctus_q[twin_notify_q[0]].index);
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking twin_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); writer_twin_aw_order_a :
  assert property (twin_aw_fire |-> twin_aw_q.size() > 0 && twin_aw_q[0] == twin_aw_t
'{id: wr_aw_id, addr: wr_aw_addr, len: wr_aw_len}
  )
  else $error("writer twin: AW %0d/%h/%0d out of order", wr_aw_id, wr_aw_addr, wr_aw_len);

  writer_twin_w_order_a :
  assert property (twin_w_fire |-> twin_w_q.size() > 0 && twin_w_q[0] == twin_w_t
'{data: wr_w_data, last: wr_w_last}
  )
  else $error("writer twin: W beat out of order, last %0d", wr_w_last);

  writer_twin_ack_a :
  assert property (rw_job_ctu_done_valid |-> twin_ack_match)
  else
    $error(
        "writer twin: CTU acknowledged for slot %0d early, out of order or with a wrong error",
        rw_job_ctu_done_slot
    );

  writer_twin_notify_a :
  assert property (twin_notify_fire |-> twin_good_unnotified_q > 0 && twin_notify_match)
  else
    $error(
        "writer twin: notify %0d/%0d/%0d out of order or unacknowledged",
        notify_ctx,
        notify_poc,
        notify_ctu
    );

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_record_writer fme_record_writer_twin u_fme_record_writer_twin (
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
    .wr_b_slot            (wr_b_id[SLOT_W-1:0]),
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
`endif
