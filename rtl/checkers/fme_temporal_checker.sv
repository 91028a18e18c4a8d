`ifndef SYNTHESIS
module fme_temporal_checker
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 me_tc_open_valid,
    input logic                 tc_me_open_ready,
    input motion_open_t         me_tc_open,
    input logic                 me_tc_write_valid,
    input logic                 tc_open,
    input logic                 tc_dec_result_valid,
    input logic                 tc_dec_result_ready,
    input classified_t          tc_dec_result,
    input logic                 tc_valid_s3,
    input logic                 tc_valid_s4,
    input logic                 dec_tc_rd_en,
    input logic           [1:0] tc_full,
    input logic           [1:0] tc_stored
);

  logic              checker_in_fire;
  logic              checker_out_fire;
  logic        [3:0] checker_controls;
  logic              checker_flags_ok;
  int unsigned       checker_count_q;

  assign checker_in_fire = me_tc_open_valid && tc_me_open_ready;
  assign checker_out_fire = tc_dec_result_valid && tc_dec_result_ready;
  assign checker_controls = {
    me_tc_open_valid, tc_me_open_ready, tc_dec_result_valid, tc_dec_result_ready
  };

  // results held in_picture the classifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_count_q <= 0;
    end else begin
      checker_count_q <= checker_count_q + 32'(checker_in_fire) - 32'(checker_out_fire);
    end
  end

  // flags of an outgoing result
  always_comb begin
    temporal_class_t flags;
    logic            in_picture;
    checker_flags_ok = 1'b1;
    for (int node = 0; node < NODE_COUNT; node++) begin
      flags = tc_dec_result.temporal[node];
      in_picture = node_inside(node_t'(node), tc_dec_result.motion.tag.width_in,
                               tc_dec_result.motion.tag.height_in);
      if ((!in_picture || !tc_dec_result.motion.searched[0]) && flags != '0) begin
        checker_flags_ok = 1'b0;
      end
      if ((flags.skip_candidate || flags.early_termination) && !flags.homogeneous) begin
        checker_flags_ok = 1'b0;
      end
      if (node >= NODE_BASE_8 && in_picture && tc_dec_result.motion.searched[0] &&
          !flags.homogeneous) begin
        checker_flags_ok = 1'b0;
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); temporal_controls_known_a :
  assert property (!$isunknown(checker_controls))
  else $error("temporal: unknown handshake");

  temporal_in_held_a :
  assert property (me_tc_open_valid && !tc_me_open_ready |=> me_tc_open_valid && $stable(
      me_tc_open
  ))
  else $error("temporal: CTU open dropped or changed while stalled");

  temporal_write_open_a :
  assert property (me_tc_write_valid |-> tc_open)
  else $error("temporal: store write with no CTU open");

  temporal_out_held_a :
  assert property (tc_dec_result_valid && !tc_dec_result_ready |=> tc_dec_result_valid && $stable(
      tc_dec_result
  ))
  else $error("temporal: classified result dropped or changed while stalled");

  temporal_occupancy_a :
  assert property (checker_count_q <= 2 && (tc_dec_result_valid -> checker_count_q != 0))
  else $error("temporal: %0d results held", checker_count_q);

  temporal_flags_a :
  assert property (tc_dec_result_valid |-> checker_flags_ok)
  else $error("temporal: flags of CTU %0d break the class rules", tc_dec_result.motion.tag.index);

  // the result store is read only for a CTU the decision unit holds
  temporal_store_read_a :
  assert property (dec_tc_rd_en |-> tc_dec_result_valid)
  else $error("temporal: result store read without a classified result");

  temporal_stored_full_a :
  assert property ((tc_stored & ~tc_full) == '0)
  else $error("temporal: stored entry %b not full %b", tc_stored, tc_full);

  temporal_full_c :
  cover property (me_tc_open_valid && !tc_me_open_ready);

  // verilator lint_on SYNCASYNCNET

  // the last classify stage only follows the one before it
  temporal_stage_follows_a :
  assert property (tc_valid_s4 |-> $past(tc_valid_s3))
  else $error("temporal: last stage valid without the stage before it");

endmodule

bind fme_temporal fme_temporal_checker u_fme_temporal_checker (
    .clk(clk),
    .rst_n(rst_n),
    .me_tc_open_valid(me_tc_open_valid),
    .tc_me_open_ready(tc_me_open_ready),
    .me_tc_open(me_tc_open),
    .me_tc_write_valid(me_tc_write_valid),
    .tc_open(tc_open_q),
    .tc_dec_result_valid(tc_dec_result_valid),
    .tc_dec_result_ready(tc_dec_result_ready),
    .tc_dec_result(tc_dec_result),
    .tc_valid_s3(tc_valid_s3_q),
    .tc_valid_s4(tc_valid_s4_q),
    .dec_tc_rd_en(dec_tc_rd_en),
    .tc_full(tc_full_q),
    .tc_stored(tc_stored_q)
);
`endif
