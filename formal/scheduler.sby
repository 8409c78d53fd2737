# Scheduler proofs at three channels and two retention buffers.
# ownership and queue are unbounded (k-induction), scheduler is a bounded run at the stated depth.

[tasks]
ownership
queue
scheduler

[options]
ownership: mode prove
ownership: depth 8
queue: mode prove
queue: depth 3
scheduler: mode bmc
scheduler: depth 30

[engines]
ownership: smtbmc yices
queue: smtbmc bitwuzla
scheduler: abc bmc3

[script]
ownership: read_slang -DFORMAL -I. mcf_defs.vh mcf_retention_owner.v mcf_scheduler_props.sv --top mcf_retention_owner_props
queue: read_slang -DFORMAL -I. mcf_defs.vh mcf_ram_1r1w.v mcf_job_queue.v mcf_scheduler_props.sv --top mcf_job_queue_props
scheduler: read_slang -DFORMAL -I. mcf_defs.vh fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v mcf_ram_1r1w.v mcf_job_queue.v mcf_edf_tree.v mcf_feeder.v mcf_retention_owner.v mcf_scheduler.v mcf_scheduler_props.sv --top mcf_scheduler_props
ownership: prep -top mcf_retention_owner_props
queue: prep -top mcf_job_queue_props
scheduler: prep -top mcf_scheduler_props
scheduler: flatten
scheduler: techmap t:$shiftx t:$shift
scheduler: opt -fast
scheduler: setundef -anyseq

[files]
../rtl/mcf_defs.vh
../rtl/macros/fakeregfile_32x46.v
../rtl/macros/fakeregfile_64x64.v
../rtl/macros/fakeregfile_128x64.v
../rtl/mcf_ram_1r1w.v
../rtl/mcf_job_queue.v
../rtl/mcf_edf_tree.v
../rtl/mcf_feeder.v
../rtl/mcf_retention_owner.v
../rtl/mcf_scheduler.v
mcf_scheduler_props.sv
