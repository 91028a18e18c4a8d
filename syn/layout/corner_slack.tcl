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

# reset release
# The routed SDC holds the reset port's delays without the cut, which is lifted again
# in case an earlier step wrote it back.
set ::sta_recovery_removal_checks_enabled 1
time_reset_release
set reset [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# worst path of one check kind, as "slack start end"
proc worst_check {corner delay roles from} {
  set worst ""
  foreach path [find_timing_paths -from $from -path_delay $delay -corner $corner \
                  -group_path_count 1] {
    if {[$path check_role] ni $roles} {
      continue
    }
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
    }
  }
  if {$worst eq ""} {
    error "no [join $roles /] check from [llength $from] ports at $corner"
  }
  return $worst
}

# each corner
foreach corner {WC BC} {
  tree_arrivals $corner
  puts "corner $corner setup [format %.1f [worst_slack -corner $corner -max]]"
  puts "corner $corner hold [format %.1f [worst_slack -corner $corner -min]]"
  puts "corner $corner recovery [format %.1f [lindex [worst_check $corner max recovery $reset] 0]]"
  puts "corner $corner removal [format %.1f [lindex [worst_check $corner min removal $reset] 0]]"
  lassign [worst_check $corner min {hold {output hold}} $data_inputs] slack start end
  puts [format "worst hold from an input port at %s: %.1f ps, %s to %s" $corner $slack $start $end]
}
puts [format "reference %s WC %.1f BC %.1f" [get_full_name $reference] \
  [get_property $reference arrival_max_rise] [get_property $reference arrival_min_rise]]
