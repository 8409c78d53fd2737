rtl/mcf_reorder.v
rtl/mcf_window_taps.v
rtl/mcf_window_combiner.v
