`ifndef SYNTHESIS
module fme_decision_checker
  import fme_pkg::*;
  import fme_decision_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        tc_dec_result_valid,
    input logic        tc_dec_result_ready,
    input classified_t tc_dec_result,
    input logic        ana_dec_result_valid,
    input logic        ana_dec_result_ready,
    input analysis_t   ana_dec_result,
    input logic        dec_rw_beat_valid,
    input logic        dec_rw_beat_ready,
    input wr_beat_t    dec_rw_beat,
    input logic        decision_release,
    input ctu_tag_t    decision_analysis_tag
);

  localparam int STREAM_BEATS = MFIELD_BEATS + DEC_BEATS;

  logic                          checker_beat_fire;
  logic        [            5:0] checker_controls;
  logic        [BLOCK_COUNT-1:0] checker_covered_q;
  logic                          checker_overlap_q;
  int unsigned                   checker_beat_q;
  int unsigned                   checker_leaves_q;
  int unsigned                   checker_header_leaves_q;
  ctu_tag_t                      checker_tag_q;
  logic        [BLOCK_COUNT-1:0] checker_leaf_blocks;
  logic        [BLOCK_COUNT-1:0] checker_picture_blocks;
  logic                          checker_leaf_beat;
  logic                          checker_header_beat;
  logic                          checker_kind_ok;

  assign checker_beat_fire = dec_rw_beat_valid && dec_rw_beat_ready;
  assign checker_controls = {
    tc_dec_result_valid,
    tc_dec_result_ready,
    ana_dec_result_valid,
    ana_dec_result_ready,
    dec_rw_beat_valid,
    dec_rw_beat_ready
  };
  assign checker_header_beat = (checker_beat_q == STREAM_BEATS);
  assign checker_leaf_beat = (checker_beat_q > STREAM_BEATS);

  // expected kind at this position of the CTU stream
  always_comb begin
    if (checker_beat_q < MFIELD_BEATS) begin
      checker_kind_ok = (dec_rw_beat.kind == BEAT_MFIELD) && !dec_rw_beat.last;
    end else if (checker_beat_q < STREAM_BEATS) begin
      checker_kind_ok = (dec_rw_beat.kind == BEAT_DEC) && !dec_rw_beat.last;
    end else begin
      checker_kind_ok = (dec_rw_beat.kind == BEAT_RECORD);
    end
  end

  // blocks of the leaf on the bus, and blocks inside the picture
  always_comb begin
    logic [2:0] x;
    logic [2:0] y;
    logic [3:0] span;
    x    = dec_rw_beat.data[2:0];
    y    = dec_rw_beat.data[5:3];
    span = 4'd1 << dec_rw_beat.data[7:6];
    checker_leaf_blocks    = '0;
    checker_picture_blocks = '0;
    for (int row = 0; row < 8; row++) begin
      for (int column = 0; column < 8; column++) begin
        if (column >= int'(x) && column < int'(x) + int'(span) &&
            row >= int'(y) && row < int'(y) + int'(span)) begin
          checker_leaf_blocks[8*row+column] = 1'b1;
        end
        if (8 * column < int'(dec_rw_beat.tag.width_in) &&
            8 * row < int'(dec_rw_beat.tag.height_in)) begin
          checker_picture_blocks[8*row+column] = 1'b1;
        end
      end
    end
  end

  // stream position and coverage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_beat_q          <= 0;
      checker_leaves_q        <= 0;
      checker_header_leaves_q <= 0;
      checker_covered_q       <= '0;
      checker_overlap_q       <= 1'b0;
      checker_tag_q           <= '0;
    end else if (checker_beat_fire) begin
      if (dec_rw_beat.last) begin
        checker_beat_q    <= 0;
        checker_leaves_q  <= 0;
        checker_covered_q <= '0;
        checker_overlap_q <= 1'b0;
      end else begin
        checker_beat_q <= checker_beat_q + 1;
        if (checker_leaf_beat) begin
          checker_leaves_q  <= checker_leaves_q + 1;
          checker_covered_q <= checker_covered_q | checker_leaf_blocks;
          checker_overlap_q <= checker_overlap_q || |(checker_covered_q & checker_leaf_blocks);
        end
      end
      if (checker_header_beat) begin
        checker_header_leaves_q <= int'(dec_rw_beat.data[31:24]);
      end
      if (checker_beat_q == 0) begin
        checker_tag_q <= dec_rw_beat.tag;
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n); decision_controls_known_a :
  assert property (!$isunknown(checker_controls))
  else $error("decision: unknown handshake");

  // stable while stalled
  decision_classified_held_a :
  assert property (tc_dec_result_valid && !tc_dec_result_ready |=> tc_dec_result_valid && $stable(
      tc_dec_result
  ))
  else $error("decision: classified result dropped or changed while stalled");

  decision_analysis_held_a :
  assert property (ana_dec_result_valid && !ana_dec_result_ready |=>
                   ana_dec_result_valid && $stable(
      ana_dec_result
  ))
  else $error("decision: analysis dropped or changed while stalled");

  decision_beat_held_a :
  assert property (dec_rw_beat_valid && !dec_rw_beat_ready |=> dec_rw_beat_valid && $stable(
      dec_rw_beat
  ))
  else $error("decision: beat dropped or changed while stalled");

  // join in order
  decision_release_pairs_a :
  assert property (decision_release |-> tc_dec_result_valid && tc_dec_result_ready)
  else $error("decision: release without a classified result");

  decision_join_tags_a :
  assert property (decision_release |-> tc_dec_result.motion.tag == decision_analysis_tag)
  else
    $error(
        "decision: classified CTU %0d joined with analysis of CTU %0d",
        tc_dec_result.motion.tag.index,
        decision_analysis_tag.index
    );

  // stream shape
  decision_beat_kind_a :
  assert property (checker_beat_fire |-> checker_kind_ok)
  else $error("decision: beat %0d of kind %0d out of order", checker_beat_q, dec_rw_beat.kind);

  decision_beat_tag_a :
  assert property (checker_beat_fire && checker_beat_q != 0 |-> dec_rw_beat.tag == checker_tag_q)
  else $error("decision: tag changed inside a CTU");

  decision_leaf_size_a :
  assert property (checker_beat_fire && checker_leaf_beat |->
                   int'(dec_rw_beat.data[2:0]) % (1 << dec_rw_beat.data[7:6]) == 0 &&
                   int'(dec_rw_beat.data[5:3]) % (1 << dec_rw_beat.data[7:6]) == 0)
  else
    $error(
        "decision: leaf at %0d,%0d not aligned to its size",
        dec_rw_beat.data[2:0],
        dec_rw_beat.data[5:3]
    );

  // quadtree covers the in-picture part exactly once
  decision_leaf_overlap_a :
  assert property (checker_beat_fire && checker_leaf_beat |->
                   !checker_overlap_q && (checker_covered_q & checker_leaf_blocks) == '0)
  else $error("decision: CTU %0d covers a block twice", dec_rw_beat.tag.index);

  decision_coverage_a :
  assert property (checker_beat_fire && dec_rw_beat.last && checker_leaf_beat |->
                   (checker_covered_q | checker_leaf_blocks) == checker_picture_blocks)
  else
    $error(
        "decision: CTU %0d leaves cover %h, picture part %h",
        dec_rw_beat.tag.index,
        checker_covered_q | checker_leaf_blocks,
        checker_picture_blocks
    );

  decision_last_is_leaf_a :
  assert property (checker_beat_fire && dec_rw_beat.last |-> checker_leaf_beat)
  else $error("decision: record of CTU %0d ends without a leaf", dec_rw_beat.tag.index);

  decision_leaf_count_a :
  assert property (checker_beat_fire && dec_rw_beat.last |->
                   checker_leaves_q + 1 == checker_header_leaves_q)
  else
    $error(
        "decision: header counts %0d leaves, record has %0d",
        checker_header_leaves_q,
        checker_leaves_q + 1
    );

  decision_backpressure_c :
  cover property (dec_rw_beat_valid && !dec_rw_beat_ready);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_decision fme_decision_checker u_fme_decision_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tc_dec_result_valid(tc_dec_result_valid),
    .tc_dec_result_ready(tc_dec_result_ready),
    .tc_dec_result(tc_dec_result),
    .ana_dec_result_valid(ana_dec_result_valid),
    .ana_dec_result_ready(ana_dec_result_ready),
    .ana_dec_result(ana_dec_result),
    .dec_rw_beat_valid(dec_rw_beat_valid),
    .dec_rw_beat_ready(dec_rw_beat_ready),
    .dec_rw_beat(dec_rw_beat),
    .decision_release(decision_release),
    .decision_analysis_tag(decision_analysis.tag)
);
`endif
