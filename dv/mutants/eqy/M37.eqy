# The read slot pointer is one bit wide, so counting it down is the same as counting it up
[gold]
read_slang -I @ROOT@/rtl @ROOT@/rtl/macros/fakeregfile_32x46.v @ROOT@/rtl/macros/fakeregfile_64x64.v @ROOT@/rtl/macros/fakeregfile_128x64.v @ROOT@/rtl/mcf_ram_1r1w.v @ROOT@/rtl/mcf_fifo.v @ROOT@/rtl/mcf_track_capture.v --top mcf_track_capture
prep -top mcf_track_capture
flatten

[gate]
read_slang -I @MUTANT@/rtl @MUTANT@/rtl/macros/fakeregfile_32x46.v @MUTANT@/rtl/macros/fakeregfile_64x64.v @MUTANT@/rtl/macros/fakeregfile_128x64.v @MUTANT@/rtl/mcf_ram_1r1w.v @MUTANT@/rtl/mcf_fifo.v @MUTANT@/rtl/mcf_track_capture.v --top mcf_track_capture
prep -top mcf_track_capture
flatten

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
