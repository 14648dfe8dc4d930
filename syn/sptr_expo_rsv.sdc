# The reservation select stage alone: its data inputs come straight from registers of the
# exposure unit, the pricing pipeline and the check unit.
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
# The write flag and the order load are formed from registers by a few gates in the unit,
# the order load from the decision of the order.
set_input_delay  -clock clk -max 300 [get_ports {rsv_write rsv_order_load}]
set_output_delay -clock clk -max 0  [all_outputs]
set_output_delay -clock clk -min 0  [all_outputs]
