rtl/mcf_fifo.v
rtl/mcf_magnitude.v
rtl/mcf_divider_stage.v
rtl/mcf_divider.v
rtl/mcf_inverse_table.v
rtl/mcf_estimator_normalize.v
rtl/mcf_estimator_ratio.v
rtl/mcf_estimator_weight.v
rtl/mcf_estimator_interpolate.v
rtl/mcf_estimator_accumulate.v
rtl/mcf_fine_estimator.v
