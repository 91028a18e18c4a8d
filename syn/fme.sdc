# A unit without a clock port is combinational and gets a virtual clock, so that
# its port budgets still bound it.
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period 3125 $clock_port
} else {
  create_clock -name clk -period 3125
}

# data ports
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# port budgets
# Every unit port faces another unit's register inside the chip, so a fifth of the
# period is left to the far side and its wire.
set_input_delay -clock clk -max 625 $data_inputs
set_input_delay -clock clk -min 60 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min 30 [all_outputs]

# reset
# rst_n reaches the registers only as an asynchronous clear, and synthesis leaves it
# one unbuffered net, so it is cut here. The unit's layout times its recovery and
# removal once the clock tree is built.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
