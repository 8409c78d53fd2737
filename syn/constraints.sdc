# Clock and port timing of mcf_top at 491.52 MHz (ASAP7 times are in ps)
set clock_period 2034
set io_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# The reset net is unbuffered until placement, so its timing is left to the
# layout flow, and only data pins are checked here.
set_false_path -from [get_ports rst_n]
