[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top fme_mutant_24_miter fme_pkg.sv mutant_24.sv
prep -top fme_mutant_24_miter

[files]
../../rtl/fme_pkg.sv
mutant_24.sv
