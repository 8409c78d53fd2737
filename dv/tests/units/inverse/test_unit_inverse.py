"""Acquisition formulas of doc/acquisition.rst against direct DFTs, and the inverse table ROM."""

import importlib.util
import math
import re
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[4]
ROM = ROOT / "rtl" / "mcf_inverse_table.v"
ORDERS = range(5)
GRID_STEPS = 20
VALUE_FRACTION = 17

# Largest table error allowed over the domain, in Q-grid bins, with the
# quantization of the stored points included
TABLE_ERROR = {
    (1, 0): 1e-5, (1, 1): 1e-5, (1, 2): 1e-5, (1, 3): 1e-5, (1, 4): 1e-5,
    (2, 0): 2.0e-4, (2, 1): 5e-5, (2, 2): 2.2e-5, (2, 3): 1.4e-5, (2, 4): 1e-5,
}


def load_generator():
    spec = importlib.util.spec_from_file_location(
        "gen_inverse_table", ROOT / "scripts" / "gen_inverse_table.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# Window and direct DFTs

def class_one_weights(order):
    return [1.0] + [2.0 * math.comb(2 * order, order - m) / math.comb(2 * order, order)
                    for m in range(1, order + 1)]


def window(size, order):
    n = np.arange(size)
    a = class_one_weights(order)
    return sum((-1) ** m * a[m] * np.cos(2 * np.pi * m * n / size) for m in range(order + 1))


def windowed_spectrum(size, order, q, offset):
    """QN-point DFT of the zero-padded, windowed tone at offset spacings."""
    n = np.arange(size)
    tone = np.exp(2j * np.pi * offset * n / size)
    padded = np.concatenate([window(size, order) * tone, np.zeros((q - 1) * size)])
    return np.fft.fft(padded)


def taps(order):
    a = class_one_weights(order)
    return {m: (1.0 if m == 0 else (-1) ** abs(m) * a[abs(m)] / 2.0)
            for m in range(-order, order + 1)}


# Formulas as written in the document

def magnitude(order, u):
    """|W(u)| / N, product form, u in spacings and not an integer."""
    u = np.asarray(u, float)
    product = np.ones_like(u)
    for m in range(1, order + 1):
        product = product * (m * m - u * u)
    return np.abs(np.sin(np.pi * u)) * math.factorial(order) ** 2 / np.abs(np.pi * u * product)


def ratio_single(order, delta):
    if order == 0:
        return np.abs(delta) / (1.0 - delta)
    return (order + delta) / (order + 1.0 - delta)


def ratio_double(order, delta):
    # |delta cot(pi delta / 2)| written through sinc so that delta = 0 is defined
    delta = np.asarray(delta, float)
    numerator = np.abs(np.cos(np.pi * delta / 2)) * 2.0 / (np.pi * np.abs(np.sinc(delta / 2)))
    denominator = np.abs(1.0 - delta)
    for m in range(1, order + 1):
        numerator = numerator * (4 * m * m - delta * delta)
        denominator = denominator * (2 * m + 1 - delta) * (2 * m - 1 + delta)
    return numerator / denominator


def ratio(order, q, delta):
    return ratio_single(order, delta) if q == 1 else ratio_double(order, delta)


def table_variable(order, q, r):
    return (2 * order + 1) * q * q / 2.0 * (1.0 - r) / (1.0 + r)


def model_inverse(order, q, t):
    """Offset for table variable t, by bisection on the document's ratio."""
    if q == 1:
        return 0.5 - t
    low, high = -0.5, 0.5
    for _ in range(60):
        middle = 0.5 * (low + high)
        if table_variable(order, q, ratio(order, q, np.array(middle))) > t:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


# ROM parsing and interpolation

def rom_tables():
    pattern = re.compile(r"9'b([01])_([01]{3})_([01]{5}): value_next = (-?)18'sd(\d+);")
    tables = {}
    for doubled, order, point, sign, value in pattern.findall(ROM.read_text()):
        key = (int(doubled) + 1, int(order, 2))
        tables.setdefault(key, {})[int(point, 2)] = (-1 if sign else 1) * int(value)
    return {key: np.array([points[j] for j in range(GRID_STEPS + 1)]) / 2.0 ** VALUE_FRACTION
            for key, points in tables.items()}


TABLES = rom_tables()


def interpolate(order, q, t):
    t = np.clip(t, 0.0, 1.0)
    return np.interp(t, np.arange(GRID_STEPS + 1) / GRID_STEPS, TABLES[(q, order)])


def side_estimates(order, q, peak, upper, lower):
    """Per-pilot upper and lower side offsets from magnitudes."""
    upper_t = table_variable(order, q, upper / peak)
    lower_t = table_variable(order, q, lower / peak)
    return interpolate(order, q, upper_t), -interpolate(order, q, lower_t)


def offsets(q, low=-0.5, high=0.5, count=101):
    # Irrational shift keeps the grid off the integer bins where the product form is 0/0
    grid = np.linspace(low, high, count) + 1e-3 * math.sqrt(2)
    return grid[(grid > -0.5) & (grid < 0.5)]


# ROM against generator

def test_rom_matches_generator():
    generator = load_generator()
    expected = {}
    for order, q, point, value in generator.tables():
        expected.setdefault((q, order), [0] * (GRID_STEPS + 1))[point] = value
    assert sorted(TABLES) == sorted(expected)
    for key, values in expected.items():
        assert np.array_equal(TABLES[key] * 2.0 ** VALUE_FRACTION, np.array(values)), key


def test_rom_is_current_render():
    assert load_generator().render() == ROM.read_text()


# Spectrum and ratios

@pytest.mark.parametrize("size", [256, 2048])
@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_magnitude_against_dft(size, q, order):
    peak = 40 * q
    worst = 0.0
    for delta in offsets(q):
        spectrum = np.abs(windowed_spectrum(size, order, q, (peak + delta) / q)) / size
        for side in (-1, 0, 1):
            predicted = magnitude(order, (delta - side) / q)
            worst = max(worst, abs(spectrum[peak + side] - predicted))
    assert worst < (2e-5 if size == 256 else 5e-7)


@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_ratio_against_dft(q, order):
    size = 256
    peak = 40 * q
    worst = 0.0
    for delta in offsets(q):
        spectrum = np.abs(windowed_spectrum(size, order, q, (peak + delta) / q))
        worst = max(worst, abs(spectrum[peak + 1] / spectrum[peak] - ratio(order, q, delta)))
        # The lower side is the mirror image
        worst = max(worst, abs(spectrum[peak - 1] / spectrum[peak] - ratio(order, q, -delta)))
    assert worst < 5e-5


@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_table_variable_domain(q, order):
    if order == 0 and q == 1:
        delta = np.linspace(0.0, 0.5, 501)
        t = table_variable(order, q, ratio(order, q, delta))
        assert np.all(np.diff(t) < 0)
        assert t[0] == pytest.approx(0.5) and t[-1] == pytest.approx(0.0, abs=1e-12)
        return
    delta = np.linspace(-0.5, 0.5, 1001)
    delta = delta[np.abs(delta) > 1e-9]
    t = table_variable(order, q, ratio(order, q, delta))
    assert np.all(np.diff(t) < 0)
    assert t[0] == pytest.approx(1.0, abs=1e-9)
    assert t[-1] == pytest.approx(0.0, abs=1e-9)


def test_split_ratio_closed_forms():
    # Ends of the Q = 2 domain, r(-1/2) = (4M + 1) / (4M + 3)
    for order in ORDERS:
        assert ratio_double(order, np.array(-0.5)) == pytest.approx((4 * order + 1) / (4 * order + 3))
        if order:
            assert ratio_single(order, -0.5) == pytest.approx((2 * order - 1) / (2 * order + 3))


# Inverse function

@pytest.mark.parametrize("order", ORDERS)
def test_single_size_closed_form_against_dft(order):
    size = 256
    low = 0.0 if order == 0 else -0.5
    for delta in offsets(1, low):
        spectrum = np.abs(windowed_spectrum(size, order, 1, 40 + delta))
        t = table_variable(order, 1, spectrum[41] / spectrum[40])
        assert abs((0.5 - t) - delta) < 2e-5


def test_hanning_double_size_closed_form_against_dft():
    size = 256
    for order in ORDERS:
        for delta in offsets(2):
            spectrum = np.abs(windowed_spectrum(size, order, 2, (80 + delta) / 2))
            upper, lower = spectrum[81], spectrum[79]
            estimate = (2 * order + 1) * (upper - lower) / (upper + lower)
            assert abs(estimate - delta) < 2e-5, (order, delta)


@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_table_interpolation_error(q, order):
    t = np.linspace(0.0, 0.5 if (order == 0 and q == 1) else 1.0, 2001)
    exact = np.array([model_inverse(order, q, x) for x in t])
    error = np.max(np.abs(interpolate(order, q, t) - exact))
    print(f"order {order} Q {q}: largest table error {error:.2e} bins")
    assert error < TABLE_ERROR[(q, order)]


@pytest.mark.parametrize("order", [1, 2, 3, 4])
def test_table_variable_beats_ratio_grid(order):
    # The same 21 points spaced evenly in r instead of t
    delta = np.linspace(-0.5, 0.5, 2001)
    r = ratio(order, 2, delta)
    grid = np.linspace(r.min(), 1.0, GRID_STEPS + 1)
    points = np.interp(grid, r, delta)
    ratio_error = np.max(np.abs(np.interp(r, grid, points) - delta))
    table_error = np.max(np.abs(interpolate(order, 2, table_variable(order, 2, r)) - delta))
    print(f"order {order} Q 2: r grid {ratio_error:.2e}, t grid {table_error:.2e}")
    assert table_error < 0.7 * ratio_error


@pytest.mark.parametrize("size", [256, 2048])
@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_inverse_through_table_against_dft(size, q, order):
    peak = 40 * q
    worst = 0.0
    low = 0.0 if (order == 0 and q == 1) else -0.5
    for delta in offsets(q, low):
        spectrum = np.abs(windowed_spectrum(size, order, q, (peak + delta) / q))
        plus, minus = side_estimates(order, q, spectrum[peak], spectrum[peak + 1], spectrum[peak - 1])
        worst = max(worst, abs(plus - delta))
        if order or q == 2:
            worst = max(worst, abs(minus - delta))
    assert worst < TABLE_ERROR[(q, order)] + 1e-5


# Windowed spectrum by cyclic shifts and the doubled-size DFT in two halves

@pytest.mark.parametrize("q", [1, 2])
@pytest.mark.parametrize("order", ORDERS)
def test_cyclic_shift_identity(q, order):
    rng = np.random.default_rng(7 + order)
    size = 256
    x = rng.standard_normal(size) + 1j * rng.standard_normal(size)
    plain = np.fft.fft(np.concatenate([x, np.zeros((q - 1) * size)]))
    built = sum(c * np.roll(plain, -q * m) for m, c in taps(order).items())
    direct = np.fft.fft(np.concatenate([x * window(size, order), np.zeros((q - 1) * size)]))
    assert np.max(np.abs(built - direct)) < 1e-9 * np.max(np.abs(direct))


def test_odd_half_pass():
    rng = np.random.default_rng(3)
    size = 512
    x = rng.standard_normal(size) + 1j * rng.standard_normal(size)
    doubled = np.fft.fft(np.concatenate([x, np.zeros(size)]))
    odd = np.fft.fft(x * np.exp(-1j * np.pi * np.arange(size) / size))
    assert np.allclose(doubled[0::2], np.fft.fft(x))
    assert np.allclose(doubled[1::2], odd)


# Coarse search

PATTERN = np.array([7, 19, 26, 44, 53, 71, 80, 98, 111, 123, 140, 152, 170, 189, 197, 214, 229])


def coarse_metric(magnitudes, positions, q, reach):
    """Metric over the range plus one shift each side for the split test."""
    size = magnitudes.size
    shifts = np.arange(-q * reach - 1, q * reach + 2)
    return shifts, np.array([np.sum(magnitudes[(q * positions + d) % size]) for d in shifts])


def coarse_peak(metric):
    return 1 + int(np.argmax(metric[1:-1]))


def pilot_symbol(size, positions, offset, rng, snr_db=None, amplitudes=None):
    n = np.arange(size)
    if amplitudes is None:
        amplitudes = np.ones(positions.size)
    phases = np.exp(2j * np.pi * rng.random(positions.size))
    x = np.zeros(size, complex)
    for position, amplitude, phase in zip(positions, amplitudes, phases):
        x += amplitude * phase * np.exp(2j * np.pi * (position + offset) * n / size)
    if snr_db is not None:
        # Per-pilot SNR in the unwindowed bin, |A|^2 N^2 / (sigma^2 N)
        sigma = math.sqrt(np.mean(amplitudes ** 2) * size / 10 ** (snr_db / 10))
        x += sigma / math.sqrt(2) * (rng.standard_normal(size) + 1j * rng.standard_normal(size))
    return x


def test_coarse_search_and_split():
    size, reach, split = 256, 12, 0.6
    rng = np.random.default_rng(11)
    boundary = split / (1 + split)
    for offset in np.concatenate([np.linspace(-reach, reach, 97), [reach - 0.3, -reach + 0.3]]):
        x = pilot_symbol(size, PATTERN, offset, rng)
        shifts, metric = coarse_metric(np.abs(np.fft.fft(x)), PATTERN, 1, reach)
        best = coarse_peak(metric)
        d = shifts[best]
        delta = offset - d
        assert abs(delta) <= 0.5 + 1e-9
        neighbor = max(metric[best - 1], metric[best + 1])
        predicted = abs(delta) / (1 - abs(delta))
        # Leakage of the other pilots through rectangular side lobes
        assert abs(neighbor / metric[best] - predicted) < 0.08
        if abs(abs(delta) - boundary) > 0.05:
            assert (neighbor > split * metric[best]) == (abs(delta) > boundary)
        doubled = np.abs(np.fft.fft(np.concatenate([x, np.zeros(size)])))
        shifts2, metric2 = coarse_metric(doubled, PATTERN, 2, reach)
        d2 = shifts2[coarse_peak(metric2)]
        assert abs(2 * offset - d2) <= 0.5 + 1e-9


# Combining weights and side selection

def estimate(x, positions, order, q, d, weights_kind):
    size = x.size
    spectrum = np.abs(windowed_spectrum_of(x, order, q))
    bins = q * positions + d
    peak, upper, lower = spectrum[bins % (q * size)], spectrum[(bins + 1) % (q * size)], spectrum[
        (bins - 1) % (q * size)]
    if weights_kind == "squared":
        weights = peak ** 2 / np.sum(peak ** 2)
    else:
        weights = np.full(peak.size, 1.0 / peak.size)
    plus, minus = side_estimates(order, q, peak, upper, lower)
    plus, minus = np.sum(weights * plus), np.sum(weights * minus)
    both = np.sum(weights * (2 * order + 1) * (upper - lower) / (upper + lower))
    return plus if plus + minus >= 0 else minus, plus, minus, both


def windowed_spectrum_of(x, order, q):
    size = x.size
    return np.fft.fft(np.concatenate([x * window(size, order), np.zeros((q - 1) * size)]))


@pytest.mark.parametrize("order,q", [(1, 1), (1, 2), (0, 2), (3, 1)])
def test_weights_and_selection(order, q):
    rng = np.random.default_rng(100 + 10 * order + q)
    size, trials = 256, 600
    positions = PATTERN[:8]
    errors = {"squared": [], "equal": [], "plus": [], "minus": []}
    if q == 2:
        errors["both"] = []
    predicted = []
    for _ in range(trials):
        amplitudes = rng.uniform(0.25, 1.5, positions.size)
        offset = 3 + rng.uniform(-0.5, 0.5) / q
        x = pilot_symbol(size, positions, offset, rng, snr_db=30, amplitudes=amplitudes)
        d = int(round(q * offset))
        truth = q * offset - d
        chosen, plus, minus, both = estimate(x, positions, order, q, d, "squared")
        if q == 2:
            errors["both"].append(both - truth)
        errors["squared"].append(chosen - truth)
        errors["plus"].append(plus - truth)
        errors["minus"].append(minus - truth)
        errors["equal"].append(estimate(x, positions, order, q, d, "equal")[0] - truth)
        predicted.append((1.0 / np.sum(amplitudes ** 2),
                          np.sum(amplitudes ** -2.0) / positions.size ** 2))
    rms = {key: math.sqrt(np.mean(np.square(value))) for key, value in errors.items()}
    print(f"order {order} Q {q}: RMS error " + ", ".join(f"{k} {v:.4f}" for k, v in rms.items()))
    assert rms["squared"] < 0.85 * rms["equal"]
    assert rms["squared"] < min(rms["plus"], rms["minus"])
    # Variance ratio predicted from per-pilot variance proportional to 1 / |H|^2.
    # The rectangular window leaks between pilots, which the prediction leaves out.
    if order == 0:
        return
    measured = rms["squared"] ** 2 / rms["equal"] ** 2
    weighted, equal = np.mean(predicted, axis=0)
    print(f"variance ratio measured {measured:.3f} predicted {weighted / equal:.3f}")
    assert 0.75 < measured / (weighted / equal) < 1.33


# Final offset and NCO word

@pytest.mark.parametrize("size_code", [0, 3])
@pytest.mark.parametrize("q", [1, 2])
def test_nco_word(size_code, q):
    size = 256 << size_code
    rng = np.random.default_rng(5 + size_code + q)
    order = 1
    positions = PATTERN[PATTERN < size // 2] * (size // 256)
    for offset in (-7.3, -0.26, 0.49 / q, 5.17):
        x = pilot_symbol(size, positions, offset, rng)
        d = int(round(q * offset))
        chosen = estimate(x, positions, order, q, d, "squared")[0]
        spacings = (d + chosen) / q
        assert abs(spacings - offset) < 2e-4
        # Word from the 17-fraction-bit offset by shifts only
        fixed = d * (1 << VALUE_FRACTION) + int(round(chosen * (1 << VALUE_FRACTION)))
        shift = 24 - size_code - VALUE_FRACTION - (q - 1)
        word = (fixed << shift) % (1 << 32)
        stored = fixed / 2.0 ** VALUE_FRACTION
        assert word == round(2.0 ** 32 * stored / (q * size)) % (1 << 32)
        n = np.arange(size)
        derotated = x * np.exp(-2j * np.pi * word * n / 2.0 ** 32)
        residual = np.abs(np.fft.fft(derotated * window(size, order)))
        bins = positions
        plus, minus = side_estimates(order, 1, residual[bins], residual[bins + 1], residual[bins - 1])
        assert abs(np.mean(plus + minus) / 2) < 1e-3
