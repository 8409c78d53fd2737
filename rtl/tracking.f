rtl/mcf_ram_1r1w.v
rtl/mcf_fifo.v
rtl/mcf_track_capture.v
rtl/mcf_track_loop.v
rtl/mcf_track_stale.v
