`ifndef SYNTHESIS
bind fme_top fme_cover_timing u_fme_cover_timing (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .reg_job_req_valid    (reg_job_req_valid),
    .reg_job_req_write    (reg_job_req_write),
    .reg_job_req_addr     (reg_job_req_addr),
    .job_reg_req_ready    (job_reg_req_ready),
    .reg_job_cpl_pop      (reg_job_cpl_pop),
    .job_reg_cpl_count    (job_reg_cpl_count),
    .job_reg_cpl_error    (job_reg_cpl_error),
    .job_reg_abort_done   (job_reg_abort_done),
    .job_reg_commit_reject(job_reg_commit_reject),
    .job_slot_cfg         (job_slot_cfg),
    .job_slot_state       (job_slot_state),
    .rw_job_ctu_done_valid(rw_job_ctu_done_valid),
    .rw_job_ctu_done_slot (rw_job_ctu_done_slot)
);
`endif
