[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top fme_mutant_19_miter fme_pkg.sv fme_decision_pkg.sv mutant_19.sv
prep -top fme_mutant_19_miter

[files]
../../rtl/fme_pkg.sv
../../rtl/decision/fme_decision_pkg.sv
mutant_19.sv
