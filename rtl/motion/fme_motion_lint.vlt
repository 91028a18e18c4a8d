`verilator_config
// The shared package declares constants for every unit, so most are unused here.
lint_off -rule UNUSEDPARAM -file "*fme_pkg.sv"
