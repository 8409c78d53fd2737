# The replication width only grows the zero extension of the two buffer bits beyond the 48-bit tag, and the assignment truncates it back, so the netlists are the same
[gold]
read_slang -I @ROOT@/rtl @ROOT@/rtl/mcf_fifo.v @ROOT@/rtl/mcf_window_taps.v @ROOT@/rtl/mcf_acquisition_gather.v --keep-hierarchy --top mcf_acquisition_gather
blackbox mcf_window_taps* mcf_fifo*
prep -top mcf_acquisition_gather
flatten

[gate]
read_slang -I @MUTANT@/rtl @MUTANT@/rtl/mcf_fifo.v @MUTANT@/rtl/mcf_window_taps.v @MUTANT@/rtl/mcf_acquisition_gather.v --keep-hierarchy --top mcf_acquisition_gather
blackbox mcf_window_taps* mcf_fifo*
prep -top mcf_acquisition_gather
flatten

[collect *]
group *

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
