# Clock and port timing of mcf_top at 491.52 MHz (ASAP7 times are in ps)
set clock_period 2034
set io_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# rst_n is timed like the other inputs. Its port has no driving cell, so the
# reset net arrives at all of its loads at once: the reset logic behind it is
# timed, the buffer tree that the layout flow builds for it is not.
