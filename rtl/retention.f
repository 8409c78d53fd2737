rtl/mcf_retention.v
