# Clock and port constraints for synthesis and layout, in picoseconds.
set clock_period 2083
# A shorter period can be given to measure the margin of a build.
if {[info exists ::env(CLOCK_PERIOD_PS)]} {
  set clock_period $::env(CLOCK_PERIOD_PS)
}
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock clk -max 400 $data_inputs
set_input_delay  -clock clk -min 40  $data_inputs
set_output_delay -clock clk -max 400 [all_outputs]
set_output_delay -clock clk -min 40  [all_outputs]

# The reset is unbuffered before placement; only data pins are timed until then.
set_false_path -from [get_ports rst_n]
