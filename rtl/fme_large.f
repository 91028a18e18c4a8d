rtl/fme_pkg.sv
rtl/job/fme_job_pkg.sv
rtl/window/fme_window_pkg.sv
rtl/decision/fme_decision_pkg.sv
rtl/common/fme_reset_sync.sv
rtl/common/fme_ram_sp.sv
rtl/common/fme_ram_1r1w.sv
rtl/common/fme_fifo.sv
rtl/common/fme_skid.sv
rtl/axi/fme_axi_manager.sv
rtl/job/fme_job.sv
rtl/job/fme_job_context.sv
rtl/job/fme_job_dispatch.sv
rtl/job/fme_job_fetch.sv
rtl/job/fme_job_slots.sv
rtl/job/fme_regfile.sv
rtl/source/fme_decimator.sv
rtl/source/fme_source_fetch.sv
rtl/window/fme_window.sv
rtl/window/fme_window_arbiter.sv
rtl/window/fme_window_colmv.sv
rtl/window/fme_window_control.sv
rtl/window/fme_window_dec_land.sv
rtl/window/fme_window_dec_read.sv
rtl/window/fme_window_dec_write.sv
rtl/window/fme_window_full_land.sv
rtl/window/fme_window_full_read.sv
rtl/window/fme_window_full_write.sv
rtl/window/fme_window_ring.sv
rtl/window/fme_window_walker.sv
rtl/analysis/fme_analysis.sv
rtl/analysis/fme_direction.sv
rtl/analysis/fme_intra_shortlist.sv
rtl/analysis/fme_sobel_bin.sv
rtl/analysis/fme_spatial.sv
rtl/motion/fme_motion.sv
rtl/motion/fme_motion_coarse.sv
rtl/motion/fme_motion_mv_line.sv
rtl/motion/fme_motion_partition.sv
rtl/motion/fme_motion_refine.sv
rtl/motion/fme_motion_sad_engine.sv
rtl/motion/fme_motion_tie_key.sv
rtl/motion/fme_motion_coarse_weight.sv
rtl/decision/fme_decision.sv
rtl/decision/fme_decision_cost.sv
rtl/decision/fme_decision_emit.sv
rtl/decision/fme_decision_tree.sv
rtl/decision/fme_mode_decision.sv
rtl/decision/fme_temporal.sv
rtl/writer/fme_record_writer.sv
rtl/fme_top.sv
rtl/fme_top_large.sv
