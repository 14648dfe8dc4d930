# Clock and port constraints of the Gate-X layout, in picoseconds.
create_clock -name clk -period 2083 [get_ports clk]

# Setup keeps the 50 ps of the synthesis constraints. Hold compares launch and capture on one
# clock edge, where jitter cancels, so its margin is smaller and only covers variation of the
# clock tree that the propagated clock does not show.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every port but the clock has a late and an early delay. The order, report, pass, reject and
# register ports all run on clk.
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max 400 $port_inputs
set_input_delay  -clock clk -min 40  $port_inputs
set_output_delay -clock clk -max 400 [all_outputs]
set_output_delay -clock clk -min 40  [all_outputs]

# The reset input reaches only the asynchronous clears of the reset synchronizer, whose
# release is retimed to the clock there, so the port-to-synchronizer path is not timed. The
# synchronized reset that leaves it is timed as usual.
set_false_path -from [get_ports rst_n]
