# =============================================================================
# constraints.sdc
# Clock and port delays of the layout build
# =============================================================================

# The ASAP7 libraries count time in picoseconds
set clock_period 1876
set clock_port   clk
set reset_port   rst_n

# Port delays as shares of the period
set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

# The reset fans out to every control register and is buffered only during
# placement. Its delays are set by the placement hook, which sources this
# file again with ::reset_delays_only set, so that the steps before it do
# not size and clone cells for an unbuffered net.
if {[info exists ::reset_delays_only]} {
  set_input_delay -clock clk -max $input_delay_max [get_ports $reset_port]
  set_input_delay -clock clk -min $input_delay_min [get_ports $reset_port]
  return
}

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Data inputs, every input but the clock and the reset
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $reset_port]]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
