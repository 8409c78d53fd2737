"""NumPy reference of the coarse search and the retention buffer layout of the odd pass.

The magnitudes are exact here. The block may err by less than 2^-16 of a
magnitude plus one LSB of its bin, and a result that hinges on a comparison
inside that band is not specified, so search() returns every (outcome, shift)
pair that some magnitudes inside the band would give. A clear case has one.
"""

import itertools

import numpy as np

FOUND = 0
NO_PILOT = 1
SPLIT = 2
AMBIGUOUS = 3
OUTCOME_NAMES = {FOUND: "FOUND", NO_PILOT: "NO_PILOT", SPLIT: "SPLIT", AMBIGUOUS: "AMBIGUOUS"}

WORDS = 2048
MANTISSA_W = 18
MANTISSA_MAX = (1 << (MANTISSA_W - 1)) - 1
MANTISSA_MIN = -(1 << (MANTISSA_W - 1))


# Bin and word packing
def pack_bin(i, q, tag):
    mask = (1 << MANTISSA_W) - 1
    return (int(tag) << 36) | ((int(q) & mask) << 18) | (int(i) & mask)


def pack_word(low, high):
    return low | (high << 40)


def buffer_words(spectrum, size, doubled, filler):
    """Word index -> 80-bit word for the spectrum part of a buffer.

    spectrum holds (I, Q, tag) arrays over the Q grid (length QN). Words
    outside the spectrum are filled from filler(), so a stray read shows.
    """
    n = 256 << size
    i_values, q_values, tags = spectrum
    words = {}
    if doubled:
        even = slice(0, 2 * n, 2)
        odd = slice(1, 2 * n, 2)
        halves = [(n // 2, i_values[even], q_values[even], tags[even]),
                  (0, i_values[odd], q_values[odd], tags[odd])]
    else:
        halves = [(n // 2, i_values, q_values, tags)]
        for word in range(n // 2):
            words[word] = filler()
    for base, i_half, q_half, tag_half in halves:
        for word in range(n // 2):
            low = pack_bin(i_half[2 * word], q_half[2 * word], tag_half[2 * word])
            high = pack_bin(i_half[2 * word + 1], q_half[2 * word + 1], tag_half[2 * word + 1])
            words[base + word] = pack_word(low, high)
    for word in range(n, min(n + 64, WORDS)):
        words[word] = filler()
    return words


# Coarse search
def peak_span(range_d, doubled):
    """Largest |d*|: D at Q = 1 and 2D + 1 at Q = 2."""
    return 2 * range_d + 1 if doubled else range_d


def correlation(spectrum, positions, range_d, doubled):
    """C(d) for d = -QD-Q .. QD+Q with its allowed interval and bin multiset per shift."""
    q_factor = 2 if doubled else 1
    i_values, q_values, tags = spectrum
    grid = len(i_values)
    magnitude = np.hypot(i_values.astype(np.float64), q_values.astype(np.float64))
    lsb = np.ldexp(1.0, tags.astype(np.int64))
    exact = magnitude * lsb

    # Allowed values are multiples of the bin's LSB strictly inside the band
    steps = magnitude * 2.0 ** -16 + 1.0
    low = np.maximum(np.floor(magnitude - steps) + 1.0, 0.0)
    high = np.ceil(magnitude + steps) - 1.0
    scale = [1 << int(tag) for tag in tags]

    span = peak_span(range_d, doubled) + 1
    table = {}
    for shift in range(-span, span + 1):
        bins = [(q_factor * position + shift) % grid for position in positions]
        value = float(sum(exact[b] for b in bins))
        lower = sum(int(low[b]) * scale[b] for b in bins)
        upper = sum(int(high[b]) * scale[b] for b in bins)
        key = tuple(sorted((int(i_values[b]), int(q_values[b]), int(tags[b])) for b in bins))
        table[shift] = (value, lower, upper, key)
    return table


def _options(always, never):
    if always:
        return {True}
    if never:
        return {False}
    return {True, False}


def _linear_range(terms):
    """Least and largest value of sum(coefficient x) over x in [lower, upper] for each term."""
    least = sum(c * (lower if c >= 0 else upper) for c, lower, upper in terms)
    largest = sum(c * (upper if c >= 0 else lower) for c, lower, upper in terms)
    return least, largest


def _side_options(table, peak_key, peak_lower, peak_upper, shift, side_weight, peak_weight):
    """Whether side_weight C(neighbor) > peak_weight C(d*) holds, for each neighbor of d*."""
    sides = []
    for neighbor in (shift - 1, shift + 1):
        _, side_lower, side_upper, side_key = table[neighbor]
        if side_key == peak_key:
            terms = [(side_weight - peak_weight, peak_lower, peak_upper)]
        else:
            terms = [(side_weight, side_lower, side_upper), (-peak_weight, peak_lower, peak_upper)]
        least, largest = _linear_range(terms)
        sides.append(_options(least > 0, largest <= 0))
    return sides


def search(spectrum, positions, range_d, doubled, detect, split):
    """Every (outcome, shift) the specification allows for this buffer and setting."""
    span = peak_span(range_d, doubled)
    if not positions:
        return {(NO_PILOT, -span)}
    table = correlation(spectrum, positions, range_d, doubled)
    window = list(range(-span, span + 1))

    # Peak candidates. Equal bin multisets give equal sums in any design,
    # so the lower shift of such a pair always wins.
    candidates = []
    for shift in window:
        _, lower, upper, key = table[shift]
        possible = True
        for other in window:
            if other == shift:
                continue
            _, other_lower, other_upper, other_key = table[other]
            if other_key == key:
                if other < shift:
                    possible = False
            elif other < shift and upper <= other_lower:
                possible = False
            elif other > shift and upper < other_lower:
                possible = False
        if possible:
            candidates.append(shift)

    # Rules in order. Sums with the peak's multiset equal the peak exactly,
    # so they move with it.
    count = len(window)
    allowed = set()
    for shift in candidates:
        _, peak_lower, peak_upper, peak_key = table[shift]
        zero = _options(peak_upper == 0, peak_lower > 0)
        if True in zero:
            allowed.add((NO_PILOT, shift))
        if False not in zero:
            continue

        if not doubled:
            sides = _side_options(table, peak_key, peak_lower, peak_upper, shift, 65536, split)
            split_found = {a or b for a, b in itertools.product(*sides)}
            if True in split_found:
                allowed.add((SPLIT, shift))
            if False not in split_found:
                continue

        same = sum(1 for other in window if table[other][3] == peak_key)
        terms = [(256 * count - detect * same, peak_lower, peak_upper)]
        terms += [(-detect, table[other][1], table[other][2])
                  for other in window if table[other][3] != peak_key]
        least, largest = _linear_range(terms)
        weak = _options(largest < 0, least >= 0)
        if True in weak:
            allowed.add((NO_PILOT, shift))
        if False not in weak:
            continue

        if doubled:
            sides = _side_options(table, peak_key, peak_lower, peak_upper, shift, 4, 3)
            for both in {a and b for a, b in itertools.product(*sides)}:
                allowed.add((AMBIGUOUS if both else FOUND, shift))
        else:
            allowed.add((FOUND, shift))
    return allowed


def exact_values(spectrum, positions, range_d, doubled):
    """C(d) with exact magnitudes over -QD-Q .. QD+Q."""
    table = correlation(spectrum, positions, range_d, doubled)
    return {shift: entry[0] for shift, entry in table.items()}


def peak_to_mean(spectrum, positions, range_d, doubled):
    """n C(d*) / S with exact magnitudes, the figure that DETECT / 256 is held against."""
    span = peak_span(range_d, doubled)
    values = exact_values(spectrum, positions, range_d, doubled)
    window = range(-span, span + 1)
    total = sum(values[shift] for shift in window)
    return len(window) * max(values[shift] for shift in window) / total


def exact_result(spectrum, positions, range_d, doubled, detect, split):
    """The outcome with exact magnitudes, for reporting only."""
    span = peak_span(range_d, doubled)
    if not positions:
        return NO_PILOT, -span
    values = exact_values(spectrum, positions, range_d, doubled)
    window = range(-span, span + 1)
    best = max(window, key=lambda shift: (values[shift], -shift))
    total = sum(values[shift] for shift in window)
    peak = values[best]
    lower, upper = values[best - 1], values[best + 1]
    if peak == 0:
        return NO_PILOT, best
    if not doubled and 65536 * max(lower, upper) > split * peak:
        return SPLIT, best
    if 256 * len(window) * peak < detect * total:
        return NO_PILOT, best
    if doubled and 4 * lower > 3 * peak and 4 * upper > 3 * peak:
        return AMBIGUOUS, best
    return FOUND, best
