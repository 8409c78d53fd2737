rtl/mcf_twiddle_table.v
rtl/mcf_complex_multiply.v
rtl/mcf_fft_butterfly.v
rtl/mcf_fft_rotator.v
rtl/mcf_fft_stage.v
rtl/mcf_fft_first_stage.v
rtl/mcf_fft_pipeline.v
