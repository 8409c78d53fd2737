Masherbrum-CFO interface specification
======================================

Masherbrum-CFO takes one multiplexed sample stream carrying up to 16 OFDM
channels, polices and frames each channel, removes each channel's carrier
offset with its own NCO, transforms every symbol in one shared FFT, applies a
Rife-Vincent class-I window in the frequency domain and sends one record of
windowed bins per accepted symbol. This document gives everything that can be
seen at the ports and registers. A testbench can be written from it alone.

The block runs on one clock, ``clk``, at 491.52 MHz (period 2.034 ns), with
one synchronous active-low reset, ``rst_n``. All rates below are in samples
per ``clk`` cycle.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 16
     - Channels (1 to 16). ``tdest`` stays 4 bits wide.
   * - ``INPUT_WORDS``
     - 40,960
     - Input memory words of two samples, a multiple of 128.
   * - ``NUM_RETENTION``
     - 4
     - Retention buffers (1 to 4).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Sample input handshake. ``tready`` is high in every cycle out of reset
       and low during reset.
   * - ``s_axis_tdata``
     - in
     - 64
     - Two complex samples, see `Input beats`_.
   * - ``s_axis_tdest``
     - in
     - 4
     - Channel.
   * - ``s_axis_tuser``
     - in
     - 3
     - Bit 0 start mark, bits 2:1 symbol type.
   * - ``s_axis_credit_tvalid``, ``s_axis_credit_tready``
     - in, out
     - 1
     - Credit return handshake. ``tready`` is high out of reset and low
       during reset.
   * - ``s_axis_credit_tdata``
     - in
     - 8
     - Number of credits returned.
   * - ``s_axis_credit_tdest``
     - in
     - 4
     - Channel of the credits.
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Record output handshake (AXI4-Stream rules).
   * - ``m_axis_tdata``
     - out
     - 96
     - Two windowed bins, see `Output records`_.
   * - ``m_axis_tdest``
     - out
     - 4
     - Channel.
   * - ``m_axis_tuser``
     - out
     - 26
     - Symbol number, symbol type and block exponent.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a record.
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data. ``awprot`` and
       ``arprot`` are ignored. No ready is asserted during reset.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS``.

Input beats
-----------

A beat carries two consecutive samples of one channel. Sample 0, the earlier
one, is in bits 31:0 and sample 1 in bits 63:32. Within a sample, I is in the
low 16 bits and Q in the high 16 bits, both two's complement.

``tuser[0]`` marks the first beat of a symbol, which is the first beat of its
cyclic prefix. ``tuser[2:1]`` gives the symbol type on that beat and is
ignored on other beats.

.. list-table::
   :header-rows: 1

   * - Type
     - Symbol
   * - 0
     - Data symbol
   * - 1
     - Acquisition pilot
   * - 2
     - Tracking symbol (data with tracking pilots)
   * - 3
     - Reserved, the symbol is discarded

A symbol of a channel with size N and prefix CP (both in samples, CP even)
consists of CP/2 prefix beats followed by N/2 useful beats. Prefix beats are
dropped. The symbol is complete when its N/2 useful beats have been accepted.

Every beat is accepted. The block never uses ``tready`` to push back, so one
overdriving channel cannot stall the others on the shared stream.

Policing
~~~~~~~~

Each channel has a token bucket counted in samples with 16 fraction bits. In
every cycle in which the channel is enabled, its bucket gains RATE/65,536
tokens, up to DEPTH. The bucket is full when the channel is enabled. A beat
needs at least two tokens. If they are there, the beat pays two and goes on
to framing, otherwise it is dropped. So a channel that sends no faster than
RATE, with bursts of at most DEPTH samples, never loses a beat.

Within a cycle, a beat is checked against the tokens held at the start of
the cycle, and the payment, the gain and the limit to DEPTH follow in that
order, so a beat never uses the gain of its own cycle. A commit applied at a
start mark keeps the tokens. Its start-mark beat is checked against the
tokens before the apply, the count is then limited to the new DEPTH, and the
payment, gain and limit of that cycle use the new RATE and DEPTH.

A start mark without tokens still starts its symbol, which is then
discarded (DROP_POLICED and DISCARD_POLICED). It still ends an unfinished
previous symbol (DISCARD_SHORT) and still applies a pending commit.

Sample counting
~~~~~~~~~~~~~~~

Each enabled channel counts its samples, two for every beat with its
``tdest``, whatever happens to the beat afterwards. The count at a start mark
(before that beat) is the symbol's start count. The derotator uses the
distance between start counts to keep the phase continuous, so gaps between
symbols in which the channel sends no beats do not advance the phase.

Errors at the input
~~~~~~~~~~~~~~~~~~~

Each case below is counted in a per-channel counter (see `Counters`_). The
counters of a channel whose ``tdest`` is at or above ``NUM_CHANNELS`` are not
kept, so such beats are lost without a count.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Counter
   * - Beat for a disabled channel
     - Dropped
     - DROP_DISABLED
   * - Beat of an enabled channel outside any symbol (before its first start
       mark, or after a completed symbol) that has two tokens
     - Dropped
     - DROP_IDLE
   * - Beat without two tokens
     - Dropped. If it belongs to a symbol, the symbol is discarded and
       counted once.
     - DROP_POLICED, DISCARD_POLICED
   * - Start mark before the previous symbol is complete
     - Previous symbol discarded, new symbol starts
     - DISCARD_SHORT
   * - Start mark with the reserved type
     - Symbol discarded, its beats dropped
     - DISCARD_RESERVED
   * - Ring full while a symbol is written, or the channel's job queue full
       when it completes
     - Symbol discarded, its space returned
     - DISCARD_OVERRUN

A discarded symbol leaves no record, takes no symbol number and uses no
memory. Its remaining beats up to the next start mark are dropped without a
further count, except that a beat without tokens still counts DROP_POLICED.
Accepted symbols count SYMBOL_ACCEPTED.

Symbols and jobs
----------------

Every accepted symbol becomes one record job. Its descriptor holds the
parameters that were active at its start mark (size, prefix, window order,
configuration generation), its start count, its symbol number, its measured
period and its deadline. No later change of the channel's configuration
changes a job that was already accepted.

The symbol number is a 16-bit per-channel count of accepted symbols. It is 0
for the first symbol accepted after the channel is enabled and wraps.

The measured period T is the number of cycles from the start-mark beat to
the last useful beat of the symbol. The deadline is the cycle of the last
useful beat plus E, with E = min(2T + 2,458, H) and H = 36,864 cycles. The
term 2,458 cycles is 5 us. Deadlines are kept modulo 2^24 and compared as
signed 24-bit differences.

Each accepted symbol is normalized for the FFT. Its peak is the largest
value of ``|I|`` and ``|Q|`` over its N useful samples. Its shift is
s = 15 - msb(peak), limited to 0..15 (15 for a zero peak), where msb is the
index of the highest set bit. The shift enters the record's block exponent,
so it is invisible in the output except through rounding.

Derotation
~~~~~~~~~~

Each channel has an NCO with a 32-bit frequency f in cycles per sample times
2^32, so one subcarrier spacing is 2^32/N. The host-tuned frequency is
written to NCO_FREQUENCY. A written frequency becomes pending and is taken
by the channel's next record job to start processing (which is the oldest
accepted symbol that has not yet been processed).

The phase is kept at start marks. For record job j with start count C_j, the
phase at its start mark is

   phi_j = phi_(j-1) + f_(j-1) (C_j - C_(j-1))  (mod 2^32)

where f_(j-1) is the previous job's frequency. The first job after the
channel is enabled has phi = 0. Job j takes the pending frequency if there is
one (f_j), else keeps f_(j-1). The frequency in use and a pending frequency
both survive a disable and the next enable. Useful sample n (n = 0 to N-1),
which is sample CP + n after the start mark, is multiplied by

   exp(-j 2 pi (phi_j + f_j (CP + n)) / 2^32).

The phase and frequency arithmetic is exact modulo 2^32. The sine and cosine
values carry an error at least 80 dB below the signal.

Output records
--------------

A record carries the N-point DFT of the derotated useful samples, weighted
by the channel's window, as N/2 beats. Beat k carries bins 2k and 2k+1.

.. list-table::
   :header-rows: 1

   * - Bits of ``tdata``
     - Content
   * - 23:0
     - I of bin 2k
   * - 47:24
     - Q of bin 2k
   * - 71:48
     - I of bin 2k+1
   * - 95:72
     - Q of bin 2k+1

.. list-table::
   :header-rows: 1

   * - Bits of ``tuser``
     - Content
   * - 15:0
     - Symbol number
   * - 17:16
     - Symbol type
   * - 25:18
     - Block exponent e, signed

``tdest`` is the channel. ``tuser`` and ``tdest`` are constant over a record
and ``tlast`` is set on beat N/2 - 1. With x[n] the derotated useful samples
in input LSBs and w[n] the window, bin k times 2^e equals

   Y(k) = sum over n of x[n] w[n] exp(-j 2 pi n k / N)

within the error given below. The window of order M (0 to 4, chosen per
channel) is the Rife-Vincent class-I window

   w[n] = sum for m = 0..M of (-1)^m a_m cos(2 pi m n / N),
   a_0 = 1, a_m = 2 C(2M, M-m) / C(2M, M) for m >= 1,

so order 0 is rectangular and order 1 is the Hanning window scaled to a peak
of 2. The block forms it in the frequency domain as
Y(k) = sum for m = -M..M of c_m X(k+m), with c_0 = 1 and
c_(+-m) = (-1)^m a_m / 2, indices taken modulo N (the cyclic-shift identity).

The block exponent is chosen per record so that the largest ``|I|`` or ``|Q|`` of the
unwindowed bins X(k) divided by 2^e lies in [2^20, 2^21). The windowed bins
then fit in 24 bits for every order, because the sum of ``|c_m|`` is below 4. A
record whose bins are all zero carries e = -20 - s, with s the symbol's
shift.

In every record, the RMS error per bin (bin k times 2^e against Y(k), over
the N bins) is at most 128 x 2^e + 2 sqrt(N) x 2^-s input LSBs. The first
term comes from rounding inside the FFT at the level of its largest bin, the
second from rounding the derotated samples and the FFT's first stages to
2^-s input LSBs. For a symbol whose power is spread over the symbol, as an
OFDM symbol's is, the bins meet at least 70 dB SQNR (the error energy of all
bins against the energy of Y). A symbol whose power sits in a few samples,
or where the window is small, can fall below that, because the error does
not shrink with the windowed power.

Records of one channel leave in the order of their symbols. Records of
different channels may interleave only at record boundaries, because the
output sends one record at a time.

Credits
-------

The downstream equalizer returns credits on ``s_axis_credit``. A transfer
adds ``tdata`` credits to the channel given by ``tdest``. A credit is room
for one record. A record job is started only when its channel has a credit,
and starting it takes one. The count is 8 bits and saturates at 255, and a
transfer that would overflow it counts CREDIT_OVERFLOW. Transfers for a
channel at or above ``NUM_CHANNELS`` are accepted and ignored.

A reset voids every credit and every record that had not fully left. The
count keeps counting every transfer after the reset, also for a disabled
channel. To bring a channel's count back in line with the equalizer, the
host writes CREDIT_ADD, which adds a signed amount to the count in one step
(second-review case 4). The amount is

   amount = free slots - credits returned since the reset + records received since the reset

which the equalizer reports as one set of counts. Its free slots are the
slots whose credit the block has accepted, so a slot freed while its credit
transfer still waits for ``s_axis_credit_tready`` is not yet free. The credits it returned
since the reset are in the block's count, and every record it received took
one of them, so the amount is exactly the credits the reset voided. It does
not change when a credit is returned or a record arrives, so a transfer or
a record between the host's read of the counts and its CREDIT_ADD write is
neither lost nor counted twice. A CREDIT_ADD write, a credit transfer and
the start of a record of the same channel in the same cycle all take
effect, and the count is limited to 0 to 255. A CREDIT write loads the count and is meant for a
quiet equalizer. A CREDIT write and a transfer in the same cycle give the
written count plus the transfer.

Configuration
-------------

The host writes a channel's shadow registers and its shadow pilot table,
then writes COMMIT. The commit is checked at once (within 64 cycles, while
STATUS.CHECKING is set). A rejected commit leaves everything active as it
was, and its reason is in STATUS.REASON.

An accepted commit takes effect (is applied):

* at once, if the channel is disabled now or if the commit disables it. It
  then acts on beats from the cycle of its acceptance on;
* otherwise at the channel's next start mark of an acquisition pilot or a
  tracking symbol that arrives in a later cycle than the one in which the
  commit was accepted. That symbol is the first one processed with the new
  configuration. STATUS.PENDING is set meanwhile.

A commit that lands in the same cycle as such a start mark therefore takes
effect at the following one. A channel in host-tuned mode that never sends a
pilot or tracking symbol keeps its pending commit until the host disables it.
A disabling commit cancels a pending commit of the channel.

Applying a commit raises the channel's configuration generation, copies the
shadow pilot table into the active table, and raises the channel's epoch if MODE changed or the channel was
enabled. Enabling a channel fills its token bucket, restarts its symbol
numbers at 0 and its phase at 0.

Jobs already accepted keep their parameters. A disabled channel's accepted
symbols are still processed and sent. A symbol that is still arriving when
its channel is disabled is dropped without a count.

Commit checks
~~~~~~~~~~~~~

The first failing check gives the reason.

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Check
   * - RANGE
     - 1
     - ORDER <= 4, CP even and at most N/4, RATE from 1,024 to 16,384
       (7.68 to 122.88 Msps), DEPTH from 2 to 128, P <= 32, D <= 31, tracking pilot
       count <= 16, LOCK_COUNT >= 1, LOSS_COUNT >= 1, the first P acquisition
       positions below N, the used tracking positions below N and strictly
       increasing.
   * - GAINS
     - 6
     - MODE = 1 and the loop gains lie outside the stable region, that is
       KI = 0 or 2 KP + KI >= 131,072 (2 KP + KI >= 2 in unsigned 0.16).
       A commit with MODE = 0 does not check the gains.
   * - PENDING
     - 4
     - A previous accepted commit of the channel is still pending.
   * - RATE
     - 2
     - The RATE of every other channel plus this RATE exceeds 65,536. Each
       other channel counts the larger of its active RATE and the RATE of its
       pending commit (0 where disabled), because a pending decrease only
       takes effect at the apply.
   * - DRAINING
     - 5
     - A new ring is needed and an old ring of the channel still drains
       (STATUS.DRAINING). This includes the ring of a disabled channel whose
       accepted symbols have not all been read.
   * - MEMORY
     - 3
     - A new ring is needed and it needs more granules than are free.

A commit with ENABLE = 0 skips every check and is always accepted.

Commits of different channels are checked one after the other, in the order
of their COMMIT writes. CHECKING is set from the COMMIT write until the
result is in STATUS, so it includes the wait for earlier checks. A check
itself takes at most 64 cycles.

Input memory and rings
~~~~~~~~~~~~~~~~~~~~~~

The input memory has ``INPUT_WORDS`` words of two samples, taken in granules
of 128 words (320 granules by default). Each enabled channel owns a ring of G
granules, with

   S = N + DEPTH + min(2 (N + CP) + ceil(RATE x 2,458 / 65,536), ceil(RATE x 36,864 / 65,536))

   G = ceil(S / 256).

S is the symbol itself plus the samples that arrive within E of its last
sample, because rate x (2T + 5 us) = 2 (N + CP) + rate x 2,458 cycles, plus a
burst of DEPTH samples that the token bucket lets through. A new
ring is needed when a commit enables a disabled channel or changes G. It is
taken from the free granules at the commit and used from the apply on. The
old ring drains: it keeps its granules until its last accepted symbol has
been read, and then returns them (STATUS.DRAINING meanwhile). Both rings
count against the free granules until then. The return follows the read of
the symbol's last word after a short delay, which can grow while rings of
other channels return, because the pool takes one return at a time. For a
commit of another channel checked while that return is under way, the order
is free: the check sees the granules either still held (MEMORY where they
are needed) or already free.

A symbol takes space granule by granule as it is written. If it would need a
granule that still holds unread data, it is discarded as an overrun and its
space returned, so an overrun costs only the channel that caused it.

Scheduling and latency
----------------------

The FFT serves one job at a time and takes two samples per cycle, so a job of
N points occupies it for N/2 cycles. Jobs are never preempted.

Candidates are each channel's oldest accepted record job and each retention
buffer's pending analysis job. A record job is eligible when its channel has
a credit and the output reorder store has room for its N/2 words. An
analysis job is always eligible. The eligible job with the earliest
deadline is started. Ties go to the lower candidate: records before analysis
jobs, lower channels first, then lower buffers. An analysis job's deadline is
the cycle it became ready plus 65,536.

A channel whose equalizer withheld credits must not push its backlog ahead
of other channels when the credits come back (second-review case 1). The
backlog is the set of the channel's records that were accepted while its
credit count was zero and are still waiting when it leaves zero. At that
moment the channel's floor is set to the current cycle plus E of its oldest
waiting record. A backlog record's effective deadline is the later of its
own deadline and the floor, and when it is started the floor is raised to
that effective deadline plus the record's T. Every other record keeps its
own deadline, so a conforming channel whose start marks come a few samples
early is never pushed back. The floor is used only for the backlog, which
ends with its last record started. Deadlines of records that wait longer
than 2^23 cycles compare wrongly, which can only delay that channel.

Hold bound and schedulability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

EDF without preemption meets every deadline if, for every window of t cycles
that ends at a deadline, the blocking B plus the work of the jobs released in
the window with deadlines in it is at most t. Here B = 1,024 cycles, the
longest job.

Take channel c with nominal period P_c = (N + CP) x 65,536 / RATE cycles,
deadline offset E_c and records of N_c/2 cycles of work. At most
(t - E_c)/P_c + 1 of its records, plus one more brought forward by a burst
of DEPTH <= 128 samples, fall into a window of t >= E_c. Their work is at most
t x RATE_c/(2 x 65,536) + (N_c/2)(1 - E_c/P_c) + 64. The first terms add up to
at most t/2, because the admitted rates add up to at most one sample per
cycle. The second term is negative unless the channel is capped (E_c = H),
and then it is below N_c/2 <= 1,024. The bursts add at most 16 x 64 = 1,024.

* For t < H no capped channel contributes, and 1,024 + t/2 + 1,024 <= t holds
  for every t >= 4,096. The shortest E is 4,490 cycles (256 points at
  122.88 Msps, no prefix).
* For t >= H, 1,024 + t/2 + 16 x 1,024 + 1,024 <= t holds for t >= 36,864.

So H = 36,864 cycles. Analysis jobs have a slack of 65,536 > H, so they never
take a record's place in such a window, but they can be the blocking job.
The FFT pipeline and the output add a fixed delay after the start of a job,
which the latency target below covers and the rings absorb, because a ring
is freed when its record is read, not when the record leaves.

Latency target
~~~~~~~~~~~~~~

Every record of a conforming channel leaves (its ``tlast`` handshake)
within 2P + 5 us of its symbol's last sample, with P the nominal period,
provided its credits are returned before they run out. The worst case is a
256-point channel at 122.88 Msps with no prefix, whose budget is 4,506
cycles. Its record can wait behind a 2,048-point job that has just started,
and then behind that job's record in the output, which takes 1,024 cycles to
read out.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - Ingress to ready
     - 10
   * - The 2,048-point job that just started, to its first output word
       (6 cycles of it are the input memory's read)
     - 1,083
   * - Its output into the reorder store
     - 1,030
   * - Its readout (own output is in the store by then)
     - 1,024
   * - Own readout
     - 128
   * - Combiner to ``tlast``
     - 12
   * - Total with no competitor
     - 3,287
   * - Each 256-point competitor with an earlier deadline
     - 128

So nine 256-point competitors still fit with no prefix. Channels of 2,048
points have tens of thousands of cycles of budget. The top-level latency
test measures the real figures.

Retention buffers and analysis jobs
-----------------------------------

There are ``NUM_RETENTION`` retention buffers of 2,048 words of two samples
or two bins. When an acquisition pilot of a channel in automatic mode that
is still acquiring and owns no buffer is started, the lowest free buffer is
granted to that channel and the pilot's derotated samples are copied into
it, while the pilot is also processed as a record. If no buffer is free, the
attempt is skipped and counted (ACQ_SKIPPED), and the record is sent as
usual. An acquisition pilot of a channel whose own attempt is still under
way in its buffer is only sent as a record and counts nothing.

A skipped channel is queued by age. A buffer that is freed while the queue
is not empty is reserved for the oldest queued channel, which takes it at its
next acquisition pilot (second-review case 2). The reservation ends, and the
buffer goes to the next queued channel or back to the free buffers, when the
holder:

* takes the buffer;
* leaves acquisition, is disabled, or has a commit applied;
* has an acquisition pilot as its oldest waiting record and no credit;
* lets RESERVE_TIMEOUT of its own symbol periods pass without taking the
  buffer. The period is the measured T of the holder's latest accepted
  symbol, and the count starts when the buffer is reserved.

A channel whose reservation ended this way joins the queue again at its
next skipped pilot. A channel leaves the queue when a buffer is reserved for
it. While the queue is not empty, a free buffer goes only to the oldest
queued channel. RESERVE_TIMEOUT = 0 ends every reservation at once.

With the copy complete, the buffer's analysis job (Q = 1) is ready: the
plain N-point DFT of the stored samples, written into the buffer's upper
half. A second analysis job, the odd half of the doubled-size DFT, can follow
on request of the acquisition. It transforms x[n] exp(-j pi n / N) and writes
the result over the samples. Together the two halves are exactly the 2N-point
DFT of the zero-padded symbol: bin 2k of it is X(k) and bin 2k+1 is the odd
pass's bin k.

.. list-table::
   :header-rows: 1

   * - Buffer words
     - After the copy
     - After the Q = 1 pass
     - After the odd pass
   * - 0 to N/2 - 1
     - samples
     - samples
     - odd bins 2k+1 of the 2N-point DFT
   * - N/2 to N - 1
     - 
     - bins X(k)
     - even bins 2k of the 2N-point DFT

A buffer is owned by at most one channel and a channel owns at most one
buffer. An acquisition ends when it is written back, fails, or is aborted by
a commit applied to the channel, by disabling it, or by a reset. On abort a
pending analysis job is cancelled (ACQ_ABORTED), but the buffer stays owned
until its job in flight has written its last word and the estimator has
finished reading it.

Acquisition and tracking
------------------------

A channel in automatic mode measures its own carrier offset. It acquires
the offset from one acquisition pilot, writes it to its NCO, and then tracks
it on the tracking pilots among its data symbols with a PI loop. The method
follows the reference paper on OFDM frequency-offset estimation with Rife
and Vincent class-I windows (Section III-A, Initial Frequency Acquisition,
and Section III-C, Algorithm Implementation), and ``doc/acquisition.rst``
derives every formula used here.

Channel states
~~~~~~~~~~~~~~

STATUS.STATE gives the state of each channel.

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
     - Left when
   * - Host-tuned (0)
     - the channel is disabled or MODE = 0 is applied
     - MODE = 1 is applied to an enabled channel
   * - Acquiring (1)
     - MODE = 1 is applied while the channel is enabled and was not in
       automatic mode before, or the channel is enabled with MODE = 1, or
       lock is lost
     - an acquisition is written back
   * - Tracking (2)
     - an acquisition is written back
     - LOCK_COUNT consecutive small errors, or loss of lock
   * - Locked (3)
     - LOCK_COUNT consecutive small errors while tracking
     - loss of lock

A commit applied to an automatic channel that keeps MODE = 1 and stays
enabled leaves its state as it is. If the channel is acquiring, the attempt
in progress is aborted and the next acquisition pilot starts a new one. A
tracking or locked channel keeps its loop.

The channel's epoch is raised when MODE changes or the channel is enabled
(at the apply), when an acquisition is written back, and when lock is lost.
Every job carries the configuration generation of its start mark and the
epoch that was current when the job was started.

Acquisition
~~~~~~~~~~~

An acquisition attempt starts when an acquisition pilot of an acquiring
channel is started and gets a retention buffer (see `Retention buffers and
analysis jobs`_). It uses the settings in the pilot's job (size N = 256 x
2^c, window order M, frequency f_p and epoch) and the channel's active
ACQ_CONFIG, ACQ_THRESHOLD and acquisition pilot positions p_0 to p_(P-1). The
completed Q = 1 passes go through the coarse search one at a time, in the
order in which they completed, and the fine estimates are formed in that
order too.

The attempt works on the Q-grid spectrum X_Q. At Q = 1 that is the N-point
DFT X of the derotated pilot, and at Q = 2 the 2N-point DFT of the
zero-padded pilot, whose bin 2k is X(k) and whose bin 2k + 1 is bin k of the
odd pass. Every bin index below is taken modulo QN. A magnitude is
sqrt(I^2 + Q^2) of a bin scaled by its exponent tag, and the block computes
it with an error below 2^-16 of the magnitude plus one LSB of the bin.
Results that depend on a comparison within that error of its threshold are
not specified.

*Coarse search.* For each shift d from -QD - 1 to QD + 1 the correlation is

.. code-block:: text

   C(d) = sum over i < P of |X_Q(Q p_i + d)|

At Q = 2 the range reaches one Q-grid bin further, so that a tone
half a spacing beyond D at Q = 1 still finds its bin: d runs from -2D - 2 to
2D + 2 there. The peak shift d* is the d with the largest C(d), the lowest
such d on a tie, over -D to D at Q = 1 and over -2D - 1 to 2D + 1 at Q = 2.
The rules below are taken in order, and the first that holds gives the
outcome:

1. No pilot, if P = 0 or C(d*) = 0.
2. At Q = 1, split if 65,536 x max(C(d* - 1), C(d* + 1)) > SPLIT x C(d*).
   The odd pass is then requested on the same buffer, and when it has
   completed the coarse search runs again at Q = 2.
3. No pilot, if 256 x n x C(d*) < DETECT x S, where S is the sum of C(d)
   over the d* range and n the number of shifts in it (2D + 1 at Q = 1,
   4D + 3 at Q = 2). So DETECT is a peak-to-mean ratio (unsigned
   8.8), applied at the final Q, because at Q = 1 a tone half a spacing off
   spreads over two shifts and its ratio is lower.
4. At Q = 2, split if both C(d* - 1) and C(d* + 1) exceed 3/4 of C(d*).
   The attempt fails and counts ACQ_SPLIT. A single tone stays under this,
   because its far neighbor is at most sinc(1/2) = 0.64 of the peak
   (second-review case 5), so it takes two tones within a spacing.
5. Otherwise the fine estimate follows at this Q.

*Fine estimate.* For pilot i, with k_i = Q p_i + d*, the windowed bins are

.. code-block:: text

   Y_i(s) = sum for m = -M..M of c_m X_Q(k_i + s + Q m),   s = -1, 0, +1

with the window coefficients c_m of `Output records`_. Their magnitudes are
``A_i = |Y_i(0)|``, ``U_i = |Y_i(+1)|`` and ``L_i = |Y_i(-1)|``, formed with a relative
error below 2^-14. The weights are W_i = A_i^2, and W = sum of W_i. If W = 0
the attempt fails as no pilot.

For the Hanning window (M = 1) at Q = 2 each pilot gives

.. code-block:: text

   delta_i = 3 (U_i - L_i) / (U_i + L_i)      (0 if U_i + L_i = 0)

and delta = sum of W_i delta_i / W.

Every other order, and Hanning at Q = 1, uses the inverse table on each side.
With K = (2M + 1) Q^2 / 2,

.. code-block:: text

   t_i+ = clamp(K (A_i - U_i) / (A_i + U_i), 0, 1)      delta_i+ =  T(t_i+)
   t_i- = clamp(K (A_i - L_i) / (A_i + L_i), 0, 1)      delta_i- = -T(t_i-)
   delta+ = sum of W_i delta_i+ / W                     delta- = sum of W_i delta_i- / W
   delta  = delta+ if delta+ + delta- >= 0, else delta-

A side with A_i + U_i = 0 (or A_i + L_i = 0) takes t = 1. T is the
piecewise-linear inverse over 21 points,

.. code-block:: text

   j = min(floor(20 t), 19),  f = 20 t - j,  T(t) = T_j + f (T_(j+1) - T_j)

where T_j is the offset delta in [-1/2, 1/2] at which the neighbor-to-peak
ratio r(delta) of a tone gives K (1 - r) / (1 + r) = j / 20, rounded to
17 fraction bits. With u = delta, r(delta) is

.. code-block:: text

   Q = 1, M >= 1:  r = (M + u) / (M + 1 - u)
   Q = 1, M = 0:   r = |u| / (1 - u)          (on u in [0, 1/2], continued as the same line below)
   Q = 2:          r = |cot(pi u / 2)| |u| prod(4 m^2 - u^2) / (|1 - u| prod((2m + 1 - u)(2m - 1 + u)))
                   with the products over m = 1..M and the limit 2/pi prod(4 m^2) / prod(4 m^2 - 1) at u = 0

At Q = 1 this gives T_j = 1/2 - j/20 for every order, which the table
holds for all 21 points. The fraction delta
is held with 17 fraction bits and limited to -4 to 4 Q-grid bins.

*Write-back.* The offset is (d* + delta) / Q spacings, and the word added to
the NCO frequency is

.. code-block:: text

   F = (d* x 2^17 + delta_f) x 2^(7 - c - (Q - 1))      (modulo 2^32)

with delta_f = delta x 2^17. The channel's NCO receives f_p + F as a pending
frequency, its epoch is raised, and it enters the tracking state with its
loop set to f_p + F. RESULT 0 and RESULT 1 are written, ACQ_SUCCESS counts
and EVENT.ACQ_DONE is set. The buffer is released after the estimator's
last read of it.

*Failure.* An attempt that fails (no pilot or a split at Q = 2) releases the
buffer, counts ACQ_NO_PILOT or ACQ_SPLIT, and sets EVENT.ACQ_FAILED. The
channel stays acquiring and tries again at its next acquisition pilot that
gets a buffer.

*Abort.* An attempt is aborted when a commit is applied to its channel, the
channel is disabled, or a reset comes. A pending analysis job is cancelled
and ACQ_ABORTED counts, except after a reset, which clears every counter. An
attempt aborted before its Q = 1 pass started runs no analysis job, and one
aborted after a split requests no odd pass. Nothing of an aborted attempt is
written back, also when the abort comes in the cycle of the write-back. An
estimate already under way is completed and discarded. A disable aborts the
attempt from the cycle of its acceptance on. So an attempt whose write-back
or failure would fall in that cycle or later writes nothing back (no RESULT,
no NCO frequency, no ACQ_SUCCESS), counts no failure and counts ACQ_ABORTED
instead. There is no order-free window here. The buffer stays owned until
its analysis job in flight has written its last word and the coarse search
and the estimator have stopped reading it. A commit that applies at a start
mark aborts the attempt a few cycles after the start-mark beat, so for a
write-back or a failure within 8 cycles of that beat the order is free:
either the attempt is aborted, or it is written back (and the commit then
applies to a tracking channel) or fails.

Tracking
~~~~~~~~

Every record of a tracking symbol of an automatic-mode channel passes the
tracking capture as it leaves on ``m_axis``. The capture keeps the windowed
output bins at each active tracking pilot position p_i (i < P_t, with the
positions in ascending order and distinct) and at p_i - 1 and p_i + 1,
modulo N. From the record's bins (I and Q of 24 bits, before the block
exponent) it forms A_i, U_i and L_i as above. The estimate is the one of
`Acquisition`_ at Q = 1 with the record's window order, so it uses the
inverse table for every order, and gives the residual offset e in spacings.
A record with P_t = 0 gives no estimate. The capture takes a record when
its channel is in automatic mode as the record's first beat leaves, with the
channel's active P_t and positions at that time. A record whose positions
changed since its start mark is then dropped by the generation check below.

Estimates are taken in the order their records left. An estimate is stale
by generation if a commit was applied to its channel after its record's start
mark (STALE_GENERATION counts), else stale by epoch if the channel's epoch
was raised after its record's job was started (STALE_EPOCH counts), else it
is dropped without a count if the channel is neither tracking nor locked.
This holds for any number of applies and raises and however long the record
waited, and records in flight never hold back an apply or a raise. For
example, a channel that withholds credits while its host applies five
commits keeps its queued tracking records, and when the credits return the
estimate of every record whose start mark came before the last of those
applies counts STALE_GENERATION. When the checks are made is given in `Estimates and
channel events`_.

The loop works in NCO frequency words. With f_j the frequency in the
record's job and F the loop output,

.. code-block:: text

   E   = delta_f x 2^(7 - c)                  (e in frequency words)
   eps = f_j + E - F                          (signed, modulo 2^32)
   I   = I + floor(KI x eps / 65,536)
   F   = I + floor(KP x eps / 65,536)

Both I and F start at f_p + F of the write-back. After every estimate that
keeps the lock state, F is written to the NCO as a pending frequency
without raising the epoch, and RESULT 2 is written with eps in spacings.
Because eps refers to each record's own frequency, records that were in
flight while F changed do not count the error twice. In spacings, eps is
eps x N / 2^32, so the error is small when ``|eps| < SMALL x 2^(8 - c)`` and
large when ``|eps| > LARGE x 2^(8 - c)``.

* A tracking channel becomes locked after LOCK_COUNT consecutive small
  errors (LOCKED event). The commit check keeps LOCK_COUNT and LOSS_COUNT
  at 1 or more.
* A tracking or locked channel loses lock when, in one estimate, a pilot's
  neighbor is above its peak (U_i > A_i or L_i > A_i, an offset beyond half
  a spacing), or every A_i is below 16 x FLOOR, or after LOSS_COUNT
  consecutive large errors. The loop is not
  updated by that estimate. The channel returns to acquiring, its NCO
  receives the loop output F once more as a pending frequency, with the
  epoch raised, LOCK_LOSS counts and EVENT.LOCK_LOST is set. A host
  NCO_FREQUENCY value still pending then is replaced.
* An estimate with W = 0 that does not lose lock is dropped without a
  count.

The loop converges for KI > 0 and 2 KP + KI < 2 (both unsigned 0.16), and
oscillates or diverges outside that region. The commit check rejects an
automatic-mode commit with gains outside it (reason GAINS). For example KP = 1/8 and KI = 1/2 settle within a few estimates and
follow a ramp of r spacings per estimate with a steady error of r / KI.

Estimates and channel events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop decides each tracking estimate once, in one cycle that we call its
decision cycle, against the channel's generation, epoch and state in that
cycle. Every effect of the estimate follows from that one decision, so an
estimate acts whole or not at all. The decision has exactly one of these
outcomes, taken in order:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Taken when
     - Effects
   * - Stale by generation
     - A commit was applied to the channel after the record's start mark
     - STALE_GENERATION counts, nothing else
   * - Stale by epoch
     - The channel's epoch was raised after the record's job was started
     - STALE_EPOCH counts, nothing else
   * - Dropped
     - The channel is neither tracking nor locked, or W = 0 without a loss
       of lock
     - None
   * - Loss of lock
     - One of the losses of lock above
     - LOCK_LOSS counts, EVENT.LOCK_LOST is set, the channel is acquiring,
       F goes to the NCO with the epoch raised. RESULT 2 is not written.
   * - Update
     - Otherwise
     - RESULT 2 is written, the new F goes to the NCO without a raise, and
       the lock count advances (LOCKED counts and EVENT.LOCKED is set on
       entry to the locked state)

So RESULT 2, the LOCKED and LOCK_LOSS counts and events, the state change
and the NCO write of one estimate always come together, and a dropped
estimate counts under its own reason only.

The decision sees every event of its channel that took effect in or before
its cycle, and none that took effect later:

* An apply of a commit to the channel, including a change to MODE = 0 and a
  disable, takes effect for the loop 3 cycles after the start-mark beat on
  ``s_axis`` at which it applies, and 2 cycles after the acceptance of a
  commit that applies at once (a disable). Every apply raises the
  generation, so an estimate of a record started before the apply and
  decided after it is stale by generation.
* An acquisition write-back takes effect for the loop in its own cycle. It
  raises the epoch, so an estimate decided after it is stale by epoch. A
  decision that falls in the cycle of a write-back waits one cycle.
* A loss of lock is itself a decision. Estimates of one channel are decided
  in the order their records left, so the estimates after a loss are stale
  by epoch.

Events of other channels have no effect on the decision.

The decision cycle comes L cycles after the record's last beat leaves on
``m_axis`` (its ``tlast`` handshake). L is 111 to 118 cycles when the
record's tracking pilots are at least 8 bins apart and the last one is at
least 16 bins below N. Pilots packed closer than that, or nearer to the end
of the record, add up to 4 cycles each to the upper bound. With T the cycle of
the last beat, S the cycle of the start-mark beat at which a commit applies,
A the cycle in which a commit that applies at once is accepted and B the
cycle of a write-back, the outcomes for such records are:

.. list-table::
   :header-rows: 1

   * - Meeting
     - Estimate before the event
     - Order free
     - Estimate after the event
   * - Apply at a start mark (a commit to an enabled channel that keeps
       it enabled, MODE = 0 included)
     - T <= S - 116, outcome from the old configuration and state
     - S - 115 <= T <= S - 109, either outcome
     - T >= S - 108, stale by generation
   * - Apply at once (a disable)
     - T <= A - 117, outcome from the old configuration and state
     - A - 116 <= T <= A - 110, either outcome
     - T >= A - 109, stale by generation
   * - Acquisition write-back
     - T <= B - 119, outcome from the state before the write-back
     - B - 118 <= T <= B - 112, either outcome
     - T >= B - 111, stale by epoch

In the order-free window the outcome is one of the two in its row and no
other, and it is whole. For example, a locked channel whose estimate finds a
neighbor above its peak meets a write-back in the window. Either the loss
comes first (LOCK_LOSS counts, the NCO receives F with a raise) and the
write-back then sets tracking and writes its own frequency, or the estimate
is stale by epoch and only the write-back acts. In both cases the pending
NCO frequency is the write-back's and the channel is tracking. An estimate
decided before a change to MODE = 0 may leave its F pending for the NCO,
which the next record job takes unless the host writes NCO_FREQUENCY first.

Registers
---------

Addresses are byte addresses. Accesses are 32 bits wide and word aligned,
and address bits 1:0 are ignored. An access to an address that is not listed
(including the blocks of channels at or above ``NUM_CHANNELS``) gets SLVERR
and has no side effect. A write to a read-only register is ignored with
OKAY, and a read of a write-only register (CONTROL, COMMIT, CREDIT_ADD)
returns 0 with OKAY. Write strobes select the bytes written in RW registers,
and a RW1C or command bit acts only when its byte strobe is set. Reset
values are 0 unless given. Bits not listed read 0 and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4D434601
   * - 0x0004
     - PARAMS
     - RO
     - [7:0] NUM_CHANNELS, [11:8] NUM_RETENTION, [25:16] granules
   * - 0x0008
     - CONTROL
     - WO
     - [0] COUNTER_CLEAR clears every event counter, [1] PERF_CLEAR clears
       PERF_READY and PERF_BUSY. A clear wins over a count in the same cycle.
   * - 0x000C
     - IRQ_ENABLE
     - RW
     - [6:0] one enable per EVENT bit
   * - 0x0010
     - IRQ_STATUS
     - RO
     - [c] set when channel c has an EVENT bit set whose enable is set
   * - 0x0014
     - FREE_GRANULES
     - RO
     - [9:0] free granules
   * - 0x0018
     - TOTAL_RATE
     - RO
     - [16:0] sum over the channels of the larger of the active and the
       pending RATE, as the commit check counts it
   * - 0x001C
     - RESERVE_TIMEOUT
     - RW
     - [15:0] buffer reservation timeout in symbol periods of the holder,
       reset 4
   * - 0x0020
     - PERF_READY
     - RO
     - Cycles in which a job was eligible or the FFT took an input word
   * - 0x0024
     - PERF_BUSY
     - RO
     - Cycles in which the FFT took an input word
   * - 0x0028
     - VERSION
     - RO
     - [7:0] MINOR, [15:8] MAJOR, [31:16] BLOCK. Reads 0x4D430100, which
       is block 0x4D43 at version 1.0.

The performance counters wrap at 2^32. The FFT utilization is
PERF_BUSY / PERF_READY.

Channel registers
~~~~~~~~~~~~~~~~~

Channel c has a block at 0x1000 + 0x100 c. The first ten registers are the
shadow configuration (RW). Hardware uses them only after a commit.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - CONFIG
     - [0] ENABLE, [1] MODE (0 host-tuned, 1 automatic), [3:2] SIZE
       (N = 256 << SIZE), [6:4] ORDER
   * - 0x04
     - PREFIX
     - [9:0] CP in samples
   * - 0x08
     - RATE
     - [15:0] samples per cycle, unsigned 0.16
   * - 0x0C
     - DEPTH
     - [15:0] bucket depth in samples
   * - 0x10
     - ACQ_CONFIG
     - [5:0] acquisition pilot count P, [12:8] range D in spacings
   * - 0x14
     - ACQ_THRESHOLD
     - [15:0] DETECT, peak-to-mean ratio of the correlation, unsigned 8.8,
       [31:16] SPLIT, neighbor-to-peak ratio, unsigned 0.16
   * - 0x18
     - TRACK_CONFIG
     - [4:0] tracking pilot count, [11:8] LOCK_COUNT, [15:12] LOSS_COUNT
   * - 0x1C
     - TRACK_GAINS
     - [15:0] KP, [31:16] KI, unsigned 0.16
   * - 0x20
     - TRACK_LIMITS
     - [15:0] SMALL, [31:16] LARGE, spacings in unsigned 0.16
   * - 0x24
     - TRACK_FLOOR
     - [15:0] pilot magnitude floor

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x28
     - COMMIT
     - WO
     - [0] write 1 to commit. Ignored while CHECKING.
   * - 0x2C
     - STATUS
     - RO
     - [0] PENDING, [1] CHECKING, [4:2] REASON of the last commit (0 when
       accepted), [5] DRAINING, [7:6] STATE (0 host-tuned, 1 acquiring,
       2 tracking, 3 locked), [8] ENABLED
   * - 0x30
     - NCO_FREQUENCY
     - RW
     - [31:0] host-tuned frequency. A write makes it pending. Reads return
       the host's last write, never a word of the acquisition or the loop.
       Every frequency shows in NCO_CURRENT once a record job has taken it.
   * - 0x34
     - NCO_CURRENT
     - RO
     - [31:0] frequency in use
   * - 0x38
     - CREDIT
     - RW
     - [7:0] a write loads the credit count, a read returns it
   * - 0x3C
     - EVENT
     - RW1C
     - [0] COMMIT_ACCEPTED, [1] COMMIT_REJECTED, [2] ACQ_DONE,
       [3] ACQ_FAILED, [4] LOCKED, [5] LOCK_LOST, [6] ERROR. A set by
       hardware wins over a clear in the same cycle.
   * - 0x40
     - ACTIVE_CONFIG
     - RO
     - CONFIG as applied
   * - 0x44
     - ACTIVE_PREFIX
     - RO
     - PREFIX as applied
   * - 0x48
     - ACTIVE_RATE
     - RO
     - RATE as applied
   * - 0x4C
     - RING
     - RO
     - [8:0] granules of the active ring
   * - 0x50
     - CREDIT_ADD
     - WO
     - [8:0] signed amount added to the credit count, limited to 0 to 255
   * - 0x60 + 4 i
     - RESULT i (i = 0 to 7)
     - RO
     - Acquisition and tracking results (see below)
   * - 0x80 + 4 k
     - COUNTER k (k = 0 to 17)
     - RO
     - [15:0] event counter k, saturating

The ERROR event is set whenever one of the channel's error counters counts,
which is every counter except SYMBOL_ACCEPTED, RECORD_SENT and ACQ_SUCCESS.
ACQ_DONE follows ACQ_SUCCESS, ACQ_FAILED follows ACQ_NO_PILOT and ACQ_SPLIT,
LOCKED follows the entry into the locked state and LOCK_LOST follows
LOCK_LOSS.

*Event timing.* Cycle t is the clock period that begins with rising edge
t. A transfer on a port (a beat or a handshake) is in cycle t when it
happens in that period, so it is taken by the edge that ends it, and a
level (``irq``, a register value) in cycle t is the value it holds in that
period. Note that a testbench that stamps a transfer with the edge that
takes it, but a level change with the edge that causes it, sees every
transfer one cycle later than this.

At the host port a write takes effect at the end of the cycle before
``s_axil_bvalid`` rises for it, so the new value reads from the cycle in
which BVALID rises. CREDIT and CREDIT_ADD writes take effect one cycle
later, at the end of the cycle in which BVALID rises, and read back from the
cycle after it. That BVALID cycle is the cycle that `Credits`_ and
`Concurrent access`_ mean when a credit write meets a transfer or a record
start in the same cycle. For example, a CREDIT load of 100 with a transfer
of 5 in its BVALID cycle leaves 105, and with the transfer one cycle earlier
it leaves 100.

An NCO_FREQUENCY write reads back from its BVALID cycle like any other
register, but its word becomes pending in the NCO only at the end of that
cycle. A record job that takes the channel's frequency in the BVALID cycle
still takes the earlier word, and the new one stays pending for the next
job. An acquisition write-back becomes pending at the end of cycle B + 1 and
a loop update at the end of D + 1. These are the cycles that
`Concurrent access`_ means when a host and a hardware NCO write of one
channel meet in the same cycle.

A read returns the registers as they stood two cycles before
``s_axil_rvalid`` rises for it, which we call its sample cycle. A value that
is "set in cycle t" is seen by every read whose sample cycle is t or later.

The rule is the same for every bit. An EVENT bit is set in the same cycle
as the counter that counts its event, or for a commit in the cycle in which
STATUS shows the end of the check. Where the event has a cycle of its own,
that is three cycles after it. A counter that is saturated, or cleared in
that cycle, stays as it is, and the bit is set all the same. With A the
cycle in which a commit is accepted, B the cycle of an acquisition
write-back, F the cycle in which a failed attempt ends and D the
decision cycle of a tracking estimate (`Estimates and channel events`_):

.. list-table::
   :header-rows: 1

   * - Bit
     - Set in cycle
     - Seen at the ports
   * - COMMIT_ACCEPTED
     - A + 3
     - in the cycle in which STATUS.CHECKING reads 0 and REASON reads 0
   * - COMMIT_REJECTED
     - when the check ends
     - in the cycle in which STATUS.CHECKING reads 0 and REASON reads the
       reason
   * - ACQ_DONE
     - B + 3
     - in the cycle in which ACQ_SUCCESS counts
   * - ACQ_FAILED
     - F + 3
     - in the cycle in which ACQ_NO_PILOT or ACQ_SPLIT counts
   * - LOCKED
     - D + 3
     - two cycles after STATUS.STATE first reads 3
   * - LOCK_LOST
     - D + 3
     - in the cycle in which LOCK_LOSS counts
   * - ERROR
     - when the error counts
     - in the cycle in which the error counter counts

These cycles can be found at the ports. STATUS.CHECKING reads 1 from the
cycle in which BVALID of the COMMIT write rises. STATUS.PENDING reads 1 from
A + 1 for every accepted commit, and for a commit that applies at once it
reads 0 again from A + 3. A disable also shows A on the input, because
beats of the channel are counted as DROP_DISABLED from A on. STATUS.STATE
shows the outcome of a decision from D + 1 and the tracking state of a
write-back from B + 1. The two results share one write port, so RESULT 1
reads its written value from B + 1 and RESULT 0 from B + 2.

``irq`` is registered. It is high in a cycle exactly when, in the cycle
before, some channel had an EVENT bit set whose IRQ_ENABLE bit was set.
IRQ_STATUS shows the same per channel without the register. So ``irq``
rises one cycle after an enabled bit is set, and falls one cycle after the
last enabled bit is cleared or disabled. For example, a COMMIT_ACCEPTED
with its enable set raises ``irq`` in A + 4 (A + 3 for the testbench of the
note above, because it stamps the beats that show A one cycle late), and an
EVENT write that clears the only set bit drops it one cycle after its
BVALID rises.

.. list-table::
   :header-rows: 1

   * - Result
     - Content
   * - 0
     - F of the last write-back, the word added to the NCO frequency
   * - 1
     - [7:0] d* of the last write-back (signed, Q-grid bins), [15:8] Q,
       [31:16] delta in Q-grid bins, signed with 13 fraction bits
       (delta_f >> 4, rounded toward minus infinity)
   * - 2
     - eps of the last tracking estimate in spacings, signed with 28
       fraction bits, which is eps x 2^(4 + c) saturated to 32 bits
   * - 3 to 7
     - Reserved, read 0

Counters
~~~~~~~~

A counter counts in the cycle given below, counted from the beat, transfer
or event that causes the count, and a read returns the new value when its
sample cycle is that cycle or later. A, B, F and D are the cycles of Event
timing, and S is the cycle of the start-mark beat at which a commit applies.

.. list-table::
   :header-rows: 1

   * - Id
     - Name
     - Counts
     - Cycle of the count
   * - 0
     - DROP_DISABLED
     - beats for a disabled channel
     - beat + 5
   * - 1
     - DROP_IDLE
     - beats outside a symbol
     - beat + 5
   * - 2
     - DROP_POLICED
     - beats without tokens
     - beat + 5
   * - 3
     - DISCARD_POLICED
     - symbols that lost a beat to policing
     - beat + 5
   * - 4
     - DISCARD_SHORT
     - symbols cut short by a start mark
     - start-mark beat + 5
   * - 5
     - DISCARD_RESERVED
     - symbols of the reserved type
     - start-mark beat + 5
   * - 6
     - DISCARD_OVERRUN
     - symbols lost to a full ring or job queue
     - beat that finds the ring or queue full + 5
   * - 7
     - SYMBOL_ACCEPTED
     - accepted symbols
     - last useful beat + 9
   * - 8
     - RECORD_SENT
     - records sent
     - ``tlast`` handshake + 3
   * - 9
     - CREDIT_OVERFLOW
     - credit transfers that saturated
     - transfer + 3
   * - 10
     - ACQ_SKIPPED
     - acquisition attempts without a free buffer
     - start of the pilot's record job (the cycle in which it takes its
       credit) + 4
   * - 11
     - ACQ_SUCCESS
     - acquisitions written back
     - B + 3
   * - 12
     - ACQ_NO_PILOT
     - attempts with no peak over the threshold
     - F + 3
   * - 13
     - ACQ_SPLIT
     - attempts that failed on a split peak
     - F + 3
   * - 14
     - ACQ_ABORTED
     - attempts aborted by a commit or disable
     - A + 5 for a disable, S + 6 for an apply at a start mark
   * - 15
     - STALE_EPOCH
     - tracking estimates of an older epoch
     - D + 3
   * - 16
     - STALE_GENERATION
     - tracking estimates of an older configuration generation
     - D + 3
   * - 17
     - LOCK_LOSS
     - losses of lock
     - D + 3

Pilot tables
~~~~~~~~~~~~

Channel c's shadow pilot table is at 0x2000 + 0x100 c. Entries 0 to 31, at
offsets 0x00 + 4 i, are acquisition pilot positions, and entries 0 to 15 at
offsets 0x80 + 4 i are tracking pilot positions. Each is a bin index in bits
11:0. The active table is not visible to the host.

Concurrent access
-----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Host CREDIT write and a credit transfer, same channel, same cycle
     - Count = written value plus the transfer, saturating
   * - Host CREDIT write and the start of a record of that channel, same cycle
     - Count = written value (the start takes no credit from it)
   * - CREDIT_ADD write, a credit transfer and the start of a record, same
       channel, same cycle
     - Count = old count + amount + transfer - 1, limited to 0 to 255
   * - Acquisition write-back and an abort of the same attempt, same cycle
     - The abort wins and nothing is written back
   * - Acquisition write-back or failure and the acceptance of a disable of
       its channel, same cycle
     - The disable wins. The attempt counts ACQ_ABORTED and nothing else
   * - Acquisition or loop write of the NCO and a host NCO_FREQUENCY write,
       same channel, same cycle
     - The hardware value becomes pending
   * - Tracking estimate and an apply, a write-back or a loss of lock of
       the same channel
     - One decision per estimate, with the windows of `Estimates and
       channel events`_
   * - Host EVENT clear and a hardware set of the same bit
     - The bit stays set
   * - COUNTER_CLEAR and a count of the same counter
     - The counter reads 0
   * - COMMIT accepted in the cycle of a pilot start mark
     - Applied at the next pilot start mark
   * - COMMIT written while CHECKING
     - Ignored
   * - Host write of a shadow register while the channel's commit is
       checked or pending
     - The apply uses the values that the check read when it started. A
       write after the acceptance waits for the next commit, and for a
       write while CHECKING is set the order is free.
   * - Host pilot table write while the channel's commit is pending
     - SLVERR, the table is unchanged (the check has already run)
   * - Host pilot table write while a check reads the table or an apply copies
       it
     - The write waits until the check or copy is done
   * - Pilot start mark at which a commit is applied
     - The symbol uses the new configuration. If it is an acquisition pilot
       and the aborted attempt's buffer is already free, it can begin a new
       acquisition. If that buffer is still owned (its last job or read is
       not done), the pilot is skipped (ACQ_SKIPPED) and the channel queues
       for the next free buffer, because a channel never owns two buffers.
   * - NCO_FREQUENCY written twice before the next record job
     - The later value is taken
   * - Two channels' commits
     - Checked one after the other, in the order of their COMMIT writes
   * - Two jobs with equal effective deadlines
     - Records before analysis jobs, then the lower channel or buffer
   * - Host AXI4-Lite read and write in the same cycle
     - Independent, the order between them is free

Reset
-----

There is one clock domain and one reset, and a reset acts on the whole
block. While ``rst_n`` is low, ``s_axis_tready``, ``s_axis_credit_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low and
``m_axis_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low. ``irq``
is registered, so it is low from the second cycle of a reset on.
After reset every register holds its reset value, every channel is disabled,
every credit, accepted symbol, record in flight and partial output record is
gone, and all counters are 0. A record cut by a reset is not completed, so
the equalizer must drop a record that did not reach ``tlast``. In the first
cycle after ``rst_n`` rises every port accepts a transfer.

The pilot tables are cleared after reset, which takes at most 768 cycles. A
pilot table access or a commit check that arrives meanwhile waits for the
clear to finish, so the first commit after a reset may take up to 768 + 64
cycles. Every other register access is served at once.
