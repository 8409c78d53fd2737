"""Reorder store and window combiner against a NumPy model of the windowed bins."""

import os
import re
from math import comb
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[4]
STORE_WORDS = 4096
OUT_W = 24
MIN_SQNR_DB = 80.0


def read_fields():
    """Bit ranges of the job descriptor, taken from the shared definitions."""
    fields = {}
    pattern = re.compile(r"`define MCF_JOB_(\w+) (\d+)(?::(\d+))?\s*$")
    for line in (ROOT / "rtl" / "mcf_defs.vh").read_text().splitlines():
        match = pattern.match(line)
        if match and match.group(1) != "W":
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (low, high - low + 1)
    return fields


JOB_FIELDS = read_fields()


def pack_job(**values):
    job = 0
    for name, value in values.items():
        low, width = JOB_FIELDS[name.upper()]
        job |= (value & ((1 << width) - 1)) << low
    return job


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def window_taps(order):
    """c_m for m = -M..M of the class-I window of order M."""
    scale = comb(2 * order, order)
    return {m: (-1) ** abs(m) * comb(2 * order, order - abs(m)) / scale for m in range(-order, order + 1)}


class Record:
    """One record job: bins, job fields and the expected output."""

    def __init__(self, rng, symbol, style):
        self.size_code = int(rng.choice(4, p=[0.5, 0.3, 0.1, 0.1]))
        self.points = 256 << self.size_code
        self.half = self.points // 2
        self.order = int(rng.integers(0, 5))
        self.channel = int(rng.integers(0, 16))
        self.symbol_type = int(rng.integers(0, 3))
        self.shift = int(rng.integers(0, 16))
        self.symbol = symbol
        self.style = style
        self.make_bins(rng)
        self.base = None

    def make_bins(self, rng):
        n = self.points
        in_phase = np.zeros(n, dtype=np.int64)
        quadrature = np.zeros(n, dtype=np.int64)
        tags = rng.integers(0, 16, n)
        if self.style == "noise":
            bits = int(rng.integers(1, 18))
            in_phase = rng.integers(-(1 << bits), 1 << bits, n)
            quadrature = rng.integers(-(1 << bits), 1 << bits, n)
            top = int(rng.integers(0, 16))
            tags = np.clip(top - rng.integers(0, int(rng.integers(1, 16)), n), 0, 15)
        elif self.style == "sparse":
            count = int(rng.integers(1, 33))
            places = rng.choice(n, count, replace=False)
            in_phase[places] = rng.integers(-(1 << 17), 1 << 17, count)
            quadrature[places] = rng.integers(-(1 << 17), 1 << 17, count)
            tags = rng.integers(0, 4, n)
            tags[places] = rng.integers(8, 16, count)
            floor = rng.random(n) < 0.5
            in_phase[floor & ~np.isin(np.arange(n), places)] = rng.integers(-8, 8)
        elif self.style == "flat":
            in_phase = rng.integers(-(1 << 17), 1 << 17, n)
            quadrature = rng.integers(-(1 << 17), 1 << 17, n)
            tags = np.full(n, int(rng.integers(0, 16)))
        elif self.style == "edges":
            edge = np.r_[0:4, n - 4 : n]
            in_phase = rng.integers(-64, 64, n)
            in_phase[edge] = rng.integers(-(1 << 17), 1 << 17, 8)
            quadrature[edge] = rng.integers(-(1 << 17), 1 << 17, 8)
            tags = np.full(n, 4)
            tags[edge] = rng.integers(0, 16, 8)
        elif self.style == "extreme":
            in_phase = rng.choice([-(1 << 17), (1 << 17) - 1, 0, 1, -1], n)
            quadrature = rng.choice([-(1 << 17), (1 << 17) - 1, 0, 1, -1], n)
            tags = rng.choice([0, 15], n)
        self.in_phase = in_phase
        self.quadrature = quadrature
        self.tags = tags

    def words(self):
        """Pair words in natural order."""
        fields = (self.tags << 36) | ((self.quadrature & 0x3FFFF) << 18) | (self.in_phase & 0x3FFFF)
        return [int(fields[2 * k]) | (int(fields[2 * k + 1]) << 40) for k in range(self.half)]

    def job(self):
        return pack_job(
            kind=0,
            channel=self.channel,
            type=self.symbol_type,
            size=self.size_code,
            order=self.order,
            shift=self.shift,
            symbol=self.symbol,
            reorder_base=self.base,
            frequency=0x5A5A5A5A,
            start_count=0x12345678,
        )

    def expected(self):
        """Exact windowed bins in output LSBs, the peak and the block exponent."""
        values = (self.in_phase + 1j * self.quadrature) * np.exp2(self.tags)
        magnitude = np.maximum(np.abs(self.in_phase), np.abs(self.quadrature))
        peaks = [int(m).bit_length() - 1 + int(t) for m, t in zip(magnitude, self.tags) if m > 0]
        peak = max(peaks) if peaks else 0
        exponent = peak - 20 - self.shift
        windowed = np.zeros(self.points, dtype=complex)
        for m, weight in window_taps(self.order).items():
            windowed += weight * np.roll(values, -m)
        return windowed * np.exp2(20 - peak), values, exponent


def analysis_words(rng):
    half = 128 << int(rng.integers(0, 2))
    job = pack_job(
        kind=1,
        channel=int(rng.integers(0, 16)),
        size=(half // 128) - 1,
        reorder_base=int(rng.integers(0, STORE_WORDS)),
    )
    return half, job, [int(rng.integers(0, 1 << 62)) << 18 for _ in range(half)]


INPUT_NAMES = ("result_valid", "result_first", "result_last", "result_index", "result_data", "result_job",
               "m_axis_tready")
OUTPUT_NAMES = ("reorder_release_valid", "record_sent_valid", "record_sent_channel", "frame_valid",
                "frame_ready", "frame_first", "frame_last", "m_axis_tvalid", "m_axis_tdata", "m_axis_tdest",
                "m_axis_tuser", "m_axis_tlast", "record_job")


class Bench:
    def __init__(self, dut, seed, ready_probability, gap_probability=0.05, analysis_probability=0.1):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.ready_probability = ready_probability
        self.gap_probability = gap_probability
        self.analysis_probability = analysis_probability
        self.cycle = 0
        self.handles = {name: getattr(dut, name) for name in INPUT_NAMES + OUTPUT_NAMES}
        self.levels = dict.fromkeys(INPUT_NAMES)
        self.clock_edge = RisingEdge(dut.clk)
        self.read_only = ReadOnly()
        self.restart_model()

    def restart_model(self):
        self.free = STORE_WORDS
        self.allocation = 0
        self.expected = []
        self.current = None
        self.beats = []
        self.frame_active = False
        self.frame_start = None
        self.readout_spans = []
        self.bubbles = 0
        self.released = 0
        self.words_written = 0
        self.records_checked = 0
        self.sent = []
        self.last_accept = None
        self.tail_latency = []
        self.first_latency = []
        self.frame_starts = []
        self.written_cycles = []
        self.store_latency = []

    def set(self, name, level):
        # The bench is the only driver of its inputs, so an unchanged level needs no write
        if self.levels[name] != level:
            self.levels[name] = level
            self.handles[name].value = level

    def idle_inputs(self):
        self.set("result_valid", 0)
        self.set("result_first", 0)
        self.set("result_last", 0)

    async def reset(self, cycles=4):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.idle_inputs()
        self.set("m_axis_tready", 0)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def next_job(self, records):
        """Starts the next job in FFT output order if the store has room."""
        if self.rng.random() < self.analysis_probability:
            half, job, data = analysis_words(self.rng)
            order = [bit_reverse(i, half.bit_length() - 1) for i in range(half)]
            return iter([(order[i], data[i], job, i == 0, i == half - 1) for i in range(half)])
        if not records or self.free < records[0].half:
            return None
        record = records.pop(0)
        record.base = self.allocation
        self.allocation = (self.allocation + record.half) % STORE_WORDS
        self.free -= record.half
        self.expected.append(record)
        words = record.words()
        job = record.job()
        bits = record.half.bit_length() - 1
        order = [bit_reverse(i, bits) for i in range(record.half)]
        self.words_written += record.half
        return iter([(k, words[k], job, i == 0, i == record.half - 1) for i, k in enumerate(order)])

    def drive(self, records):
        set_level = self.set
        step = None
        if self.current is None:
            self.current = self.next_job(records)
        if self.current is not None and self.rng.random() >= self.gap_probability:
            step = next(self.current, None)
            if step is None:
                self.current = self.next_job(records)
                step = next(self.current, None) if self.current is not None else None
            if step is not None:
                index, data, job, first, last = step
                set_level("result_valid", 1)
                set_level("result_first", int(first))
                set_level("result_last", int(last))
                set_level("result_index", index)
                set_level("result_data", data)
                set_level("result_job", job)
                if last and job & 1 == 0:
                    self.written_cycles.append(self.cycle)
        if step is None:
            self.idle_inputs()
        ready = self.ready_probability >= 1.0 or self.rng.random() < self.ready_probability
        set_level("m_axis_tready", int(ready))

    def sample(self):
        dut = self.handles
        if int(dut["reorder_release_valid"].value):
            self.released += 1
            self.free += 1
        if int(dut["record_sent_valid"].value):
            self.sent.append(int(dut["record_sent_channel"].value))
        frame_valid = int(dut["frame_valid"].value)
        frame_ready = int(dut["frame_ready"].value)
        if self.frame_active and frame_ready and not frame_valid:
            self.bubbles += 1
        if frame_valid and frame_ready:
            if int(dut["frame_first"].value):
                self.frame_active = True
                self.frame_start = self.cycle
                self.frame_starts.append(self.cycle)
                self.store_latency.append(self.cycle - self.written_cycles.pop(0))
            if int(dut["frame_last"].value):
                self.frame_active = False
                self.readout_spans.append(self.cycle - self.frame_start + 1)
                self.last_accept = self.cycle
        if int(dut["m_axis_tvalid"].value) and int(dut["m_axis_tready"].value):
            self.beats.append(
                (
                    dut["m_axis_tdata"].value.to_unsigned(),
                    int(dut["m_axis_tdest"].value),
                    dut["m_axis_tuser"].value.to_unsigned(),
                    int(dut["m_axis_tlast"].value),
                    self.cycle,
                    dut["record_job"].value.to_unsigned(),
                )
            )
            if int(dut["m_axis_tlast"].value):
                self.check_record()

    def check_record(self):
        assert self.expected, "record on the output that was never written"
        record = self.expected.pop(0)
        beats = self.beats
        self.beats = []
        assert len(beats) == record.half, f"record {record.symbol}: {len(beats)} beats for {record.half}"
        assert all(beat[3] == 0 for beat in beats[:-1]), "tlast before the last beat"
        windowed, values, exponent = record.expected()
        got = np.zeros(record.points, dtype=complex)
        job = record.job()
        for k, (data, dest, user, _, _, beat_job) in enumerate(beats):
            assert dest == record.channel, f"tdest {dest} for channel {record.channel}"
            assert beat_job == job, f"record {record.symbol}: record_job differs on beat {k}"
            assert user & 0xFFFF == record.symbol
            assert (user >> 16) & 3 == record.symbol_type
            assert signed(user >> 18, 8) == exponent, f"exponent {signed(user >> 18, 8)} for {exponent}"
            fields = [signed(data >> (OUT_W * i), OUT_W) for i in range(4)]
            got[2 * k] = fields[0] + 1j * fields[1]
            got[2 * k + 1] = fields[2] + 1j * fields[3]
        error = got - windowed
        worst = max(np.max(np.abs(error.real)), np.max(np.abs(error.imag)))
        assert worst < 1.0, f"record {record.symbol} order {record.order}: error {worst} LSB"
        signal = np.sum(np.abs(windowed) ** 2)
        noise = np.sum(np.abs(error) ** 2)
        if signal == 0:
            assert noise == 0
        else:
            peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag))) * 2.0 ** (-record.shift - exponent)
            assert 2**20 <= peak < 2**21, f"unwindowed peak {peak} outside [2^20, 2^21)"
            if noise > 0:
                sqnr = 10 * np.log10(signal / noise)
                assert sqnr >= MIN_SQNR_DB, f"record {record.symbol}: SQNR {sqnr:.1f} dB"
        start = self.frame_starts.pop(0)
        if self.ready_probability >= 1.0:
            self.tail_latency.append(beats[-1][4] - self.last_accept)
            self.first_latency.append(beats[0][4] - start)
        self.records_checked += 1

    async def run(self, records, max_cycles, drive_now=False):
        """Drives until every record is checked, starting in the current cycle if drive_now."""
        records = list(records)
        total = len(records)
        start_checked = self.records_checked
        if drive_now:
            self.drive(records)
        while self.records_checked - start_checked < total:
            await self.clock_edge
            self.cycle += 1
            self.drive(records)
            await self.read_only
            self.sample()
            assert self.cycle < max_cycles, f"timeout with {len(self.expected)} records pending"
        for _ in range(8):
            await self.clock_edge
            self.cycle += 1
            self.drive([])
            await self.read_only
            self.sample()
        assert not self.beats, "beats after the last record"
        assert self.bubbles == 0, f"{self.bubbles} frame bubbles inside records"


def make_records(rng, count, first_symbol=0):
    styles = ["noise", "flat", "edges", "sparse", "extreme", "zero"]
    return [Record(rng, first_symbol + i, styles[int(rng.integers(0, len(styles)))]) for i in range(count)]


async def start(dut):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.m_axis_tready.value = 0
    dut.result_valid.value = 0
    dut.result_first.value = 0
    dut.result_last.value = 0
    dut.result_index.value = 0
    dut.result_data.value = 0
    dut.result_job.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def full_rate(dut):
    """Ready always high: exact readout time, latency and the window at every order."""
    await start(dut)
    bench = Bench(dut, seed=11, ready_probability=1.0, gap_probability=0.0, analysis_probability=0.05)
    await bench.reset()
    records = make_records(bench.rng, 40)
    sizes = [record.half for record in records]
    await bench.run(records, max_cycles=200000)
    assert bench.readout_spans == sizes, "a record's readout took more than N/2 cycles"
    assert bench.released == bench.words_written
    assert bench.free == STORE_WORDS
    assert len(bench.sent) == len(sizes)
    assert len(set(bench.tail_latency)) == 1, f"tlast latency varies: {set(bench.tail_latency)}"
    assert len(set(bench.first_latency)) == 1, f"first beat latency varies: {set(bench.first_latency)}"
    assert min(bench.store_latency) == 6, f"store latency {min(bench.store_latency)}"
    dut._log.info(
        "frame word 0 at least %d cycles after the last result word, beat 0 %d cycles after frame word 0, "
        "tlast %d cycles after the last frame word",
        min(bench.store_latency),
        bench.first_latency[0],
        bench.tail_latency[0],
    )


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def backpressure(dut):
    """Random tready and gaps in the FFT stream, sizes and tags at random."""
    await start(dut)
    for seed, probability in ((21, 0.7), (22, 0.3), (23, 0.9)):
        bench = Bench(dut, seed=seed, ready_probability=probability, gap_probability=0.1)
        await bench.reset()
        records = make_records(bench.rng, 30)
        await bench.run(records, max_cycles=400000)
        assert bench.released == bench.words_written
        assert bench.free == STORE_WORDS
        assert [record_channel for record_channel in bench.sent] == [r.channel for r in records]


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def store_full(dut):
    """Output stalled until the store fills with 256-point records, then released."""
    await start(dut)
    bench = Bench(dut, seed=31, ready_probability=0.0, gap_probability=0.0, analysis_probability=0.0)
    await bench.reset()
    rng = bench.rng
    records = [Record(rng, i, "noise") for i in range(40)]
    for record in records:
        record.size_code, record.points, record.half = 0, 256, 128
        record.make_bins(rng)
    records[0].size_code, records[0].points, records[0].half = 3, 2048, 1024
    records[0].make_bins(rng)
    pending = list(records)
    for _ in range(6000):
        await RisingEdge(dut.clk)
        bench.cycle += 1
        bench.drive(pending)
        await ReadOnly()
        bench.sample()
    assert bench.free < 128, "the store did not fill"
    bench.ready_probability = 0.8
    while bench.records_checked < len(records):
        await RisingEdge(dut.clk)
        bench.cycle += 1
        bench.drive(pending)
        await ReadOnly()
        bench.sample()
        assert bench.cycle < 100000
    assert bench.free == STORE_WORDS


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def reset_in_traffic(dut):
    """Reset while records are in the store and in the pipeline, then traffic from the first cycle."""
    await start(dut)
    bench = Bench(dut, seed=41, ready_probability=0.6, gap_probability=0.05)
    await bench.reset()
    pending = make_records(bench.rng, 12)
    for _ in range(900):
        await RisingEdge(dut.clk)
        bench.cycle += 1
        bench.drive(pending)
        await ReadOnly()
        bench.sample()
    assert bench.expected, "nothing in flight at the reset"
    await bench.reset(cycles=3)
    bench.restart_model()
    records = make_records(bench.rng, 12, first_symbol=100)
    bench.gap_probability = 0.0
    bench.analysis_probability = 0.0
    await bench.run(records, max_cycles=bench.cycle + 200000, drive_now=True)
    assert bench.written_cycles == [] and bench.store_latency[0] == 6, "first record after reset was delayed"
    assert bench.free == STORE_WORDS
