rtl/mcf_divider_stage.v
rtl/mcf_divider.v
