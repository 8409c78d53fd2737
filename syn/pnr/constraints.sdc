# Clock and port timing of a layout run at 491.52 MHz (ASAP7 times are in ps)
#
# A unit's ports are wires inside mcf_top, so each side of a port gets 20 % of
# the period for the logic of the neighbouring unit (maximum delay). An input
# changes no earlier than 5 % of the period after the clock (the shortest
# path from a neighbouring register), and an output must hold for 1 % (the
# neighbouring register's hold time and skew).
set clock_period 2034
set max_io_delay [expr {0.20 * $clock_period}]
set min_input_delay [expr {0.05 * $clock_period}]
set output_hold [expr {0.01 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays start at the clock pin of one of the run's own registers. The
# neighbouring unit's registers sit on the same clock tree in mcf_top, so
# after clock tree synthesis its launch and capture see that tree's delay
# too. Relative to the bare clock port, paths from an input into a register
# failed hold by the tree's insertion delay (about 185 ps in the retention
# run).
set reference [lindex [all_registers -clock_pins] 0]

# Every input but the clock, rst_n included
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $max_io_delay -clock clk -reference_pin $reference $inputs
set_input_delay -min $min_input_delay -clock clk -reference_pin $reference $inputs

set_output_delay -max $max_io_delay -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$output_hold}] -clock clk -reference_pin $reference [all_outputs]
