rtl/fme_pkg.sv
-f rtl/fme_common.f
-f rtl/decision/fme_decision.f
rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_ram_sp_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_common_binds.sv
rtl/checkers/fme_temporal_checker.sv
rtl/checkers/fme_decision_checker.sv
