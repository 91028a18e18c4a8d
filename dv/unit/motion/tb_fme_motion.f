rtl/fme_pkg.sv
-f rtl/fme_common.f
-f rtl/motion/fme_motion.f
rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_ram_sp_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_common_binds.sv
rtl/checkers/fme_motion_checker.sv
rtl/checkers/fme_motion_coarse_checker.sv
rtl/checkers/fme_motion_binds.sv
dv/unit/motion/tb_fme_motion.sv
