module fme_window
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH  = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  slot_t           [SLOT_COUNT-1:0]                  job_slot_cfg,
    input  slot_state_t     [SLOT_COUNT-1:0]                  job_slot_state,
    input  logic                                              job_win_pic_valid,
    output logic                                              job_win_pic_ready,
    input  logic            [    SLOT_W-1:0]                  job_win_pic_slot,
    output logic            [ REF_COUNT-1:0]                  win_me_coarse_ready,
    output logic            [ REF_COUNT-1:0]                  win_me_fine_ready,
    output logic                                              win_me_colmv_ready,
    output mv_t             [ REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv,
    input  logic                                              me_win_ctu_done,
    input  logic                                              me_win_full_req_valid,
    output logic                                              win_me_full_req_ready,
    input  win_full_req_t                                     me_win_full_req,
    output win_full_row_t                                     win_me_full_row,
    input  logic                                              me_win_dec_req_valid,
    output logic                                              win_me_dec_req_ready,
    input  win_dec_req_t                                      me_win_dec_req,
    output win_dec_column_t                                   win_me_dec_column,
    output logic                                              win_rd_full_req_valid,
    input  logic                                              win_rd_full_req_ready,
    output rd_req_t                                           win_rd_full_req,
    input  logic                                              win_rd_full_beat_valid,
    input  rd_beat_t                                          win_rd_full_beat,
    output logic                                              win_rd_dec_req_valid,
    input  logic                                              win_rd_dec_req_ready,
    output rd_req_t                                           win_rd_dec_req,
    input  logic                                              win_rd_dec_beat_valid,
    input  rd_beat_t                                          win_rd_dec_beat,
    output logic                                              win_job_err_valid,
    output logic            [    SLOT_W-1:0]                  win_job_err_slot,
    output logic            [SLOT_COUNT-1:0]                  win_job_slot_reading
);

  full_bank_cmd_t [REF_COUNT-1:0][FULL_BANKS-1:0] control_ring_full_cmd;
  word_t [REF_COUNT-1:0] control_ring_full_wdata;
  logic [REF_COUNT-1:0] control_ring_full_read;
  logic [REF_COUNT-1:0][FULL_BANK_W-1:0] control_ring_full_rotate;
  dec_bank_cmd_t [REF_COUNT-1:0][DEC_BANKS-1:0] control_ring_dec_cmd;
  word_t [REF_COUNT-1:0][DEC_GROUPS-1:0] control_ring_dec_wdata;
  logic [REF_COUNT-1:0] control_ring_dec_read;
  logic [REF_COUNT-1:0][DEC_BANK_W-1:0] control_ring_dec_first;
  logic [REF_COUNT-1:0][1:0] control_ring_dec_col;
  word_t [REF_COUNT-1:0][FULL_READ_WORDS-1:0] ring_control_full_words;
  logic [REF_COUNT-1:0][DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0]
      ring_control_dec_span;

  fme_window_control #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .job_slot_cfg(job_slot_cfg),
      .job_slot_state(job_slot_state),
      .job_win_pic_valid(job_win_pic_valid),
      .job_win_pic_ready(job_win_pic_ready),
      .job_win_pic_slot(job_win_pic_slot),
      .win_me_coarse_ready(win_me_coarse_ready),
      .win_me_fine_ready(win_me_fine_ready),
      .win_me_colmv_ready(win_me_colmv_ready),
      .win_me_colmv(win_me_colmv),
      .me_win_ctu_done(me_win_ctu_done),
      .me_win_full_req_valid(me_win_full_req_valid),
      .win_me_full_req_ready(win_me_full_req_ready),
      .me_win_full_req(me_win_full_req),
      .win_me_full_row(win_me_full_row),
      .me_win_dec_req_valid(me_win_dec_req_valid),
      .win_me_dec_req_ready(win_me_dec_req_ready),
      .me_win_dec_req(me_win_dec_req),
      .win_me_dec_column(win_me_dec_column),
      .win_rd_full_req_valid(win_rd_full_req_valid),
      .win_rd_full_req_ready(win_rd_full_req_ready),
      .win_rd_full_req(win_rd_full_req),
      .win_rd_full_beat_valid(win_rd_full_beat_valid),
      .win_rd_full_beat(win_rd_full_beat),
      .win_rd_dec_req_valid(win_rd_dec_req_valid),
      .win_rd_dec_req_ready(win_rd_dec_req_ready),
      .win_rd_dec_req(win_rd_dec_req),
      .win_rd_dec_beat_valid(win_rd_dec_beat_valid),
      .win_rd_dec_beat(win_rd_dec_beat),
      .win_job_err_valid(win_job_err_valid),
      .win_job_err_slot(win_job_err_slot),
      .win_job_slot_reading(win_job_slot_reading),
      .control_ring_full_cmd(control_ring_full_cmd),
      .control_ring_full_wdata(control_ring_full_wdata),
      .control_ring_full_read(control_ring_full_read),
      .control_ring_full_rotate(control_ring_full_rotate),
      .control_ring_dec_cmd(control_ring_dec_cmd),
      .control_ring_dec_wdata(control_ring_dec_wdata),
      .control_ring_dec_read(control_ring_dec_read),
      .control_ring_dec_first(control_ring_dec_first),
      .control_ring_dec_col(control_ring_dec_col),
      .ring_control_full_words(ring_control_full_words),
      .ring_control_dec_span(ring_control_dec_span)
  );

  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ring
    fme_window_ring #(
        .MAX_WIDTH(MAX_WIDTH)
    ) u_ring (
        .clk(clk),
        .rst_n(rst_n),
        .ring_full_cmd(control_ring_full_cmd[ref_index]),
        .ring_full_wdata(control_ring_full_wdata[ref_index]),
        .ring_full_read(control_ring_full_read[ref_index]),
        .ring_full_rotate(control_ring_full_rotate[ref_index]),
        .ring_dec_cmd(control_ring_dec_cmd[ref_index]),
        .ring_dec_wdata(control_ring_dec_wdata[ref_index]),
        .ring_dec_read(control_ring_dec_read[ref_index]),
        .ring_dec_first(control_ring_dec_first[ref_index]),
        .ring_dec_col(control_ring_dec_col[ref_index]),
        .ring_full_words(ring_control_full_words[ref_index]),
        .ring_dec_span(ring_control_dec_span[ref_index])
    );
  end

endmodule
