rtl/decision/fme_decision_pkg.sv
rtl/decision/fme_temporal.sv
rtl/decision/fme_decision_cost.sv
rtl/decision/fme_decision_tree.sv
rtl/decision/fme_decision_emit.sv
rtl/decision/fme_decision.sv
rtl/decision/fme_mode_decision.sv
