rtl/mcf_nco_table.v
rtl/mcf_nco.v
rtl/mcf_rotator.v
rtl/mcf_phase_unit.v
rtl/mcf_derotator.v
