"""Reference model of acquisition: coarse search, fine estimate, write-back, outcomes and counters."""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from model import mcf_model as mm

FRACTION_BITS = 17
TABLE_POINTS = 21
DELTA_LIMIT = 4.0
WORD_MODULUS = 1 << 32

STATE_HOST = 0
STATE_ACQUIRING = 1
STATE_TRACKING = 2
STATE_LOCKED = 3

SUCCESS = "success"
NO_PILOT = "no pilot"
SPLIT = "split"


# Inverse window function
def neighbor_ratio(delta, order, doubled):
    """Neighbor-to-peak ratio r(delta) of a tone, large-N form."""
    u = float(delta)
    if not doubled:
        if order == 0:
            return u / (1.0 - u)
        return (order + u) / (order + 1.0 - u)
    numerator = 1.0
    denominator = 1.0
    for m in range(1, order + 1):
        numerator *= 4 * m * m - u * u
        denominator *= (2 * m + 1 - u) * (2 * m - 1 + u)
    if u == 0.0:
        return 2.0 / np.pi * numerator / denominator
    return abs(1.0 / np.tan(np.pi * u / 2)) * abs(u) * numerator / (abs(1.0 - u) * denominator)


def table_scale(order, doubled):
    q = 2 if doubled else 1
    return (2 * order + 1) * q * q / 2.0


def table_variable(delta, order, doubled):
    r = neighbor_ratio(delta, order, doubled)
    return table_scale(order, doubled) * (1.0 - r) / (1.0 + r)


def quantize(value, bits=FRACTION_BITS):
    """Nearest multiple of 2^-bits."""
    return np.floor(value * (1 << bits) + 0.5) / (1 << bits)


@lru_cache(maxsize=None)
def inverse_table(order, doubled):
    """T_0..T_20: the delta in [-1/2, 1/2] whose table variable is j/20, by bisection,
    rounded to 17 fraction bits."""
    values = []
    for j in range(TABLE_POINTS):
        target = j / 20.0
        low, high = -0.5, 0.5
        # t falls as delta rises
        for _ in range(200):
            middle = 0.5 * (low + high)
            if table_variable(middle, order, doubled) > target:
                low = middle
            else:
                high = middle
            if high - low < 1e-17:
                break
        values.append(quantize(0.5 * (low + high)))
    return tuple(values)


def inverse(t, table):
    """Piecewise-linear inverse T(t) over the 21 table points; t is already clamped to [0, 1]."""
    t = np.asarray(t, dtype=float)
    points = np.asarray(table)
    j = np.minimum(np.floor(20.0 * t), 19).astype(int)
    f = 20.0 * t - j
    return points[j] + f * (points[j + 1] - points[j])


# Spectra
def derotated(samples, frequency, phase=0, prefix=0):
    """Useful samples turned by the NCO as the derotator does; a constant phase changes no magnitude."""
    return mm.derotate(np.asarray(samples, dtype=complex), frequency, phase, prefix)


def grid_spectrum(signal, doubled):
    """X_Q: the N-point DFT, or the 2N-point DFT of the zero-padded symbol."""
    points = len(signal)
    return np.fft.fft(signal, 2 * points if doubled else points)


@dataclass
class AcquisitionConfig:
    """Settings of one attempt: the pilot job's size and order, and the active ACQ registers."""

    points: int
    order: int
    positions: list
    acq_range: int
    detect: int
    split: int

    @property
    def size_code(self):
        return (self.points // 256).bit_length() - 1

    @classmethod
    def from_channel(cls, config):
        """From an mm.ChannelConfig (the registers as applied)."""
        return cls(
            points=config.points,
            order=config.order,
            positions=list(config.acq_pilots),
            acq_range=config.acq_range,
            detect=config.detect_threshold,
            split=config.split_threshold,
        )


@dataclass
class SearchPass:
    """One run of the coarse search on the Q-grid spectrum."""

    q: int
    correlation: dict
    shift: int = 0
    outcome: str = ""
    detect_margin: float = np.inf
    split_margin: float = np.inf
    peak_margin: float = np.inf


@dataclass
class FineEstimate:
    peak: np.ndarray
    upper: np.ndarray
    lower: np.ndarray
    weight: float
    delta: float
    upper_side: float = np.nan
    lower_side: float = np.nan
    side_margin: float = np.inf


@dataclass
class AcquisitionResult:
    outcome: str
    passes: list = field(default_factory=list)
    q: int = 1
    shift: int = 0
    delta: float = 0.0
    delta_fixed: int = 0
    word: int = 0
    frequency: int = 0
    fine: FineEstimate = None

    @property
    def offset(self):
        """Offset in spacings found by the attempt, (d* + delta) / Q."""
        return (self.shift + self.delta) / self.q

    @property
    def doubled(self):
        return self.q == 2

    def decision_margin(self):
        """Smallest relative margin of the decisions that shaped the result, for telling near
        ties apart. The Q = 1 peak shift no longer matters once the doubled grid is searched."""
        margins = []
        for index, search in enumerate(self.passes):
            margins += [search.detect_margin, search.split_margin]
            if index == len(self.passes) - 1:
                margins.append(search.peak_margin)
        return min(margins) if margins else np.inf


def magnitudes(spectrum, indices):
    return np.abs(spectrum[np.asarray(indices) % len(spectrum)])


def correlation(spectrum, positions, q, shifts):
    base = q * np.asarray(positions, dtype=np.int64)
    return {d: float(np.sum(magnitudes(spectrum, base + d))) for d in shifts}


def search_reach(config, q):
    """Largest |d*|: D at Q = 1, and one Q-grid bin past 2D at Q = 2."""
    return config.acq_range if q == 1 else 2 * config.acq_range + 1


def coarse_search(spectrum, config, q):
    """C(d) one shift beyond the d* range on each side, the peak shift d* and the outcome of the
    search at this Q, by the rules in their order."""
    reach = search_reach(config, q)
    values = correlation(spectrum, config.positions, q, range(-reach - 1, reach + 2))
    search = SearchPass(q=q, correlation=values)
    inside = [values[d] for d in range(-reach, reach + 1)]
    best = int(np.argmax(inside))
    peak = inside[best]
    search.shift = best - reach
    others = inside[:best] + inside[best + 1:]
    if peak > 0 and others:
        search.peak_margin = (peak - max(others)) / peak

    if not config.positions or peak == 0:
        search.outcome = NO_PILOT
        return search

    below = values[search.shift - 1]
    above = values[search.shift + 1]
    if q == 1:
        left = 65536 * max(below, above)
        right = config.split * peak
        search.split_margin = abs(left - right) / max(left, right, 1e-300)
        if left > right:
            search.outcome = SPLIT
            return search

    detect_left = 256 * len(inside) * peak
    detect_right = config.detect * sum(inside)
    search.detect_margin = abs(detect_left - detect_right) / max(detect_left, detect_right)
    if detect_left < detect_right:
        search.outcome = NO_PILOT
        return search

    if q == 2:
        limit = 0.75 * peak
        near = min(below, above)
        search.split_margin = abs(near - limit) / max(near, limit, 1e-300)
        if below > limit and above > limit:
            search.outcome = SPLIT
            return search
    search.outcome = SUCCESS
    return search


def windowed_bins(spectrum, centers, order, q):
    """Y_i(s) = sum over m of c_m X_Q(k_i + s + Q m) for s = -1, 0, +1."""
    taps = mm.frequency_taps(order)
    size = len(spectrum)
    out = []
    for s in (-1, 0, 1):
        total = np.zeros(len(centers), dtype=complex)
        for m, c in zip(range(-order, order + 1), taps):
            total += c * spectrum[(centers + s + q * m) % size]
        out.append(total)
    return out


def fine_estimate(spectrum, config, q, shift):
    centers = q * np.asarray(config.positions, dtype=np.int64) + shift
    lower_bins, peak_bins, upper_bins = windowed_bins(spectrum, centers, config.order, q)
    peak = np.abs(peak_bins)
    upper = np.abs(upper_bins)
    lower = np.abs(lower_bins)
    weights = peak**2
    weight = float(np.sum(weights))
    estimate = FineEstimate(peak=peak, upper=upper, lower=lower, weight=weight, delta=0.0)
    if weight == 0:
        return estimate

    if config.order == 1 and q == 2:
        both = upper + lower
        per_pilot = np.where(both > 0, 3.0 * (upper - lower) / np.where(both > 0, both, 1.0), 0.0)
        estimate.delta = float(np.sum(weights * per_pilot) / weight)
        return estimate

    table = inverse_table(config.order, q == 2)
    scale = table_scale(config.order, q == 2)

    def side(neighbor):
        total = peak + neighbor
        ratio = np.where(total > 0, (peak - neighbor) / np.where(total > 0, total, 1.0), 0.0)
        t = np.where(total > 0, np.clip(scale * ratio, 0.0, 1.0), 1.0)
        return inverse(t, table)

    estimate.upper_side = float(np.sum(weights * side(upper)) / weight)
    estimate.lower_side = float(np.sum(weights * -side(lower)) / weight)
    selector = estimate.upper_side + estimate.lower_side
    estimate.side_margin = abs(selector)
    estimate.delta = estimate.upper_side if selector >= 0 else estimate.lower_side
    return estimate


def offset_word(shift, delta_fixed, q, size_code):
    """F = (d* x 2^17 + delta_f) x 2^(7 - c - (Q - 1)), modulo 2^32."""
    return ((shift << FRACTION_BITS) + delta_fixed) * (1 << (7 - size_code - (q - 1))) % WORD_MODULUS


def delta_fixed(delta):
    """delta held with 17 fraction bits (nearest; the rounding is not specified)."""
    return int(np.floor(np.clip(delta, -DELTA_LIMIT, DELTA_LIMIT) * (1 << FRACTION_BITS) + 0.5))


def acquire(samples, frequency, config, phase=0, prefix=0):
    """One acquisition attempt on the N useful samples of a pilot that the block derotated at
    frequency (the pilot job's NCO word), in double precision."""
    signal = derotated(samples, frequency, phase, prefix)
    result = AcquisitionResult(outcome=NO_PILOT)
    for q in (1, 2):
        spectrum = grid_spectrum(signal, q == 2)
        search = coarse_search(spectrum, config, q)
        result.passes.append(search)
        result.q = q
        result.shift = search.shift
        if search.outcome == NO_PILOT:
            result.outcome = NO_PILOT
            return result
        if search.outcome == SPLIT and q == 1:
            continue
        if search.outcome == SPLIT:
            result.outcome = SPLIT
            return result
        break

    estimate = fine_estimate(spectrum, config, result.q, result.shift)
    result.fine = estimate
    if estimate.weight == 0:
        result.outcome = NO_PILOT
        return result
    result.outcome = SUCCESS
    result.delta = float(np.clip(estimate.delta, -DELTA_LIMIT, DELTA_LIMIT))
    result.delta_fixed = delta_fixed(result.delta)
    result.word = offset_word(result.shift, result.delta_fixed, result.q, config.size_code)
    result.frequency = (int(frequency) + result.word) % WORD_MODULUS
    return result


# Registers
def signed_word(value, bits=32):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def result_one(shift, q, delta_fixed_value):
    """RESULT 1: [7:0] d*, [15:8] Q, [31:16] delta_f >> 4 (toward minus infinity)."""
    return (shift & 0xFF) | (q << 8) | (((delta_fixed_value >> 4) & 0xFFFF) << 16)


@dataclass
class ResultFields:
    shift: int
    q: int
    delta: float


def decode_result_one(value):
    return ResultFields(
        shift=signed_word(value & 0xFF, 8),
        q=(value >> 8) & 0xFF,
        delta=signed_word(value >> 16, 16) / (1 << 13),
    )


def word_spacings(word, points):
    """A frequency word as a signed offset in subcarrier spacings."""
    return signed_word(word) * points / WORD_MODULUS


def delta_from_word(word, shift, q, size_code):
    """delta_f recovered from F and d*, which is exact because F is a plain shift of it."""
    scale = 1 << (7 - size_code - (q - 1))
    total = signed_word(word) // scale
    # F wraps modulo 2^32, so take the representative nearest to d* x 2^17
    span = WORD_MODULUS // scale
    value = (total - (shift << FRACTION_BITS)) % span
    return value - span if value > span // 2 else value


# Channel state and counters
ENDED = "ended"
ABORTED = "aborted"

# Cycles after a start-mark beat in which a write-back and the apply of a commit at that
# mark may land in either order
MARK_ORDER_FREE = 8


def abort_outcomes(end_cycle, abort_cycle, at_mark=False):
    """Whether an attempt that ends (writes back or fails) in end_cycle met an abort.

    A disable aborts from the cycle of its acceptance (abort_cycle) on, with no order-free
    window. A commit applied at a start mark (abort_cycle is the beat's cycle) leaves the
    order free for an end within MARK_ORDER_FREE cycles after the beat.
    """
    if end_cycle < abort_cycle:
        return {ENDED}
    if at_mark and end_cycle <= abort_cycle + MARK_ORDER_FREE:
        return {ENDED, ABORTED}
    return {ABORTED}


@dataclass
class AttemptEnd:
    """An attempt that ended in a known cycle, kept until no disable can meet it any more."""

    result: AcquisitionResult
    cycle: int
    state: int
    epoch: int
    frequency: int


class AcquisitionChannel:
    """State, epoch and acquisition counters of one channel.

    Which pilots get a retention buffer depends on the block's timing, so the caller says
    whether each acquisition pilot that started was granted one or skipped. The caller may
    also give the cycle in which an attempt ended and the cycle in which a disable was
    accepted, in either order, and an end in or after that acceptance then counts
    ACQ_ABORTED alone.
    """

    def __init__(self):
        self.enabled = False
        self.mode = 0
        self.state = STATE_HOST
        self.epoch = 0
        self.attempt = False
        self.frequency = None
        self.tallies = {k: 0 for k in (mm.ACQ_SKIPPED, mm.ACQ_SUCCESS, mm.ACQ_NO_PILOT, mm.ACQ_SPLIT, mm.ACQ_ABORTED)}
        self.results = []
        self.last_end = None
        self.cut_cycle = None

    @property
    def counters(self):
        return {index: min(mm.COUNTER_MAX, value) for index, value in self.tallies.items()}

    def count(self, index, step=1):
        self.tallies[index] += step

    def reset(self):
        """A reset of the block: the attempt is gone and every counter reads 0."""
        self.__init__()

    def apply(self, enable, mode, cycle=None):
        """A commit is applied (at once for a disable or an enable, else at a pilot start mark).
        For a disable, cycle is the cycle of its acceptance."""
        if not enable and cycle is not None:
            if self.attempt:
                self.cut_cycle = cycle
            elif self.last_end is not None and self.last_end.cycle >= cycle:
                self._undo_end()
        self.last_end = None
        if self.attempt:
            self.attempt = False
            self.count(mm.ACQ_ABORTED)
        was_auto = self.enabled and self.mode == 1
        if not enable:
            if mode != self.mode:
                self.epoch += 1
            self.enabled = False
            self.mode = mode
            self.state = STATE_HOST
            return
        if not self.enabled or mode != self.mode:
            self.epoch += 1
        self.enabled = True
        self.mode = mode
        if mode == 0:
            self.state = STATE_HOST
        elif not was_auto:
            self.state = STATE_ACQUIRING

    def pilot_started(self, granted):
        """An acquisition pilot's record job starts. Returns True when it begins an attempt."""
        if not self.enabled or self.mode != 1 or self.state != STATE_ACQUIRING or self.attempt:
            return False
        if not granted:
            self.count(mm.ACQ_SKIPPED)
            return False
        self.attempt = True
        self.last_end = None
        self.cut_cycle = None
        return True

    def finish(self, result, cycle=None):
        """The attempt in progress ends with result (an AcquisitionResult) in cycle, the cycle
        of its write-back or failure."""
        if not self.attempt and self.cut_cycle is not None and cycle is not None:
            cut, self.cut_cycle = self.cut_cycle, None
            if cycle >= cut:
                return
            # It ended before the disable, which then found no attempt
            self.count(mm.ACQ_ABORTED, -1)
            state = self.state
            self._end(result)
            self.state = state
            return
        if cycle is not None:
            self.last_end = AttemptEnd(result, cycle, self.state, self.epoch, self.frequency)
        self._end(result)

    def _end(self, result):
        self.attempt = False
        self.results.append(result)
        if result.outcome == SUCCESS:
            self.count(mm.ACQ_SUCCESS)
            self.state = STATE_TRACKING
            self.epoch += 1
            self.frequency = result.frequency
        elif result.outcome == SPLIT:
            self.count(mm.ACQ_SPLIT)
        else:
            self.count(mm.ACQ_NO_PILOT)

    def _undo_end(self):
        """The disable was accepted in or before the end's cycle, so the attempt counts
        ACQ_ABORTED and nothing of its end stands."""
        end = self.last_end
        self.results = [result for result in self.results if result is not end.result]
        outcome = {SUCCESS: mm.ACQ_SUCCESS, SPLIT: mm.ACQ_SPLIT}.get(end.result.outcome, mm.ACQ_NO_PILOT)
        self.count(outcome, -1)
        self.state = end.state
        self.epoch = end.epoch
        self.frequency = end.frequency
        self.attempt = True

    def abort(self):
        """Disable while an attempt runs, with no cycles known."""
        if self.attempt:
            self.attempt = False
            self.count(mm.ACQ_ABORTED)
