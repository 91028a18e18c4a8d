rtl/window/fme_window_pkg.sv
rtl/window/fme_window_walker.sv
rtl/window/fme_window_arbiter.sv
rtl/window/fme_window_colmv.sv
rtl/window/fme_window_full_land.sv
rtl/window/fme_window_full_write.sv
rtl/window/fme_window_full_read.sv
rtl/window/fme_window_dec_land.sv
rtl/window/fme_window_dec_write.sv
rtl/window/fme_window_dec_read.sv
rtl/window/fme_window_control.sv
rtl/window/fme_window_ring.sv
rtl/window/fme_window.sv
