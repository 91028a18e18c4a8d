rtl/fme_pkg.sv
-f rtl/fme_macros.f
rtl/common/fme_ram_sp.sv
rtl/common/fme_ram_1r1w.sv
rtl/common/fme_fifo.sv
rtl/common/fme_skid.sv
rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_ram_sp_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_common_binds.sv
rtl/decision/fme_decision_pkg.sv
rtl/decision/fme_temporal.sv
rtl/decision/fme_decision_cost.sv
rtl/decision/fme_decision_tree.sv
rtl/decision/fme_decision_emit.sv
rtl/decision/fme_decision.sv
rtl/decision/fme_mode_decision.sv
rtl/checkers/fme_temporal_checker.sv
rtl/checkers/fme_decision_checker.sv
dv/unit/decision/fme_decision_model_pkg.sv
dv/unit/decision/fme_decision_tb.sv
