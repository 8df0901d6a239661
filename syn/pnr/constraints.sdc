# =============================================================================
# constraints.sdc
# Clock and port delays of the layout build
# =============================================================================

# The ASAP7 libraries count time in picoseconds
set clock_period 1876
set clock_port   clk

# Port delays as shares of the period
set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Every input but the clock, the reset included, which enters one sampling
# register like any other input
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
