// Synthesis keeps this module whole, because the classifier and the decision unit are
// laid out together as one block so that their result bus stays inside it.
(* keep_hierarchy *)
module fme_mode_decision
  import fme_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  slot_t        [SLOT_COUNT-1:0] job_slot_cfg,
    input  logic                          me_tc_open_valid,
    output logic                          tc_me_open_ready,
    input  motion_open_t                  me_tc_open,
    input  logic                          me_tc_write_valid,
    input  result_write_t                 me_tc_write,
    input  logic                          ana_dec_result_valid,
    output logic                          ana_dec_result_ready,
    input  analysis_t                     ana_dec_result,
    output logic                          dec_rw_beat_valid,
    input  logic                          dec_rw_beat_ready,
    output wr_beat_t                      dec_rw_beat
);

  logic         tc_dec_result_valid;
  logic         tc_dec_result_ready;
  classified_t  tc_dec_result;
  logic         dec_tc_rd_en;
  result_addr_t dec_tc_rd_word;
  result_word_t tc_dec_rd_data;

  // temporal classifier
  fme_temporal u_temporal (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_slot_cfg       (job_slot_cfg),
      .me_tc_open_valid   (me_tc_open_valid),
      .tc_me_open_ready   (tc_me_open_ready),
      .me_tc_open         (me_tc_open),
      .me_tc_write_valid  (me_tc_write_valid),
      .me_tc_write        (me_tc_write),
      .tc_dec_result_valid(tc_dec_result_valid),
      .tc_dec_result_ready(tc_dec_result_ready),
      .tc_dec_result      (tc_dec_result),
      .dec_tc_rd_en       (dec_tc_rd_en),
      .dec_tc_rd_word     (dec_tc_rd_word),
      .tc_dec_rd_data     (tc_dec_rd_data)
  );

  // decision
  fme_decision u_decision (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_slot_cfg        (job_slot_cfg),
      .tc_dec_result_valid (tc_dec_result_valid),
      .tc_dec_result_ready (tc_dec_result_ready),
      .tc_dec_result       (tc_dec_result),
      .dec_tc_rd_en        (dec_tc_rd_en),
      .dec_tc_rd_word      (dec_tc_rd_word),
      .tc_dec_rd_data      (tc_dec_rd_data),
      .ana_dec_result_valid(ana_dec_result_valid),
      .ana_dec_result_ready(ana_dec_result_ready),
      .ana_dec_result      (ana_dec_result),
      .dec_rw_beat_valid   (dec_rw_beat_valid),
      .dec_rw_beat_ready   (dec_rw_beat_ready),
      .dec_rw_beat         (dec_rw_beat)
  );

endmodule
