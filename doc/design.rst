Masherbrum-CFO design description
=================================

This is the tour of the block for a new colleague. The port-level rules are
in the interface specification, and we only repeat them here where they
explain a design choice.

The block in one picture
------------------------

::

                   +-----------+   words    +------------------+
   s_axis -------->|  ingress  |----------->|   input memory   |
                   | police,   |            | 40,960 x 64 bit  |
                   | frame,    |--+         +---------+--------+
                   | rings     |  | descriptors       | x[n], x[n+N/2]
                   +-----------+  v                   v
                             +-----------+     +------------+
   s_axis_credit ----------->| scheduler |---->|   feeder   |<---- retention
                             |  EDF, own |     +-----+------+      buffers
                             +-----------+           | 2 samples/cycle  ^
                                                     v                  |
                                               +------------+  copy     |
                                               | derotator  |-----------+
                                               | 16 NCOs    |           |
                                               +-----+------+           |
                                                     v                  |
                                               +------------+ analysis  |
                                               | shared FFT |-----------+
                                               | R2^2 SDF   |
                                               +-----+------+
                                                     v records
                                               +------------+
                                               |  reorder   |
                                               |   store    |
                                               +-----+------+
                                                     v
                                               +------------+
                                  m_axis <--+--|   window   |
                                            |  |  combiner  |
                                            |  +------------+
                                            v
                                     +-------------+    +------------------+
                                     |  tracking   |    | acquisition:     |<-- retention
                                     |  capture    |    | coarse search,   |    buffers
                                     +------+------+    | gather           |
                                            |           +--------+---------+
                                            v triples            v triples
                                     +------------------------------------+
                                     | fine estimator, one shared divider |
                                     +-----------------+------------------+
                                                       v estimates
                                     +------------------------------------+
                                     | tracking loop: states, PI, lock    |---> NCO
                                     +------------------------------------+

   s_axil <--> registers (shadow configuration, pilot tables, counters, irq)

Everything runs on one clock at 491.52 MHz. A sample needs one cycle of the
input memory's write port per two samples and one FFT cycle per two samples,
so with at most one admitted sample per cycle in total the FFT is at most
half busy with records. The other half is what lets bursts drain and
analysis passes run without breaking anyone's latency.

Life of a symbol
----------------

Take a 256-point data symbol of channel 3 with a 32-sample prefix.

1. Its 144 beats arrive on ``s_axis`` with ``tdest = 3``. The first one has
   the start mark. The ingress registers each beat once and handles it in
   the next cycle in channel 3's context: the token bucket pays two tokens,
   the 16 prefix beats are dropped and the 128 useful words are written
   along channel 3's ring. A beat reaches the input memory two cycles after
   its transfer.
2. Six cycles after the last useful beat the ingress posts a descriptor
   with the symbol's first and middle word addresses, start count, symbol
   number, shift, period and deadline. The scheduler puts it in channel 3's
   job queue.
3. When it is channel 3's oldest job, a credit is there and the reorder
   store has 128 free words, the job is a candidate. The EDF tree picks it
   ahead of time, so the feeder starts it in the cycle after the previous
   job's last word. The feeder reads word 0 of the first half, then word 64
   (the middle), then word 1, and so on, following the granule chain. Each
   word reaches the derotator six cycles after its read.
4. The derotator turns each word by the channel's NCO and applies the
   normalization shift, 16 cycles later.
5. The FFT's first stage pairs each first-half word with its second-half
   partner, and two SDF lanes produce bins 2k and 2k+1 together, in
   bit-reversed k order. A 256-point job comes out after 182 cycles alone,
   or after 1,078 behind a 2,048-point job.
6. The reorder store writes the words at their natural places. Once the
   last one is in, the record is read out in natural order, and the
   combiner applies the window's taps, scales to 24 bits and sends the
   record on ``m_axis``, N/2 + 17 cycles after the FFT's last word.

Ingress
-------

Each channel has its own context module, ``mcf_ingress_channel``, in flops.
It holds the applied and pending configuration, the token bucket, the
framing state, the ring writer with two ring slots, the symbol number, the
generation and the sample counter. A beat is registered once and then
handled in a single cycle by its channel's context, which reads and writes
all of that state in the same stage. That way a beat of the same channel in
the next cycle sees the update and we need no forwarding network.

The token bucket keeps tokens in samples with 16 fraction bits and credits
RATE times the cycles since the channel's last beat, up to DEPTH. The
bucket is refilled when the channel is enabled.

Rings are chains of 128-word granules through a 320-entry next-granule
table in flops, so the writer can follow a link in the cycle it crosses a
granule. Free granules form a linked list plus a region never used since
reset, so the table needs no clearing after reset. A ring is built at
commit by popping one granule a cycle and returned in one cycle by splicing
its chain into the free list. Every table write is also sent to the
scheduler, which keeps its own copy for the feeder.

The writer takes a granule when it enters it and counts the ring's held
granules. A symbol that would fill the ring is rolled back to its first
word, and the granules it took are returned. The feeder releases
floor((first mod 128 + N/2) / 128) granules of the ring slot when it has read
a record, which is exactly the granules that record was the last user of.

Input memory
------------

The input memory holds 40,960 words of two samples in 320 register file
macros of 128 x 64 bits. Built as one RAM wrapper, it would drive the read
address, write address and write data of every macro from one register, and
its read data would come back through a 320-way multiplexer. ``make synth``
showed -11.8 ns on those nets, and buffering after placement can't carry a
320-load net across about 90,000 um2 of macros in one cycle. So
``mcf_input_memory`` cuts the memory into groups of 2,048 words, each one
``mcf_ram_1r1w`` of 16 macros, and gives every group its own copy of the
port registers.

Reads and writes pass the same three register stages on their way in:

.. list-table::
   :header-rows: 1

   * - Stage
     - Copies at full size
     - Each copy drives
   * - Input
     - 1
     - the 5 branch registers
   * - Branch
     - 5, one per four groups
     - the group registers of its 4 groups
   * - Group
     - 20
     - its group's wrapper, which drives the group's 16 macros

The group stage also decodes its own read and write enables, so no enable
leaves a group. Each copy loads only when the access is for its own branch
or group. Copies that load the same value in every cycle are merged back
into one register by synthesis, and in a first trial of this structure one
pending data register drove all 320 macros again and the memory missed
2,034 ps by 2.5 ns. On the way back, each branch picks the word of the group
that was read into a register, and a branch that was not read holds zero.
The output register ORs the five branch registers, so it needs no select.
A read issued in cycle t has its data on ``read_data`` in cycle t + 6
(``MCF_INPUT_MEMORY_LATENCY`` in ``rtl/mcf_defs.vh``), where the single
wrapper gave t + 1. The reduced build of 8,192 words has four groups on one
branch and the same latency, and a memory of up to 2,048 words is one group.

Because both paths are equally deep and the wrapper resolves a read of the
word it is about to write, the memory keeps the order of the ports: a read
sees every write issued in an earlier cycle and none issued in its own
cycle or later. Two hazards depend on that, and both would come back if
someone changed one path alone:

* *A post ahead of its write.* The ingress posts a symbol's descriptor four
  cycles after the write of its last word. A write path deeper than the
  read path would let a feeder read issued after the post still find the
  old word. In the block the last word is read at least 127 steps into its
  job, but the memory doesn't rely on that margin.
* *A granule freed at the read's issue.* The feeder releases a record's
  granules in the cycle after it issues the record's last read, not when
  the data returns, and the ingress can write the channel's next symbol
  into such a granule a few cycles later. A write path shallower than the
  read path could land that write before the last read reaches the macro,
  and the record would carry samples of the next symbol. With equal depths
  the release needs no delay.

A reset clears the enables in the stages, so reads and writes in flight are
dropped. The macros keep their contents.

The unit testbench in ``dv/tests/units/input_memory`` checks every read
against a Python dictionary at 40,960, 8,192 and 1,024 words. It drives each
hazard at its closest spacing: a read in the cycle after a write of the same
word, and a write in the same cycle as a read and in the cycle after it.
Against a copy of the memory with the write path one stage deeper,
``read_after_write`` fails, and with it one stage shallower,
``write_after_read`` fails. ``mcf_input_memory_checker`` makes the same
check in every simulation that holds the memory. It keeps a reference copy
written at the port and compares each read with it six cycles later. It
also asserts that no read leaves the memory (``read_address_in_range``).
The scheduler's unit testbench turns that one assertion off through the
checker's ``CHECK_READ_RANGE`` parameter, because its feeder follows granule
chain entries that the testbench never writes.

Scheduler
---------

Records wait in per-channel queues of 16 descriptors in one RAM, with each
channel's head held in flops for the EDF tree. The candidates are the 16
heads and one analysis job per retention buffer. Eligibility is checked
every cycle, and a pipelined comparison tree of wrap-safe 24-bit deadlines
finds the earliest. Because the smallest job lasts 128 cycles, the winner
is known long before the running job ends, and the next job starts in the
cycle after its last word. Dispatch takes a credit and reserves N/2 words of
the reorder store.

The deadline floor guards the other channels against a consumer that
withheld credits. Each queue entry carries a backlog flag, set when the
record arrives while its channel has no credit. When the count leaves zero
the floor is set to now plus E of the oldest waiting record, and only
flagged records take it and raise it, so a conforming channel keeps its own
deadlines even when its start marks come early. Credit returns, CREDIT_ADD
writes and record starts of one channel in one cycle are summed into one
limited update. The retention owner grants, reserves, releases and aborts
buffers, and it never lets a buffer be freed while a job of it is still in
the FFT.

The feeder issues one read per cycle. Each word's flags, index and source
then wait in a line of ``MCF_INPUT_MEMORY_LATENCY`` stages, so the word
leaves on the feed together with the input memory's data. A retention
buffer answers in one cycle, and its word waits in the same line. The job
is copied to ``feed_job`` as its first word enters the last stage. The
feeder still holds the job then, because no job is shorter than the line.
The next job is loaded in the cycle of the last read, as before, so jobs
still follow each other without a gap. From an idle FFT, though, the first
word now arrives five cycles later (see `Formal proofs`_ for the idle
bounds).

Derotator
---------

The derotator keeps 16 contexts: frequency, pending frequency, phase at the
last start mark, start count and epoch. At a record's first word it computes
the phase at the new start mark from the previous one, adds the prefix
term, and then steps the phase of the two samples of each word. Sine and
cosine come from a 256-entry quarter-wave table with a first-order
correction, which keeps the derotator's error near -100 dB. Analysis passes
use their buffer's latched frequency and epoch and either pass the data
through (Q = 1) or apply the half-bin shift (odd pass).

Shared FFT
----------

The first radix-2 stage needs no delay line because the feeder supplies
x[n] and x[n+N/2] on alternate cycles. Its sum and difference feed two
single-path lanes of ten R2 stages with a twiddle multiply after every
second stage. The lanes run side by side with shared control, and each
word carries its job's size and position.

A job that does not need a stage passes through its delay line as a pure
delay. It may skip the line only when no valid word entered it for the
line's length, which is decided at the job's first word. This keeps every
job behind the one in front of it, and the latency comes back down after a
gap.

Every word carries a four-bit exponent tag. Operands are aligned to the
larger tag in the register stage before the butterfly, a result beyond the
18-bit range is halved and its tag raised, and everything is rounded to
nearest. Each complex multiply is registered over two stages.

An invalid word enters a butterfly as zero, both from the stage input and
from the delay line, whose valid bits are known from reset on. A line word
from before the first job is X at gate level, and the cell models would
carry that X into the word that a filling butterfly writes, although the
butterfly does not use it.

.. list-table:: FFT latency, first input word to first output word
   :header-rows: 1

   * - Size
     - Alone
     - Behind a 2,048-point job
   * - 256
     - 182
     - 1,078
   * - 512
     - 310
     - 1,078
   * - 1,024
     - 566
     - 1,078
   * - 2,048
     - 1,078
     - 1,078

Reorder store and window combiner
---------------------------------

The reorder store is one circular RAM of 4,096 pair words. Each record's
job, its two wrap words and its peak go into small side FIFOs, and a record
becomes readable when its last word and its peak are in. Readout uses a
three-word prefetch buffer, so it never has a path from ``frame_ready`` to
the RAM and a record leaves in exactly N/2 cycles.

The combiner aligns every bin to the record's output scale with 12 extra
fraction bits, so no tag mix loses precision. It applies the integer
binomial taps ``C(2M, M-|m|)`` by shift and add on symmetric pairs, multiplies
once by the normalization constant, and rounds to 24 bits. The block
exponent is the frame's peak bit minus 20 minus the job's shift.

Registers
---------

The AXI4-Lite slave has one outstanding read and one outstanding write.
Commits are checked sequentially by ``mcf_commit_check``, which walks the
shadow pilot table, sums the other channels' rates and computes the ring
size without a divide. The loop gains of an automatic-mode commit are
checked from the same snapshot, as 2 KP + KI against 131,072 in an 18-bit
sum, and registered like the field checks, so GAINS costs no extra cycle.
Event counters are 16-bit saturating flops.

Counter events reach the counters through one register in
``mcf_registers``, and an EVENT bit is set from the same pulse as its
counter, so the two always move together. The acquisition sends
ACQ_SUCCESS and its failure counts one cycle after the attempt ends, and the
loop sends LOCK_LOSS one cycle after its decision, which puts those bits
three cycles after their events. A commit verdict comes two cycles after
the handover to the ingress and sets its bit together with the end of
CHECKING. LOCKED has no counter. It is taken from the loop's state, which
shows a decision one cycle later, and one extra register in
``mcf_channel_registers`` brings it to the same three cycles. ``irq`` is the
registered OR of every channel's enabled bits.

The pilot tables are two RAMs, the shadow one for the host and the commit
check, and the active one for the hardware. Each word packs four 12-bit
entries, so a channel takes 12 words and a table of 16 channels 192 words of
48 bits, which fit two register file macros. Entry i of channel c sits in
lane i mod 4 of word 12c + i/4, rounded down. For example, tracking position
5 of channel 3 is entry 37, in lane 1 of word 45. Every reader sees one
entry per request with a latency of one cycle. The lane of a read is
registered next to the RAM's read register and picks the entry out of the
word. Like the RAM, it only changes with a read, so the entry holds through
cycles without one.

The wrapper ties the macros' write mask high, so a host write reads its word
through the shadow's read port and writes it back two cycles later with the
one entry changed (or only the written byte lane of it). Only the host
writes the shadow table after the clear, and it has one write outstanding,
so the word can't change in between. An apply copies the channel's 12 words
through the shadow's read port after the check, one word in every cycle the
check leaves free. After reset both tables are cleared one word per cycle,
which takes 192 cycles, well within the 768 cycles that the specification
allows.

The active table has two readers, the tracking capture, which is never
refused, and the acquisition, which waits a cycle when both meet. The commit
reaches the ingress through a register, and the beats pass one more input
register with it, so a commit still lands between the same two beats as
before and the long path from the commit check into the token buckets is
cut.

Acquisition
-----------

When a Q = 1 pass completes, ``mcf_acquisition`` queues the buffer by age.
The coarse search (``mcf_coarse_search``) reads the pilot positions into
flops and then walks the Q-grid window of each pilot as runs of buffer
words, two bins per cycle. Each bin of a word goes to its own lane, which
forms the magnitude with a 14-stage CORDIC (``mcf_magnitude``), scales it by
the bin's tag and adds it into a per-shift sum RAM of 65 entries, with
forwarding for back-to-back hits on one shift. A pass over both lanes then
finds the peak and its neighbors, and a short pipeline applies the split and
DETECT rules with exact products. For 17 pilots, D = 8 and N = 512 the search
takes 212 cycles at Q = 1 and 377 at Q = 2.

A split sends the buffer back to the scheduler for the odd pass, after
which the search runs again at Q = 2. A found peak goes to the gather
(``mcf_acquisition_gather``), which reads the 2QM + 3 Q-grid bins around
each pilot through the buffer's second read port, aligns them to the
largest tag of the triple, and forms the three windowed bins with one I and
Q pair of the combiner's tap arithmetic. The pair takes the lower, peak and
upper side in turn, three cycles per triple, which is still faster than the
estimator's one triple in four cycles. A pilot's window is held until its
upper side is done, so a pilot of only two words waits one cycle before its
reads to keep the next pilot from replacing it. Search and gather can work on two
different buffers at once. For 17 pilots, D = 8 and N = 256 with the Hanning
window an attempt took 391 cycles from the end of the Q = 1 pass to the
write-back, and about 1,130 cycles when it needed the odd pass. These figures
were measured before the gather's taps were shared and have not been taken
again.

Fine estimator
--------------

``mcf_fine_estimator`` takes triples from the acquisition and from the
tracking capture in a fixed four-cycle frame, two cycles for each source, so
neither can hold the other back. Each triple is normalized by its headroom,
its three magnitudes are formed by two CORDIC units, and the weight A^2 is
kept as a 20-bit mantissa with its own exponent. One divider (``mcf_divider``,
25 cycles) serves the side ratios of every pilot and the final weighted
quotients, and the divider's tag carries the per-pilot data. The Hanning
window at Q = 2 takes the two-neighbor closed form, every other case the
21-point table of ``mcf_inverse_table``. The estimate leaves 87 cycles after
the request's last triple.

Tracking
--------

``mcf_track_capture`` watches the output handshakes. A tracking record's
beats pass an 11-cycle delay line while the channel's tracking positions are
read one per cycle, and one pointer then picks the peak and neighbor bins as
the beats go by. Pilots at bins 0 and N - 1 are completed from the record's
first and last beats. Triples wait in two RAMs with room for two records, so
the output is never stalled.

``mcf_track_loop`` holds the channel states and the PI contexts of all 16
channels in flops. Estimates wait in a four-entry queue for one sequential
datapath with registered multiplies. Each estimate is decided once, in the commit step nine
cycles after it leaves the queue, against the generation, epoch and state of
that cycle, and its NCO write, RESULT 2, lock counts and state change all
follow that one decision. An epoch raise counts from the cycle it is issued,
whether the loop's own or an apply's, before the derotator shows it. The loop is
the only writer of the derotator's estimate port, so a write-back, a loop
update and a loss of lock can never meet there.

A disable aborts an attempt from its acceptance, but its apply reaches the
loop and the retention owner only two cycles later. The loop therefore
takes the commit handshake of every disabling commit and marks its channel
as disabling for those two cycles. The acquisition counts a marked
channel's attempt as aborted, so a write-back or failure in that window
writes nothing and counts nothing, the buffer stays owned, and the owner
counts ACQ_ABORTED and frees it once the apply arrives. The loop also
refuses a write-back of a marked channel itself, so it keeps the rule
without relying on the acquisition.

The generation is two bits and the epoch four, and a record can wait without
bound, for example while its channel withholds credits and the host keeps
committing. After four applies or sixteen raises its fields would compare
equal again, so ``mcf_track_stale`` marks such records instead of widening
the fields. Each channel has a count of its tracking records between the
ingress post and the capture, a second count of those between the derotator's
epoch read and the capture, and a third of the records the capture took and
the loop has not decided yet. A raise makes every record in flight stale,
which for a count means setting its stale count to its record count. Records
of one channel move in order, so the stale ones are always the oldest, and
the record that leaves a count takes its mark from whether that count's
stale part is empty. The capture splits the counts because a record it does
not take leaves ahead of older ones still in the estimator. A stale record
that enters the third count marks every older one there too, since they were
in flight at the same raise. The loop drops a marked record as stale even
when its fields compare equal, and the compares still decide for the last
few raises, so the windows of the specification are those of the compares.
No apply or raise ever waits for records in flight. The counts take about
36 flops per channel, and the checker keeps a twin with one bit per record.

Formal proofs
-------------

``make formal`` runs the six tasks of ``formal/scheduler.sby`` at three
channels and two retention buffers, with jobs of 8 to 64 words
(``MIN_HALF_WORDS = 8``) and a 64-word reorder store. Every property is
written twice: as an immediate assertion over explicit state in
``formal/mcf_scheduler_props.sv`` for SymbiYosys, and as a concurrent
assertion in a bound checker, which runs in every Verilator build of
``make test`` (unit testbenches and top level). The table pairs them.
Checker labels are given without their generate scope.

.. list-table:: Formal properties, their proofs and their simulation twins
   :header-rows: 1

   * - Property
     - Proof
     - Twin in simulation
   * - A channel owns at most one buffer, and every owner is a real channel
     - ``ownership``, unbounded
     - ``mcf_scheduler_checker``: ``one_buffer_per_channel``;
       ``mcf_retention_owner_checker``: ``owner_in_range``,
       ``reserved_owner_in_range``
   * - A copy, a pending pass and a running pass of a buffer belong to its
       owner, one at a time, and the buffer state matches them
     - ``ownership``, unbounded
     - ``mcf_retention_owner_checker``: ``jobs_of_owner``,
       ``one_job_per_buffer``, ``state_matches_jobs``
   * - A grant takes a buffer nobody owns, and an aborted buffer stays owned
     - ``ownership``, unbounded
     - ``mcf_retention_owner_checker``: ``grant_of_free_buffer``,
       ``aborted_while_owned``
   * - A buffer is freed only by its release or once the estimator let go
     - ``ownership``, unbounded
     - ``mcf_retention_owner_checker``: ``freed_by_release_or_idle``
   * - A reservation ends in the cycle after its holder can't use it or has
       waited ``reserve_timeout`` periods
     - ``ownership``, unbounded
     - ``mcf_retention_owner_checker``:
       ``reservation_dropped_when_unusable``, ``reservation_timeout``
   * - A job queue pops exactly the oldest descriptor pushed, so none is
       lost, duplicated or reordered
     - ``queue``, unbounded
     - ``mcf_job_queue_checker``: ``head_is_oldest``, ``pop_valid_head``
   * - Queue count, full and occupied flags and pointers agree, and a
       missing head is refilled in the next cycle
     - ``queue``, unbounded
     - ``mcf_job_queue_checker``: ``count_matches_reference``,
       ``pointers_match_count``, ``missing_head_refilled``,
       ``refill_arrives``
   * - Retention buffers are read, copied into and analysed only for their
       owner, and stay owned while a job of theirs is in the FFT
     - ``scheduler``, 30 cycles
     - ``mcf_scheduler_checker``: ``retention_read_by_owner``,
       ``copy_by_owner``, ``analysis_by_owner``,
       ``buffer_kept_while_in_flight``
   * - Every posted record is dispatched once, in per-channel order
     - ``scheduler``, 30 cycles
     - ``mcf_scheduler_checker``: ``record_never_lost``, ``record_in_order``
   * - Credit counts equal a reference count of transfers, loads, adds and
       dispatches, and a dispatch holds a credit and reorder room
     - ``scheduler``, 30 cycles
     - ``mcf_scheduler_checker``: ``credit_matches_reference``,
       ``dispatch_with_credit``, ``dispatch_with_reorder_room``,
       ``reorder_count_bounded``
   * - A feed is one unbroken run of N/2 words with its markers
     - ``feed``, unbounded, and ``scheduler``, 30 cycles
     - ``mcf_scheduler_checker``: ``feed_markers_on_words``,
       ``feed_without_gaps``, ``feed_starts_with_first``, ``feed_length``
   * - Bounded wait: the FFT idles at most LEVELS + 8 + NUM_RETENTION x
       (LEVELS + 1) cycles while a job is eligible
     - ``wait``, unbounded
     - ``mcf_scheduler_checker``: ``idle_bounded_over_aborts``
   * - Bounded wait without aborts: at most LEVELS + 8 idle cycles
     - ``wait_base``, fails in cycle 44 (known issue)
     - ``mcf_scheduler_checker``: ``idle_bounded``
   * - Each stage of the feeder's line holds the word read that many
       cycles before, the feed count is the step of the last stage, the
       commit's settle count stays in range, and a queue with entries holds
       its head or refills it
     - ``feed`` and ``wait``, unbounded (strengthening)
     - ``mcf_scheduler_checker``: ``feeder_step_in_job``,
       ``feed_line_follows_feeder``, ``feed_count_of_line``,
       ``feeder_ahead_of_feed``, ``feeder_ends_on_last``,
       ``feed_count_consistent``, ``settle_bounded``;
       ``mcf_job_queue_checker``: ``count_matches_reference``,
       ``missing_head_refilled``, ``refill_arrives``

An idle stretch ends at the commit of the next job, not at its first feed
word, so the input memory's read latency does not enter the idle bounds.
It adds a stretch of its own: after the load the feed starts
``MCF_INPUT_MEMORY_LATENCY`` = 6 cycles later, which counts as idle when
another job is eligible. That stays below LEVELS + 8, and ``wait`` proves
the bounds unchanged with the feeder's line in place.

The twins check the same conditions at the full sizes, with one
difference. The harnesses restart their idle count after a CREDIT load of
zero or a negative CREDIT_ADD, because such a write can take away the chosen
record, and the twins have no such exemption, so they are the stricter of
the two.

Unbounded proofs
~~~~~~~~~~~~~~~~

Every unbounded task is a k-induction (smtbmc with yices, or bitwuzla for
the queue). The base case checks the first k cycles from reset and the
induction step shows that k good cycles in a row are followed by a good
one, so the properties hold at every depth.

.. list-table::
   :header-rows: 1

   * - Task
     - k
     - Harness
   * - ``ownership``
     - 8
     - retention owner alone, against jobs that end only once started
   * - ``queue``
     - 3
     - job queue alone, against numbered descriptors
   * - ``feed``
     - 4
     - whole scheduler, with three cut points
   * - ``wait``
     - 24
     - whole scheduler, with three cut points

The harnesses carry extra assertions that strengthen the induction, and
these are proved with the rest. The ``ownership`` harness asserts that its
bookkeeping of jobs in flight matches the buffer states, and the ``queue``
harness that every queued entry sits in the RAM in order. The RAM order has
no twin of its own, because the pop checks every entry as it leaves. The
``feed`` and ``wait`` harness keeps a ghost copy of the feeder's step, last
step and job size for every stage of the feeder's line. It asserts that
each stage's flags match its ghost, that neighbouring stages hold
neighbouring words of one job unless a job ends between them, and that the
feed count equals the step of the last stage. It also bounds the commit's
settle count by LEVELS + 3 and ties each queue's head to its count and
refill.
Without these, the induction step starts from states that reset never
reaches, such as a head register loaded over an empty queue, and fails.

The ``feed`` and ``wait`` tasks free three signals with cut points: the
deadline comparisons of the EDF tree, the read data of the descriptor
queue's RAM and the conditions that drop a reservation. A cut point only
adds behaviour, so a property proved with them holds for the design. The
tree can then pick any valid candidate, which includes every order that
real deadlines can give, and the time base, floors and deadlines fall out
of the model. That is what makes the induction fast enough.

Why ``wait`` needs the larger bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit fires only if the tree's winner is still eligible, and the tree
shows a candidate LEVELS cycles after its leaf. An abort (an apply or a
disable of the owner) can withdraw a pending analysis pass that is already
on its way to the root. The tree then keeps showing it for up to LEVELS + 1
cycles, and the FFT waits that long for the next candidate. A buffer can be
withdrawn only once in an idle stretch, because an aborted buffer is not
pending again until it has been freed and granted anew, and a grant needs a
commit. At the proof's sizes LEVELS = 3, so the bound of ``wait`` is
11 + 2 x 4 = 19 cycles, and at the full sizes it is 13 + 4 x 6 = 37. A
violation needs 20 idle cycles in a row, and the induction length of 24 is
longer than that.

``wait_base`` checks the plain bound LEVELS + 8 = 11 on the same harness
without cut points. While the input memory answered in one cycle, it found a
12-cycle wait that ended in cycle 39. In that trace, buffer 0 (owned by
channel 2) becomes pending in cycle 26 while the FFT finishes a job, and the
tree shows it from cycle 30, but channel 2 was disabled in cycle 29. Buffer
1 (channel 1) becomes pending in cycle 30 and is shown from cycle 34, but
channel 1 got an apply in cycle 33. Only in cycle 38 does the tree show an
eligible candidate, the head record of channel 2, and it is committed after
12 idle cycles (27 to 38). The feeder's line delays the pilot copies that
make the buffers pending by five cycles, and a case of the same kind now
gives a 12-cycle wait that ends in cycle 44, with disables withdrawing the
two passes. The run goes to 45 cycles. The task is marked as an expected
failure, so ``make formal`` passes while the failure is there and fails once
the design meets the plain bound. Whether the RTL should fall back to the
next candidate at once, or the larger bound becomes the design's bound, is
an open item of the known issues.

Bounded runs
~~~~~~~~~~~~

The ``scheduler`` task is a bounded model check of 30 cycles from reset
(abc bmc3) of every property in the table marked ``scheduler``. These are
checked in every cycle, so the run covers whatever the first 30 cycles can
reach. At the proof's sizes that is a few jobs of 8 and 16 words and copy
jobs. While the input memory answered in one cycle, no analysis pass
started before cycle 28, which we measured with a bounded run of the
``wait_base`` harness that asserts that no analysis pass starts (not part
of ``make formal``). The feeder's line now delays every feed word by five
more cycles, and a pass waits for the feed of its pilot, so passes start
later still. We have not measured how much later. Feeds of 32 and 64 words
and waits behind an analysis pass lie beyond cycle 30, and the unbounded
``feed`` and ``wait`` tasks cover them.

Earlier attempts at an unbounded wait are worth knowing. Without the
strengthening assertions and cut points, abc pdr did not converge in 12
minutes, and k-induction over 16 cycles stayed in its base case for 25
minutes. With the cut points alone, pdr ran 18 minutes on the bound of
``wait`` without converging.
