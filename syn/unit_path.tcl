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

# worst path from a data input straight to an output, which must find none
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
puts "input to output:"
report_checks -path_delay max -digits 1 -fields {fanout} -from $data_inputs -to [all_outputs]
