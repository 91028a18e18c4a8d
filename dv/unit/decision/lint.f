rtl/fme_pkg.sv
-f rtl/fme_common.f
-f rtl/decision/fme_decision.f
-f rtl/checkers/fme_checkers.f
rtl/checkers/fme_temporal_checker.sv
rtl/checkers/fme_decision_checker.sv
