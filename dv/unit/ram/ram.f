rtl/common/fme_ram_sp.sv
rtl/common/fme_ram_1r1w.sv
-f rtl/fme_macros.f
dv/unit/ram/tb_fme_ram.sv
