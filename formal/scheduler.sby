# Scheduler proofs at three channels and two retention buffers

[tasks]
ownership
queue
scheduler flat
feed flat whole cut
wait flat whole cut
wait_base flat whole

[options]
ownership: mode prove
ownership: depth 8
queue: mode prove
queue: depth 3
scheduler: mode bmc
scheduler: depth 30
feed: mode prove
feed: depth 4
wait: mode prove
wait: depth 24
wait_base: mode bmc
wait_base: depth 45

# The plain bound is exceeded behind two aborted analysis passes (a known issue)
wait_base: expect fail

[engines]
ownership: smtbmc yices
queue: smtbmc bitwuzla
scheduler: abc bmc3
feed: smtbmc yices
wait: smtbmc yices
wait_base: abc bmc3

[script]
ownership: read_slang -DFORMAL -I. mcf_defs.vh mcf_retention_owner.v mcf_scheduler_props.sv --top mcf_retention_owner_props
queue: read_slang -DFORMAL -I. mcf_defs.vh mcf_ram_1r1w.v mcf_job_queue.v mcf_scheduler_props.sv --top mcf_job_queue_props
scheduler: read_slang -DFORMAL -I. mcf_defs.vh fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v mcf_ram_1r1w.v mcf_job_queue.v mcf_edf_tree.v mcf_feeder.v mcf_retention_owner.v mcf_scheduler.v mcf_scheduler_props.sv --top mcf_scheduler_props
feed: read_slang -DFORMAL -I. -G CHECK_FEED=1 mcf_defs.vh fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v mcf_ram_1r1w.v mcf_job_queue.v mcf_edf_tree.v mcf_feeder.v mcf_retention_owner.v mcf_scheduler.v mcf_scheduler_props.sv --top mcf_scheduler_wait_props
wait: read_slang -DFORMAL -I. -G CHECK_WAIT=1 mcf_defs.vh fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v mcf_ram_1r1w.v mcf_job_queue.v mcf_edf_tree.v mcf_feeder.v mcf_retention_owner.v mcf_scheduler.v mcf_scheduler_props.sv --top mcf_scheduler_wait_props
wait_base: read_slang -DFORMAL -I. -G CHECK_BASE_WAIT=1 mcf_defs.vh fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v mcf_ram_1r1w.v mcf_job_queue.v mcf_edf_tree.v mcf_feeder.v mcf_retention_owner.v mcf_scheduler.v mcf_scheduler_props.sv --top mcf_scheduler_wait_props
ownership: prep -top mcf_retention_owner_props
queue: prep -top mcf_job_queue_props
scheduler: prep -top mcf_scheduler_props
whole: prep -top mcf_scheduler_wait_props
flat: flatten

# Free the deadline comparisons, the queue's RAM data and the reservation drop. This only
# adds behaviour, so a proof of the cut design holds for the design.
cut: cutpoint w:u_scheduler.u_tree.*difference
cut: cutpoint w:u_scheduler.u_queue.ram_read_data
cut: cutpoint w:u_scheduler.u_owner.reserve_cancel

flat: techmap t:$shiftx t:$shift
flat: opt -fast

# Memories as flops, so that a failure found by abc converts to a trace
flat: memory_map
flat: opt -fast
flat: setundef -anyseq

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
