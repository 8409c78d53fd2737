# Clock and port timing of a layout run at 491.52 MHz (ASAP7 times are in ps)
#
# A unit's ports are wires inside mcf_top. For setup, each side of a port
# gets 20 % of the period for the logic of the neighbouring unit, so the two
# sides of one boundary may use up to 160 % of the period between them. Only
# make synth times a boundary path whole, register to register, without
# wires.
#
# For hold, both sides use one figure: the fastest clock to output of any
# register the flow can place, 32.2 ps for DFFHQNx1 at the fast corner with
# the smallest slew and load of its table. Inputs change no earlier than that
# after the clock, and outputs must hold at least as long.
set clock_period 2034
set max_io_delay [expr {0.20 * $clock_period}]
set min_io_delay 32.2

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
set_input_delay -min $min_io_delay -clock clk -reference_pin $reference $inputs

set_output_delay -max $max_io_delay -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$min_io_delay}] -clock clk -reference_pin $reference [all_outputs]
