# block clock
create_clock -name clk -period 3125 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# neighbour clock
# Ports are timed against a virtual clock that stands for the registers of the
# neighbouring units. Every unit hangs on one balanced chip tree, so the neighbour's
# clock reaches its registers when this unit's own tree reaches its own. Both are ideal
# until the clock tree is built, and then syn/layout/port_clock.tcl gives this clock
# the unit's own insertion delay as source latency, at each corner.
create_clock -name clk_ports -period 3125
set_clock_uncertainty -setup 50 [get_clocks clk_ports]
set_clock_uncertainty -hold 20 [get_clocks clk_ports]

# skew between units
# The leaves of one unit's tree span 4 to 63 ps at WC, and the branches of the chip
# tree that feed two units are balanced alike, so a neighbour's clock is taken to land
# within 30 ps of this unit's. That skew is added to setup and taken off hold on every
# port path, in both directions.
set unit_skew 30
foreach {from to} {clk_ports clk clk clk_ports} {
  set_clock_uncertainty -from [get_clocks $from] -to [get_clocks $to] -setup [expr {50 + $unit_skew}]
  set_clock_uncertainty -from [get_clocks $from] -to [get_clocks $to] -hold [expr {20 + $unit_skew}]
}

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
# register's clock-to-output and wire, its clock being the neighbour clock above.
set_input_delay  -clock clk_ports -max 625 $data_inputs
set_input_delay  -clock clk_ports -min 100 $data_inputs
set_output_delay -clock clk_ports -max 625 [all_outputs]
set_output_delay -clock clk_ports -min 20  [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# reset
# rst_n is released by the reset synchronizer of the top level, two flops away, and
# is asserted asynchronously. Its tree is left unbuffered before placement, so it
# is not timed against the block's port budget.
set_false_path -from [get_ports rst_n]
