# Clock and port timing of a layout run at 491.52 MHz (ASAP7 times are in ps)
#
# A unit's ports are wires inside mcf_top, so each side of a port gets 20 % of
# the period for the logic of the neighbouring unit (maximum delay) and 5 % as
# the shortest path of a neighbouring register (minimum delay).
set clock_period 2034
set max_io_delay [expr {0.20 * $clock_period}]
set min_io_delay [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Every input but the clock, rst_n included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $max_io_delay -clock clk $inputs
set_input_delay -min $min_io_delay -clock clk $inputs

# The neighbouring register may need up to 5 % of the period of hold, so the
# minimum output delay is negative.
set_output_delay -max $max_io_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$min_io_delay}] -clock clk [all_outputs]
