# The mutant runs a sum loop one element past the array, into an element that is never read
[gold]
read_slang -I @ROOT@/rtl @ROOT@/rtl/mcf_ram_1r1w.v @ROOT@/rtl/mcf_fifo.v @ROOT@/rtl/mcf_axil_slave.v @ROOT@/rtl/mcf_ring_size.v @ROOT@/rtl/mcf_event_counters.v @ROOT@/rtl/mcf_channel_registers.v @ROOT@/rtl/mcf_commit_check.v @ROOT@/rtl/mcf_pilot_tables.v @ROOT@/rtl/mcf_registers.v --top mcf_registers
prep -top mcf_registers
memory_map
flatten

[gate]
read_slang -I @MUTANT@/rtl @MUTANT@/rtl/mcf_ram_1r1w.v @MUTANT@/rtl/mcf_fifo.v @MUTANT@/rtl/mcf_axil_slave.v @MUTANT@/rtl/mcf_ring_size.v @MUTANT@/rtl/mcf_event_counters.v @MUTANT@/rtl/mcf_channel_registers.v @MUTANT@/rtl/mcf_commit_check.v @MUTANT@/rtl/mcf_pilot_tables.v @MUTANT@/rtl/mcf_registers.v --top mcf_registers
prep -top mcf_registers
memory_map
flatten

[strategy sby]
use sby
depth 2
engine smtbmc yices
