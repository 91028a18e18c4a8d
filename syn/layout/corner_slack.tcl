# worst setup and hold slack of a routed block at each corner, from its extracted
# parasitics
define_corners WC BC
foreach library $::env(LAYOUT_WC_LIBS) {
  read_liberty -corner WC $library
}
foreach library $::env(LAYOUT_BC_LIBS) {
  read_liberty -corner BC $library
}
read_verilog $::env(LAYOUT_NETLIST)
link_design $::env(LAYOUT_DESIGN)
read_sdc $::env(LAYOUT_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(LAYOUT_SPEF)
source [file join [file dirname [info script]] port_clock.tcl]

# each corner under its own tree's latency
foreach corner {WC BC} {
  align_port_clock $corner $corner
  puts "corner $corner setup [format %.1f [worst_slack -corner $corner -max]]"
  puts "corner $corner hold [format %.1f [worst_slack -corner $corner -min]]"
}
