"""Record bins against numpy for every size, window order and signal class, host-tuned NCO."""

import numpy as np

import cocotb
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from env import SQNR_LIMIT_DB, ChannelSetup, TopEnv, data_symbol, pilot_symbol, tone, to_samples
from model import mcf_model as mm

GROUP_RATE = 13104
CLASSES = ["data", "sparse", "tone", "low", "data"]


@CoverPoint("top.bins.size", xf=lambda size, order, kind: size, bins=[0, 1, 2, 3])
@CoverPoint("top.bins.order", xf=lambda size, order, kind: order, bins=[0, 1, 2, 3, 4])
@CoverPoint("top.bins.class", xf=lambda size, order, kind: kind, bins=["data", "sparse", "tone", "low"])
@CoverCross("top.bins.cross", items=["top.bins.size", "top.bins.order", "top.bins.class"])
def sample_checked(size, order, kind):
    """Cover point of a record that arrived and passed the scoreboard."""


def random_frequency(rng, span=0.02):
    """NCO word for a random nonzero offset of up to span cycles per sample."""
    value = 0
    while value == 0:
        value = int(round(rng.uniform(-span, span) * 2**32)) % 2**32
    return value


def signal_classes(rng, points):
    """One symbol of each class: full data, sparse pilots, single tone, low level, full data again."""
    pilots = int(rng.integers(1, 33))
    sparse, _ = pilot_symbol(rng, points, pilots, peak=int(rng.integers(4000, 30000)))
    tone_bin = int(rng.integers(0, points)) + float(rng.choice([0.0, 0.37]))
    return [
        (mm.TYPE_DATA, data_symbol(rng, points, peak=28000)),
        (mm.TYPE_ACQUISITION, sparse),
        (mm.TYPE_DATA, tone(points, tone_bin, peak=int(rng.integers(1000, 32000)))),
        (mm.TYPE_TRACKING, data_symbol(rng, points, peak=int(rng.integers(2, 6)))),
        (mm.TYPE_DATA, data_symbol(rng, points, peak=12000)),
    ]


async def run_group(env, rng, channels, size, prefixes):
    """Configure channels with window orders 0..4 at one size, send every class with a new
    frequency and a few idle beats before each symbol, and wait for every record."""
    points = mm.size_points(size)
    for order, channel in enumerate(channels):
        await env.configure(channel, ChannelSetup(size=size, order=order, prefix=prefixes[order], rate=GROUP_RATE, depth=128))
        await env.load_credit(channel, 4)

    plans = {channel: signal_classes(rng, points) for channel in channels}
    base = {channel: len(env.scoreboard.records[channel]) for channel in channels}
    for index in range(len(plans[channels[0]])):
        for channel in channels:
            if index != 2:
                await env.set_frequency(channel, random_frequency(rng))
            gap = int(rng.integers(0, 12))
            if gap:
                env.source.send_beats(channel, rng.integers(0, 2**63, gap))
            kind, samples = plans[channel][index]
            env.source.send_symbol(channel, samples, kind, prefixes[channels.index(channel)])
        for order, channel in enumerate(channels):
            errors = len(env.scoreboard.errors)
            done = await env.wait_records(channel, base[channel] + index + 1, timeout_cycles=40 * points + 20000)
            assert done, f"channel {channel}: record {index} did not arrive"
            if len(env.scoreboard.errors) == errors:
                sample_checked(size, order, CLASSES[index])


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def bins_every_size_and_order(dut):
    env = TopEnv(dut, seed=11)
    rng = np.random.default_rng(11)
    await env.start()
    groups = [list(range(0, 5)), list(range(5, 10))]
    for step, size in enumerate(range(4)):
        channels = groups[step % 2]
        points = mm.size_points(size)
        prefixes = [0, points // 4, points // 8, 2, points // 16]
        await run_group(env, rng, channels, size, prefixes)
        for channel in channels:
            await env.disable(channel)
    coverage_db.export_to_yaml("coverage_top_bins.yml")
    cross = coverage_db["top.bins.cross"]
    env.log.info(f"size x order x class coverage {cross.coverage} of {cross.size}")
    await env.finish()
    assert cross.coverage == cross.size, f"size x order x class: {cross.coverage} of {cross.size} bins passed"


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def nco_phase_continuity(dut):
    """Large, wrapping and changing frequencies with the input carrying the same offset, so a
    phase slip shows as a spectrum error. Gaps are idle beats (counted samples) and idle time."""
    env = TopEnv(dut, seed=12)
    rng = np.random.default_rng(12)
    await env.start()
    points = 256
    prefix = 32
    await env.configure(0, ChannelSetup(size=0, order=1, prefix=prefix, rate=16384, depth=64))
    await env.configure(1, ChannelSetup(size=1, order=0, prefix=0, rate=16384, depth=64))
    await env.load_credit(0, 2)
    await env.load_credit(1, 2)

    frequencies = [0x7FFF0000, 0x80010000, 2**32 - 12345, 0x10000000, 0x10000000, 3, 0xF0000000, 0x2AAAAAAA]
    for index, frequency in enumerate(frequencies):
        for channel, size in ((0, 0), (1, 1)):
            n = mm.size_points(size)
            await env.set_frequency(channel, frequency if channel == 0 else random_frequency(rng, 0.45))
            if index % 3 == 1:
                env.source.send_beats(channel, rng.integers(0, 2**63, int(rng.integers(1, 40))))
            elif index % 3 == 2:
                await env.cycles(int(rng.integers(1, 300)))
            kind = [mm.TYPE_DATA, mm.TYPE_TRACKING, mm.TYPE_ACQUISITION][index % 3]
            env.source.send_symbol(channel, data_symbol(rng, n, peak=25000), kind, prefix if channel == 0 else 0)
        for channel in (0, 1):
            assert await env.wait_records(channel, index + 1, 30000), f"channel {channel}: record {index} missing"

    # A disable and enable restarts the phase at zero
    await env.disable(0)
    await env.configure(0, ChannelSetup(size=0, order=2, prefix=prefix, rate=16384, depth=64))
    await env.load_credit(0, 2)
    for index in range(3):
        await env.set_frequency(0, random_frequency(rng, 0.3))
        env.source.send_symbol(0, tone(points, 5 + 0.5 * index, 20000), mm.TYPE_DATA, prefix)
        assert await env.wait_records(0, len(frequencies) + index + 1, 30000)
    await env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def zero_and_full_scale(dut):
    """All-zero symbol (fixed exponent rule) and full-scale -32768 samples."""
    env = TopEnv(dut, seed=13)
    rng = np.random.default_rng(13)
    await env.start()
    await env.configure(0, ChannelSetup(size=0, order=1, prefix=0, rate=16384, depth=64))
    await env.load_credit(0, 4)
    await env.set_frequency(0, random_frequency(rng))
    env.source.send_symbol(0, np.zeros(256, dtype=complex))
    corner = np.full(256, -32768 - 32768j)
    corner[::3] = 32767 + 32767j
    env.source.send_symbol(0, corner)
    env.source.send_symbol(0, to_samples(rng.standard_normal(256) + 1j * rng.standard_normal(256), 32767))
    assert await env.wait_records(0, 3, 30000)
    await env.finish()


def lone(points, position, value):
    samples = np.zeros(points, dtype=complex)
    samples[position] = value
    return samples


def full_scale(rng):
    """A sample with max(|I|, |Q|) at full scale, at a random angle or on a corner."""
    if rng.random() < 0.2:
        return complex(rng.choice([-32768, 32767]), rng.choice([-32768, 32767]))
    angle = rng.uniform(0, 2 * np.pi)
    top = max(abs(np.cos(angle)), abs(np.sin(angle)))
    return complex(np.round(32767 * np.cos(angle) / top), np.round(32767 * np.sin(angle) / top))


def scattered(rng, points, positions=None):
    """Two to six full-scale samples, anywhere or among the given positions."""
    count = int(rng.integers(2, 7))
    samples = np.zeros(points, dtype=complex)
    for position in rng.choice(points if positions is None else positions, count, replace=False):
        samples[position] = full_scale(rng)
    return samples


def symbol_shift(samples):
    """Normalization shift s of a symbol: 15 - msb of its largest |I| or |Q|, within 0..15."""
    peak = int(max(np.max(np.abs(samples.real)), np.max(np.abs(samples.imag))))
    return 15 if peak == 0 else min(15, max(0, 15 - (peak.bit_length() - 1)))


# Lone sample values
PEAK = 30000 - 20000j
CORNER = -32768 - 32768j
WORST = 16384 + 0j


def bound_plan(rng, size):
    """Phases of (NCO word, symbols), each symbol as (spread, samples). A lone 16384 at n = 128
    of 256 points at word 0x2F3A9B17 gives the largest error in units of 2^e that we know of."""
    points = mm.size_points(size)
    half = points // 2
    ends = np.r_[0:8, points - 8:points]

    def qpsk_symbols(*peaks):
        return [(True, data_symbol(rng, points, peak=peak)) for peak in peaks]

    def lones(*places):
        return [(False, lone(points, position, value)) for position, value in places]

    def scatters(count, positions=None):
        return [(False, scattered(rng, points, positions)) for _ in range(count)]

    word = int(rng.integers(1, 2**32))
    if size == 0:
        return [
            (0, lones((0, PEAK), (1, PEAK), (4, PEAK), (points // 4 + 3, PEAK), (half, PEAK), (points - 1, PEAK),
                      (2, CORNER), (half, CORNER), (half, WORST))
             + scatters(4) + scatters(2, ends) + qpsk_symbols(32767, 32767, 8000, 4)),
            (0x2F3A9B17, lones((half, WORST), (half, WORST), (half, WORST), (half, WORST), (0, CORNER),
                               (half, CORNER), (4, PEAK), (points - 2, PEAK))
             + scatters(2) + scatters(1, ends) + qpsk_symbols(32767, 32767)),
            (word, lones((1, PEAK), (half, PEAK), (half, WORST)) + scatters(2) + qpsk_symbols(32767)),
        ]
    if size == 1:
        return [
            (0, lones((0, PEAK), (1, PEAK), (half, PEAK), (points - 1, PEAK), (half, CORNER))
             + scatters(3) + scatters(1, ends) + qpsk_symbols(32767, 4)),
            (word, lones((half, WORST), (half, WORST), (0, CORNER)) + scatters(2) + qpsk_symbols(32767)),
        ]
    if size == 2:
        return [
            (0, lones((half, PEAK), (4, CORNER)) + scatters(1) + qpsk_symbols(32767)),
            (0x0C4D2E59, lones((half, WORST)) + scatters(1) + qpsk_symbols(32767)),
        ]
    return [
        (0, lones((half, CORNER)) + scatters(1) + qpsk_symbols(32767)),
        (0x9E3779B9, lones((half, WORST)) + qpsk_symbols(32767)),
    ]


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def error_bound_every_record(dut):
    """Lone and scattered full-scale samples, some where the window is small or at the symbol's
    ends, and spread QPSK symbols, at NCO 0 and nonzero words, every order. Every record must
    meet the RMS error bound per bin, and every spread one 70 dB as well."""
    env = TopEnv(dut, seed=14)
    rng = np.random.default_rng(14)
    await env.start()
    scoreboard = env.scoreboard
    groups = [list(range(0, 5)), list(range(5, 10))]
    shifts = {}
    spread_count = 0
    for step, size in enumerate(range(4)):
        channels = groups[step % 2]
        points = mm.size_points(size)
        for order, channel in enumerate(channels):
            await env.configure(channel, ChannelSetup(size=size, order=order, prefix=0, rate=GROUP_RATE, depth=128))
            scoreboard.set_mode(channel, "bound")
            await env.load_credit(channel, 8)

        # Every channel sends the same symbols, so each one is seen at every order
        sent = {channel: 0 for channel in channels}
        base = {channel: len(scoreboard.records[channel]) for channel in channels}
        for frequency, symbols in bound_plan(rng, size):
            for channel in channels:
                await env.set_frequency(channel, frequency)
                for spread, samples in symbols:
                    symbol = sent[channel]
                    if spread:
                        spread_count += 1
                    else:
                        scoreboard.mark_sparse(channel, symbol)
                    shifts[(points, channel, symbol)] = symbol_shift(samples)
                    env.source.send_symbol(channel, samples, mm.TYPE_DATA, 0)
                    sent[channel] += 1
            for channel in channels:
                done = await env.wait_records(channel, base[channel] + sent[channel],
                                              timeout_cycles=6 * len(symbols) * points + 40000)
                arrived = len(scoreboard.records[channel]) - base[channel]
                assert done, f"channel {channel}: {arrived} of {sent[channel]} records"
        for channel in channels:
            await env.disable(channel)
    await env.finish()

    checks = scoreboard.bounds
    assert len(checks) == len(shifts), f"{len(checks)} records held to the bound, {len(shifts)} symbols sent"
    for check in checks:
        own = shifts[(check.points, check.channel, check.symbol)]
        assert check.shift == own, (f"channel {check.channel} symbol {check.symbol}: model shift {check.shift}, "
                                    f"{own} from the samples")
    spread = [check for check in checks if not check.sparse]
    assert len(spread) == spread_count, f"{len(spread)} spread records checked, {spread_count} sent"

    worst = max(checks, key=lambda check: check.ratio)
    worst_sparse = max((check for check in checks if check.sparse), key=lambda check: check.ratio)
    largest = max(checks, key=lambda check: check.error / 2.0**check.exponent)
    lowest = min(spread, key=lambda check: check.sqnr)
    below = sum(1 for check in checks if check.sparse and check.sqnr is not None and check.sqnr < SQNR_LIMIT_DB)
    env.log.info(f"{len(checks)} records held to the error bound, {len(spread)} of them spread, "
                 f"{below} sparse ones under {SQNR_LIMIT_DB:.0f} dB")
    env.log.info(f"worst error to bound {worst.ratio:.3f}: N {worst.points} order {worst.order} channel "
                 f"{worst.channel} symbol {worst.symbol}, e {worst.exponent} s {worst.shift}, "
                 f"{worst.error:.4g} of {worst.bound:.4g} LSB")
    env.log.info(f"worst sparse record {worst_sparse.ratio:.3f} of the bound: N {worst_sparse.points} order "
                 f"{worst_sparse.order} channel {worst_sparse.channel} symbol {worst_sparse.symbol}")
    env.log.info(f"largest RMS error {largest.error / 2.0**largest.exponent:.1f} x 2^e: N {largest.points} order "
                 f"{largest.order} channel {largest.channel} symbol {largest.symbol}")
    env.log.info(f"lowest spread SQNR {lowest.sqnr:.1f} dB: N {lowest.points} order {lowest.order} "
                 f"channel {lowest.channel} symbol {lowest.symbol}")
