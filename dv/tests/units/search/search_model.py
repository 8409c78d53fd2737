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
def correlation(spectrum, positions, range_d, doubled):
    """C(d) for d = -QD-1 .. QD+1 with its allowed interval and bin multiset per shift."""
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

    span = q_factor * range_d + 1
    shifts = list(range(-span, span + 1))
    table = {}
    for shift in shifts:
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


def search(spectrum, positions, range_d, doubled, detect, split):
    """Every (outcome, shift) the specification allows for this buffer and setting."""
    q_factor = 2 if doubled else 1
    span = q_factor * range_d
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

    # Sums with the peak's multiset equal the peak exactly, so they move with it
    count = 2 * span + 1
    allowed = set()
    for shift in candidates:
        _, peak_lower, peak_upper, peak_key = table[shift]
        zero = _options(peak_upper == 0, peak_lower > 0)
        same = sum(1 for other in window if table[other][3] == peak_key)
        terms = [(256 * count - detect * same, peak_lower, peak_upper)]
        terms += [(-detect, table[other][1], table[other][2])
                  for other in window if table[other][3] != peak_key]
        least, largest = _linear_range(terms)
        weak = _options(largest < 0, least >= 0)
        no_pilot = {a or b for a, b in itertools.product(zero, weak)}
        if True in no_pilot:
            allowed.add((NO_PILOT, shift))
        if False not in no_pilot:
            continue
        sides = []
        for neighbor in (shift - 1, shift + 1):
            _, side_lower, side_upper, side_key = table[neighbor]
            if side_key == peak_key:
                terms = [(65536 - split, peak_lower, peak_upper)]
            else:
                terms = [(65536, side_lower, side_upper), (-split, peak_lower, peak_upper)]
            least, largest = _linear_range(terms)
            sides.append(_options(least > 0, largest <= 0))
        for lower_high, upper_high in itertools.product(*sides):
            if doubled:
                allowed.add((AMBIGUOUS if lower_high and upper_high else FOUND, shift))
            else:
                allowed.add((SPLIT if lower_high or upper_high else FOUND, shift))
    return allowed


def exact_result(spectrum, positions, range_d, doubled, detect, split):
    """The outcome with exact magnitudes, for reporting only."""
    q_factor = 2 if doubled else 1
    span = q_factor * range_d
    if not positions:
        return NO_PILOT, -span
    table = correlation(spectrum, positions, range_d, doubled)
    values = {shift: table[shift][0] for shift in range(-span - 1, span + 2)}
    best = max(range(-span, span + 1), key=lambda shift: (values[shift], -shift))
    total = sum(values[shift] for shift in range(-span, span + 1))
    peak = values[best]
    if peak == 0 or 256 * (2 * span + 1) * peak < detect * total:
        return NO_PILOT, best
    lower, upper = values[best - 1], values[best + 1]
    if doubled:
        both = 65536 * lower > split * peak and 65536 * upper > split * peak
        return (AMBIGUOUS if both else FOUND), best
    return (SPLIT if 65536 * max(lower, upper) > split * peak else FOUND), best
