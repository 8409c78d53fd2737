"""NumPy side of the acquisition testbenches, written from the interface specification."""

import re
from functools import lru_cache
from math import comb
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[4]

FRACTION_BITS = 17
BIN_BITS = 18
TAG_BITS = 4
TABLE_POINTS = 21
DELTA_LIMIT = 4.0

SEARCH_FOUND = 0
SEARCH_NO_PILOT = 1
SEARCH_SPLIT = 2
SEARCH_AMBIGUOUS = 3

KIND_ANALYSIS = 1


def read_fields(group):
    """Bit ranges (low, width) of the `define MCF_<group>_* fields in mcf_defs.vh."""
    fields = {}
    pattern = re.compile(rf"`define MCF_{group}_(\w+) (\d+)(?::(\d+))?\s*$")
    for line in (ROOT / "rtl" / "mcf_defs.vh").read_text().splitlines():
        match = pattern.match(line)
        if match and match.group(1) != "W":
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (low, high - low + 1)
    return fields


JOB_FIELDS = read_fields("JOB")
ACQ_FIELDS = read_fields("ACQ_CFG")


def pack(fields, **values):
    word = 0
    for name, value in values.items():
        low, width = fields[name.upper()]
        word |= (int(value) & ((1 << width) - 1)) << low
    return word


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def acquisition_config(pilots, reach, detect, split):
    """ACQ settings word: P, D, DETECT (8.8) and SPLIT (0.16)."""
    return pack(ACQ_FIELDS, pilots=pilots, range=reach, detect=detect, split=split)


def window_taps(order):
    """c_m for m = -M..M of the class-I window of order M."""
    scale = comb(2 * order, order)
    return {m: (-1) ** abs(m) * comb(2 * order, order - abs(m)) / scale
            for m in range(-order, order + 1)}


# Pilot symbols and the buffer image
def pilot_positions(rng, points, count, gap=2):
    """Pseudorandom distinct positions, at least gap carriers apart (gap - 1 null carriers)."""
    positions = []
    while len(positions) < count:
        candidate = int(rng.integers(0, points))
        if all(min(abs(candidate - p), points - abs(candidate - p)) >= gap for p in positions):
            positions.append(candidate)
    return positions


def pilot_symbol(rng, points, positions, offset, snr_db=None, amplitudes=None, fill=0.7):
    """Complex 16-bit samples of a pilot with tones at positions + offset spacings."""
    n = np.arange(points)
    if amplitudes is None:
        amplitudes = rng.uniform(0.5, 1.5, len(positions))
    phases = rng.uniform(0, 2 * np.pi, len(positions))
    signal = np.zeros(points, dtype=complex)
    for position, amplitude, phase in zip(positions, amplitudes, phases):
        signal += amplitude * np.exp(1j * (2 * np.pi * (position + offset) * n / points + phase))
    if snr_db is not None:
        power = np.mean(np.abs(signal) ** 2) / len(positions)
        sigma = np.sqrt(power / 10 ** (snr_db / 10) / 2)
        signal += sigma * (rng.standard_normal(points) + 1j * rng.standard_normal(points))
    peak = max(np.max(np.abs(signal.real)), np.max(np.abs(signal.imag)))
    signal *= fill * 32767 / peak
    return np.round(signal.real) + 1j * np.round(signal.imag)


def normalization_shift(samples):
    """s = 15 - msb(peak), limited to 0..15."""
    peak = int(max(np.max(np.abs(samples.real)), np.max(np.abs(samples.imag))))
    if peak == 0:
        return 15
    return max(0, min(15, 15 - (peak.bit_length() - 1)))


def pass_spectra(samples):
    """Q = 1 spectrum X(k) and the odd-pass spectrum of the 2N-point DFT, in normalized LSBs."""
    points = len(samples)
    scaled = samples * 2.0 ** normalization_shift(samples)
    n = np.arange(points)
    return np.fft.fft(scaled), np.fft.fft(scaled * np.exp(-1j * np.pi * n / points))


def to_bins(spectrum, rng=None, jitter=0):
    """Tagged bins (I, Q, tag), each the smallest tag that fits plus up to jitter more."""
    limit = 1 << (BIN_BITS - 1)
    bins = []
    for value in spectrum:
        tag = 0
        while tag < (1 << TAG_BITS) - 1 and (
                abs(np.round(value.real / 2 ** tag)) > limit - 1
                or abs(np.round(value.imag / 2 ** tag)) > limit - 1):
            tag += 1
        if rng is not None and jitter:
            tag = min((1 << TAG_BITS) - 1, tag + int(rng.integers(0, jitter + 1)))
        bins.append((int(np.round(value.real / 2 ** tag)), int(np.round(value.imag / 2 ** tag)), tag))
    return bins


def bin_value(entry):
    real, imag, tag = entry
    return complex(real, imag) * 2.0 ** tag


def bin_word(entry):
    real, imag, tag = entry
    mask = (1 << BIN_BITS) - 1
    return (tag << (2 * BIN_BITS)) | ((imag & mask) << BIN_BITS) | (real & mask)


def pair_words(bins):
    """Words of two adjacent bins, bin 2j in the low half."""
    return [bin_word(bins[2 * j]) | (bin_word(bins[2 * j + 1]) << 40) for j in range(len(bins) // 2)]


def grid_spectrum(even_bins, odd_bins, doubled):
    """X_Q from the stored bins: X at Q = 1, even and odd bins interleaved at Q = 2."""
    even = np.array([bin_value(entry) for entry in even_bins])
    if not doubled:
        return even
    odd = np.array([bin_value(entry) for entry in odd_bins])
    grid = np.empty(2 * len(even), dtype=complex)
    grid[0::2] = even
    grid[1::2] = odd
    return grid


# Fine-estimate gather
def windowed(grid, peak, order, q):
    """Y(k-1), Y(k), Y(k+1) with the class-I taps at spacing Q, indices modulo QN."""
    taps = window_taps(order)
    size = len(grid)
    return [sum(c * grid[(peak + side + q * m) % size] for m, c in taps.items()) for side in (-1, 0, 1)]


def involved_peak(grid, peak, order, q):
    """Largest bin magnitude that the triple at peak uses."""
    size = len(grid)
    return max(abs(grid[(peak + t) % size]) for t in range(-q * order - 1, q * order + 2))


# Coarse search
def coarse_search(grid, positions, q, reach, detect, split):
    """Outcome and d* of the coarse search on X_Q, rules taken in order."""
    size = len(grid)
    magnitude = np.abs(grid)
    edge = reach if q == 1 else 2 * reach + 1
    correlation = {d: sum(magnitude[(q * p + d) % size] for p in positions)
                   for d in range(-edge - 1, edge + 2)}
    inner = range(-edge, edge + 1)
    best = max(correlation[d] for d in inner)
    peak = min(d for d in inner if correlation[d] == best)
    if not positions or best == 0:
        return SEARCH_NO_PILOT, peak
    below, above = correlation[peak - 1], correlation[peak + 1]
    if q == 1 and 65536 * max(below, above) > split * best:
        return SEARCH_SPLIT, peak
    if 256 * len(inner) * best < detect * sum(correlation[d] for d in inner):
        return SEARCH_NO_PILOT, peak
    if q == 2 and 4 * below > 3 * best and 4 * above > 3 * best:
        return SEARCH_AMBIGUOUS, peak
    return SEARCH_FOUND, peak


# Fine estimate
def neighbor_ratio(u, order, q):
    if q == 1:
        return abs(u) / (1 - u) if order == 0 else (order + u) / (order + 1 - u)
    numerator = np.prod([4 * m * m - u * u for m in range(1, order + 1)]) if order else 1.0
    denominator = np.prod([(2 * m + 1 - u) * (2 * m - 1 + u) for m in range(1, order + 1)]) if order else 1.0
    if u == 0:
        return 2 / np.pi * numerator / denominator
    return abs(1 / np.tan(np.pi * u / 2)) * abs(u) * numerator / (abs(1 - u) * denominator)


@lru_cache(maxsize=None)
def inverse_table(order, q):
    """T_j, the delta where K (1 - r) / (1 + r) = j / 20, rounded to 17 fraction bits."""
    scale = (2 * order + 1) * q * q / 2
    table = []
    for j in range(TABLE_POINTS):
        if q == 1:
            value = 0.5 - j / 20
        else:
            low, high = -0.5, 0.5
            for _ in range(80):
                middle = (low + high) / 2
                r = neighbor_ratio(middle, order, q)
                if scale * (1 - r) / (1 + r) > j / 20:
                    low = middle
                else:
                    high = middle
            value = (low + high) / 2
        table.append(np.round(value * 2 ** FRACTION_BITS) / 2 ** FRACTION_BITS)
    return table


def inverse(t, table):
    j = min(int(np.floor(20 * t)), 19)
    fraction = 20 * t - j
    return table[j] + fraction * (table[j + 1] - table[j])


def fine_estimate(grid, positions, q, shift, order):
    """(empty, delta) of the fine estimate in Q-grid bins."""
    triples = [windowed(grid, q * p + shift, order, q) for p in positions]
    lower = np.array([abs(t[0]) for t in triples])
    peak = np.array([abs(t[1]) for t in triples])
    upper = np.array([abs(t[2]) for t in triples])
    weights = peak ** 2
    total = weights.sum()
    if total == 0:
        return True, 0.0
    if order == 1 and q == 2:
        sums = upper + lower
        ratios = np.where(sums > 0, 3 * (upper - lower) / np.where(sums > 0, sums, 1), 0.0)
        delta = float(np.sum(weights * ratios) / total)
    else:
        scale = (2 * order + 1) * q * q / 2
        table = inverse_table(order, q)

        def side(neighbor):
            sums = peak + neighbor
            t = np.where(sums > 0, scale * (peak - neighbor) / np.where(sums > 0, sums, 1), 1.0)
            return np.array([inverse(v, table) for v in np.clip(t, 0, 1)])

        delta_upper = float(np.sum(weights * side(upper)) / total)
        delta_lower = float(np.sum(weights * -side(lower)) / total)
        delta = delta_upper if delta_upper + delta_lower >= 0 else delta_lower
    return False, float(np.clip(delta, -DELTA_LIMIT, DELTA_LIMIT))


# Write-back
def offset_word(shift, delta_fixed, q, size_code):
    """F = (d* 2^17 + delta_f) << (7 - c - (Q - 1)), modulo 2^32."""
    return ((shift * (1 << FRACTION_BITS) + delta_fixed) << (7 - size_code - (q - 1))) & 0xFFFFFFFF


def word_fields(word, q, size_code):
    """d* x 2^17 + delta_f of a write-back word, sign taken from the 32-bit word."""
    return signed(word, 32) >> (7 - size_code - (q - 1))


def result_one(shift, q, delta_fixed):
    return ((delta_fixed >> 4) & 0xFFFF) << 16 | (q & 0xFF) << 8 | (shift & 0xFF)


def acquire(even_bins, odd_bins, positions, order, size_code, reach, detect, split):
    """Outcome of a whole attempt: ('found', q, d*, delta), ('no pilot', ...) or ('split', ...)."""
    grid = grid_spectrum(even_bins, None, False)
    outcome, shift = coarse_search(grid, positions, 1, reach, detect, split)
    q = 1
    if outcome == SEARCH_SPLIT:
        q = 2
        grid = grid_spectrum(even_bins, odd_bins, True)
        outcome, shift = coarse_search(grid, positions, 2, reach, detect, split)
    if outcome == SEARCH_NO_PILOT:
        return "no pilot", q, shift, None
    if outcome == SEARCH_AMBIGUOUS:
        return "split", q, shift, None
    empty, delta = fine_estimate(grid, positions, q, shift, order)
    if empty:
        return "no pilot", q, shift, None
    return "found", q, shift, delta
