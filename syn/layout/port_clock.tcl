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

# register in the middle of the tree
# The slow corner's late arrival and the fast corner's early arrival are the largest
# and smallest of every corner, so the two pin properties give each corner's own tree.
proc middle_register {} {
  lassign [tree_arrivals WC] earliest latest
  set middle_wc [expr {($earliest + $latest) / 2.0}]
  lassign [tree_arrivals BC] earliest latest
  set middle_bc [expr {($earliest + $latest) / 2.0}]
  set best ""
  foreach pin [all_registers -clock_pins -rise_clock clk] {
    set wc [get_property $pin arrival_max_rise]
    set bc [get_property $pin arrival_min_rise]
    set distance [expr {abs($wc - $middle_wc) + abs($bc - $middle_bc)}]
    if {$best eq "" || $distance < $best_distance} {
      set best $pin
      set best_distance $distance
      set best_arrivals [list $wc $bc]
    }
  }
  if {$best eq ""} {
    error "no register clocked by clk"
  }
  puts [format "reference %s WC %.1f of middle %.1f, BC %.1f of middle %.1f" \
    [get_full_name $best] [lindex $best_arrivals 0] $middle_wc [lindex $best_arrivals 1] $middle_bc]
  return $best
}

# port delays against one register
# OpenSTA keeps a delay for each reference pin, so the port delays are read back from
# the constraints, removed and set again with the register as -reference_pin.
proc anchor_ports {pin} {
  set file [file tempfile path port_delays.sdc]
  close $file
  write_sdc -no_timestamp $path
  set channel [open $path]
  set constraints [string map [list "\\\n" " "] [read $channel]]
  close $channel
  file delete $path

  set reference "-reference_pin \[get_pins {[get_full_name $pin]}\]"
  set delays {}
  foreach line [split $constraints "\n"] {
    if {![regexp {^set_(input|output)_delay } $line]} {
      continue
    }
    regsub {\s-reference_pin \[get_pins \{[^\}]*\}\]} $line "" line
    if {![regsub {\s-add_delay\s} $line " -add_delay $reference " line]} {
      error "unexpected port delay: $line"
    }
    lappend delays $line
  }
  if {[llength $delays] == 0} {
    error "no port delays to anchor"
  }

  unset_input_delay -clock clk [all_inputs]
  unset_output_delay -clock clk [all_outputs]
  foreach line $delays {
    eval $line
  }
}

# reference pins of the port delays in a written SDC
proc sdc_reference_pins {path} {
  set channel [open $path]
  set constraints [read $channel]
  close $channel
  set pins {}
  foreach {match pin} [regexp -all -inline {\-reference_pin \[get_pins \{([^\}]*)\}\]} $constraints] {
    if {$pin ni $pins} {
      lappend pins $pin
    }
  }
  return $pins
}

# lift the cut on the reset port, which must carry port delays of its own
proc time_reset_release {} {
  set reset [get_ports -quiet rst_n]
  if {[llength $reset] != 1} {
    error "no reset port rst_n"
  }
  unset_path_exceptions -from $reset
  set paths [find_timing_paths -from $reset -path_delay min_max -group_path_count 1]
  if {[llength $paths] == 0} {
    error "rst_n reaches no timed check"
  }
}
