rtl/mcf_axil_slave.v
rtl/mcf_ring_size.v
rtl/mcf_event_counters.v
rtl/mcf_channel_registers.v
rtl/mcf_commit_check.v
rtl/mcf_pilot_tables.v
rtl/mcf_registers.v
