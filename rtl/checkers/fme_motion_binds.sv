`ifndef SYNTHESIS
bind fme_motion fme_motion_checker u_fme_motion_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sf_me_token_valid    (sf_me_token_valid),
    .sf_me_token_ready    (sf_me_token_ready),
    .sf_me_token          (sf_me_token),
    .me_sf_rd_en          (me_sf_rd_en),
    .me_sf_release        (me_sf_release),
    .win_me_coarse_ready  (win_me_coarse_ready),
    .win_me_fine_ready    (win_me_fine_ready),
    .win_me_colmv_ready   (win_me_colmv_ready),
    .me_win_ctu_done      (me_win_ctu_done),
    .me_win_full_req_valid(me_win_full_req_valid),
    .me_win_full_req      (me_win_full_req),
    .me_win_dec_req_valid (me_win_dec_req_valid),
    .me_win_dec_req       (me_win_dec_req),
    .me_tc_result_valid   (me_tc_result_valid),
    .me_tc_result_ready   (me_tc_result_ready),
    .me_tc_result         (me_tc_result)
);
`endif
