# block clock
create_clock -name clk -period 3125 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# skew between units
# The leaves of one unit's tree span 4 to 63 ps at WC, and the branches of the chip
# tree that feed two units are balanced alike, so a neighbour's clock is taken to land
# within 30 ps of this unit's. The skew is added to the maximum port delays and taken
# off the minimum ones, which tightens setup and hold on every port path alike.
set unit_skew 30

# data ports
set reset_port [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# port budgets
# Each port of a block faces a register of the neighbouring block, so a fifth of the
# period is left to the far side at the slow corner.
# Every unit hangs on one balanced chip tree, so the neighbour's register is clocked
# about when this unit's own registers are. The delays are therefore given against
# the block clock, and once the tree is built post_cts.tcl ties them with
# -reference_pin to a register in the middle of the unit's tree. Each corner then
# times the ports against that register's clock at the same corner.
# The reference register's arrival already holds the clock insertion, so the minimum
# input delay is the far register's clock-to-output and wire alone. DFFHQNx1 gives 32
# to 43 ps at BC into light loads, so 40 ps is taken. With the skew taken off, an input
# assumes data no sooner than 10 ps after the reference register, which is what every
# unit keeps at its outputs (minimum output delay 20 - 30 ps).
set_input_delay  -clock clk -max [expr {625 + $unit_skew}] $data_inputs
set_input_delay  -clock clk -min [expr {40 - $unit_skew}]  $data_inputs
set_output_delay -clock clk -max [expr {625 + $unit_skew}] [all_outputs]
set_output_delay -clock clk -min [expr {20 - $unit_skew}]  [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $reset_port]

# chip inputs
# Inputs that come straight from the block's own pins (LAYOUT_CHIP_INPUTS, set for the
# register file, the AXI manager and the record writer) take the top-level minimum of
# 50 ps, which stands for the interconnect's register slice at the block edge.
if {[info exists ::env(LAYOUT_CHIP_INPUTS)] && $::env(LAYOUT_CHIP_INPUTS) ne ""} {
  set chip_inputs {}
  foreach pattern $::env(LAYOUT_CHIP_INPUTS) {
    set ports [get_ports -quiet -filter "direction == input" $pattern]
    if {[llength $ports] == 0} {
      error "no input port matches $pattern of LAYOUT_CHIP_INPUTS"
    }
    set chip_inputs [concat $chip_inputs $ports]
  }
  set_input_delay -clock clk -min 50 $chip_inputs
}

# reset
# rst_n leaves the second flop of the reset synchronizer, which hangs on the same chip
# tree, so its release takes the budgets of a data input. That flop (DFFASRHQNx1) gives
# 37 ps at BC into a light load, and with its net behind it the release comes no sooner
# than the 40 ps taken above. That net runs at the top level, outside every unit, where
# only the synthesis timing of the whole block checks its recovery.
set_input_delay -clock clk -max [expr {625 + $unit_skew}] $reset_port
set_input_delay -clock clk -min [expr {40 - $unit_skew}]  $reset_port

# Synthesis leaves the reset one unbuffered net to every reset-cleared register, and
# until the clock tree is built the ports are timed against an ideal clock, so recovery
# and removal are cut here. post_cts.tcl lifts the cut once the port delays are tied
# to the tree.
set_false_path -from $reset_port
