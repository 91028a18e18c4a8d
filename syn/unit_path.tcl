foreach library $::env(UNIT_LIBS) {
  read_liberty $library
}
read_verilog $::env(UNIT_NETLIST)
link_design $::env(UNIT_TOP)
read_sdc $::env(UNIT_SDC)

# worst path, then the worst between registers
report_checks -path_delay max -digits 1 -fields {fanout}
if {[llength [all_registers]] > 0} {
  report_checks -path_delay max -digits 1 -fields {fanout} \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]
}
report_worst_slack -max -digits 1
