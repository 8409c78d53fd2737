Known issues
============

This list holds every feature not yet built, every target not yet met or
not yet measured, every failing test and every weakness found by a probe,
a review or by reasoning. Each has one line of reason.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current behaviour
   * - Coarse search, doubled-size rerun decision, fine estimator, shared
       divider and NCO write-back
     - Not built yet. A completed Q = 1 analysis pass ends the attempt and
       frees its buffer, and an automatic-mode channel stays in the
       acquiring state. The counters ACQ_SUCCESS, ACQ_NO_PILOT and ACQ_SPLIT
       never count, and RESULT registers read 0.
   * - Tracking capture, PI loop, lock and loss of lock
     - Not built yet. STATE never reaches tracking or locked, and
       STALE_EPOCH, STALE_GENERATION and LOCK_LOSS never count.
   * - Estimation accuracy target (RMS residual error within 10 % of a NumPy
       run, integer offset right in 99 % of 500 trials)
     - Not measured, because acquisition is not built.
   * - Coverage, formal and mutant targets of the full block in CI
     - Coverage is not measured yet. The scheduler proofs run with
       ``make formal`` outside CI. The mutant run is in CI for the units
       built so far.
   * - ``make pnr``
     - Not run. The full design maps to about 575,000 cells, far over the
       40,000-cell limit, so the layout will be run at reduced size or unit
       by unit from one configuration and SDC.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet. It belongs to the release checks with ``make pnr``.

Weaknesses found by review or reasoning
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The deadline floor chain applies to every record
     - After each record the floor is raised to its effective deadline plus
       its measured T, so a conforming channel whose symbols arrive in a burst
       can get an effective deadline beyond 2P + 5 us. Found by review. The
       fix is to chain only the records that waited for credits, spaced by
       the nominal period.
   * - Loading CREDIT after a reset races with returning credits
     - The host must stop the equalizer's credit return for the channel while
       it reads the free slots and writes CREDIT, or one credit can be lost
       or gained. Found by review. No hardware resynchronisation exists yet.
   * - A reserved retention buffer waits for a channel without credits
     - A channel that withholds credits keeps its reservation until
       RESERVE_TIMEOUT, 4 million cycles at reset, while other acquiring
       channels are skipped. Found by review.
   * - Records that wait over 2^23 cycles
     - Their deadlines compare wrongly after the 24-bit wrap. This can only
       delay the waiting channel itself.
   * - A host CREDIT load of zero at the moment of a dispatch decision
     - Can take away the chosen job, so repeated zero loads could keep the FFT
       idle. The scheduler's idle bound assumes no zero loads.
   * - Overrun from a full job queue
     - Cannot be reached with the allowed ring sizes, so no top-level test
       covers it. The ingress unit testbench forces it.
   * - The model does not predict ring or queue overruns
     - Overdriving and credit-withholding channels are checked as an
       in-order subsequence of their framed symbols, not record by record.
   * - Timing is known before placement only
     - ``make synth`` meets 491.52 MHz with +216 ps, but without wire delay
       and with assumed RAM timing. The tightest path runs from the ingress
       through ``commit_ready`` and ``commit_valid`` back into every token
       bucket. Registering ``commit_valid`` inside the ingress is the planned
       fix if placement breaks it. Two runs of the same RTL differed by up to
       150 ps.
   * - Pilot-table halves below the macro threshold
     - Two 768 x 4 table RAMs become about 6,000 flops. Merging them with
       their 768 x 8 halves would let them map to macros.
   * - Units built ahead of their wiring
     - ``mcf_divider`` and ``mcf_inverse_table`` are linted and unit-tested
       but not instantiated in ``mcf_top`` yet. The one-neighbor ratio of the
       Hanning window at Q = 2 has no closed-form inverse, so the fine
       estimator will use either its table or the two-neighbor closed form
       that ``doc/acquisition.rst`` derives. That choice is still open.
