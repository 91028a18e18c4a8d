# earliest and latest register clock arrival of the block's own tree at one corner,
# from the rising-edge block of report_clock_latency
proc tree_arrivals {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -scenes $corner
  set report [sta::redirect_string_end]
  set rising [lindex [split [string map {"fall -> fall" "\x01"} $report] "\x01"] 0]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $rising -> earliest latest]} {
    error "no clock latency of clk at $corner"
  }
  puts "tree $corner $earliest $latest"
  return [list $earliest $latest]
}

# neighbour clock latency
# The neighbour clock takes the middle of the block's own tree. A single constraint
# mode holds one latency for setup and one for hold at every corner, so setup takes
# the slow corner's tree and hold the fast one's, where each check binds. Hold at the
# slow corner is then timed against a neighbour that is earlier than it would be,
# which is safe. corner_slack.tcl times each corner alone.
proc align_port_clock {setup_corner hold_corner} {
  set clock [get_clocks clk_ports]
  foreach {analysis corner} [list -max $setup_corner -min $hold_corner] {
    if {![info exists middle($corner)]} {
      lassign [tree_arrivals $corner] earliest latest
      set middle($corner) [expr {($earliest + $latest) / 2.0}]
    }
    set_clock_latency -source $analysis $middle($corner) $clock
  }
}
