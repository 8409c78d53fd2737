"""Shared FFT, reorder store and window combiner against numpy.fft of the input samples."""

import os
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from test_combiner import OUT_W, ROOT, STORE_WORDS, pack_job, signed, window_taps

MIN_SQNR_DB = 70.0
SAMPLE_LIMIT = (1 << 17) - 1


def field(value, width=18):
    return int(value) & ((1 << width) - 1)


def pack_sample(sample):
    return (field(sample.imag) << 18) | field(sample.real)


def feeder_words(samples):
    """Feeder order: first-half and second-half words alternate."""
    points = len(samples)
    words = []
    for step in range(points // 2):
        if step % 2 == 0:
            index = step // 2
            base = 2 * index
        else:
            index = (step - 1) // 2 + points // 4
            base = 2 * ((step - 1) // 2) + points // 2
        words.append((index, (pack_sample(samples[base + 1]) << 36) | pack_sample(samples[base])))
    return words


def quantize(values):
    return np.clip(np.round(values.real), -SAMPLE_LIMIT, SAMPLE_LIMIT) + 1j * np.clip(
        np.round(values.imag), -SAMPLE_LIMIT, SAMPLE_LIMIT
    )


def make_samples(rng, points, kind):
    """Normalized FFT input with a peak in [2^15, 2^16), as the ingress shift leaves it."""
    n = np.arange(points)
    if kind == "noise":
        values = rng.uniform(0, 65535, points) * np.exp(2j * np.pi * rng.uniform(0, 1, points))
    elif kind == "tone":
        values = 46000 * np.exp(2j * np.pi * rng.uniform(0, points) * n / points)
    else:
        spectrum = np.zeros(points, dtype=complex)
        carriers = rng.choice(points, int(rng.integers(1, 33)), replace=False)
        spectrum[carriers] = np.exp(2j * np.pi * rng.uniform(0, 1, len(carriers)))
        values = np.fft.ifft(spectrum)
        values *= 65000 / max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)))
    return quantize(values)


class Chain:
    def __init__(self, dut, seed, ready_probability):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.ready_probability = ready_probability
        self.free = STORE_WORDS
        self.allocation = 0
        self.feed = None
        self.expected = []
        self.beats = []
        self.results = []

    def start_job(self, pending):
        if not pending or self.free < pending[0]["points"] // 2:
            return None
        record = pending.pop(0)
        half = record["points"] // 2
        job = pack_job(
            kind=0,
            channel=record["channel"],
            size=record["points"].bit_length() - 9,
            order=record["order"],
            shift=record["shift"],
            symbol=record["symbol"],
            reorder_base=self.allocation,
        )
        self.allocation = (self.allocation + half) % STORE_WORDS
        self.free -= half
        self.expected.append(record)
        words = feeder_words(record["samples"])
        return iter([(step, half, index, data, job) for step, (index, data) in enumerate(words)])

    def drive(self, pending):
        dut = self.dut
        step = None
        if self.feed is not None:
            step = next(self.feed, None)
        if step is None:
            self.feed = self.start_job(pending)
            step = next(self.feed, None) if self.feed is not None else None
        dut.rotated_valid.value = int(step is not None)
        if step is not None:
            position, count, index, data, job = step
            dut.rotated_first.value = int(position == 0)
            dut.rotated_last.value = int(position == count - 1)
            dut.rotated_index.value = index
            dut.rotated_data.value = data
            dut.rotated_job.value = job
        else:
            dut.rotated_first.value = 0
            dut.rotated_last.value = 0
        dut.m_axis_tready.value = int(self.rng.random() < self.ready_probability)

    def sample(self):
        dut = self.dut
        if int(dut.reorder_release_valid.value):
            self.free += 1
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            self.beats.append((dut.m_axis_tdata.value.to_unsigned(), dut.m_axis_tuser.value.to_unsigned()))
            if int(dut.m_axis_tlast.value):
                self.check(self.expected.pop(0), self.beats)
                self.beats = []

    def check(self, record, beats):
        points = record["points"]
        assert len(beats) == points // 2
        exponent = signed(beats[0][1] >> 18, 8)
        got = np.zeros(points, dtype=complex)
        for k, (data, user) in enumerate(beats):
            assert user & 0xFFFF == record["symbol"]
            fields = [signed(data >> (OUT_W * i), OUT_W) for i in range(4)]
            got[2 * k] = fields[0] + 1j * fields[1]
            got[2 * k + 1] = fields[2] + 1j * fields[3]
        spectrum = np.fft.fft(record["samples"]) * 2.0 ** -record["shift"]
        reference = np.zeros(points, dtype=complex)
        for m, weight in window_taps(record["order"]).items():
            reference += weight * np.roll(spectrum, -m)
        measured = got * 2.0**exponent
        sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(measured - reference) ** 2))
        peak = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag))) * 2.0**-exponent
        self.results.append((points, record["order"], record["kind"], round(sqnr, 1)))
        assert sqnr >= MIN_SQNR_DB, f"{record['kind']} N={points} order {record['order']}: SQNR {sqnr:.1f} dB"
        # The reference spectrum is exact, the block's peak comes from the FFT's own bins
        assert 2**20 * 0.999 <= peak < 2**21 * 1.001, f"unwindowed peak {peak} outside [2^20, 2^21)"


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def chain_random(dut):
    """Random sizes, orders and signal classes through the whole back end, with random tready."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    chain = Chain(dut, seed=7, ready_probability=0.75)
    dut.rst_n.value = 0
    dut.rotated_valid.value = 0
    dut.m_axis_tready.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    rng = chain.rng
    pending = []
    for symbol in range(24):
        points = int(rng.choice([256, 512, 1024, 2048], p=[0.45, 0.35, 0.1, 0.1]))
        pending.append(
            {
                "points": points,
                "order": symbol % 5,
                "kind": ["noise", "tone", "sparse"][int(rng.integers(0, 3))],
                "shift": int(rng.integers(0, 16)),
                "channel": int(rng.integers(0, 16)),
                "symbol": symbol,
            }
        )
        pending[-1]["samples"] = make_samples(rng, points, pending[-1]["kind"])
    total = len(pending)
    cycles = 0
    while len(chain.results) < total:
        await RisingEdge(dut.clk)
        chain.drive(pending)
        await ReadOnly()
        chain.sample()
        cycles += 1
        assert cycles < 200000, "timeout"
    worst = min(result[3] for result in chain.results)
    dut._log.info("worst SQNR %.1f dB over %d records", worst, total)
