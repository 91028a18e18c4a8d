`ifndef SYNTHESIS
module fme_motion_checker
  import fme_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           sf_me_token_valid,
    input logic                           sf_me_token_ready,
    input me_token_t                      sf_me_token,
    input logic                           me_sf_rd_en,
    input logic                           me_sf_release,
    input logic           [REF_COUNT-1:0] win_me_coarse_ready,
    input logic           [REF_COUNT-1:0] win_me_fine_ready,
    input logic                           win_me_colmv_ready,
    input logic                           me_win_ctu_done,
    input logic                           me_win_full_req_valid,
    input logic                           win_me_full_req_ready,
    input win_full_req_t                  me_win_full_req,
    input logic                           me_win_dec_req_valid,
    input logic                           win_me_dec_req_ready,
    input win_dec_req_t                   me_win_dec_req,
    input logic                           me_tc_open_valid,
    input logic                           tc_me_open_ready,
    input motion_open_t                   me_tc_open,
    input logic                           me_tc_write_valid,
    // Only the control fields of a store write are checked here.
    // verilator lint_off UNUSEDSIGNAL
    input result_write_t                  me_tc_write,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           refine_load,
    input logic                           refine_load_ref,
    input mv_component_t  [REF_COUNT-1:0][1:0] listed_held_x,
    input mv_component_t  [REF_COUNT-1:0][1:0] listed_held_y,
    input logic           [REF_COUNT-1:0] listed_held_differ,
    input mv_component_t  [REF_COUNT-1:0][1:0] listed_now_x,
    input mv_component_t  [REF_COUNT-1:0][1:0] listed_now_y
);

  localparam int READ_LATENCY = (WIN_FULL_LATENCY > WIN_DEC_LATENCY) ?
      WIN_FULL_LATENCY : WIN_DEC_LATENCY;

  logic        [READ_LATENCY-1:0] checker_reads_q;
  int unsigned                    checker_tokens_q;
  int unsigned                    checker_dones_q;
  int unsigned                    checker_releases_q;
  int unsigned                    checker_opens_q;
  int unsigned                    checker_closes_q;
  logic                           checker_token_take;
  logic                           checker_open_fire;
  logic                           checker_close;
  logic                           checker_listed_current;

  assign checker_token_take = sf_me_token_valid && sf_me_token_ready;
  assign checker_open_fire  = me_tc_open_valid && tc_me_open_ready;
  assign checker_close      = me_tc_write_valid && me_tc_write.last;

  // fill list that a load reads against the one its own cycle would give
  assign checker_listed_current =
      listed_held_x[refine_load_ref] == listed_now_x[refine_load_ref] &&
      listed_held_y[refine_load_ref] == listed_now_y[refine_load_ref] &&
      listed_held_differ[refine_load_ref] ==
      ((listed_now_x[refine_load_ref][1] != listed_now_x[refine_load_ref][0]) ||
       (listed_now_y[refine_load_ref][1] != listed_now_y[refine_load_ref][0]));

  // window reads still in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_reads_q <= '0;
    end else begin
      checker_reads_q <= {
        checker_reads_q[READ_LATENCY-2:0],
        (me_win_full_req_valid && win_me_full_req_ready) ||
            (me_win_dec_req_valid && win_me_dec_req_ready)
      };
    end
  end

  // CTU counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_tokens_q   <= 0;
      checker_dones_q    <= 0;
      checker_releases_q <= 0;
      checker_opens_q    <= 0;
      checker_closes_q   <= 0;
    end else begin
      checker_tokens_q   <= checker_tokens_q + 32'(checker_token_take);
      checker_dones_q    <= checker_dones_q + 32'(me_win_ctu_done);
      checker_releases_q <= checker_releases_q + 32'(me_sf_release);
      checker_opens_q    <= checker_opens_q + 32'(checker_open_fire);
      checker_closes_q   <= checker_closes_q + 32'(checker_close);
    end
  end

  // Checkers are never synthesized, so the reset in disable iff is waived for lint.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  motion_controls_known_a :
  assert property (!$isunknown(
      {
        sf_me_token_ready,
        me_sf_rd_en,
        me_sf_release,
        me_win_ctu_done,
        me_win_full_req_valid,
        me_win_dec_req_valid,
        me_tc_open_valid,
        me_tc_write_valid
      }
  ))
  else $error("motion: unknown control output");

  motion_token_stable_a :
  assert property (sf_me_token_valid && !sf_me_token_ready |=> sf_me_token_valid && $stable(
      sf_me_token
  ))
  else $error("motion: token changed while stalled");

  motion_open_stable_a :
  assert property (me_tc_open_valid && !tc_me_open_ready |=> me_tc_open_valid && $stable(
      me_tc_open
  ))
  else $error("motion: CTU open changed while stalled");

  motion_full_stable_a :
  assert property (me_win_full_req_valid && !win_me_full_req_ready |=>
                   me_win_full_req_valid && $stable(me_win_full_req))
  else $error("motion: full read changed while held");

  motion_dec_stable_a :
  assert property (me_win_dec_req_valid && !win_me_dec_req_ready |=>
                   me_win_dec_req_valid && $stable(me_win_dec_req))
  else $error("motion: decimated read changed while held");

  motion_write_known_a :
  assert property (me_tc_write_valid |-> !$isunknown(
      {me_tc_write.last, me_tc_write.view, me_tc_write.half, me_tc_write.word}
  ))
  else $error("motion: store write with unknown control");

  // one CTU open at the classifier at a time, and writes only while it is
  motion_open_order_a :
  assert property (checker_open_fire |-> checker_closes_q == checker_opens_q &&
                   checker_opens_q < checker_tokens_q)
  else $error("motion: CTU opened before the last one closed or before its token");

  motion_write_open_a :
  assert property (me_tc_write_valid |-> checker_closes_q < checker_opens_q)
  else $error("motion: store write with no CTU open");

  // window reads wait for the ready bits of the head CTU
  motion_dec_ready_a :
  assert property (me_win_dec_req_valid |-> win_me_coarse_ready[me_win_dec_req.ref_sel])
  else $error("motion: decimated read before coarse ready");

  motion_full_ready_a :
  assert property (me_win_full_req_valid |-> win_me_fine_ready[me_win_full_req.ref_sel])
  else $error("motion: full read before fine ready");

  motion_dec_known_a :
  assert property (me_win_dec_req_valid |-> !$isunknown(me_win_dec_req))
  else $error("motion: decimated read with unknown coordinates");

  motion_full_known_a :
  assert property (me_win_full_req_valid |-> !$isunknown(me_win_full_req))
  else $error("motion: full read with unknown coordinates");

  motion_done_colmv_a :
  assert property (me_win_ctu_done |-> $past(win_me_colmv_ready))
  else $error("motion: CTU done before the co-located field was ready");

  // one done per CTU, after its reads returned
  motion_done_quiet_a :
  assert property (me_win_ctu_done |-> !(|checker_reads_q) && !me_win_full_req_valid &&
                   !me_win_dec_req_valid)
  else $error("motion: CTU done with a window read in flight");

  motion_done_count_a :
  assert property (me_win_ctu_done |-> checker_dones_q < checker_tokens_q)
  else $error("motion: more CTU done pulses than tokens");

  motion_release_count_a :
  assert property (me_sf_release |-> checker_releases_q < checker_tokens_q)
  else $error("motion: more releases than tokens");

  motion_done_closed_a :
  assert property (me_win_ctu_done |-> checker_dones_q < checker_opens_q)
  else $error("motion: CTU done before it was opened");

  // the fill list is registered a cycle ahead, so a load needs it unchanged since then
  motion_fill_current_a :
  assert property (refine_load |-> checker_listed_current)
  else $error("motion: refinement load read a fill list older than its inputs");

  motion_source_read_a :
  assert property (me_sf_rd_en |-> checker_releases_q < checker_tokens_q)
  else $error("motion: source read with no entry held");

  // verilator lint_on SYNCASYNCNET

endmodule
`endif
