rtl/common/fme_reset_sync.sv
rtl/common/fme_ram_sp.sv
rtl/common/fme_ram_1r1w.sv
rtl/common/fme_fifo.sv
rtl/common/fme_skid.sv
-f rtl/fme_macros.f
