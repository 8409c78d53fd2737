# The extra pass of the buffer loop writes past the end of search_reading, which is ignored, so only the unmatched loop variable differs; the search and the gather are black boxes, identical on both sides
[gold]
read_slang -I @ROOT@/rtl @ROOT@/rtl/macros/fakeregfile_32x46.v @ROOT@/rtl/macros/fakeregfile_64x64.v @ROOT@/rtl/macros/fakeregfile_128x64.v @ROOT@/rtl/mcf_ram_1r1w.v @ROOT@/rtl/mcf_fifo.v @ROOT@/rtl/mcf_magnitude.v @ROOT@/rtl/mcf_search_lane.v @ROOT@/rtl/mcf_coarse_search.v @ROOT@/rtl/mcf_window_taps.v @ROOT@/rtl/mcf_acquisition_gather.v @ROOT@/rtl/mcf_acquisition.v --keep-hierarchy --top mcf_acquisition
blackbox mcf_coarse_search* mcf_acquisition_gather*
prep -top mcf_acquisition
flatten

[gate]
read_slang -I @MUTANT@/rtl @MUTANT@/rtl/macros/fakeregfile_32x46.v @MUTANT@/rtl/macros/fakeregfile_64x64.v @MUTANT@/rtl/macros/fakeregfile_128x64.v @MUTANT@/rtl/mcf_ram_1r1w.v @MUTANT@/rtl/mcf_fifo.v @MUTANT@/rtl/mcf_magnitude.v @MUTANT@/rtl/mcf_search_lane.v @MUTANT@/rtl/mcf_coarse_search.v @MUTANT@/rtl/mcf_window_taps.v @MUTANT@/rtl/mcf_acquisition_gather.v @MUTANT@/rtl/mcf_acquisition.v --keep-hierarchy --top mcf_acquisition
blackbox mcf_coarse_search* mcf_acquisition_gather*
prep -top mcf_acquisition
flatten

[match *]
gold-nomatch reading_buffer
gate-nomatch reading_buffer

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
