`ifndef SYNTHESIS
module fme_record_writer_checker
  import fme_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dec_rw_beat_valid,
    input logic                        dec_rw_beat_ready,
    input wr_beat_t                    dec_rw_beat,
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
    input logic                        rw_job_ctu_done_valid,
    input logic                        notify_valid,
    input logic                        notify_ready,
    input logic      [      CTX_W-1:0] notify_ctx,
    input logic      [      POC_W-1:0] notify_poc,
    input logic      [CTU_INDEX_W-1:0] notify_ctu
);

  logic aw_fire;
  logic w_fire;
  logic notify_fire;
  logic ctu_in_fire;
  int ctus_in_q;
  int ctus_done_q;
  int notifies_q;
  int bursts_open_q;
  int w_beats_q;
  int aw_lens[$];
  int w_lens[$];

  assign aw_fire = wr_aw_valid && wr_aw_ready;
  assign w_fire = wr_w_valid && wr_w_ready;
  assign notify_fire = notify_valid && notify_ready;
  assign ctu_in_fire = dec_rw_beat_valid && dec_rw_beat_ready && dec_rw_beat.kind == BEAT_RECORD && dec_rw_beat.last;

  // progress counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctus_in_q     <= 0;
      ctus_done_q   <= 0;
      notifies_q    <= 0;
      bursts_open_q <= 0;
    end else begin
      ctus_in_q     <= ctus_in_q + int'(ctu_in_fire);
      ctus_done_q   <= ctus_done_q + int'(rw_job_ctu_done_valid);
      notifies_q    <= notifies_q + int'(notify_fire);
      bursts_open_q <= bursts_open_q + int'(aw_fire) - int'(wr_b_valid);
    end
  end

  // W bursts against AW lengths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats_q <= 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (aw_fire) aw_lens.push_back(int'(wr_aw_len) + 1);
      if (w_fire) begin
        if (wr_w_last) begin
          w_lens.push_back(w_beats_q + 1);
          w_beats_q <= 0;
        end else begin
          w_beats_q <= w_beats_q + 1;
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        rw_w_beats_match_a :
        assert (aw_lens[0] == w_lens[0])
        else $error("writer: W burst of %0d beats for AW length %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); rw_controls_known_a :
  assert property (!$isunknown(
      {dec_rw_beat_ready, wr_aw_valid, wr_w_valid, notify_valid, rw_job_ctu_done_valid, wr_b_valid}
  ))
  else $error("writer: unknown handshake");

  // stable while stalled
  rw_beat_held_a :
  assert property (dec_rw_beat_valid && !dec_rw_beat_ready |=> dec_rw_beat_valid && $stable(
      dec_rw_beat
  ))
  else $error("writer: input beat changed while stalled");

  rw_aw_held_a :
  assert property (wr_aw_valid && !wr_aw_ready |=> wr_aw_valid && $stable(
      {wr_aw_id, wr_aw_addr, wr_aw_len}
  ))
  else $error("writer: AW changed while stalled");

  rw_w_held_a :
  assert property (wr_w_valid && !wr_w_ready |=> wr_w_valid && $stable({wr_w_data, wr_w_last}))
  else $error("writer: W changed while stalled");

  rw_notify_held_a :
  assert property (notify_valid && !notify_ready |=> notify_valid && $stable(
      {notify_ctx, notify_poc, notify_ctu}
  ))
  else $error("writer: notify changed while stalled");

  // burst shape
  rw_aw_in_block_a :
  assert property (wr_aw_valid |-> 10'(wr_aw_addr[8:0]) + 10'({wr_aw_len, 5'd0}) < 10'(MFIELD_CTU_BYTES))
  else $error("writer: burst at %h, length %0d leaves its 512-byte block", wr_aw_addr, wr_aw_len);

  rw_aw_aligned_a :
  assert property (wr_aw_valid |-> wr_aw_addr[4:0] == '0)
  else $error("writer: burst at %h not beat aligned", wr_aw_addr);

  // ordering of acknowledgements and notify beats
  rw_responses_expected_a :
  assert property (wr_b_valid |-> bursts_open_q > 0)
  else $error("writer: write response with no burst open");

  rw_done_after_input_a :
  assert property (ctus_done_q <= ctus_in_q)
  else $error("writer: %0d CTUs acknowledged, %0d received", ctus_done_q, ctus_in_q);

  rw_notify_after_done_a :
  assert property (notify_valid |-> notifies_q < ctus_done_q)
  else $error("writer: notify before the CTU's write responses");

  rw_notify_stall_c :
  cover property (notify_valid && !notify_ready ##1 rw_job_ctu_done_valid);

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
