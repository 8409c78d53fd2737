rtl/mcf_ram_1r1w.v
rtl/mcf_magnitude.v
rtl/mcf_search_lane.v
rtl/mcf_coarse_search.v
