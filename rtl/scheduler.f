rtl/mcf_ram_1r1w.v
rtl/mcf_job_queue.v
rtl/mcf_edf_tree.v
rtl/mcf_feeder.v
rtl/mcf_retention_owner.v
rtl/mcf_scheduler.v
