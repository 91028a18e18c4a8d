# timing repair after the clock tree
# The flow's own repair after the tree is skipped (SKIP_CTS_REPAIR_TIMING), because
# it would run before the port delays are tied to a register of the tree.
source [file join [file dirname [info script]] port_clock.tcl]
anchor_ports [middle_register]
repair_timing_helper
detailed_placement
check_placement -verbose

# larger hold repair, where HOLD_BUFFER_PERCENT is set
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  source [file join [file dirname [info script]] hold_repair.tcl]
}
