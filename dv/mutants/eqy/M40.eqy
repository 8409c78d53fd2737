# The extra pass of the tap loop writes tap_bin[9], past the end of the array, which is ignored, so only the unmatched loop variable differs; the taps and the queues are black boxes, identical on both sides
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

[match *]
gold-nomatch tap
gate-nomatch tap

[collect *]
group *

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
