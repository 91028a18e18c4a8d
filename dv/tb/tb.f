+incdir+dv/tb
dv/tb/fme_tb_pkg.sv
dv/tb/fme_tb_axi_mem.sv
dv/tb/fme_tb_perf_monitor.sv
dv/tb/tb_fme.sv
