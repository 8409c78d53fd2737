"""Acquisition, tracking, channel-state, credit, floor and reservation rules of Masherbrum-CFO."""

from dataclasses import dataclass, field

import numpy as np

from model import mcf_model as mm

STATE_HOST = 0
STATE_ACQUIRING = 1
STATE_TRACKING = 2
STATE_LOCKED = 3

EVENT_COMMIT_ACCEPTED = mm.EVENT_COMMIT_ACCEPTED
EVENT_COMMIT_REJECTED = mm.EVENT_COMMIT_REJECTED
EVENT_ACQ_DONE = mm.EVENT_ACQ_DONE
EVENT_ACQ_FAILED = mm.EVENT_ACQ_FAILED
EVENT_LOCKED = mm.EVENT_LOCKED
EVENT_LOCK_LOST = mm.EVENT_LOCK_LOST
EVENT_ERROR = mm.EVENT_ERROR

# Error counters among the names that ChannelState counts
ERROR_NAMES = ("STALE_EPOCH", "STALE_GENERATION", "LOCK_LOSS")

FRACTION_BITS = 17
WORD = 1 << 32
CREDIT_MAX = 255


def wrap_signed(value):
    """Two's-complement reading of a 32-bit word."""
    value %= WORD
    return value - WORD if value >= WORD // 2 else value


def spacing_words(points):
    """One subcarrier spacing in NCO frequency words, 2^32 / N."""
    return WORD // points


def size_code(points):
    return int(points).bit_length() - 9


# Fine estimate
def inverse_q1(t):
    """The Q = 1 table, T_j = 1/2 - j/20, interpolated; it is the line 1/2 - t."""
    return 0.5 - t


def side_t(peak, neighbour, order, doubled=False):
    """Table variable of one side, clamped to [0, 1]; an empty side takes t = 1."""
    factor = (2 * order + 1) * (4 if doubled else 1) / 2
    if peak + neighbour == 0:
        return 1.0
    return min(1.0, max(0.0, factor * (peak - neighbour) / (peak + neighbour)))


def windowed_bins(spectrum, centre, order, grid=1):
    """Y(centre + s) for s = -1, 0, +1 with the class-I taps, indices modulo the grid size."""
    taps = mm.frequency_taps(order)
    size = len(spectrum)
    out = []
    for s in (-1, 0, 1):
        value = 0j
        for m in range(-order, order + 1):
            value += taps[order + m] * spectrum[(centre + s + grid * m) % size]
        out.append(value)
    return out


@dataclass
class FineEstimate:
    delta: float
    peaks: list
    uppers: list
    lowers: list

    @property
    def neighbour_above(self):
        return any(u > a or l > a for a, u, l in zip(self.peaks, self.uppers, self.lowers))


def combine(peaks, uppers, lowers, order, doubled=False):
    """Weighted side estimates and the side choice; None when every weight is zero."""
    weights = np.array(peaks, dtype=float) ** 2
    total = weights.sum()
    if total == 0:
        return None
    if doubled and order == 1:
        deltas = [3 * (u - l) / (u + l) if u + l else 0.0 for u, l in zip(uppers, lowers)]
        return float(np.dot(weights, deltas) / total)
    if doubled:
        raise NotImplementedError("Q = 2 tables other than Hanning are not modelled")
    upper = np.dot(weights, [inverse_q1(side_t(a, u, order)) for a, u in zip(peaks, uppers)]) / total
    lower = np.dot(weights, [-inverse_q1(side_t(a, l, order)) for a, l in zip(peaks, lowers)]) / total
    return float(upper if upper + lower >= 0 else lower)


def fine_estimate(spectrum, positions, order, grid=1):
    """Estimate from a Q-grid spectrum at the given centre bins (already shifted by d*)."""
    peaks, uppers, lowers = [], [], []
    for centre in positions:
        lower, peak, upper = windowed_bins(spectrum, centre, order, grid)
        peaks.append(abs(peak))
        uppers.append(abs(upper))
        lowers.append(abs(lower))
    delta = combine(peaks, uppers, lowers, order, doubled=grid == 2)
    if delta is None:
        return None
    return FineEstimate(min(4.0, max(-4.0, delta)), peaks, uppers, lowers)


def quantize_delta(delta):
    return int(np.round(delta * (1 << FRACTION_BITS)))


# Acquisition
@dataclass
class Acquisition:
    outcome: str
    shift: int = 0
    grid: int = 1
    delta: float = 0.0
    word: int = 0

    def offset_spacings(self):
        return (self.shift + self.delta) / self.grid


def correlation(magnitudes, positions, grid, shift):
    size = len(magnitudes)
    return sum(magnitudes[(grid * p + shift) % size] for p in positions)


def coarse_search(spectrum, positions, span, detect, split, grid=1):
    """Outcome of one search: ('none' | 'split' | 'fine', d*).

    The rules are taken in order: no pilot on an empty correlation, the SPLIT test at Q = 1,
    DETECT at the final Q, the fixed both-neighbours test at Q = 2, else the fine estimate.
    """
    magnitudes = np.abs(spectrum)
    reach = grid * span + grid - 1
    values = {d: correlation(magnitudes, positions, grid, d) for d in range(-reach - 1, reach + 2)}
    shifts = range(-reach, reach + 1)
    best = max(shifts, key=lambda d: (values[d], -d))
    peak = values[best]
    if not positions or peak == 0:
        return "none", best
    if grid == 1 and 65536 * max(values[best - 1], values[best + 1]) > split * peak:
        return "split", best
    total = sum(values[d] for d in shifts)
    if 256 * len(shifts) * peak < detect * total:
        return "none", best
    if grid == 2 and 4 * min(values[best - 1], values[best + 1]) > 3 * peak:
        return "split", best
    return "fine", best


def acquire(useful, points, order, positions, span, detect, split, frequency=0, phase=0, prefix=0):
    """The specification's acquisition on a double-precision spectrum of the derotated pilot."""
    rotated = mm.derotate(np.asarray(useful, dtype=complex), frequency, phase, prefix)
    spectrum = np.fft.fft(rotated)
    outcome, shift = coarse_search(spectrum, positions, span, detect, split)
    grid = 1
    if outcome == "split":
        shifted = rotated * np.exp(-1j * np.pi * np.arange(points) / points)
        doubled = np.empty(2 * points, dtype=complex)
        doubled[0::2] = spectrum
        doubled[1::2] = np.fft.fft(shifted)
        spectrum, grid = doubled, 2
        outcome, shift = coarse_search(spectrum, positions, span, detect, split, grid=2)
    if outcome != "fine":
        return Acquisition(outcome, shift, grid)
    estimate = fine_estimate(spectrum, [grid * p + shift for p in positions], order, grid)
    if estimate is None:
        return Acquisition("none", shift, grid)
    delta_fixed = quantize_delta(estimate.delta)
    c = size_code(points)
    word = ((shift << FRACTION_BITS) + delta_fixed) * 2 ** (7 - c - (grid - 1))
    return Acquisition("fine", shift, grid, delta_fixed / (1 << FRACTION_BITS), int(word) % WORD)


# Tracking
def tracking_estimate(bins, positions, order):
    """Residual offset in spacings from a record's windowed output bins (Q = 1)."""
    size = len(bins)
    peaks = [abs(bins[p % size]) for p in positions]
    uppers = [abs(bins[(p + 1) % size]) for p in positions]
    lowers = [abs(bins[(p - 1) % size]) for p in positions]
    delta = combine(peaks, uppers, lowers, order)
    if delta is None:
        return None
    return FineEstimate(min(4.0, max(-4.0, delta)), peaks, uppers, lowers)


@dataclass
class LoopSettings:
    points: int
    kp: int
    ki: int
    small: int
    large: int
    lock_count: int
    loss_count: int
    floor: int = 0

    @property
    def c(self):
        return size_code(self.points)

    def small_words(self):
        return self.small * 2 ** (8 - self.c)

    def large_words(self):
        return self.large * 2 ** (8 - self.c)


@dataclass
class LoopStep:
    eps: int
    output: int
    state: int
    locked_now: bool = False
    lost_now: bool = False


class TrackingLoop:
    """Integer-exact PI loop with the lock and loss rules; words are NCO frequency words.

    At a loss of lock the loop is not updated, and its output F goes to the NCO once more (with
    the epoch raised), so step() then returns the unchanged output.
    """

    def __init__(self, settings, start):
        self.settings = settings
        self.integral = start % WORD
        self.output = start % WORD
        self.state = STATE_TRACKING
        self.small_run = 0
        self.large_run = 0

    def error_word(self, delta_fixed):
        return delta_fixed * 2 ** (7 - self.settings.c)

    def _lose(self, eps=0):
        self.state = STATE_ACQUIRING
        self.small_run = 0
        self.large_run = 0
        return LoopStep(eps, self.output, self.state, lost_now=True)

    def step(self, delta_fixed, record_frequency, neighbour_above=False, below_floor=False):
        settings = self.settings
        eps = wrap_signed(record_frequency + self.error_word(delta_fixed) - self.output)
        if neighbour_above or below_floor:
            return self._lose(eps)
        large = abs(eps) > settings.large_words()
        self.large_run = self.large_run + 1 if large else 0
        if self.large_run >= max(1, settings.loss_count):
            return self._lose(eps)
        self.integral = (self.integral + (settings.ki * eps >> 16)) % WORD
        self.output = (self.integral + (settings.kp * eps >> 16)) % WORD
        small = abs(eps) < settings.small_words()
        self.small_run = self.small_run + 1 if small else 0
        locked_now = False
        if self.state == STATE_TRACKING and self.small_run >= max(1, settings.lock_count):
            self.state = STATE_LOCKED
            locked_now = True
        return LoopStep(eps, self.output, self.state, locked_now=locked_now)

    def take(self, peaks, uppers, lowers, order, record_frequency):
        """One capture of a record at the loop: the loss tests on the magnitudes come first, an
        estimate with W = 0 that keeps the lock is dropped (None), else step()."""
        neighbour_above = any(u > a or l > a for a, u, l in zip(peaks, uppers, lowers))
        below_floor = bool(peaks) and all(a < 16 * self.settings.floor for a in peaks)
        if neighbour_above or below_floor:
            return self._lose()
        delta = combine(peaks, uppers, lowers, order)
        if delta is None:
            return None
        return self.step(quantize_delta(min(4.0, max(-4.0, delta))), record_frequency)


def loop_stable(kp, ki):
    """The convergence region of the gains, KI > 0 and 2 KP + KI < 2 (both unsigned 0.16)."""
    return ki > 0 and 2 * kp + ki < 2 * 65536


def result2_word(eps, points):
    """RESULT 2 as the block reports it: eps x 2^(4 + c) saturated to 32 bits, two's complement."""
    value = eps * 2 ** (4 + size_code(points))
    value = max(-(1 << 31), min((1 << 31) - 1, value))
    return value % WORD


def result2_eps(word, points):
    return wrap_signed(word) / 2 ** (4 + size_code(points))


def loop_norms(kp, ki, steps=400):
    """l1 norms of the impulse responses from estimator noise to eps and to the loop output,
    and the steady-state error per unit ramp step (both gains as fractions of one)."""
    kp /= 65536
    ki /= 65536
    integral = output = 0.0
    to_eps = to_output = 0.0
    for k in range(steps):
        noise = 1.0 if k == 0 else 0.0
        eps = noise - output
        integral += ki * eps
        output = integral + kp * eps
        to_eps += abs(eps)
        to_output += abs(output)
    return to_eps, to_output, (1.0 / ki if ki else float("inf"))


def nominal_errors(offsets, start, settings):
    """eps at each estimate of the integer loop fed with the exact residual, rounded to the
    estimator's 17 fraction bits; offsets are the true offsets in words at each tracking symbol."""
    loop = TrackingLoop(settings, start)
    steps = []
    quantum = 2 ** (7 - settings.c)
    for offset in offsets:
        residual = wrap_signed(offset - loop.output)
        delta_fixed = int(np.round(residual / quantum))
        steps.append(loop.step(delta_fixed, loop.output))
    return steps


# Channel state, epoch and generation
@dataclass
class ChannelState:
    state: int = STATE_HOST
    epoch: int = 0
    generation: int = 0
    mode: int = 0
    enabled: bool = False
    counters: dict = field(default_factory=dict)
    events: int = 0

    def count(self, name):
        self.counters[name] = self.counters.get(name, 0) + 1
        if name in ERROR_NAMES:
            self.events |= EVENT_ERROR

    def apply(self, enable, mode):
        self.generation += 1
        if (enable and not self.enabled) or mode != self.mode:
            self.epoch += 1
        if not enable:
            self.state = STATE_HOST
        elif mode == 1 and (not self.enabled or self.mode == 0):
            self.state = STATE_ACQUIRING
        elif mode == 0:
            self.state = STATE_HOST
        self.enabled = enable
        self.mode = mode

    def write_back(self):
        self.epoch += 1
        self.state = STATE_TRACKING
        self.events |= EVENT_ACQ_DONE

    def lose_lock(self):
        self.epoch += 1
        self.state = STATE_ACQUIRING
        self.count("LOCK_LOSS")
        self.events |= EVENT_LOCK_LOST

    def estimate_verdict(self, generation, epoch):
        """'stale_generation', 'stale_epoch', 'ignored' or 'use' for an estimate leaving now."""
        if generation != self.generation:
            self.count("STALE_GENERATION")
            return "stale_generation"
        if epoch != self.epoch:
            self.count("STALE_EPOCH")
            return "stale_epoch"
        if self.state not in (STATE_TRACKING, STATE_LOCKED):
            return "ignored"
        return "use"


# Credits
class CreditCount:
    """One channel's credit count with the same-cycle rules of the concurrent-access table."""

    def __init__(self, value=0):
        self.value = value
        self.overflows = 0

    def cycle(self, transfer=0, add=None, load=None, start=False):
        if load is not None:
            total = load + transfer
            if total > CREDIT_MAX:
                self.overflows += 1
            self.value = min(CREDIT_MAX, total)
            return self.value
        if add is not None:
            self.value = max(0, min(CREDIT_MAX, self.value + add + transfer - int(start)))
            return self.value
        total = self.value + transfer
        if total > CREDIT_MAX:
            self.overflows += 1
            total = CREDIT_MAX
        self.value = total - int(start)
        return self.value


def credit_add_orders(count, amount, transfer):
    """Counts after a CREDIT_ADD and a transfer: transfer first, same cycle, transfer after."""
    before = CreditCount(count)
    before.cycle(transfer=transfer)
    before.cycle(add=amount)
    same = CreditCount(count)
    same.cycle(transfer=transfer, add=amount)
    after = CreditCount(count)
    after.cycle(add=amount)
    after.cycle(transfer=transfer)
    return {"before": before.value, "same": same.value, "after": after.value}


def credit_add_amount(free_slots, returned, received):
    """The CREDIT_ADD amount from the equalizer's counts since the block's reset: free slots
    minus credits returned plus records received. It equals the credits the reset voided."""
    return free_slots - returned + received


# Deadline floor of a credit backlog
def backlog_deadlines(release_cycle, waiting):
    """Effective deadlines of backlog records in order; waiting holds (deadline, slack, period)
    per record, with slack the E of that record. The floor starts at the release plus E of the
    oldest and rises to each record's effective deadline plus its T."""
    if not waiting:
        return []
    floor = release_cycle + waiting[0][1]
    effective = []
    for deadline, _, period in waiting:
        value = max(deadline, floor)
        effective.append(value)
        floor = value + period
    return effective


# Retention-buffer reservation
class ReservationModel:
    """Per-period buffer grants, skips and reservations.

    In every period each listed channel's acquisition pilot is handled in channel order. A
    channel without a credit leaves its pilot waiting, which ends its reservation; the buffer
    goes to the next queued channel. Buffers granted in a period are freed in grant order
    before the next period, and a freed buffer goes to the oldest queued channel.
    """

    def __init__(self, buffers):
        self.free = set(range(buffers))
        self.reserved = {}
        self.queue = []
        self.skips = {}
        self.grants = {}

    def _release(self, buffer):
        if self.queue:
            self.reserved[buffer] = self.queue.pop(0)
        else:
            self.free.add(buffer)

    def period(self, channels, credited, acquiring):
        """Handle one period; returns the (buffer, channel) grants in grant order."""
        granted = []
        for channel in channels:
            if channel not in acquiring:
                continue
            held = [b for b, owner in self.reserved.items() if owner == channel]
            if channel not in credited:
                for buffer in held:
                    del self.reserved[buffer]
                    self._release(buffer)
                continue
            if held:
                del self.reserved[held[0]]
                granted.append((held[0], channel))
            elif self.free and (not self.queue or self.queue[0] == channel):
                buffer = min(self.free)
                self.free.remove(buffer)
                granted.append((buffer, channel))
                if self.queue and self.queue[0] == channel:
                    self.queue.pop(0)
            else:
                self.skips[channel] = self.skips.get(channel, 0) + 1
                if channel not in self.queue:
                    self.queue.append(channel)
                continue
            self.grants[channel] = self.grants.get(channel, 0) + 1
        for buffer, _ in granted:
            self._release(buffer)
        return granted
