rtl/motion/fme_motion_sad_engine.sv
rtl/motion/fme_motion_tie_key.sv
rtl/motion/fme_motion_coarse_weight.sv
rtl/motion/fme_motion_coarse.sv
rtl/motion/fme_motion_partition.sv
rtl/motion/fme_motion_refine.sv
rtl/motion/fme_motion_mv_line.sv
rtl/motion/fme_motion.sv
