# The select stage alone: its inputs come straight from registers of the exposure unit.
set clock_period 2083
# A shorter period can be given to measure the margin of the stage.
if {[info exists ::env(CLOCK_PERIOD_PS)]} {
  set clock_period $::env(CLOCK_PERIOD_PS)
}
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max 60 $data_inputs
set_input_delay  -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max 0  [all_outputs]
set_output_delay -clock clk -min 0  [all_outputs]
