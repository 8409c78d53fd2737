"""Latency and isolation at full admitted load with an overdriving and a credit-withholding channel."""

from dataclasses import dataclass

import numpy as np

import cocotb
from env import ChannelSetup, TopEnv, data_symbol, pilot_symbol
from model import mcf_model as mm


@dataclass
class Role:
    channel: int
    size: int
    rate: int
    symbols: int
    kind: str = "conforming"
    prefix: int = 0
    order: int = 1


def rate_code(msps):
    return int(round(msps / 491.52 * 65536))


async def run_mix(env, rng, roles, drain_cycles):
    """Configure every role, queue all symbols at once (aligned starts), run until every
    conforming record is out, then release the withheld channel and drain it."""
    for role in roles:
        points = mm.size_points(role.size)
        setup = ChannelSetup(size=role.size, order=role.order, prefix=role.prefix, rate=role.rate, depth=128)
        if role.kind == "auto":
            setup.mode = 1
            setup.acq_pilots = sorted(int(p) for p in rng.choice(points, 8, replace=False))
            setup.acq_range = 4
            setup.track_pilots = sorted(int(p) for p in rng.choice(points, 4, replace=False))
        await env.configure(role.channel, setup, pace=role.kind != "overdrive")
        if role.kind == "overdrive":
            env.source.set_rate(role.channel, role.rate / 65536, overdrive=True)

        mode = {"conforming": "exact", "auto": "order", "overdrive": "subsequence", "withhold": "subsequence"}[role.kind]
        env.scoreboard.set_mode(role.channel, mode, latency=role.kind == "conforming")
        if role.kind == "withhold":
            env.equalizer.withhold(role.channel)
            await env.load_credit(role.channel, 0)
        else:
            await env.load_credit(role.channel, 6)
        if role.kind != "auto":
            frequency = 0 if mode == "subsequence" else int(rng.integers(1, 2**32))
            await env.set_frequency(role.channel, frequency)

    for role in roles:
        points = mm.size_points(role.size)
        for _ in range(role.symbols):
            if role.kind == "auto":
                samples, _ = pilot_symbol(rng, points, 8, peak=20000)
                env.source.send_symbol(role.channel, samples, mm.TYPE_ACQUISITION, role.prefix)
            else:
                env.source.send_symbol(role.channel, data_symbol(rng, points, peak=int(rng.integers(3000, 30000))), mm.TYPE_DATA, role.prefix)

    conforming = [r.channel for r in roles if r.kind == "conforming"]
    # A shortfall is reported by finish() with every other fault
    if not await env.drain(timeout_cycles=drain_cycles, channels=conforming):
        env.log.error("conforming channels still miss records at the drain timeout")
    for role in roles:
        if role.kind == "auto":
            sent = len(env.model.channels[role.channel].sent)
            if not await env.wait_records(role.channel, sent, 80000):
                env.log.error(f"auto channel {role.channel}: records missing")

    for role in roles:
        if role.kind == "withhold":
            env.equalizer.release(role.channel)
            await env.load_credit(role.channel, 4)
    await env.cycles(20000)
    for role in roles:
        if role.kind in ("withhold", "overdrive"):
            records = len(env.scoreboard.records[role.channel])
            env.log.info(f"channel {role.channel} ({role.kind}): {records} records of {role.symbols} symbols")
    await env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def small_channels_beside_large(dut):
    """Three 256-point channels at 122.88 Msps without prefix beside 2,048-point channels."""
    env = TopEnv(dut, seed=31)
    rng = np.random.default_rng(31)
    await env.start()
    roles = [
        Role(0, 0, rate_code(122.88), 64),
        Role(1, 0, rate_code(122.88), 64, order=0),
        Role(2, 0, rate_code(122.88), 64, order=4),
        Role(3, 3, rate_code(30.72), 2, prefix=256, order=2),
        Role(4, 3, rate_code(30.72), 2, kind="auto"),
        Role(5, 1, rate_code(7.68), 60, kind="overdrive"),
        Role(6, 1, rate_code(7.68) * 2, 12, kind="withhold"),
        Role(7, 0, rate_code(7.68) * 2, 24, kind="auto"),
    ]
    await run_mix(env, rng, roles, 200000)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def sixteen_aligned_large(dut):
    """16 aligned 2,048-point channels at 30.72 Msps, two of them acquiring."""
    env = TopEnv(dut, seed=32)
    rng = np.random.default_rng(32)
    await env.start()
    roles = [Role(c, 3, rate_code(30.72), 2, prefix=128, order=c % 5) for c in range(12)]
    roles += [
        Role(12, 3, rate_code(30.72), 2, kind="auto", prefix=128),
        Role(13, 3, rate_code(30.72), 2, kind="auto", prefix=128),
        Role(14, 3, rate_code(30.72), 2, kind="withhold", prefix=128),
        Role(15, 3, rate_code(30.72), 4, kind="overdrive", prefix=128),
    ]
    await run_mix(env, rng, roles, 150000)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def slow_large_with_fast_small(dut):
    """13 2,048-point channels at 7.68 Msps with 3 256-point channels at 122.88 Msps."""
    env = TopEnv(dut, seed=33)
    rng = np.random.default_rng(33)
    await env.start()
    roles = [Role(c, 0, rate_code(122.88), 128, order=c) for c in range(3)]
    roles += [Role(c, 3, rate_code(7.68), 1, order=c % 5) for c in range(3, 12)]
    roles += [
        Role(12, 3, rate_code(7.68), 1, kind="auto"),
        Role(13, 3, rate_code(7.68), 1, kind="auto"),
        Role(14, 3, rate_code(7.68), 1, kind="withhold"),
        Role(15, 3, rate_code(7.68), 2, kind="overdrive"),
    ]
    await run_mix(env, rng, roles, 200000)
