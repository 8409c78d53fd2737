rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/mcf_ram_1r1w.v
rtl/mcf_fifo.v
rtl/mcf_token_step.v
rtl/mcf_token_bucket.v
rtl/mcf_granule_allocator.v
rtl/mcf_ingress_channel.v
rtl/mcf_ingress.v
rtl/mcf_input_memory.v
rtl/mcf_job_queue.v
rtl/mcf_edf_tree.v
rtl/mcf_feeder.v
rtl/mcf_retention_owner.v
rtl/mcf_scheduler.v
rtl/mcf_nco_table.v
rtl/mcf_nco.v
rtl/mcf_rotator.v
rtl/mcf_phase_unit.v
rtl/mcf_derotator.v
rtl/mcf_retention.v
rtl/mcf_twiddle_table.v
rtl/mcf_complex_multiply.v
rtl/mcf_fft_butterfly.v
rtl/mcf_fft_rotator.v
rtl/mcf_fft_stage.v
rtl/mcf_fft_first_stage.v
rtl/mcf_fft_pipeline.v
rtl/mcf_reorder.v
rtl/mcf_window_taps.v
rtl/mcf_window_combiner.v
rtl/mcf_axil_slave.v
rtl/mcf_ring_size.v
rtl/mcf_event_counters.v
rtl/mcf_channel_registers.v
rtl/mcf_commit_check.v
rtl/mcf_pilot_tables.v
rtl/mcf_registers.v
rtl/mcf_magnitude.v
rtl/mcf_search_lane.v
rtl/mcf_coarse_search.v
rtl/mcf_acquisition_gather.v
rtl/mcf_acquisition.v
rtl/mcf_divider_stage.v
rtl/mcf_divider.v
rtl/mcf_inverse_table.v
rtl/mcf_estimator_normalize.v
rtl/mcf_estimator_ratio.v
rtl/mcf_estimator_weight.v
rtl/mcf_estimator_interpolate.v
rtl/mcf_estimator_accumulate.v
rtl/mcf_fine_estimator.v
rtl/mcf_track_capture.v
rtl/mcf_track_loop.v
rtl/mcf_track_stale.v
rtl/mcf_fft.v
rtl/mcf_top.v
