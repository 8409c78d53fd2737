"""Self-checks of the reference model against independent formulas (no simulator)."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import mcf_model as mm  # noqa: E402


def test_hanning_is_order_one():
    n = np.arange(256)
    assert np.allclose(mm.time_window(256, 1), 1 - np.cos(2 * np.pi * n / 256))
    assert np.allclose(mm.frequency_taps(1), [-0.5, 1, -0.5])


@pytest.mark.parametrize("order", range(5))
def test_time_and_frequency_windows_agree(order):
    rng = np.random.default_rng(order)
    x = rng.standard_normal(512) + 1j * rng.standard_normal(512)
    spectrum = np.fft.fft(x)
    taps = mm.frequency_taps(order)
    combined = sum(c * np.roll(spectrum, -m) for m, c in zip(range(-order, order + 1), taps))
    assert np.allclose(combined, np.fft.fft(x * mm.time_window(512, order)))


def test_hanning_noise_bandwidth():
    w = mm.time_window(2048, 1)
    assert np.isclose(np.mean(w**2) / np.mean(w) ** 2, 1.5)


def test_norm_shift():
    assert mm.norm_shift(0) == 15
    assert mm.norm_shift(1) == 15
    assert mm.norm_shift(3) == 14
    assert mm.norm_shift(32767) == 1
    assert mm.norm_shift(32768) == 0


def test_ring_granules():
    assert mm.ring_granules(2048, 0, 4096, 128) == 18
    assert mm.ring_granules(256, 0, 16384, 2) == 6


def test_phase_continuity_matches_a_free_running_nco():
    """Symbols cut from one stream derotated with a constant frequency must equal the whole
    stream derotated by one NCO started at the first symbol's start mark."""
    rng = np.random.default_rng(3)
    model = mm.Model()
    config = mm.ChannelConfig(enable=True, size=0, prefix=32, rate=65535 // 4, depth=128)
    assert model.commit(0, config, 0) == mm.REASON_NONE
    model.channels[0].host_frequency(0x12345678)
    stream = []
    cycle = 0
    for index in range(3):
        gap = [0] * (2 * index)
        symbol = list(rng.integers(-2000, 2000, 288) + 1j * rng.integers(-2000, 2000, 288))
        stream.extend(gap)
        start = len(stream)
        stream.extend(symbol)
        for k in range(len(gap) // 2):
            model.beat(cycle, 0, 0, 0)
            cycle += 8
        words = mm.pack_samples(symbol)
        for k, word in enumerate(words):
            model.beat(cycle, 0, word, 1 if k == 0 else 0)
            cycle += 8
        expected = model.channels[0].expected[-1]
        n = np.arange(start + 32, start + 288)
        reference = np.array(symbol[32:]) * np.exp(-2j * np.pi * 0x12345678 * n / 2**32)
        assert expected.symbol == index
        assert np.allclose(expected.bins, np.fft.fft(reference), rtol=0, atol=1e-6)
    assert model.channels[0].counters[mm.DROP_IDLE] == 3
    assert model.channels[0].counters[mm.SYMBOL_ACCEPTED] == 3


def test_policing_discards_an_overdriving_symbol():
    model = mm.Model()
    config = mm.ChannelConfig(enable=True, size=0, prefix=0, rate=1024, depth=64)
    model.commit(0, config, 0)
    words = mm.pack_samples(np.ones(256))
    for k, word in enumerate(words):
        model.beat(k + 1, 0, word, 1 if k == 0 else 0)
    counters = model.channels[0].counters
    assert counters[mm.DISCARD_POLICED] == 1
    assert counters[mm.SYMBOL_ACCEPTED] == 0
    assert counters[mm.DROP_POLICED] > 90


@pytest.mark.parametrize("order", range(5))
def test_scoreboard_accepts_a_24_bit_record_and_rejects_a_foreign_one(order):
    """A record rounded to 24 bits at the specified exponent passes the 70 dB check for every
    signal class, and the bins of another symbol fail it."""
    import logging

    import env

    rng = np.random.default_rng(10 + order)
    model = mm.Model()
    model.commit(0, mm.ChannelConfig(enable=True, size=3, order=order, rate=16384, depth=64), 0)
    symbols = [
        env.data_symbol(rng, 2048),
        env.pilot_symbol(rng, 2048, 1)[0],
        env.pilot_symbol(rng, 2048, 7)[0],
        env.tone(2048, 100.3),
        env.data_symbol(rng, 2048, peak=3),
    ]
    model.channels[0].host_frequency(0x01234567)
    cycle = 0
    for samples in symbols:
        for k, word in enumerate(mm.pack_samples(samples)):
            model.beat(cycle, 0, word, 1 if k == 0 else 0)
            cycle += 8
    board = env.Scoreboard(model, logging.getLogger("selfcheck"))
    expected = list(model.channels[0].expected)
    for index, prediction in enumerate(expected):
        quantized = np.round(prediction.bins * 2.0**-prediction.exponent)
        bins = env.decode_beats(env.encode_bins(quantized))
        assert np.array_equal(bins, quantized)
        record = env.Record(0, index, 0, prediction.exponent, bins, cycle, cycle)
        board.on_record(record)
    assert board.errors == []
    assert min(s[3] for s in board.sqnr) >= env.SQNR_LIMIT_DB

    wrong = mm.Model()
    wrong.commit(0, mm.ChannelConfig(enable=True, size=3, order=order, rate=16384, depth=64), 0)
    for k, word in enumerate(mm.pack_samples(symbols[0])):
        wrong.beat(k, 0, word, 1 if k == 0 else 0)
    foreign = env.Scoreboard(wrong, logging.getLogger("selfcheck"))
    quantized = np.round(expected[2].bins * 2.0**-expected[2].exponent)
    foreign.on_record(env.Record(0, 0, 0, expected[2].exponent, quantized, 0, 0))
    assert foreign.errors
