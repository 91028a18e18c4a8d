rtl/fme_pkg.sv
rtl/common/fme_fifo.sv
rtl/common/fme_ram_1r1w.sv
rtl/analysis/fme_sobel_bin.sv
rtl/analysis/fme_intra_shortlist.sv
rtl/analysis/fme_spatial.sv
rtl/analysis/fme_direction.sv
rtl/analysis/fme_analysis.sv
