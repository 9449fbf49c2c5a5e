# Bassano-RDMA timing constraints

set clock_period 2083
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 0

# Time a unit without a clock input against a virtual clock
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs]
if {[llength $clock_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

