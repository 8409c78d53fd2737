Known issues
============

This list holds every feature not yet built, every target not yet met or
not yet measured, every failing test and every weakness found by a probe,
a review or by reasoning. Each has one line of reason.

Release checks not run
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current state
   * - ``make pnr``
     - Not run. The full design maps to about 790,000 cells, far over the
       40,000-cell limit for one layout, so it will be run at reduced size or
       unit by unit from one configuration and SDC. The fine estimator alone
       is about 48,000 cells.
   * - Gate-level run of the synthesized netlist from X
     - Not run yet. It belongs to the release checks with ``make pnr``.
   * - Coverage target (90 % of lines and branches, and the test plan's
       cover points) and its CI target
     - Not measured for the whole suite. ``make coverage`` runs the tests
       instrumented and checks the figures, and the unit testbenches run
       that way, but the instrumented build of the top level spends over
       25 minutes compiling one generated C++ file, so four of them do not
       fit the CI time limit. ``make ci`` therefore runs the plain tests, and
       the coverage target is left out of it until the top-level build is
       split. The checkers hold only eight cover points so far.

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
     - Overdriving and credit-withholding channels are checked as an
       in-order subsequence of their framed symbols, not record by record.
   * - The model's MEMORY check and token accrual at an apply
     - The reference model's commit check ignores the new rings of pending
       commits, so the MEMORY rejection test drives the case without it, and
       at an apply the model accrues tokens for the whole gap since the
       channel's last beat at the new rate.
   * - Timing is known before placement only
     - ``make synth`` gives worst slack +79.5 ps at the slow corner (in the
       acquisition gather's tap arithmetic), without
       wire delay and with assumed RAM timing.
   * - Checkers before the first reset
     - With some simulation seeds (5 and 23 were seen) the divider and
       magnitude checkers fire at time 0, because Verilator takes a clock
       edge while every flop still holds its random initial value and
       ``rst_n`` is not low yet. CI runs seed 7. The fine estimator's checker
       waits for a reset, and the others should do the same.
   * - Epoch raise of an apply seen two cycles late by the loop
     - A tracking estimate that arrives within two cycles after an apply that
       raises the epoch is dropped without counting STALE_EPOCH.
   * - Loop estimates overtaken inside the loop
     - An estimate accepted up to ten cycles before a write-back or a switch
       to host-tuned mode still writes RESULT 2 or counts LOCK_LOSS, but no
       longer writes the NCO. So one pending NCO value can differ from a
       reading in which the estimate acts at once.
   * - Estimates of acquisition attempts leave in age order
     - A found attempt waits behind older attempts that wait for their odd
       pass, about 1,000 cycles at N = 256. This delays the write-back only.
   * - Abort in the middle of an analysis pass at the top level
     - ``top/test_acquisition.py`` places the disable and the resize by
       scheduling and sees only PERF_BUSY at those moments. The acquisition
       unit testbench aborts at eight named points of an attempt.
   * - Loop gains outside the stable region
     - The specification gives the stable region, 2 KP + KI < 2 with KI > 0,
       but the commit check does not reject other gains.
   * - Shared constant tables
     - The twiddle and NCO tables are read at different addresses in the
       same cycle, so one shared table would still need one decoder per read.
       A trial with a step mask saved under 0.5 % of a rotator and was not
       kept.
