"""Hanning against rectangular demodulation SNIR at 13 dB per carrier, measured on the output records."""

import numpy as np

import cocotb
from env import ChannelSetup, TopEnv, qpsk
from model import mcf_model as mm

POINTS = 256
SYMBOLS = 40
CARRIER_SNR_DB = 13.0
AMPLITUDE = 120.0
EXPECTED_LOSS_DB = 10 * np.log10(1.5)
TOLERANCE_DB = 0.2


def snir_db(records, transmitted):
    signal = 0.0
    error = 0.0
    for record, reference in zip(records, transmitted):
        data = np.arange(0, POINTS, 2)
        wanted = POINTS * AMPLITUDE * reference[data]
        signal += np.sum(np.abs(wanted) ** 2)
        error += np.sum(np.abs(record[data] - wanted) ** 2)
    return 10 * np.log10(signal / error)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def hanning_loss(dut):
    env = TopEnv(dut, seed=51)
    rng = np.random.default_rng(51)
    await env.start()
    for channel, order in ((0, 0), (1, 1)):
        await env.configure(channel, ChannelSetup(size=0, order=order, prefix=0, rate=16384, depth=64))
        await env.set_frequency(channel, 0)
        await env.load_credit(channel, 8)

    noise_power = POINTS * AMPLITUDE**2 / 10 ** (CARRIER_SNR_DB / 10)
    transmitted = []
    for _ in range(SYMBOLS):
        spectrum = np.zeros(POINTS, dtype=complex)
        spectrum[::2] = qpsk(rng, POINTS // 2)
        noise = rng.normal(scale=np.sqrt(noise_power / 2), size=(2, POINTS))
        signal = AMPLITUDE * POINTS * np.fft.ifft(spectrum) + noise[0] + 1j * noise[1]
        samples = np.round(signal.real) + 1j * np.round(signal.imag)
        assert np.max(np.abs(samples.real)) < 32768 and np.max(np.abs(samples.imag)) < 32768
        transmitted.append(spectrum)
        for channel in (0, 1):
            env.source.send_symbol(channel, samples)
    assert await env.drain(timeout_cycles=200000)

    seen = [[record.value for record in env.scoreboard.records[c]] for c in (0, 1)]
    reference = [[np.fft.fft(s.samples * mm.time_window(POINTS, order)) for s in env.model.channels[c].sent] for c, order in ((0, 0), (1, 1))]
    block = [snir_db(seen[c], transmitted) for c in (0, 1)]
    numpy_run = [snir_db(reference[c], transmitted) for c in (0, 1)]
    loss = block[0] - block[1]
    env.log.info(
        f"SNIR rectangular {block[0]:.3f} dB, Hanning {block[1]:.3f} dB, loss {loss:.3f} dB "
        f"(numpy on the same samples: {numpy_run[0]:.3f}, {numpy_run[1]:.3f}, loss {numpy_run[0] - numpy_run[1]:.3f})"
    )
    assert len(seen[0]) == SYMBOLS and len(seen[1]) == SYMBOLS
    assert abs(loss - EXPECTED_LOSS_DB) <= TOLERANCE_DB, f"Hanning loss {loss:.3f} dB, target {EXPECTED_LOSS_DB:.2f} +- {TOLERANCE_DB} dB"
    await env.finish()
