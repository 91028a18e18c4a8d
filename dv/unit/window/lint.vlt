`verilator_config
// The unit is linted alone and reads only part of the shared package. Unused package
// constants are judged by the lint of the full builds, which use the whole package.
lint_off -rule UNUSEDPARAM -file "*/fme_pkg.sv"
