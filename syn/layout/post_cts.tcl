# timing repair after the clock tree
# The flow's own repair after the tree is skipped (SKIP_CTS_REPAIR_TIMING), because
# it would run before the port delays are tied to a register of the tree.
source [file join [file dirname [info script]] port_clock.tcl]
anchor_ports [middle_register]

# reset release
# The reset port is cut until now. From here on its recovery and removal are timed,
# so the repairs below size and delay the reset tree along with the data paths.
set ::sta_recovery_removal_checks_enabled 1
time_reset_release

repair_timing_helper
detailed_placement
check_placement -verbose

# larger hold repair, where HOLD_BUFFER_PERCENT is set
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  source [file join [file dirname [info script]] hold_repair.tcl]
}
