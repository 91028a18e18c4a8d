rtl/checkers/fme_analysis_checker.sv
rtl/checkers/fme_axi_manager_checker.sv
rtl/checkers/fme_cover_timing.sv
rtl/checkers/fme_decision_checker.sv
rtl/checkers/fme_direction_checker.sv
rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_job_checker.sv
rtl/checkers/fme_motion_checker.sv
rtl/checkers/fme_motion_coarse_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_ram_sp_checker.sv
rtl/checkers/fme_record_writer_checker.sv
rtl/checkers/fme_regfile_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_source_fetch_checker.sv
rtl/checkers/fme_spatial_checker.sv
rtl/checkers/fme_temporal_checker.sv
rtl/checkers/fme_window_checker.sv
rtl/checkers/fme_window_walker_checker.sv
rtl/checkers/fme_window_fill_checker.sv
rtl/checkers/fme_common_binds.sv
rtl/checkers/fme_cover_binds.sv
rtl/checkers/fme_datapath_binds.sv
rtl/checkers/fme_job_binds.sv
rtl/checkers/fme_motion_binds.sv
rtl/checkers/fme_formal_twins.sv
rtl/checkers/fme_cover_points.sv
rtl/checkers/fme_record_writer_twin.sv
rtl/checkers/fme_job_twin.sv
rtl/checkers/fme_job_context_twin.sv
rtl/checkers/fme_window_full_write_twin.sv
rtl/checkers/fme_window_dec_write_twin.sv
