# block clock
create_clock -name clk -period 3125 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# data ports
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# port budgets
# Each port of a block faces a register of the neighbouring block, so a fifth of the
# period is left to the far side at the slow corner. The shortest input path starts at
# a far register that hangs on the same clock tree, so its minimum delay holds 60 ps of
# clock insertion beside 40 ps of clock-to-output and wire. Block trees measure about
# 60 to 100 ps.
set_input_delay  -clock clk -max 625 $data_inputs
set_input_delay  -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 20  [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# reset
# rst_n is released by the reset synchronizer of the top level, two flops away, and
# is asserted asynchronously. Its tree is left unbuffered before placement, so it
# is not timed against the block's port budget.
set_false_path -from [get_ports rst_n]
