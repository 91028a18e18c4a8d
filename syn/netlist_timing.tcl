# Repair and timing of a synthesized netlist before placement, at the slow corner with
# the RAM macros' own Liberty timing. Each report stands after a heading line, for
# syn/synth_report.py.
foreach library $::env(NETLIST_LIBS) {
  read_liberty $library
}
foreach lef $::env(NETLIST_LEFS) {
  read_lef $lef
}
read_verilog $::env(NETLIST_FILE)
link_design $::env(NETLIST_TOP)
read_sdc $::env(NETLIST_SDC)
source $::env(NETLIST_RC)
set_dont_use $::env(NETLIST_DONT_USE)

puts "== synthesized"
report_worst_slack -max -digits 1

# buffer trees and sizes for the cells' slew and load limits, as layout builds them
# before placement
# Synthesis leaves the trees of heavy nets to layout, so the netlist is timed only after
# they are built. No setup repair follows, so a path that misses here must be mended in
# the RTL. No cell is placed and wires are not counted, which the synthesis estimate
# does.
repair_design -pre_placement
puts "== buffered"
report_design_area
report_worst_slack -max -digits 1

# worst path ending in each unit, one for each path group
foreach instance $::env(NETLIST_UNITS) {
  set cells [get_cells -quiet $instance/*]
  puts "== unit $instance [llength $cells] cells"
  if {[llength $cells] > 0} {
    report_checks -path_delay max -digits 1 -to $cells
  }
}
puts "== outputs"
report_checks -path_delay max -digits 1 -to [all_outputs]

# worst path out of and into each kind of RAM macro
set macros {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  dict lappend macros [get_property $cell ref_name] $cell
}
foreach {master cells} $macros {
  puts "== macro $master [llength $cells] cells"
  report_checks -path_delay max -digits 1 -from $cells
  report_checks -path_delay max -digits 1 -to $cells
}
puts "== end"
