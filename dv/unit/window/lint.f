rtl/fme_pkg.sv
-f rtl/fme_common.f
-f rtl/window/fme_window.f
-f dv/unit/window/checkers.f
