"""One 2,048-point record followed by nine 256-point records, with and without output backpressure."""

import numpy as np

import cocotb
from env import ChannelSetup, TopEnv, data_symbol, pilot_symbol
from model import mcf_model as mm

LARGE = 0
SMALL = (1, 2, 3)


async def large_then_small(dut, seed, ready_probability):
    env = TopEnv(dut, seed=seed)
    rng = np.random.default_rng(seed)
    await env.start()
    env.monitor.ready_probability = ready_probability
    for channel in (LARGE,) + SMALL:
        env.equalizer.withhold(channel)
    await env.configure(LARGE, ChannelSetup(size=3, order=2, prefix=128, rate=16384, depth=64))
    for order, channel in zip((0, 1, 4), SMALL):
        await env.configure(channel, ChannelSetup(size=0, order=order, prefix=0, rate=16384, depth=64))

    for round_index in range(2):
        for channel in (LARGE,) + SMALL:
            await env.set_frequency(channel, int(rng.integers(0, 2**32)))
        env.source.send_symbol(LARGE, data_symbol(rng, 2048, peak=30000), mm.TYPE_DATA, 128)
        for index in range(3):
            for channel in SMALL:
                if index == 1:
                    samples, _ = pilot_symbol(rng, 256, int(rng.integers(1, 33)))
                else:
                    samples = data_symbol(rng, 256, peak=int(rng.integers(100, 30000)))
                env.source.send_symbol(channel, samples)

        # Hold credits until every symbol is queued, so the jobs meet back to back
        while env.source.pending():
            await env.cycles(64)
        await env.cycles(64)
        first = len(env.monitor.records)
        await env.load_credit(LARGE, 1)
        await env.cycles(8)
        for channel in SMALL:
            await env.load_credit(channel, 3)
        for channel in SMALL:
            assert await env.wait_records(channel, 3 * (round_index + 1), 60000), f"channel {channel}: records missing"
        assert await env.wait_records(LARGE, round_index + 1, 60000)
        order = [record.channel for record in env.monitor.records[first:]]
        assert len(order) == 10, f"round {round_index}: {len(order)} records instead of 10"
        assert order[0] == LARGE, f"round {round_index}: output order {order}, the 2,048-point record should lead"
    await env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def large_then_small_no_backpressure(dut):
    await large_then_small(dut, 21, 1.0)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def large_then_small_random_backpressure(dut):
    await large_then_small(dut, 22, 0.35)
