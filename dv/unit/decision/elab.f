rtl/fme_pkg.sv
-f rtl/fme_common.f
-f rtl/decision/fme_decision.f
