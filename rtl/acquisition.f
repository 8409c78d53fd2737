rtl/mcf_window_taps.v
rtl/mcf_acquisition_gather.v
rtl/mcf_acquisition.v
