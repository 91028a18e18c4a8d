`ifndef SYNTHESIS
module fme_source_fetch_checker
  import fme_pkg::*;
#(
    parameter int MAX_WIDTH  = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_sf_pic_valid,
    input logic                        job_sf_pic_ready,
    input logic      [     SLOT_W-1:0] job_sf_pic_slot,
    input logic                        sf_job_ctu_start_valid,
    input logic      [     SLOT_W-1:0] sf_job_ctu_start_slot,
    input logic      [CTU_INDEX_W-1:0] sf_job_ctu_start_index,
    input logic                        sf_job_pic_started_valid,
    input logic                        sf_rd_req_valid,
    input logic                        sf_rd_req_ready,
    input rd_req_t                     sf_rd_req,
    input logic                        sf_rd_beat_valid,
    input logic                        sf_ana_row_valid,
    input logic                        sf_ana_row_ready,
    input src_row_t                    sf_ana_row,
    input logic                        sf_me_token_valid,
    input logic                        sf_me_token_ready,
    input me_token_t                   sf_me_token,
    input logic                        me_sf_release,
    input logic      [     SLOT_W-1:0] pic_slot_q,
    input logic                        pic_active_q,
    input logic      [  PIC_DIM_W-1:0] pic_width,
    input slot_t     [ SLOT_COUNT-1:0] job_slot_cfg
);

  logic req_fire;
  logic token_fire;
  logic row_fire;
  int beats_open_q;
  int tokens_held_q;
  int rows_sent_q;
  logic started_any_q;
  logic [CTU_INDEX_W-1:0] started_index_q;

  assign req_fire   = sf_rd_req_valid && sf_rd_req_ready;
  assign token_fire = sf_me_token_valid && sf_me_token_ready;
  assign row_fire   = sf_ana_row_valid && sf_ana_row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_open_q    <= 0;
      tokens_held_q   <= 0;
      rows_sent_q     <= 0;
      started_any_q   <= 1'b0;
      started_index_q <= '0;
    end else begin
      beats_open_q  <= beats_open_q + (req_fire ? int'(sf_rd_req.len) + 1 : 0) - int'(sf_rd_beat_valid);
      tokens_held_q <= tokens_held_q + int'(token_fire) - int'(me_sf_release);
      if (row_fire) rows_sent_q <= rows_sent_q + 1;
      if (job_sf_pic_valid && job_sf_pic_ready) begin
        started_any_q <= 1'b0;
      end else if (sf_job_ctu_start_valid) begin
        started_any_q   <= 1'b1;
        started_index_q <= sf_job_ctu_start_index;
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); sf_controls_known_a :
  assert property (!$isunknown(
      {
        job_sf_pic_ready,
        sf_job_ctu_start_valid,
        sf_job_pic_started_valid,
        sf_rd_req_valid,
        sf_ana_row_valid,
        sf_me_token_valid
      }
  ))
  else $error("source: unknown handshake");

  // stable while stalled
  sf_req_held_a :
  assert property (sf_rd_req_valid && !sf_rd_req_ready |=> sf_rd_req_valid && $stable(sf_rd_req))
  else $error("source: read request changed while stalled");

  sf_row_held_a :
  assert property (sf_ana_row_valid && !sf_ana_row_ready |=> sf_ana_row_valid && $stable(
      sf_ana_row
  ))
  else $error("source: analysis row changed while stalled");

  sf_token_held_a :
  assert property (sf_me_token_valid && !sf_me_token_ready |=> sf_me_token_valid && $stable(
      sf_me_token
  ))
  else $error("source: token changed while stalled");

  sf_pic_held_a :
  assert property (job_sf_pic_valid && !job_sf_pic_ready |=> job_sf_pic_valid && $stable(
      job_sf_pic_slot
  ))
  else $error("source: picture queue changed while stalled");

  // reads
  sf_req_shape_a :
  assert property (sf_rd_req_valid |-> sf_rd_req.addr[8:0] == '0 && sf_rd_req.len == 4'hf)
  else $error("source: read request %h is not a whole 512-byte block", sf_rd_req.addr);

  sf_beat_expected_a :
  assert property (sf_rd_beat_valid |-> beats_open_q > 0)
  else $error("source: beat with no read open");

  // CTU order
  sf_ctu_order_a :
  assert property (sf_job_ctu_start_valid && started_any_q |-> sf_job_ctu_start_index == started_index_q + 1'b1)
  else $error("source: CTU %0d started out of order", sf_job_ctu_start_index);

  sf_ctu_first_a :
  assert property (sf_job_ctu_start_valid && !started_any_q |-> sf_job_ctu_start_index == '0)
  else $error("source: picture starts at CTU %0d", sf_job_ctu_start_index);

  sf_ctu_slot_a :
  assert property (sf_job_ctu_start_valid |-> pic_active_q && sf_job_ctu_start_slot == pic_slot_q)
  else $error("source: CTU start outside the current picture");

  // geometry within the build
  sf_size_bounded_a :
  assert property (pic_active_q |-> 32'(pic_width) <= MAX_WIDTH && 32'(job_slot_cfg[pic_slot_q].cfg.height) <= MAX_HEIGHT)
  else $error("source: picture larger than the build maximum");

  // rows and entries
  sf_row_order_a :
  assert property (row_fire |-> sf_ana_row.row == 6'(rows_sent_q))
  else $error("source: row %0d sent as row %0d", rows_sent_q % 64, sf_ana_row.row);

  sf_tokens_bounded_a :
  assert property (tokens_held_q >= 0 && tokens_held_q <= SRC_ENTRY_COUNT)
  else $error("source: %0d tokens held by the motion search", tokens_held_q);

  sf_release_expected_a :
  assert property (me_sf_release |-> tokens_held_q > 0)
  else $error("source: release with no token held");

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
