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
    .win_me_full_req_ready(win_me_full_req_ready),
    .me_win_full_req      (me_win_full_req),
    .me_win_dec_req_valid (me_win_dec_req_valid),
    .win_me_dec_req_ready (win_me_dec_req_ready),
    .me_win_dec_req       (me_win_dec_req),
    .me_tc_open_valid     (me_tc_open_valid),
    .tc_me_open_ready     (tc_me_open_ready),
    .me_tc_open           (me_tc_open),
    .me_tc_write_valid    (me_tc_write_valid),
    .me_tc_write          (me_tc_write)
);
`endif

`ifndef SYNTHESIS
bind fme_motion_coarse fme_motion_coarse_checker #(
    .ENGINES(ENGINES)
) u_fme_motion_coarse_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .column_arrive (column_arrive),
    .column_turn   (column_arrive_meta.turn),
    .column_reverse(column_arrive_meta.reverse),
    .launch_active (launch_active_q),
    .launch_last   (launch_last),
    .launch_lanes  (launch_meta_q.lanes),
    .range_x       (scan_range_x_q),
    .range_y       (scan_range_y_q),
    .lane_stage    (engine_meta_valid_q[ENGINE_LATENCY-1]),
    .lane_first    (lane_meta.first),
    .lane_last     (lane_meta.last),
    .lane_valid    (lane_slot_d),
    .lane_dx       (lane_dx),
    .lane_dy       (lane_dy),
    .table_build   (|build_step_q),
    .table_read    (column_valid_q[0] && column_meta_q[0].candidate),
    .best_valid    (best_valid_q),
    .done          (done_q)
);
`endif
