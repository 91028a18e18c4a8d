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
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# port budgets
# Each port of a block faces a register of the neighbouring block, so a fifth of the
# period is left to the far side at the slow corner. The minimum delays are the far
# register's clock-to-output and wire.
# Every unit hangs on one balanced chip tree, so the neighbour's register is clocked
# about when this unit's own registers are. The delays are therefore given against
# the block clock, and once the tree is built post_cts.tcl ties them with
# -reference_pin to a register in the middle of the unit's tree. Each corner then
# times the ports against that register's clock at the same corner.
set_input_delay  -clock clk -max [expr {625 + $unit_skew}] $data_inputs
set_input_delay  -clock clk -min [expr {100 - $unit_skew}] $data_inputs
set_output_delay -clock clk -max [expr {625 + $unit_skew}] [all_outputs]
set_output_delay -clock clk -min [expr {20 - $unit_skew}]  [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# reset
# rst_n is released by the reset synchronizer of the top level, two flops away, and
# is asserted asynchronously. Its tree is left unbuffered before placement, so it
# is not timed against the block's port budget.
set_false_path -from [get_ports rst_n]
