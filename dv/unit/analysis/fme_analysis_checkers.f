rtl/checkers/fme_analysis_checker.sv
rtl/checkers/fme_spatial_checker.sv
rtl/checkers/fme_direction_checker.sv
