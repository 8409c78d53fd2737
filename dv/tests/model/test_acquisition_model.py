"""Checks of the acquisition model alone, against closed forms and direct DFTs."""

import numpy as np
import pytest

from model import mcf_acquisition_model as am
from model import mcf_model as mm

ORDERS = range(5)
# Interpolation limits over the whole table domain, Q-grid bins
DOUBLED_LIMITS = {0: 2.0e-4, 1: 5e-5, 2: 2.2e-5, 3: 1.4e-5, 4: 1e-5}


def tone_pilot(points, positions, offset, frequency=0, amplitudes=None, seed=0):
    """Noiseless pilot tones at p_i + offset spacings, modulated by the NCO word frequency so that
    derotating at frequency leaves them at p_i + offset."""
    rng = np.random.default_rng(seed)
    n = np.arange(points)
    if amplitudes is None:
        amplitudes = np.ones(len(positions))
    signal = np.zeros(points, dtype=complex)
    for position, amplitude in zip(positions, amplitudes):
        phase = rng.uniform(0, 2 * np.pi)
        signal += amplitude * np.exp(1j * (phase + 2 * np.pi * (position + offset) * n / points))
    phase = (frequency * n) % am.WORD_MODULUS
    return signal * np.exp(2j * np.pi * phase / am.WORD_MODULUS)


def spread_positions(rng, points, count, spacing):
    """count pseudorandom positions at least spacing bins apart, cyclically."""
    spare = points - count * spacing
    cuts = np.sort(rng.integers(0, spare + 1, count))
    start = int(rng.integers(0, points))
    return sorted(int(start + k * spacing + cut) % points for k, cut in enumerate(cuts))


def windowed_ratio(points, order, doubled, delta):
    """Direct DFT: |Y(p + 1)| / |Y(p)| of a windowed tone at p + delta Q-grid bins."""
    q = 2 if doubled else 1
    p = 37 * q
    n = np.arange(points)
    x = np.exp(2j * np.pi * (p + delta) / q * n / points) * mm.time_window(points, order)
    spectrum = np.fft.fft(x, q * points)
    return abs(spectrum[p + 1]) / abs(spectrum[p])


# Inverse tables
@pytest.mark.parametrize("order", ORDERS)
def test_single_size_table_is_the_closed_form(order):
    table = am.inverse_table(order, False)
    for j, value in enumerate(table):
        assert value == am.quantize(0.5 - j / 20)


@pytest.mark.parametrize("order", ORDERS)
def test_doubled_table_ends_and_monotone(order):
    table = np.array(am.inverse_table(order, True))
    assert table[0] == 0.5 and table[-1] == -0.5
    assert np.all(np.diff(table) < 0)
    assert np.all(table * (1 << am.FRACTION_BITS) == np.round(table * (1 << am.FRACTION_BITS)))


@pytest.mark.parametrize("doubled", [False, True])
@pytest.mark.parametrize("order", ORDERS)
def test_interpolation_error(order, doubled):
    table = am.inverse_table(order, doubled)
    top = 0.5 if order == 0 and not doubled else 1.0
    deltas = np.linspace(-0.5, 0.5, 1001)
    if order == 0 and not doubled:
        deltas = deltas[deltas >= 0]
    t = np.array([am.table_variable(d, order, doubled) for d in deltas])
    assert np.all(np.diff(t) < 0) and t.min() >= -1e-12 and t.max() <= top + 1e-12
    error = np.max(np.abs(am.inverse(np.clip(t, 0, 1), table) - deltas))
    limit = DOUBLED_LIMITS[order] if doubled else 1e-5
    assert error <= limit, f"largest error {error:.2e}"


def test_hanning_doubled_example():
    r = am.neighbor_ratio(0.3, 1, True)
    t = am.table_variable(0.3, 1, True)
    assert round(r, 4) == 0.9370
    assert round(t, 4) == 0.1952
    assert abs(am.inverse(t, am.inverse_table(1, True)) - 0.300003) < 1e-6


@pytest.mark.parametrize("doubled", [False, True])
@pytest.mark.parametrize("order", ORDERS)
def test_ratio_against_direct_dft(order, doubled):
    deltas = np.linspace(0.0 if order == 0 and not doubled else -0.45, 0.45, 19)
    for delta in deltas:
        direct = windowed_ratio(2048, order, doubled, delta)
        assert abs(direct - am.neighbor_ratio(delta, order, doubled)) < 2e-5, f"delta {delta}"


@pytest.mark.parametrize("points", [256, 2048])
def test_hanning_doubled_closed_form(points):
    for delta in np.linspace(-0.5, 0.5, 21):
        q_points = 2 * points
        n = np.arange(points)
        spectrum = np.fft.fft(np.exp(2j * np.pi * (74 + delta) / 2 * n / points), q_points)
        taps = mm.frequency_taps(1)
        window = [sum(c * spectrum[(74 + s + 2 * m) % q_points] for m, c in zip((-1, 0, 1), taps)) for s in (-1, 1)]
        lower, upper = abs(window[0]), abs(window[1])
        assert abs(3 * (upper - lower) / (upper + lower) - delta) < 2e-5


# Write-back word and result registers
def test_offset_word_example():
    fixed = am.delta_fixed(0.25)
    assert am.offset_word(7, fixed, 2, 0) == 60_817_408
    assert am.word_spacings(60_817_408, 256) == 3.625


@pytest.mark.parametrize("size_code", range(4))
@pytest.mark.parametrize("q", [1, 2])
def test_word_and_result_round_trip(size_code, q):
    rng = np.random.default_rng(size_code * 2 + q)
    for _ in range(200):
        shift = int(rng.integers(-62, 63))
        delta = float(rng.uniform(-4, 4))
        fixed = am.delta_fixed(delta)
        word = am.offset_word(shift, fixed, q, size_code)
        assert am.delta_from_word(word, shift, q, size_code) == fixed
        points = 256 << size_code
        assert abs(am.word_spacings(word, points) - (shift + fixed / 2**17) / q) < 1e-9 or abs(shift) * 2 > points
        fields = am.decode_result_one(am.result_one(shift, q, fixed))
        assert (fields.shift, fields.q) == (shift, q)
        assert fields.delta == (fixed >> 4) / 2**13


# Coarse search rules on synthetic spectra
def flat_config(**changes):
    config = am.AcquisitionConfig(points=64, order=1, positions=[10, 30], acq_range=3, detect=0x0100, split=0x8000)
    for name, value in changes.items():
        setattr(config, name, value)
    return config


def test_peak_tie_takes_lowest_shift():
    spectrum = np.zeros(64, dtype=complex)
    spectrum[[9, 29, 12, 32]] = 1.0
    search = am.coarse_search(spectrum, flat_config(split=0xFFFF), 1)
    assert search.shift == -1 and search.outcome == am.SUCCESS


def test_detect_threshold():
    spectrum = np.ones(64, dtype=complex)
    spectrum[[11, 31]] = 4.0
    # Peak 8, sum over seven shifts 8 + 6 x 2 = 20: 256 x 7 x 8 = 14,336 against DETECT x 20
    assert am.coarse_search(spectrum, flat_config(detect=716, split=0xFFFF), 1).outcome == am.SUCCESS
    assert am.coarse_search(spectrum, flat_config(detect=717, split=0xFFFF), 1).outcome == am.NO_PILOT
    assert am.coarse_search(spectrum, flat_config(positions=[]), 1).outcome == am.NO_PILOT
    assert am.coarse_search(np.zeros(64, dtype=complex), flat_config(), 1).outcome == am.NO_PILOT


def test_split_rules():
    spectrum = np.zeros(64, dtype=complex)
    spectrum[[10, 30]] = 1.0
    spectrum[[11, 31]] = 0.5
    # Q = 1: one neighbor at half the peak splits when 65,536 x 0.5 > SPLIT
    assert am.coarse_search(spectrum, flat_config(split=32767), 1).outcome == am.SPLIT
    assert am.coarse_search(spectrum, flat_config(split=32768), 1).outcome == am.SUCCESS
    # Q = 2 needs both neighbors over 3/4 of the peak, whatever SPLIT is
    doubled = np.zeros(128, dtype=complex)
    doubled[[20, 60]] = 1.0
    doubled[[21, 61]] = 0.9
    doubled[[19, 59]] = 0.74
    assert am.coarse_search(doubled, flat_config(split=0x1000), 2).outcome == am.SUCCESS
    doubled[[19, 59]] = 0.76
    assert am.coarse_search(doubled, flat_config(split=0xFFFF), 2).outcome == am.SPLIT


def test_split_at_range_edge_looks_beyond_it():
    spectrum = np.zeros(64, dtype=complex)
    spectrum[[13, 33]] = 1.0
    spectrum[[14, 34]] = 0.8
    search = am.coarse_search(spectrum, flat_config(), 1)
    assert search.shift == 3 and search.outcome == am.SPLIT
    assert set(search.correlation) == set(range(-4, 5))


# Whole attempts on noiseless tones
@pytest.mark.parametrize("order", ORDERS)
@pytest.mark.parametrize("points", [256, 512, 2048])
def test_noiseless_offsets_found(order, points):
    rng = np.random.default_rng(100 * order + points)
    # The rectangular window leaks about 1e-3 spacings between pilots, so it gets one tone
    count = 1 if order == 0 else 12 if points == 256 else 16
    positions = spread_positions(rng, points, count, 2 * order + 9)
    config = am.AcquisitionConfig(points, order, positions, acq_range=8, detect=0x0300, split=0xC000)
    size_code = (points // 256).bit_length() - 1
    seen_q = set()
    offsets = list(rng.uniform(-8, 8, 20)) + [8.0, -8.0, 7.5, -7.49, 0.5, -0.5, 0.0, 3.45, -2.41]
    for offset in offsets:
        frequency = int(rng.integers(0, 2**32))
        samples = tone_pilot(points, positions, offset, frequency, seed=int(rng.integers(1 << 30)))
        result = am.acquire(samples, frequency, config)
        assert result.outcome == am.SUCCESS, f"offset {offset}"
        seen_q.add(result.q)
        assert abs(result.offset - offset) < 1e-3, f"offset {offset}: found {result.offset} at Q = {result.q}"
        # The new NCO word removes the offset
        residual = am.word_spacings((result.frequency - frequency) % am.WORD_MODULUS, points) - offset
        assert abs(residual) < 1e-3
        assert result.word == am.offset_word(result.shift, result.delta_fixed, result.q, size_code)
    assert seen_q == {1, 2}


def test_split_threshold_picks_the_doubled_grid():
    rng = np.random.default_rng(5)
    positions = spread_positions(rng, 256, 12, 10)
    config = am.AcquisitionConfig(256, 1, positions, acq_range=8, detect=0x0300, split=0xC000)
    # eta = 0.75 fires for |delta| over about 0.43
    for offset, q in [(2.3, 1), (2.46, 2), (-5.47, 2), (-5.4, 1), (4.5, 2), (-7.54, 2)]:
        result = am.acquire(tone_pilot(256, positions, offset, seed=3), 0, config)
        assert result.q == q, f"offset {offset}"
        assert abs(result.offset - offset) < 1e-3


def test_pilots_wrap_around_bin_zero():
    positions = [1, 13, 70, 130, 200, 238, 248]
    config = am.AcquisitionConfig(256, 2, positions, acq_range=8, detect=0x0200, split=0xFFFF)
    for offset in (-8.0, -7.8, 8.0, 7.7):
        result = am.acquire(tone_pilot(256, positions, offset, seed=9), 0, config)
        assert result.outcome == am.SUCCESS and abs(result.offset - offset) < 1e-3


def test_noise_only_is_no_pilot():
    rng = np.random.default_rng(11)
    positions = spread_positions(rng, 256, 12, 10)
    config = am.AcquisitionConfig(256, 1, positions, acq_range=8, detect=0x0400, split=0x999A)
    noise = rng.normal(size=256) + 1j * rng.normal(size=256)
    assert am.acquire(noise, 0, config).outcome == am.NO_PILOT


def test_side_selection_beats_either_side():
    rng = np.random.default_rng(12)
    positions = spread_positions(rng, 256, 12, 10)
    config = am.AcquisitionConfig(256, 1, positions, acq_range=4, detect=0x0200, split=0xFFFF)
    chosen, upper, lower = [], [], []
    for _ in range(300):
        offset = rng.uniform(-0.45, 0.45)
        clean = tone_pilot(256, positions, offset, seed=int(rng.integers(1 << 30)))
        sigma = np.sqrt(256 / 1000)
        noisy = clean + sigma / np.sqrt(2) * (rng.normal(size=256) + 1j * rng.normal(size=256))
        result = am.acquire(noisy, 0, config)
        chosen.append(result.offset - offset)
        upper.append(result.fine.upper_side - offset)
        lower.append(result.fine.lower_side - offset)
    rms = [np.sqrt(np.mean(np.square(e))) for e in (chosen, upper, lower)]
    assert rms[0] < rms[1] and rms[0] < rms[2]


# Channel states and counters
def test_channel_states_and_counters():
    channel = am.AcquisitionChannel()
    channel.apply(True, 1)
    assert channel.state == am.STATE_ACQUIRING
    assert not channel.pilot_started(False)
    assert channel.counters[mm.ACQ_SKIPPED] == 1
    assert channel.pilot_started(True)
    assert not channel.pilot_started(True)
    channel.apply(True, 1)
    assert channel.counters[mm.ACQ_ABORTED] == 1 and channel.state == am.STATE_ACQUIRING
    assert channel.pilot_started(True)
    channel.finish(am.AcquisitionResult(outcome=am.SPLIT))
    assert channel.counters[mm.ACQ_SPLIT] == 1 and channel.state == am.STATE_ACQUIRING
    assert channel.pilot_started(True)
    epoch = channel.epoch
    channel.finish(am.AcquisitionResult(outcome=am.SUCCESS, frequency=1234))
    assert channel.state == am.STATE_TRACKING and channel.epoch == epoch + 1 and channel.frequency == 1234
    assert not channel.pilot_started(True)
    channel.apply(True, 0)
    assert channel.state == am.STATE_HOST
    channel.apply(True, 1)
    assert channel.state == am.STATE_ACQUIRING
    channel.apply(False, 1)
    assert channel.state == am.STATE_HOST


def test_centered_tone_passes_the_doubled_split_rule():
    """On the 2N grid both neighbors of a tone centered on a bin hold 2/pi of the peak, which is
    under the fixed 3/4 of the Q = 2 rule for any SPLIT."""
    positions = [40]
    tone = tone_pilot(256, positions, 3.0)
    spectrum = am.grid_spectrum(tone, True)
    assert abs(abs(spectrum[87]) / abs(spectrum[86]) - 2 / np.pi) < 1e-4
    low = am.AcquisitionConfig(256, 1, positions, acq_range=4, detect=0x0100, split=0x1000)
    assert am.coarse_search(spectrum, low, 2).outcome == am.SUCCESS


def test_doubled_range_reaches_one_bin_further():
    """A tone 0.45 spacings beyond D splits at Q = 1 and finds its own bin 2D + 1 at Q = 2."""
    rng = np.random.default_rng(6)
    positions = spread_positions(rng, 256, 12, 10)
    config = am.AcquisitionConfig(256, 1, positions, acq_range=8, detect=0x0200, split=0xC000)
    for offset in (8.45, -8.47):
        result = am.acquire(tone_pilot(256, positions, offset, seed=2), 0, config)
        assert (result.q, result.shift) == (2, int(np.sign(offset)) * 17)
        assert abs(result.offset - offset) < 1e-3
    search = am.coarse_search(am.grid_spectrum(tone_pilot(256, positions, 8.45), True), config, 2)
    assert set(search.correlation) == set(range(-18, 19))


# Ends that meet a disable
ACQ_COUNTS = (mm.ACQ_SUCCESS, mm.ACQ_NO_PILOT, mm.ACQ_SPLIT, mm.ACQ_ABORTED)


def running_attempt(earlier_success=None):
    channel = am.AcquisitionChannel()
    channel.apply(True, 1)
    if earlier_success is not None:
        assert channel.pilot_started(True)
        channel.finish(am.AcquisitionResult(outcome=am.SUCCESS, frequency=earlier_success), 50)
        channel.apply(True, 0)
        channel.apply(True, 1)
    assert channel.pilot_started(True)
    return channel


def counts(channel):
    return {index: channel.counters[index] for index in ACQ_COUNTS if channel.counters[index]}


def test_abort_rule():
    assert am.abort_outcomes(99, 100) == {am.ENDED}
    assert am.abort_outcomes(100, 100) == {am.ABORTED}
    assert am.abort_outcomes(101, 100) == {am.ABORTED}
    assert am.abort_outcomes(99, 100, at_mark=True) == {am.ENDED}
    assert am.abort_outcomes(108, 100, at_mark=True) == {am.ENDED, am.ABORTED}
    assert am.abort_outcomes(109, 100, at_mark=True) == {am.ABORTED}


@pytest.mark.parametrize("outcome, counter", [(am.NO_PILOT, mm.ACQ_NO_PILOT), (am.SPLIT, mm.ACQ_SPLIT)])
@pytest.mark.parametrize("end_first", [True, False])
@pytest.mark.parametrize("distance", [-1, 0, 1, 5])
def test_failure_against_a_disable(outcome, counter, end_first, distance):
    """A failure in cycle 100 and a disable accepted in 100 - distance, told in either order."""
    channel = running_attempt()
    if end_first:
        channel.finish(am.AcquisitionResult(outcome=outcome), 100)
        channel.apply(False, 1, 100 - distance)
    else:
        channel.apply(False, 1, 100 - distance)
        channel.finish(am.AcquisitionResult(outcome=outcome), 100)
    wanted = counter if distance < 0 else mm.ACQ_ABORTED
    assert counts(channel) == {wanted: 1}
    assert channel.state == am.STATE_HOST and not channel.attempt


@pytest.mark.parametrize("end_first", [True, False])
@pytest.mark.parametrize("distance", [-1, 0, 1])
def test_write_back_against_a_disable(end_first, distance):
    channel = running_attempt(earlier_success=1111)
    epoch = channel.epoch
    result = am.AcquisitionResult(outcome=am.SUCCESS, frequency=2222)
    if end_first:
        channel.finish(result, 200)
        channel.apply(False, 1, 200 - distance)
    else:
        channel.apply(False, 1, 200 - distance)
        channel.finish(result, 200)
    written_back = distance < 0
    assert counts(channel) == {mm.ACQ_SUCCESS: 1 + written_back, **({} if written_back else {mm.ACQ_ABORTED: 1})}
    assert channel.frequency == (2222 if written_back else 1111)
    # The disable keeps MODE = 1, so only the write-back raises the epoch
    assert channel.epoch == epoch + written_back
    assert channel.state == am.STATE_HOST
    assert (channel.results[-1] is result) == written_back


def test_disable_far_from_the_end():
    # An attempt that ended long before the disable keeps its outcome
    channel = running_attempt()
    channel.finish(am.AcquisitionResult(outcome=am.NO_PILOT), 100)
    assert channel.pilot_started(True)
    channel.apply(False, 1, 300)
    assert counts(channel) == {mm.ACQ_NO_PILOT: 1, mm.ACQ_ABORTED: 1}

    # An aborted attempt that never ends is aborted all the same
    channel = running_attempt()
    channel.apply(False, 1, 300)
    channel.apply(True, 1)
    assert channel.pilot_started(True)
    channel.finish(am.AcquisitionResult(outcome=am.SPLIT), 900)
    assert counts(channel) == {mm.ACQ_SPLIT: 1, mm.ACQ_ABORTED: 1}


@pytest.mark.parametrize("mode, raised", [(0, 1), (1, 0)])
def test_disable_raises_the_epoch_on_a_mode_change(mode, raised):
    channel = running_attempt()
    epoch = channel.epoch
    channel.apply(False, mode)
    assert channel.epoch == epoch + raised


def test_reset_clears_the_counters():
    channel = running_attempt()
    channel.apply(True, 1)
    assert channel.counters[mm.ACQ_ABORTED] == 1
    channel.reset()
    assert counts(channel) == {} and channel.state == am.STATE_HOST and not channel.attempt
