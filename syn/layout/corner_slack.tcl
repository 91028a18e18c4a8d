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

# port reference
# The ports must be timed against one register of the routed tree, or the slacks
# below would take an ideal clock at the far side.
set references [sdc_reference_pins $::env(LAYOUT_SDC)]
if {[llength $references] != 1} {
  error "expected one reference pin of the port delays, found [llength $references]"
}
set reference [get_pins [lindex $references 0]]
if {[llength $reference] != 1} {
  error "reference pin [lindex $references 0] not found"
}

# each corner
foreach corner {WC BC} {
  tree_arrivals $corner
  puts "corner $corner setup [format %.1f [worst_slack -corner $corner -max]]"
  puts "corner $corner hold [format %.1f [worst_slack -corner $corner -min]]"
}
puts [format "reference %s WC %.1f BC %.1f" [get_full_name $reference] \
  [get_property $reference arrival_max_rise] [get_property $reference arrival_min_rise]]
