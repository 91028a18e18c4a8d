`verilator_config
// Each unit is linted alone and reads only part of the shared packages. Unused package
// constants are judged by the lint of the full builds, which use the whole packages.
lint_off -rule UNUSEDPARAM -file "*/fme_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fme_decision_pkg.sv"
