Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no
part in it and who worked concrete cases through it. A second review of the
plan followed. Each finding below is a case that broke the plan, with the
change made and the test or run that covers it. The tests are named by their
pytest file and cocotb test.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 2,048-point record followed back to back by two 256-point records
       made the third record overwrite a bank still being read. Low output
       ready did the same, and a ping-pong store idled the FFT.
     - High
     - One circular reorder store of 4,096 pair words with space reserved
       at dispatch and freed as read. Wrap bins are latched when written, so
       readout takes exactly N/2 cycles.
     - ``top/test_mixed_sizes.py`` with and without backpressure,
       ``top/test_utilization.py``, and the reorder checker's assertion that
       every write lands on a free word.
   * - 16 aligned 2,048-point channels at 30.72 Msps. EDF legally served the
       last one about 18,000 cycles after its last sample, but its ring had
       room for only 8,192 cycles of new samples.
     - High
     - Space is taken granule by granule with rollback, record deadlines are
       capped at the hold bound H = 36,864 cycles and rings are sized for
       min(2T + 5 us, H). The input memory grew to 40,960 words.
     - ``top/test_latency.py::sixteen_aligned_large`` and
       ``::slow_large_with_fast_small``.
   * - Three 256-point channels without prefix finishing just after a
       4,096-point analysis pass started missed 2T + 5 us.
     - High
     - The doubled-size DFT is two N-point passes, the odd half with a
       half-bin shift in the derotator. No job is longer than 1,024 cycles.
     - ``top/test_latency.py::small_channels_beside_large`` with analysis
       jobs running, and the ``doubled_size`` test of ``units/fft``.
   * - A channel resized or disabled during its odd-half pass had its
       buffer freed at once and given to another channel, which the old pass
       then overwrote.
     - High
     - On abort the pending job is cancelled, but the buffer stays owned
       until the job in flight and the estimator are done.
     - Retention checker (no write by a non-owner) and the scheduler's
       formal ownership proof. The top-level abort test comes with
       acquisition.
   * - A write-back with two tracking records in flight at the old frequency
       made the first estimate see nulls and drop lock.
     - High
     - Descriptors carry epoch and frequency. Estimates are referenced to
       their own descriptor and dropped when stale.
     - Epoch and frequency fields exist in every job. The test comes with
       tracking.
   * - 16-bit output bins could not reach 70 dB on sparse 2,048-point pilot
       records.
     - High
     - 24-bit output bins with the block exponent from the frame's largest
       magnitude.
     - ``top/test_bins.py::bins_every_size_and_order`` on sparse, tone and
       full records at every order and size.
   * - Tag compare, alignment, add, overflow test and halving in one cycle
       came to about 2.05 ns against 2.034 ns.
     - Medium
     - Operands are aligned in the register stage before the butterfly.
     - ``make synth`` at the slow corner before placement: every butterfly
       and alignment path of ``u_fft`` meets, and the unit's worst path is
       the stage 7 twiddle multiply with +329 ps. The whole design's worst
       slack is +216 ps, on the ingress commit path.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A channel whose equalizer withheld credits longer than E got three
       credits back at once. Its three expired records then went ahead of a
       conforming 256-point channel, which needed 5,482 cycles against 4,506.
     - High
     - A per-channel deadline floor: now plus E when credits return to a
       waiting channel, then the previous effective deadline plus T for
       each further record.
     - ``top/test_isolation.py::test_credit_return_after_stall``
   * - Silent channels whose pilots always ended just before a good
       channel's took all four buffers every period, so the good channel
       never acquired.
     - High
     - Skipped channels queue by age and a freed buffer is reserved for the
       oldest, with a timeout.
     - ``top/test_isolation.py::test_skipped_channel_gets_buffer``
   * - A tracking symbol queued before a commit was measured with the new
       pilot table.
     - Medium
     - Each symbol carries the configuration generation of its start mark,
       and estimates of an older generation are dropped and counted.
     - The generation travels in every job. The test comes with tracking.
   * - A reset of the block alone lost the credits that the equalizer had
       granted, and neither side could move again.
     - High
     - Reset voids all credits, and the host loads the equalizer's free
       slot count through the per-channel CREDIT register.
     - ``top/test_control.py::reset_in_mid_traffic`` and
       ``top/test_isolation.py::test_credit_load_after_reset``.
   * - At Q = 2 the split-peak test rejected valid peaks, because a
       doubled-size main lobe always spans two bins.
     - Medium
     - The split test applies at Q = 1 only.
     - Rule in the specification. The test comes with acquisition.

Review of the changed plan
--------------------------

The changes made for the second review were reviewed in the same way, from
the requirements and the specification only.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A deadline floor left from long ago compares as a late deadline after
       the 24-bit wrap and pushes its channel back for seconds.
     - High
     - Already handled in the design: the floor has a valid bit, is invalid
       after reset and expires once it lies 2^22 cycles in the past. The
       specification now says so.
     - Scheduler unit testbench floor cases. No test runs 2^22 cycles.
   * - Eight channels commit a lower RATE that stays pending, and the check
       counts the lower rates, so eight more channels are admitted and the
       active load reaches 1.875 samples per cycle.
     - High
     - The RATE check and TOTAL_RATE count the larger of each channel's
       active and pending RATE.
     - ``units/registers`` pending-decrease case.
   * - DEPTH had no upper limit. A conforming channel with a deep bucket
       could burst three symbols back to back and overrun its own ring, and
       bursts broke the demand bound.
     - High
     - DEPTH is limited to 128 samples, the ring holds DEPTH more samples,
       and the demand bound counts the bursts.
     - ``units/registers`` DEPTH limits and ring size.
   * - The floor chain raises every channel's deadlines after each record, so
       a conforming channel whose symbols arrive in a burst gets an effective
       deadline past its own 2P + 5 us.
     - Medium
     - Records accepted while the channel had no credit carry a backlog
       flag. Only they use the floor, and only starting one of them raises
       it, by its own T. Every other record keeps its own deadline.
     - ``units/scheduler`` ``test_floor_backlog_only`` and
       ``top/test_fairness.py::early_marks_beside_overdrive_and_withhold``.
   * - After a reset the host reads the equalizer's free slots and writes
       CREDIT while the equalizer still returns credits, so one credit can
       be lost or gained.
     - Medium
     - CREDIT_ADD adds a signed amount in one step, together with a return
       and a record start in the same cycle. The amount (free slots minus
       credits returned plus records received since the reset) does not
       change with returns, so the host's read and write need no pause.
     - ``units/scheduler`` ``test_credit_add_same_cycle``,
       ``test_credit_add_between_read_and_write`` and
       ``test_zero_load_at_dispatch``, the formal reference credit count,
       and the CREDIT_ADD cases of ``top/test_fairness.py``.
   * - A channel that withholds credits keeps a reserved retention buffer
       until the reservation times out, 4 million cycles by default.
     - Medium
     - The reservation passes on when its holder leaves acquisition, is
       disabled or reconfigured, has an acquisition pilot waiting without
       credit, or lets RESERVE_TIMEOUT of its own symbol periods pass.
     - ``units/scheduler`` ``test_reservation_handover`` and
       ``test_reservation_timeout``, the formal ownership proof, and
       ``top/test_fairness.py::reservation_handover``.
   * - Writing the shadow pilot table while a commit is pending put
       unchecked positions into the active table.
     - Medium
     - Such writes get SLVERR while PENDING is set.
     - ``units/registers`` table lock case.
   * - The latency table left out the wait for the previous record's
       readout, and the hold-bound argument left too little for the
       pipeline.
     - Low
     - Both were rewritten in the specification. The worst case is now 3,282
       cycles against 4,506.
     - ``top/test_latency.py``.

The review also listed ten places where the specification was open. Each is
now settled there: when a commit is checked, a CREDIT write meeting a record
start, a start mark without tokens, the reservation queue, a pilot at the
apply, DRAINING with two rings, the nominal period in the latency target,
the floor rule, ties between records and analysis jobs, and pilot table
writes around the apply.

Review of the acquisition and tracking plan
-------------------------------------------

The specification of acquisition and tracking and the interfaces between
their units were reviewed in the same way before the units were wired into
the top. The reviewer worked the cases with NumPy on a 17-pilot pattern at
N = 256 and 30 dB.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A tone at 3.5 spacings splits at Q = 1, and at Q = 2 it sits on a
       bin whose two neighbors both hold 2/pi = 0.64 of the peak. The
       both-neighbor split rule at SPLIT = 0.6 failed 6.4 % of random
       offsets at 30 dB.
     - High
     - The Q = 2 rule uses a fixed 3/4 of the peak, above what a single
       tone can give.
     - ``units/search`` half-spacing cases and the split-peak cases of
       ``top/test_acquisition.py``.
   * - The CREDIT_ADD amount "free slots minus credits returned" lost one
       credit for every record received before the host's read, and a long
       wait gave an amount outside the 9-bit field.
     - High
     - The amount also adds the records received since the reset, which
       makes it exactly the credits the reset voided.
     - Rule in the specification, ``top/test_fairness.py`` CREDIT_ADD cases.
   * - DETECT was applied at Q = 1 before the split test. A pilot half a
       spacing off has a peak-to-mean ratio of 3.5 there, so 11 % of valid
       pilots ended as no pilot at DETECT = 4.
     - Medium
     - The split test comes first and DETECT is applied at the final Q.
     - ``units/search`` DETECT-at-Q = 2 case.
   * - A commit applied at an acquisition pilot while the aborted attempt's
       buffer still drains left the pilot neither granted nor skipped.
     - Medium
     - The pilot is skipped and counted, and the channel queues for the next
       free buffer. The design already did this, and the specification now
       says so.
     - Concurrency table, ``top/test_acquisition.py`` abort case.
   * - An abort in the middle of a request to the estimator could leave its
       acquisition context open, so the next attempt merged into it, and a
       late split could request an odd pass for an aborted buffer.
     - Medium
     - A started request is always completed and its estimate discarded,
       and no odd pass is requested for an aborted buffer. Both are bound
       assertions.
     - ``units/acquisition`` abort cases and the acquisition checker.
   * - A tracking estimate leaving the estimator one cycle after a
       write-back passed the epoch check, because the derotator raises the
       epoch a cycle later.
     - Medium
     - The loop treats an epoch raise it has issued as already done.
     - ``units/tracking`` loop tests.
   * - A write-back a cycle after the start mark of an aborting commit was
       kept, against the rule that the abort wins.
     - Low
     - The specification makes the order free within 8 cycles of the
       start-mark beat, since the apply is inside the block.
     - Rule in the specification.
   * - A tone just beyond D at Q = 2 lost its bin at the edge of the search
       range, and orders 0, 2 and 4 clamped to an error of 0.2 spacings.
     - Low
     - At Q = 2 the peak is searched over -2D - 1 to 2D + 1.
     - ``units/search`` range-edge case, ``top/test_acquisition.py`` range
       edge.
   * - The job generation was defined at the start mark in one place and at
       dispatch in another, and the capture used the live pilot table.
     - Low
     - Generation of the start mark everywhere. A record whose table changed
       is dropped as STALE_GENERATION.
     - ``top/test_tracking.py`` stale generation case.
   * - Loss of lock wrote the loop output to the NCO, against the rule that
       the frequency stays unchanged, and replaced a pending host value.
     - Low
     - The specification now states that loss of lock writes the loop output
       once more.
     - ``units/tracking`` loss cases.
   * - KP near 1 with a small KI is a legal setting under which the loop
       diverges.
     - Low
     - The specification states the stable region, 2 KP + KI < 2 with
       KI > 0. The block does not check the gains.
     - Rule in the specification.

Findings in the landed acquisition and tracking units
-----------------------------------------------------

A later reading of the acquisition, estimator and tracking RTL and of their
top-level tests found the cases below. The gather rework changed the
microarchitecture of one unit, and its own hazard is listed with it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - MODE = 0 applied to a tracking channel while an estimate with the
       apply's generation and the old epoch reached the loop in the apply's
       cycle or the next. The derotator shows the epoch raise two cycles
       late, so the estimate was dropped as not tracking, without a
       STALE_EPOCH count.
     - Low
     - The loop forms the apply's epoch raise itself and counts it from the
       apply's cycle.
     - ``units/tracking`` test_loop_order (offsets -2 to +12).
   * - An estimate accepted on arrival met a write-back, a change to
       host-tuned mode or a disable within the next ten cycles. It still
       wrote RESULT 2 or counted LOCK_LOSS but no longer wrote the NCO, so
       the registers and the pending frequency disagreed.
     - Medium
     - One decision per estimate, against the generation, epoch and state
       of its decision cycle. Every effect follows that decision, and the
       specification gives the port windows in which the order is free.
     - ``units/tracking`` test_loop_order (seven meetings at offsets -2 to
       +12), ``top/test_estimate_order.py``, the loop checker's
       whole-outcome assertions.
   * - Six class-I tap units in the gather ran every cycle, though the
       gather ends at most one pilot in two cycles and the estimator takes
       one triple in four. They were most of u_acquisition's 146,000 cells
       and held its worst timing path.
     - Medium
     - One I and Q tap pair serves the lower, peak and upper side in turn,
       three cycles per triple, with bit-exact results.
     - ``units/acquisition`` test_gather, including the full-rate short
       pilot case with its throughput check.
   * - With shared taps, back-to-back pilots of two words would replace the
       held window before its upper side was taken.
     - High
     - A two-word pilot waits one cycle before its reads.
     - Gather checker (held window, read spacing), test_gather order 0
       cases.
   * - With some random initial states the divider, magnitude, gather, loop
       and FFT stage checkers fired at time 0, before the first reset.
     - Low
     - Every checker stays quiet until it has seen a reset. Unit tests and
       one top-level module run from three initial states.
     - ``units/*`` at seeds 7, 5 and 23, ``top/test_top_demodulator.py``
       initial-state runs.
   * - A record lost or duplicated on an overdriving or credit-withholding
       channel went unnoticed, because those channels were matched only as
       an in-order subsequence.
     - Medium
     - Every test ends with a per-channel count: records equal the symbols
       begun less the four discard counters, and SYMBOL_ACCEPTED and
       RECORD_SENT equal the records seen.
     - ``env.finish`` in every top-level test.
   * - The 500-attempt accuracy run turned the split test off, so the
       Q = 2 path and residuals near +-0.5 were outside the accuracy
       figure.
     - Medium
     - A run at the derived Hanning split setting over the whole range,
       with the doubled-size pass taken whenever the block decides so.
     - ``top/test_acquisition.py`` accuracy_hanning_split.
   * - A channel withholds credits while its host applies four commits, or
       its epoch is raised 16 times by write-backs or MODE changes. A
       tracking record queued before them carries a generation (2 bits) or
       epoch (4 bits) equal to the channel's again, so its estimate updates
       the loop from a stale configuration or frequency. The same happens
       while ``m_axis_tready`` is held low.
     - High
     - ``mcf_track_stale`` counts each channel's tracking records in
       flight, before the capture and from the capture to the decision, and
       a raise marks every one of them stale. Records of a channel move in
       order, so the stale ones are the oldest and counts describe them. The
       loop drops a marked record even when its fields compare equal. No
       apply or raise is held.
     - ``units/tracking`` test_stale, the stale checker's own model of the
       counts, and ``top/test_waiting_records.py``.
   * - Two pending analysis passes are withdrawn by aborts just before the
       EDF root would commit them. The tree shows each withdrawn winner for
       LEVELS + 1 more cycles, so the FFT idles 12 cycles at 3 channels and
       2 buffers against the stated bound of 11.
     - Low
     - None yet. Nothing is lost. The proved bound is LEVELS + 8 +
       NUM_RETENTION (LEVELS + 1), and the plain bound is kept as an
       expected failure.
     - ``make formal`` tasks ``wait`` (proof) and ``wait_base`` (expected
       failure).

Input memory at full size
-------------------------

``make synth`` at full size showed the first case, and splitting the input
memory into groups behind their own registers brought the second.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The input memory was one RAM wrapper of 320 register file macros.
       The feeder's read address and the wrapper's pending write address
       and data each drove all 320 macros, and the read data came back
       through a 320-way multiplexer. ``make synth`` gave -11,788.6 ps on
       these nets, and no buffering after placement carries a 320-load net
       across about 90,000 um2 of macros in one cycle.
     - High
     - ``mcf_input_memory`` has 20 groups of 16 macros, each with its own
       group registers behind a tree of input and branch registers, and a
       registered pick per branch with an OR stage for the read data. No
       register drives more than five registers or one group's macros. The
       read latency grows from one cycle to ``MCF_INPUT_MEMORY_LATENCY`` =
       6, which the feeder's line absorbs without a gap between jobs.
     - The module alone synthesized and timed at full size (``syn/README.rst``,
       Input memory), ``make synth``, and ``make pnr PNR_UNIT=input_memory``.
   * - The feeder frees a record's granules when it issues the last read,
       and the ingress may write the channel's next symbol into them a few
       cycles later. With a write path shallower than the read path, that
       write reaches a macro before the last read and the record carries
       samples of the next symbol. A write path deeper than the read path
       lets a read issued after a posted descriptor find the old word.
     - High
     - Reads and writes pass the same three register stages to the macros,
       so the memory keeps the order of its ports and the release needs no
       delay.
     - ``units/input_memory`` read_after_write and write_after_read, each
       at its closest spacing at full and reduced size, which fail against
       a copy with the write path one stage deeper or shallower, and
       ``mcf_input_memory_checker`` (``read_data_in_port_order``).
