rtl/checkers/fme_fifo_checker.sv
rtl/checkers/fme_skid_checker.sv
rtl/checkers/fme_ram_sp_checker.sv
rtl/checkers/fme_ram_1r1w_checker.sv
rtl/checkers/fme_common_binds.sv
rtl/checkers/fme_window_checker.sv
rtl/checkers/fme_window_walker_checker.sv
rtl/checkers/fme_window_fill_checker.sv
rtl/checkers/fme_window_full_write_twin.sv
rtl/checkers/fme_window_dec_write_twin.sv
