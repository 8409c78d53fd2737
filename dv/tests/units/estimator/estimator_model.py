"""Fine estimate in double precision, written from doc/interface.rst, and windowed-tone triples."""

import math
from dataclasses import dataclass, field

import numpy as np

GRID_STEPS = 20
TABLE_FRACTION = 17
DELTA_FRACTION = 17
EST_W = 24
EXP_W = 8
MANTISSA_MAX = (1 << (EST_W - 1)) - 1
MANTISSA_MIN = -(1 << (EST_W - 1))
EXPONENT_MAX = (1 << (EXP_W - 1)) - 1
EXPONENT_MIN = -(1 << (EXP_W - 1))

# Error budget of the hardware, in Q-grid bins.
# A magnitude is within 2^-18 of its value relative to itself: ten CORDIC
# rotations leave at most 1 - cos(atan(2^-9)) = 1.9e-6, and the rounding to
# 2^-2 of an input LSB is far below that once a triple is normalized.
MAGNITUDE_ERROR = 2.0 ** -18
# t moves by at most K times the relative magnitude error, and the inverse
# tables have a slope of at most 1.17 per unit of t.
TABLE_SLOPE = 1.2
# Divider floors (2^-18), interpolation product, final division and the
# rounding of delta to 17 fraction bits.
QUANTUM = 4 * 2.0 ** -18
# Weights keep 18 significant bits, which moves delta by 2^-16 of the spread
# of the pilot estimates around it at most.
WEIGHT_ERROR = 2.0 ** -16


@dataclass
class Triple:
    lower: complex
    peak: complex
    upper: complex
    exponent: int


@dataclass
class Estimate:
    delta: float
    empty: bool
    above: bool
    above_certain: bool
    peak_max: int
    alternative: float
    tolerance: float
    plus: float = 0.0
    minus: float = 0.0
    sides: list = field(default_factory=list)


# Window and tables

def class_one_weights(order):
    return [1.0] + [2.0 * math.comb(2 * order, order - m) / math.comb(2 * order, order)
                    for m in range(1, order + 1)]


def window(size, order):
    n = np.arange(size)
    weights = class_one_weights(order)
    return sum((-1) ** m * weights[m] * np.cos(2 * np.pi * m * n / size)
               for m in range(order + 1))


def scale_factor(order, q):
    return (2 * order + 1) * q * q / 2.0


def neighbor_ratio(order, q, u):
    """r(delta) of a tone for the upper neighbor, as the specification gives it."""
    if q == 1:
        if order == 0:
            return abs(u) / (1.0 - u)
        return (order + u) / (order + 1.0 - u)
    numerator = 1.0
    denominator = abs(1.0 - u)
    for m in range(1, order + 1):
        numerator *= 4 * m * m - u * u
        denominator *= (2 * m + 1 - u) * (2 * m - 1 + u)
    if u == 0.0:
        return 2.0 / math.pi * numerator / denominator
    return abs(1.0 / math.tan(math.pi * u / 2.0)) * abs(u) * numerator / denominator


def table_points(order, q):
    """T_j for j = 0..20: the offset with K (1 - r) / (1 + r) = j / 20, to 17 fraction bits."""
    scale = scale_factor(order, q)
    points = []
    for point in range(GRID_STEPS + 1):
        target = point / GRID_STEPS
        if q == 1:
            value = 0.5 - target
        else:
            low, high = -0.5, 0.5
            for _ in range(80):
                middle = 0.5 * (low + high)
                ratio = neighbor_ratio(order, q, middle)
                if scale * (1.0 - ratio) / (1.0 + ratio) > target:
                    low = middle
                else:
                    high = middle
            value = 0.5 * (low + high)
        points.append(math.floor(value * 2 ** TABLE_FRACTION + 0.5) / 2 ** TABLE_FRACTION)
    return np.array(points)


TABLES = {(order, q): table_points(order, q) for order in range(5) for q in (1, 2)}


def inverse(order, q, t):
    t = min(max(t, 0.0), 1.0)
    point = min(int(math.floor(GRID_STEPS * t)), GRID_STEPS - 1)
    fraction = GRID_STEPS * t - point
    table = TABLES[(order, q)]
    return table[point] + fraction * (table[point + 1] - table[point])


# Estimate

def magnitudes(triples):
    lower = np.array([abs(t.lower) * 2.0 ** t.exponent for t in triples])
    peak = np.array([abs(t.peak) * 2.0 ** t.exponent for t in triples])
    upper = np.array([abs(t.upper) * 2.0 ** t.exponent for t in triples])
    return lower, peak, upper


def neighbor_above(triples):
    """(flag, certain): the flag is certain when no pilot sits within the magnitude error."""
    above = False
    near = False
    for t in triples:
        scale = max(abs(t.lower.real), abs(t.lower.imag), abs(t.peak.real), abs(t.peak.imag),
                    abs(t.upper.real), abs(t.upper.imag), 1.0)
        for neighbor in (abs(t.upper), abs(t.lower)):
            margin = 4 * MAGNITUDE_ERROR * max(neighbor, abs(t.peak)) + 2.0 ** -20 * scale
            if neighbor - abs(t.peak) > margin:
                above = True
            elif abs(neighbor - abs(t.peak)) <= margin:
                near = True
    return above, above or not near


def estimate(triples, order, doubled):
    q = 2 if doubled else 1
    lower, peak, upper = magnitudes(triples)
    weights = peak ** 2
    total = weights.sum()
    above, certain = neighbor_above(triples)
    peak_max = max(abs(t.peak) for t in triples)
    if total == 0.0:
        return Estimate(0.0, True, above, certain, peak_max, 0.0, 0.0)
    live = weights > 0.0

    if doubled and order == 1:
        spread_total = upper + lower
        sides = np.where(spread_total > 0.0,
                         3.0 * (upper - lower) / np.where(spread_total > 0.0, spread_total, 1.0),
                         0.0)
        delta = float((weights * sides).sum() / total)
        spread = float(np.max(np.abs(sides[live] - delta)))
        tolerance = TABLE_SLOPE * 3.0 * MAGNITUDE_ERROR + QUANTUM + WEIGHT_ERROR * spread
        return Estimate(delta, False, above, certain, peak_max, delta, tolerance, delta, delta,
                        list(sides))

    scale = scale_factor(order, q)
    plus_sides = []
    minus_sides = []
    for a, u, l in zip(peak, upper, lower):
        t_plus = 1.0 if a + u == 0.0 else scale * (a - u) / (a + u)
        t_minus = 1.0 if a + l == 0.0 else scale * (a - l) / (a + l)
        plus_sides.append(inverse(order, q, t_plus))
        minus_sides.append(-inverse(order, q, t_minus))
    plus_sides = np.array(plus_sides)
    minus_sides = np.array(minus_sides)
    plus = float((weights * plus_sides).sum() / total)
    minus = float((weights * minus_sides).sum() / total)
    delta, alternative = (plus, minus) if plus + minus >= 0.0 else (minus, plus)
    chosen = plus_sides if delta == plus else minus_sides
    spread = float(np.max(np.abs(chosen[live] - delta)))
    tolerance = TABLE_SLOPE * scale * MAGNITUDE_ERROR + QUANTUM + WEIGHT_ERROR * spread
    # The side choice is free when the two sides nearly cancel
    if abs(plus + minus) > 2.0 * tolerance:
        alternative = delta
    return Estimate(delta, False, above, certain, peak_max, alternative, tolerance, plus, minus,
                    list(chosen))


# Windowed-tone triples

def quantize(values, exponent):
    scaled = np.round(np.asarray(values) / 2.0 ** exponent)
    real = np.clip(scaled.real, MANTISSA_MIN, MANTISSA_MAX)
    imag = np.clip(scaled.imag, MANTISSA_MIN, MANTISSA_MAX)
    return [complex(int(r), int(i)) for r, i in zip(real, imag)]


def fitting_exponent(values):
    largest = max(max(abs(v.real), abs(v.imag)) for v in values)
    if largest == 0.0:
        return 0
    return int(math.ceil(math.log2(largest / MANTISSA_MAX)))


def tone_triples(rng, size, q, order, pilots, snr_db=30.0, offset=None, shift=None,
                 amplitudes=None, coarse=0, common=False, extra_bits=0, scale_bits=0):
    """Triples around the pilots of a windowed multi-tone at one offset.

    The tones sit at Q-grid positions q p_i + shift + offset, the symbol is
    windowed, zero-padded to q N and transformed, and each triple is taken
    around q p_i + shift. Each triple gets the exponent that fits its largest
    component, raised by up to extra_bits to leave short mantissas, and all of
    them move by scale_bits. With common set, every triple takes the largest.
    """
    shift = int(rng.integers(-3, 4)) if shift is None else shift
    offset = float(rng.uniform(-0.5, 0.5)) if offset is None else offset
    if amplitudes is None:
        amplitudes = rng.uniform(0.25, 1.5, pilots)
    margin = 2 * order + 6
    positions = rng.choice(np.arange(margin, size - margin), pilots, replace=False)
    frequencies = positions + (shift + offset) / q
    n = np.arange(size)
    phases = rng.uniform(0.0, 2.0 * np.pi, pilots)
    signal = np.zeros(size, complex)
    for amplitude, frequency, phase in zip(amplitudes, frequencies, phases):
        signal += amplitude * np.exp(1j * (2.0 * np.pi * frequency * n / size + phase))
    if snr_db is not None:
        power = np.mean(np.asarray(amplitudes) ** 2) * size / 10.0 ** (snr_db / 10.0)
        signal += np.sqrt(power / 2.0) * (rng.normal(size=size) + 1j * rng.normal(size=size))
    windowed = np.concatenate([window(size, order) * signal, np.zeros((q - 1) * size)])
    spectrum = np.fft.fft(windowed) * 2.0 ** scale_bits
    bins = []
    for position in positions:
        peak = (q * position + shift) % (q * size)
        bins.append([spectrum[(peak - 1) % (q * size)], spectrum[peak],
                     spectrum[(peak + 1) % (q * size)]])
    exponents = [fitting_exponent(values) + int(rng.integers(0, extra_bits + 1)) for values in bins]
    if common:
        exponents = [max(exponents)] * len(exponents)
    triples = []
    for values, exponent in zip(bins, exponents):
        exponent = min(max(exponent, EXPONENT_MIN), EXPONENT_MAX)
        lower, peak, upper = quantize(values, exponent)
        triples.append(Triple(lower, peak, upper, exponent))
    return triples, offset
