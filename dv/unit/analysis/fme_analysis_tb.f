rtl/common/fme_skid.sv
rtl/common/fme_ram_sp.sv
-f rtl/checkers/fme_checkers.f
dv/unit/analysis/fme_analysis_tb.sv
