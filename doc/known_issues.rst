Known issues
============

This list holds every feature not yet built, every target not yet met or
not yet measured, every failing test and every weakness found by a probe,
a review or by reasoning. Each has one line of reason.

Release checks not complete
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current state
   * - ``make pnr``
     - Does not pass. With the present configuration and report three runs
       sign off (track_capture, track_stale, scheduler) and the input
       memory fails. The other twenty runs have not been laid out with them.
       Their last states are in ``syn/README.rst`` (Layout, Results).
   * - Input memory layout runs out of memory
     - With the +40 ps hold target the repair adds 15,612 buffers, and the
       detailed router was stopped by the system at 24.3 GB (80 % of its
       first pass, 16,706 violations) on a 24 GB machine with nothing else
       running. Without the target the run finished with WC hold -8.1 ps and
       BC hold -1.9 ps, so neither setting signs off. The run is full size
       (58,401 cells, 320 macros), past the 40,000 cells of the others.
   * - Retention layout misses hold
     - The macro clock tree arrives far later than the register tree, and
       the pending write registers feed the macros' write pins directly
       (best -171.8 ps after repair, with the flow's macro placer). An
       experiment with the macros in a fixed grid was free of hold
       violations after global routing but is not in the configuration and
       was not routed.
   * - Hold through block outputs
     - A block's timing model gives one arrival per output, the latest over
       both corners, which the flow's hold repair takes as is. The report
       subtracts the hidden spread (190 to 200 ps at BC for registered
       outputs in the scheduler run), so the acquisition, estimator,
       derotator and combiner runs can fail the check after the flow passes
       them. None has been laid out since. The spread is a correction per
       output, not a flat timing of the unit with its blocks.
   * - Reference pin of the port delays
     - ``syn/pnr/constraints.sdc`` takes the first register clock pin that
       the tool lists. If that were a macro or block clock pin, the port
       paths would shift by that pin's clock latency. In the two runs whose
       written constraints were read (input_memory, track_capture) it was a
       flop.
   * - FFT runs not laid out
     - Every part of the FFT is in a run (lane_stages_2_3, lane_stage_5,
       lane_stages_6_9, pipeline_end), checked by synthesis and floorplan
       only. Their layouts have not been run.
   * - Layout runs below the reduced size
     - The acquisition run has one retention buffer (its own logic maps to
       40,730 cells at two, even with its lanes and taps as blocks) and the
       register run two channels (55,714 cells at four). At these sizes the
       pilot tables are flops, so no layout run has them on macros.
   * - Release 1.0
     - Not declared, because ``make pnr`` does not pass. The VERSION
       register already reads 1.0.

Targets and aims not met
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current state
   * - u_acquisition below 60,000 cells
     - About 97,000 cells after the gather's taps were shared. The coarse
       search holds 57,000 of them, mostly its two per-shift sum RAMs,
       which sit under the macro threshold and map to flops, and its two
       CORDIC magnitudes. Sharing one tap unit over I and Q as well would
       fall below the estimator's rate of one triple in four cycles.
   * - Idle bound of LEVELS + 8 cycles
     - Not met when aborts withdraw pending analysis passes that the EDF
       tree already shows. The FFT then idles LEVELS + 1 cycles for each, so
       two aborts give 12 idle cycles at the proof's sizes against 11
       (``make formal`` task ``wait_base``, an expected failure that leaves
       its trace in ``formal/scheduler_wait_base``) and about 17 at full
       size against 13. The bound LEVELS + 8 + NUM_RETENTION (LEVELS + 1) is
       proved unbounded (task ``wait``). The simulation twin
       ``idle_bounded`` keeps the plain bound and would fail on that case,
       which no test drives. Nothing is lost, the FFT only idles.
   * - Whole-scheduler properties bounded to 30 cycles
     - Records once and in order, buffers used only by their owner and the
       credit checks of task ``scheduler`` are a 30-cycle bounded run. Making
       them unbounded needs the queue and in-flight invariants of the wait
       proof moved into that harness.

Failing tests
-------------

These tests stay in the suite with an expected-failure marker, so they
report an unexpected pass once the fault is gone.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Fault
   * - ``make formal`` task ``wait_base``
     - The plain idle bound of LEVELS + 8 cycles, see above.

Weaknesses found by review, probes or reasoning
-----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Records that wait over 2^23 cycles
     - Their deadlines compare wrongly after the 24-bit wrap. This can only
       delay the waiting channel itself.
   * - Repeated zero CREDIT loads or negative CREDIT_ADD writes
     - They can take away a chosen record again and again and keep the FFT
       idle. The formal bounded-wait proof counts its bound from the last
       such write, and the simulation assertion of the idle bound assumes
       there are none.
   * - Overrun from a full job queue
     - Cannot be reached with the allowed ring sizes, so no top-level test
       covers it. The ingress unit testbench forces it.
   * - The model does not predict ring or queue overruns
     - Overdriving and credit-withholding channels are matched as an
       in-order subsequence of their framed symbols. Their record count is
       checked exactly against the discard counters.
   * - Ring read times in the model
     - The reference model frees an old ring when the testbench reports the
       read of its last symbol or that symbol's record leaves, and allows
       both commit outcomes from the last beat plus N/2 cycles until then.
       The top-level environment does not report reads at a record's first
       beat yet, so a commit between the read and the record is still
       predicted MEMORY when memory is tight. Channels that are not matched
       record by record have their old rings treated as drained at once.
   * - Disable window in the acquisition model
     - The acquisition model follows the rule for an attempt that ends in
       or after a disable's acceptance when it is given both cycles, but no
       top-level test passes them, so no test drives that case.
   * - Port access through cocotb internals
     - The top-level environment drives and samples the streams through the
       simulator handles behind cocotb's own objects, which relies on cocotb
       2.1's internal names. ``.ci/run`` installs exactly that version.
   * - Timing is known before placement only for most units
     - ``make synth`` times the netlists without wires, and only the units of
       the layout runs have been timed after placement.
   * - Setup across unit boundaries after placement
     - Each layout run allows a port path 80 % of the period, so the two
       sides of one boundary may use up to 160 % between them. Only
       ``make synth`` times a path across units whole, without wires and
       with an ideal clock.
   * - Clock skew between units
     - A layout run takes its port delays from the clock pin of one of its
       own registers. The skew between the clock trees of two units inside
       mcf_top is in no timing run.
   * - Reset distribution of the full block is not timed
     - ``make synth`` times the paths from ``rst_n`` with the reset net as an
       ideal wire, +615.2 ps of setup slack over 28,311 endpoints. The buffer
       tree that the layout flow builds for that net is in no timing run,
       because no layout run holds mcf_top, and each layout run times only
       its own part. That a tree for 28,311 loads fits in 615 ps (five
       levels at a fanout of eight) is reasoned, not timed. If the release
       reached some flops a cycle late, a port could accept a transfer while
       logic behind it is still in reset.
   * - Counter delays checked for five counters
     - ``top/test_control_counters`` checks the cycle of the count of
       DROP_DISABLED, DROP_IDLE, DROP_POLICED, CREDIT_OVERFLOW and
       RECORD_SENT. The cycles that the Counters table gives for the other
       counters were traced in the RTL and are checked by no test.
   * - The waiting-pair latency test places its rounds from budget figures
     - ``small_pair_behind_large_job`` sweeps the second record's readiness
       over the first job's start using the specification's 10-cycle and
       6-cycle budget terms. If the pipeline moved by more than about six
       cycles, no round would meet the exact cycle that once made the
       checker add two waits, and the test would still pass. The scheduler
       unit test ``test_wait_per_record`` asserts that alignment exactly.
   * - Port windows of the estimate order
     - The specification's windows assume the loop is idle when an estimate
       arrives. At the top level estimates arrive at least about 60 cycles
       apart, which was reasoned and not proved, and the bound for tracking
       pilots packed closer than 8 bins was reasoned from the capture's
       readout and not measured.
   * - Stale estimates take the loop's datapath
     - Every estimate is decided in the loop's commit step, so a burst of
       four stale estimates takes about 40 cycles to drain.
   * - Stale counts rely on no lost tracking record
     - ``mcf_track_stale`` assumes that every posted tracking record reaches
       the capture and every captured one reaches a decision. The checkers
       assert both. A lost descriptor or estimate would leave a count one too
       high, so later estimates of that channel could be marked stale, or a
       stale one missed, until reset.
   * - Aborts whose order the ports leave open
     - abort_sweep excuses up to 3 % of its points when another channel's
       event hid the attempt's end from ``irq`` and the bounds straddle the
       abort. None occurred in its runs.
   * - Unreachable state defaults count as uncovered branches
     - The ``default`` arms of fully decoded state registers in the coarse
       search, the commit check and the retention owner are counted
       against the branch figure, with no exclusion.
   * - Mutant M22 waived
     - The reset value of the reorder's read slot is never read before it is
       loaded, so the mutant is equivalent, but eqy's partitioning does not
       find the invariant it needs (``dv/mutants/waivers.csv``). M40, M43 and
       M44 survive their test and are proved equivalent by eqy.
   * - Macro pin polarity
     - The register file macros' views don't state whether their write
       enable, read enable and write mask are active high. The wrapper and
       its models assume they are.
   * - Estimates of acquisition attempts leave in age order
     - A found attempt waits behind older attempts that wait for their odd
       pass, about 1,000 cycles at N = 256. This delays the write-back only.
   * - Loop's own check of a disable at the write-back
     - The acquisition already drops a write-back of a channel whose
       disable was accepted in that cycle or the cycle before, so the
       loop's second check of the same case is reached only by its unit
       testbench.
   * - Event reads aimed on a four-cycle frame
     - ``top/test_control_events.py`` aims its reads for ACQ_DONE, LOCKED
       and LOCK_LOST at one phase of a four-cycle frame, which held in every
       run. If the phase moved, the test would fail on missing reads, not
       on the block.
   * - FFT zeroing assertion narrowed
     - The stage checker's assertion that an invalid word leaves a lane
       stage as zero waits two cycles after a reset and leaves out lane
       stage 9, whose held difference can stay, known, on an invalid word.
       That the zeroing leaves valid words bit-exact was reasoned and
       checked by identical logs of one FFT unit seed, not word by word.
   * - Read range at the reduced size
     - At 8,192 words the top passes the memory only the low 13 bits of the
       feeder's read address, so ``read_address_in_range`` cannot fail in
       the reduced build, and a read past the memory would wrap to a low
       word unflagged. Only the full-size build checks it.
   * - Restart of a buffer's wait count
     - The scheduler checker restarts a candidate's wait when its job
       starts. For a buffer the count is cleared two cycles later anyway,
       when its pending flag has dropped and its leaf with it, so no test
       tells the two apart.
   * - Hand-kept test order
     - ``dv/tests/conftest.py`` starts the slowest tests first from a list
       kept by hand, which must follow the durations that each run prints.
   * - Shared constant tables
     - The twiddle and NCO tables are read at different addresses in the
       same cycle, so one shared table would still need one decoder per read.
       A trial with a step mask saved under 0.5 % of a rotator and was not
       kept.
