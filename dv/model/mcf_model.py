"""Transaction-level reference model of Masherbrum-CFO, written from the interface specification."""

from collections import deque
from dataclasses import dataclass, field, replace
from math import comb

import numpy as np

NUM_CHANNELS = 16
TOTAL_GRANULES = 320
GRANULE_WORDS = 128
HOLD_BOUND = 36864
LATENCY_EXTRA = 2458
TIME_MODULUS = 1 << 24
PHASE_MODULUS = 1 << 32
OUTPUT_PEAK_MSB = 20

RING_DRAINED = "drained"
RING_OPEN = "open"
RING_DRAINING = "draining"

TYPE_DATA = 0
TYPE_ACQUISITION = 1
TYPE_TRACKING = 2
TYPE_RESERVED = 3

REASON_NONE = 0
REASON_RANGE = 1
REASON_RATE = 2
REASON_MEMORY = 3
REASON_PENDING = 4
REASON_DRAINING = 5
REASON_GAINS = 6

# Counter ids
DROP_DISABLED = 0
DROP_IDLE = 1
DROP_POLICED = 2
DISCARD_POLICED = 3
DISCARD_SHORT = 4
DISCARD_RESERVED = 5
DISCARD_OVERRUN = 6
SYMBOL_ACCEPTED = 7
RECORD_SENT = 8
CREDIT_OVERFLOW = 9
ACQ_SKIPPED = 10
ACQ_SUCCESS = 11
ACQ_NO_PILOT = 12
ACQ_SPLIT = 13
ACQ_ABORTED = 14
STALE_EPOCH = 15
STALE_GENERATION = 16
LOCK_LOSS = 17
COUNTERS = 18
COUNTER_MAX = 0xFFFF
ERROR_COUNTERS = (0, 1, 2, 3, 4, 5, 6, 9, 10, 12, 13, 14, 15, 16, 17)

# EVENT bits
EVENT_COMMIT_ACCEPTED = 1 << 0
EVENT_COMMIT_REJECTED = 1 << 1
EVENT_ACQ_DONE = 1 << 2
EVENT_ACQ_FAILED = 1 << 3
EVENT_LOCKED = 1 << 4
EVENT_LOCK_LOST = 1 << 5
EVENT_ERROR = 1 << 6
EVENT_BITS = 7

# Cycles from an event's own cycle to its EVENT bit, and from a read's sample cycle to RVALID
EVENT_DELAY = 3
READ_SAMPLE_DELAY = 2


def size_points(size_code):
    return 256 << size_code


def window_coefficients(order):
    """Class-I weights a_0..a_M, with a_0 = 1 and a_m = 2 C(2M, M-m) / C(2M, M)."""
    if order == 0:
        return np.array([1.0])
    scale = comb(2 * order, order)
    return np.array([1.0] + [2.0 * comb(2 * order, order - m) / scale for m in range(1, order + 1)])


def time_window(points, order):
    """w[n] = sum_m (-1)^m a_m cos(2 pi m n / N)."""
    n = np.arange(points)
    weights = window_coefficients(order)
    window = np.zeros(points)
    for m, a in enumerate(weights):
        window += (-1) ** m * a * np.cos(2 * np.pi * m * n / points)
    return window


def frequency_taps(order):
    """Taps c_{-M}..c_{M} of the frequency-domain combination, c_0 = 1, c_{+-m} = (-1)^m a_m / 2."""
    weights = window_coefficients(order)
    taps = np.zeros(2 * order + 1)
    taps[order] = 1.0
    for m in range(1, order + 1):
        taps[order + m] = taps[order - m] = (-1) ** m * weights[m] / 2
    return taps


def norm_shift(peak):
    if peak == 0:
        return 15
    return min(15, max(0, 15 - (int(peak).bit_length() - 1)))


def ring_granules(points, prefix, rate, depth):
    """Granules G of a channel ring, G = ceil(S / 256) as the register specification states."""
    extra = min(2 * (points + prefix) + -(-rate * LATENCY_EXTRA // 65536), -(-rate * HOLD_BOUND // 65536))
    return -(-(points + depth + extra) // 256)


def latency_bound(period):
    """Requirement bound on a data symbol's output time after its last sample, 2T + 5 us, in cycles."""
    return 2 * period + LATENCY_EXTRA


def deadline_slack(period):
    return min(2 * period + LATENCY_EXTRA, HOLD_BOUND)


def sqnr_db(expected, seen):
    signal = np.sum(np.abs(expected) ** 2)
    noise = np.sum(np.abs(seen - expected) ** 2)
    if noise == 0:
        return np.inf
    if signal == 0:
        return -np.inf
    return 10 * np.log10(signal / noise)


def expected_exponent(unwindowed):
    """Block exponent E with max |I|, |Q| of the unwindowed bins times 2^-E in [2^20, 2^21)."""
    peak = max(np.max(np.abs(unwindowed.real)), np.max(np.abs(unwindowed.imag)))
    if peak == 0:
        return None, 0.0
    return int(np.floor(np.log2(peak))) - OUTPUT_PEAK_MSB, peak


def pack_samples(samples):
    """Two complex integer samples per 64-bit beat, I low and Q high, sample 0 in the low half."""
    values = np.asarray(samples)
    real = np.real(values).astype(np.int64) & 0xFFFF
    imag = np.imag(values).astype(np.int64) & 0xFFFF
    words = real | (imag << 16)
    return [int(words[2 * k]) | (int(words[2 * k + 1]) << 32) for k in range(len(words) // 2)]


def unpack_beat(data):
    out = []
    for half in (data & 0xFFFFFFFF, data >> 32):
        real = half & 0xFFFF
        imag = (half >> 16) & 0xFFFF
        real -= (real & 0x8000) << 1
        imag -= (imag & 0x8000) << 1
        out.append(complex(real, imag))
    return out


@dataclass
class ChannelConfig:
    """Shadow or applied configuration of one channel (register fields)."""

    enable: bool = False
    mode: int = 0
    size: int = 0
    order: int = 0
    prefix: int = 0
    rate: int = 16384
    depth: int = 128
    acq_pilots: list = field(default_factory=list)
    acq_range: int = 0
    detect_threshold: int = 0
    split_threshold: int = 0
    track_pilots: list = field(default_factory=list)
    lock_count: int = 1
    loss_count: int = 1
    gains: int = 0x8000_2000

    @property
    def points(self):
        return size_points(self.size)

    @property
    def kp(self):
        return self.gains & 0xFFFF

    @property
    def ki(self):
        return (self.gains >> 16) & 0xFFFF

    def gains_ok(self):
        """Loop gains inside the stable region, KI > 0 and 2 KP + KI < 2; checked in MODE = 1 only."""
        return self.mode != 1 or (self.ki > 0 and 2 * self.kp + self.ki < 2 << 16)

    def granules(self):
        return ring_granules(self.points, self.prefix, self.rate, self.depth)

    def range_ok(self):
        if not self.enable:
            return True
        n = self.points
        if self.order > 4 or self.prefix % 2 or self.prefix > n // 4:
            return False
        if not 1024 <= self.rate <= 16384 or not 2 <= self.depth <= 128:
            return False
        if len(self.acq_pilots) > 32 or self.acq_range > 31 or len(self.track_pilots) > 16:
            return False
        if self.lock_count < 1 or self.loss_count < 1:
            return False
        if any(p >= n for p in self.acq_pilots) or any(p >= n for p in self.track_pilots):
            return False
        return all(a < b for a, b in zip(self.track_pilots, self.track_pilots[1:]))


@dataclass
class ExpectedRecord:
    """One record the block must send: bins are the DFT of the derotated, windowed symbol in input LSBs."""

    channel: int
    symbol: int
    type: int
    points: int
    order: int
    shift: int
    bins: np.ndarray
    unwindowed_peak: float
    exponent: int
    start_cycle: int
    last_cycle: int
    start_count: int
    frequency: int
    ring: int = 0
    read: bool = False

    @property
    def period(self):
        return self.last_cycle - self.start_cycle

    @property
    def earliest_read(self):
        """First cycle by whose end the feeder can have read the whole symbol. Its job starts
        after the last beat at the soonest and reads two samples per cycle."""
        return self.last_cycle + self.points // 2


@dataclass
class SentSymbol:
    """A complete framed symbol as the ingress saw it, whether or not it was accepted."""

    channel: int
    type: int
    samples: np.ndarray
    prefix: int
    start_cycle: int
    last_cycle: int
    start_count: int
    accepted: bool = False
    reason: int = SYMBOL_ACCEPTED


class ChannelModel:
    """Ingress, derotator and output prediction for one channel."""

    def __init__(self, channel):
        self.channel = channel
        self.active = ChannelConfig()
        self.pending = None
        self.counters = [0] * COUNTERS
        self.events = 0
        self.expected = deque()
        self.sent = []
        self.sample_count = 0
        self.enable_cycle = 0
        self.tokens = 0
        self.token_cycle = 0
        self.ring = 0
        self.draining_rings = {}
        self.credits = 0
        self.police = True
        self.frequency_pending = None
        self.frequency = 0
        self.phase_mark = 0
        self.count_mark = 0
        self.restart = True
        self.symbol_number = 0
        self.generation = 0
        self.started = 0
        self.cut = 0
        self._clear_frame()

    def _clear_frame(self):
        self.in_symbol = False
        self.discarding = False
        self.frame = []
        self.frame_type = 0
        self.frame_start_cycle = 0
        self.frame_start_count = 0
        self.frame_beats = 0

    def count(self, index):
        self.counters[index] = min(COUNTER_MAX, self.counters[index] + 1)
        if index in ERROR_COUNTERS:
            self.events |= EVENT_ERROR

    # Configuration
    def apply(self, config, cycle):
        was_enabled = self.active.enable
        old_granules = self.active.granules()
        self.active = replace(config)
        self.generation += 1

        # Old ring drains behind its last unread symbol
        if was_enabled and (not config.enable or config.granules() != old_granules):
            self.draining_rings[self.ring] = old_granules
        if not was_enabled or config.granules() != old_granules:
            self.ring += 1

        if config.enable and not was_enabled:
            self.enable_cycle = cycle
            self.tokens = config.depth << 16
            self.token_cycle = cycle
            self.symbol_number = 0
            self.restart = True
            self._clear_frame()
        elif config.enable:
            self.tokens = min(self.tokens, config.depth << 16)
        if not config.enable:
            # A symbol still arriving at a disable is dropped without a count
            if self.in_symbol and not self.discarding:
                self.cut += 1
            self._clear_frame()

    def symbol_fates(self):
        """(settled, unsure) symbol counts for the record count check.

        Every start mark of an enabled channel begins a symbol, and each such symbol either
        becomes a record or is counted once under DISCARD_POLICED, DISCARD_SHORT,
        DISCARD_RESERVED or DISCARD_OVERRUN, except a symbol cut by a disable and one still
        open. Those end without a count, unless the block had already discarded them. The
        model knows that only where it polices the channel, so elsewhere they are unsure.
        """
        still_open = int(self.in_symbol and not self.discarding)
        unsure = 0 if self.police else self.cut + still_open
        return self.started - self.cut - still_open, unsure

    def host_frequency(self, value):
        self.frequency_pending = value & (PHASE_MODULUS - 1)

    def read_through(self, symbol):
        """The feeder has read every posted symbol up to this symbol number.

        Jobs of one channel start oldest first, so reads come in order. The ports do not show
        a read, but a record's first beat on m_axis shows that its symbol has been read,
        because no bin leaves before the FFT has taken the whole symbol.
        """
        for index, record in enumerate(self.expected):
            if record.symbol == symbol:
                for older in list(self.expected)[: index + 1]:
                    older.read = True
                return
        raise ValueError(f"channel {self.channel}: symbol {symbol} is not waiting")

    def ring_state(self, ring, cycle=None):
        """RING_DRAINED once the feeder is known to have read every symbol of the ring, and
        RING_DRAINING while one of them cannot have been read yet. In between the read time
        is unknown to the model and the state is RING_OPEN. Without a cycle every symbol not
        known to be read counts as unread.
        """
        unread = [record for record in self.expected if record.ring == ring and not record.read]
        if not unread:
            return RING_DRAINED
        if cycle is None or any(record.earliest_read > cycle for record in unread):
            return RING_DRAINING
        return RING_OPEN

    def draining(self, cycle=None, open_drained=False):
        """Granules of old rings that still drain. A ring in RING_OPEN counts as drained with
        open_drained and as draining otherwise.

        Channels that are not matched record by record post no records, so their old rings
        look drained at once.
        """
        total = 0
        for ring, granules in list(self.draining_rings.items()):
            state = self.ring_state(ring, cycle)
            if state == RING_DRAINED:
                del self.draining_rings[ring]
            elif state == RING_DRAINING or not open_drained:
                total += granules
        return total

    def own_ring_state(self, cycle=None):
        """The state of the channel's own draining ring as STATUS.DRAINING reports it."""
        states = {self.ring_state(ring, cycle) for ring in self.draining_rings}
        for state in (RING_DRAINING, RING_OPEN):
            if state in states:
                return state
        return RING_DRAINED

    def new_ring(self, config):
        return not self.active.enable or config.granules() != self.active.granules()

    # Token bucket
    def _accrue(self, cycle):
        cfg = self.active
        gained = self.tokens + cfg.rate * (cycle - self.token_cycle)
        self.tokens = min(cfg.depth << 16, gained)
        self.token_cycle = cycle

    def _police(self, cycle):
        self._accrue(cycle)
        if self.tokens >= 2 << 16:
            self.tokens -= 2 << 16
            return True
        return False

    # Ingress beat
    def beat(self, cycle, data, user):
        cfg = self.active
        if not cfg.enable:
            self.count(DROP_DISABLED)
            return None
        start_count = self.sample_count
        self.sample_count = (self.sample_count + 2) & (PHASE_MODULUS - 1)
        start = bool(user & 1)
        kind = (user >> 1) & 3

        if start and self.pending is not None and kind in (TYPE_ACQUISITION, TYPE_TRACKING):
            # The mark's own cycle still gains at the old rate, then the count is kept
            self._accrue(cycle)
            self.apply(self.pending, cycle)
            self.pending = None
            cfg = self.active

        conforming = self._police(cycle) or not self.police
        if start:
            if self.in_symbol and not self.discarding:
                self.count(DISCARD_SHORT)
            self._clear_frame()
            self.started += 1
            self.in_symbol = True
            self.frame_type = kind
            self.frame_start_cycle = cycle
            self.frame_start_count = start_count
            if kind == TYPE_RESERVED:
                self.count(DISCARD_RESERVED)
                self.discarding = True
        if not conforming:
            self.count(DROP_POLICED)
            if self.in_symbol and not self.discarding:
                self.count(DISCARD_POLICED)
                self.discarding = True
            return None
        if not self.in_symbol:
            self.count(DROP_IDLE)
            return None
        if self.discarding:
            return None

        self.frame.extend(unpack_beat(data))
        self.frame_beats += 1
        total_beats = (cfg.prefix + cfg.points) // 2
        if self.frame_beats < total_beats:
            return None

        sent = SentSymbol(
            channel=self.channel,
            type=self.frame_type,
            samples=np.array(self.frame),
            prefix=cfg.prefix,
            start_cycle=self.frame_start_cycle,
            last_cycle=cycle,
            start_count=self.frame_start_count,
        )
        self.sent.append(sent)
        self.in_symbol = False
        self.frame = []
        return sent

    def post(self, sent):
        """Accept a framed symbol: number it, derotate it and predict its record."""
        cfg = self.active
        sent.accepted = True
        self.count(SYMBOL_ACCEPTED)
        useful = sent.samples[cfg.prefix:]
        peak = int(max(np.max(np.abs(useful.real)), np.max(np.abs(useful.imag))))

        if self.restart:
            phase_mark = 0
        else:
            distance = (sent.start_count - self.count_mark) % PHASE_MODULUS
            phase_mark = (self.phase_mark + self.frequency * distance) % PHASE_MODULUS
        if self.frequency_pending is not None:
            self.frequency = self.frequency_pending
            self.frequency_pending = None
        self.phase_mark = phase_mark
        self.count_mark = sent.start_count
        self.restart = False

        bins, unwindowed = record_spectrum(useful, self.frequency, phase_mark, cfg.prefix, cfg.order)
        exponent, unwindowed_peak = expected_exponent(unwindowed)
        record = ExpectedRecord(
            channel=self.channel,
            symbol=self.symbol_number,
            type=sent.type,
            points=cfg.points,
            order=cfg.order,
            shift=norm_shift(peak),
            bins=bins,
            unwindowed_peak=unwindowed_peak,
            exponent=exponent,
            start_cycle=sent.start_cycle,
            last_cycle=sent.last_cycle,
            start_count=sent.start_count,
            frequency=self.frequency,
            ring=self.ring,
        )
        self.symbol_number = (self.symbol_number + 1) & 0xFFFF
        self.expected.append(record)
        return record


def derotate(useful, frequency, phase_mark, prefix):
    n = np.arange(len(useful), dtype=np.int64)
    frequency = int(frequency) % PHASE_MODULUS
    phase0 = (phase_mark + frequency * prefix) % PHASE_MODULUS
    phase = (phase0 + frequency * n) % PHASE_MODULUS
    return useful * np.exp(-2j * np.pi * phase / PHASE_MODULUS)


def record_spectrum(useful, frequency, phase_mark, prefix, order):
    """Windowed and plain DFT of the derotated useful part, double precision."""
    rotated = derotate(np.asarray(useful, dtype=complex), frequency, phase_mark, prefix)
    points = len(rotated)
    windowed = np.fft.fft(rotated * time_window(points, order))
    return windowed, np.fft.fft(rotated)


class Model:
    """Whole-block model: per-channel ingress, commit and apply, credits and record prediction.

    Beats enter through beat() in stream order with their transfer cycle. A framed symbol is
    accepted (posted) unless accept_hook says otherwise; the scoreboard reads the expected
    records from channels[c].expected.
    """

    def __init__(self, num_channels=NUM_CHANNELS, total_granules=TOTAL_GRANULES):
        self.num_channels = num_channels
        self.total_granules = total_granules
        self.channels = [ChannelModel(c) for c in range(num_channels)]
        self.accept_hook = None

    def reset(self):
        self.channels = [ChannelModel(c) for c in range(self.num_channels)]

    def beat(self, cycle, channel, data, user):
        model = self.channels[channel] if channel < self.num_channels else None
        if model is None:
            return None
        sent = model.beat(cycle, data, user)
        if sent is None:
            return None
        if self.accept_hook is not None and not self.accept_hook(sent):
            return sent
        model.post(sent)
        return sent

    def read_through(self, channel, symbol):
        self.channels[channel].read_through(symbol)

    def committed_rate(self, skip):
        total = 0
        for c, model in enumerate(self.channels):
            if c == skip:
                continue
            active = model.active.rate if model.active.enable else 0
            pending = model.pending.rate if model.pending is not None and model.pending.enable else 0
            total += max(active, pending)
        return total

    def total_rate(self):
        """TOTAL_RATE: every channel counted as the RATE check counts the other channels."""
        return self.committed_rate(skip=None)

    def used_granules(self, skip_draining=None, cycle=None, open_drained=False):
        """Granules held by active rings, by the new rings of pending commits and by old rings
        that still drain. skip_draining leaves out one channel's old ring, which its own caller
        has declared drained. cycle and open_drained are as in ChannelModel.draining()."""
        used = 0
        for c, model in enumerate(self.channels):
            if model.active.enable:
                used += model.active.granules()
            if model.pending is not None and model.new_ring(model.pending):
                used += model.pending.granules()
            if c != skip_draining:
                used += model.draining(cycle, open_drained)
        return used

    def free_granules(self):
        return self.total_granules - self.used_granules()

    def free_granule_bounds(self, cycle):
        """(lowest, highest) FREE_GRANULES that the specification allows at cycle, which differ
        while an old ring's last read time is open."""
        return (
            self.total_granules - self.used_granules(cycle=cycle),
            self.total_granules - self.used_granules(cycle=cycle, open_drained=True),
        )

    def check(self, channel, config, draining=False, cycle=None, open_drained=False):
        """Reason of a commit, in the order of the specification's checks, without taking it.

        draining says whether the channel's own old ring still drains, which the testbench knows
        from its stimulus better than the model does. Other channels' old rings count until
        their symbols are known to be read, or, with a cycle, as ChannelModel.draining() says.
        """
        model = self.channels[channel]
        if not config.enable:
            return REASON_NONE
        if not config.range_ok():
            return REASON_RANGE
        if not config.gains_ok():
            return REASON_GAINS
        if model.pending is not None:
            return REASON_PENDING
        if self.committed_rate(channel) + config.rate > 65536:
            return REASON_RATE
        new_ring = model.new_ring(config)
        if new_ring and draining:
            return REASON_DRAINING
        used = self.used_granules(skip_draining=channel, cycle=cycle, open_drained=open_drained)
        if new_ring and config.granules() > self.total_granules - used:
            return REASON_MEMORY
        return REASON_NONE

    def check_outcomes(self, channel, config, cycle, draining=None):
        """Every reason that the specification allows for a commit checked at cycle.

        An old ring returns its granules when the feeder has read its last symbol, which the
        model knows only from read_through() or the record leaving. While that read is open,
        both ways are tried. A check can take up to 64 cycles, so cycle should be the last one
        it may take (the cycle in which STATUS.CHECKING falls will do). draining=None takes the
        channel's own old ring from the model too.
        """
        if draining is None:
            state = self.channels[channel].own_ring_state(cycle)
            own = {True} if state == RING_DRAINING else {False} if state == RING_DRAINED else {True, False}
        else:
            own = {bool(draining)}
        return {
            self.check(channel, config, flag, cycle, open_drained)
            for flag in own
            for open_drained in (False, True)
        }

    def commit(self, channel, config, cycle, draining=False, seen=None):
        """Check a commit as the register block does and apply or hold it; returns the reason.

        With seen, the block's own reason is taken if check_outcomes() allows it at cycle, so
        that the model follows the block through a read time it cannot know. A reason that is
        not allowed is not taken, and the model's reason with every open read still unread is
        returned instead.
        """
        model = self.channels[channel]
        reason = self.check(channel, config, bool(draining))
        if seen is not None and seen in self.check_outcomes(channel, config, cycle, draining):
            reason = seen
        model.events |= EVENT_COMMIT_ACCEPTED if reason == REASON_NONE else EVENT_COMMIT_REJECTED
        if reason != REASON_NONE:
            return reason
        if not config.enable:
            model.pending = None
            model.apply(config, cycle)
            return REASON_NONE
        if not model.active.enable:
            model.apply(config, cycle)
        else:
            model.pending = replace(config)
        return REASON_NONE

    def clear_counters(self):
        """COUNTER_CLEAR. It wins over a count in the same cycle, so call it after those counts.
        EVENT bits set by the counts stay."""
        for model in self.channels:
            model.counters = [0] * COUNTERS

    def credit_load(self, channel, value):
        self.channels[channel].credits = value & 0xFF

    def credit_transfer(self, channel, count):
        if channel >= self.num_channels:
            return
        model = self.channels[channel]
        total = model.credits + count
        if total > 255:
            model.count(CREDIT_OVERFLOW)
            total = 255
        model.credits = total

    def record_sent(self, channel):
        model = self.channels[channel]
        model.count(RECORD_SENT)
        model.credits = max(0, model.credits - 1)


class EventTimeline:
    """EVENT bits, IRQ_ENABLE, IRQ_STATUS and irq by cycle, for a testbench that knows when
    each event happened.

    A level in cycle t is the value held in that period. A hardware set is given by the cycle
    in which the bit reads 1, a host write by the cycle in which its BVALID rises, and a set
    wins over a clear in the same cycle.
    """

    def __init__(self, num_channels=NUM_CHANNELS):
        self.num_channels = num_channels
        self.sets = {}
        self.clears = {}
        self.enables = [(0, 0)]
        self.reset_end = None

    def set_bits(self, channel, bits, cycle):
        for bit in range(EVENT_BITS):
            if bits >> bit & 1:
                self.sets.setdefault((channel, bit), []).append(cycle)

    def set_after(self, channel, bits, event_cycle):
        """A set for an event with a cycle of its own (A, B, F or D)."""
        self.set_bits(channel, bits, event_cycle + EVENT_DELAY)

    def clear_write(self, channel, bits, bvalid_cycle):
        for bit in range(EVENT_BITS):
            if bits >> bit & 1:
                self.clears.setdefault((channel, bit), []).append(bvalid_cycle)

    def enable_write(self, value, bvalid_cycle):
        self.enables.append((bvalid_cycle, value & ((1 << EVENT_BITS) - 1)))
        self.enables.sort(key=lambda change: change[0])

    def reset(self, last_cycle):
        """rst_n is low up to last_cycle. Every bit and enable holds its reset value after it."""
        self.sets = {}
        self.clears = {}
        self.enables = [(0, 0)]
        self.reset_end = last_cycle

    def _valid(self, cycle):
        if self.reset_end is not None and cycle <= self.reset_end:
            raise ValueError(f"cycle {cycle} is not after the reset ending in {self.reset_end}")

    def event(self, channel, cycle):
        """EVENT of the channel in cycle."""
        self._valid(cycle)
        value = 0
        for bit in range(EVENT_BITS):
            set_cycles = [t for t in self.sets.get((channel, bit), []) if t <= cycle]
            clear_cycles = [t for t in self.clears.get((channel, bit), []) if t <= cycle]
            if set_cycles and (not clear_cycles or max(set_cycles) >= max(clear_cycles)):
                value |= 1 << bit
        return value

    def enable(self, cycle):
        return [value for start, value in self.enables if start <= cycle][-1]

    def irq_status(self, cycle):
        enable = self.enable(cycle)
        return sum(1 << c for c in range(self.num_channels) if self.event(c, cycle) & enable)

    def irq(self, cycle):
        """irq is registered, so it shows IRQ_STATUS of the cycle before, and it is low during
        a reset and in the first cycle after."""
        if self.reset_end is not None and cycle <= self.reset_end + 1:
            return 0
        return int(self.irq_status(cycle - 1) != 0)

    def read_event(self, channel, rvalid_cycle):
        """EVENT as a read returns it, from its sample cycle two cycles before RVALID."""
        return self.event(channel, rvalid_cycle - READ_SAMPLE_DELAY)
