[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top fme_mutant_8_miter fme_pkg.sv fme_window_pkg.sv mutant_8.sv
prep -top fme_mutant_8_miter

[files]
../../rtl/fme_pkg.sv
../../rtl/window/fme_window_pkg.sv
mutant_8.sv
