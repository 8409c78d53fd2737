"""Smoke test of the shared FFT pipeline against numpy.fft."""
import math
import os
import random
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from fft_bench import INPUT_NAMES, InputPort

REPO = Path(__file__).resolve().parents[4]
SAMPLE_LIMIT = (1 << 17) - 1
SQNR_TARGET_DB = 80.0

JOB_SIZE_SHIFT = 11
JOB_CHANNEL_SHIFT = 5
JOB_SYMBOL_SHIFT = 33


def size_code(points):
    return int(math.log2(points)) - 8


def make_job(points, job_id):
    return (size_code(points) << JOB_SIZE_SHIFT) | ((job_id & 0xF) << JOB_CHANNEL_SHIFT) | (
        (job_id & 0xFFFF) << JOB_SYMBOL_SHIFT
    )


def job_id_of(job):
    return (job >> JOB_SYMBOL_SHIFT) & 0xFFFF


def to_field(value, width=18):
    return int(value) & ((1 << width) - 1)


def from_field(value, width=18):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_sample(sample):
    return (to_field(sample.imag) << 18) | to_field(sample.real)


def unpack_bin(word):
    real = from_field(word)
    imag = from_field(word >> 18)
    tag = (word >> 36) & 0xF
    return complex(real, imag) * (1 << tag), tag


def feeder_words(samples):
    """Words of one job in feeder order: first-half and second-half words alternate."""
    points = len(samples)
    words = []
    for step in range(points // 2):
        if step % 2 == 0:
            index = step // 2
            base = 2 * index
        else:
            index = (step - 1) // 2 + points // 4
            base = 2 * ((step - 1) // 2) + points // 2
        data = (pack_sample(samples[base + 1]) << 36) | pack_sample(samples[base])
        words.append((index, data))
    return words


def quantize(values):
    real = np.clip(np.round(values.real), -SAMPLE_LIMIT, SAMPLE_LIMIT)
    imag = np.clip(np.round(values.imag), -SAMPLE_LIMIT, SAMPLE_LIMIT)
    return real + 1j * imag


def random_full_scale(rng, points):
    return quantize(rng.uniform(-SAMPLE_LIMIT, SAMPLE_LIMIT, points)
                    + 1j * rng.uniform(-SAMPLE_LIMIT, SAMPLE_LIMIT, points))


def random_derotated(rng, points):
    """Samples as the derotator leaves them: a 16-bit peak turned by a random phase."""
    magnitude = rng.uniform(0, 65535, points)
    phase = rng.uniform(0, 2 * np.pi, points)
    return quantize(magnitude * np.exp(1j * phase))


def single_tone(rng, points):
    frequency = rng.uniform(0, points)
    amplitude = 0.99 * SAMPLE_LIMIT / math.sqrt(2)
    return quantize(amplitude * np.exp(2j * np.pi * frequency * np.arange(points) / points))


def bin_tone(rng, points):
    frequency = int(rng.integers(points))
    amplitude = 0.99 * SAMPLE_LIMIT / math.sqrt(2)
    return quantize(amplitude * np.exp(2j * np.pi * frequency * np.arange(points) / points))


def sparse(rng, points, count=7):
    samples = np.zeros(points, dtype=complex)
    positions = rng.choice(points, size=count, replace=False)
    samples[positions] = rng.uniform(-SAMPLE_LIMIT, SAMPLE_LIMIT, count) + 1j * rng.uniform(
        -SAMPLE_LIMIT, SAMPLE_LIMIT, count
    )
    return quantize(samples)


def sparse_spectrum(rng, points, count=7):
    """Pilot-like symbol: a few carriers at full amplitude, everything else null."""
    spectrum = np.zeros(points, dtype=complex)
    positions = rng.choice(points, size=count, replace=False)
    spectrum[positions] = np.exp(2j * np.pi * rng.uniform(0, 1, count))
    time = np.fft.ifft(spectrum)
    peak = max(np.max(np.abs(time.real)), np.max(np.abs(time.imag)))
    return quantize(time * (0.99 * SAMPLE_LIMIT / peak))


def sqnr_db(reference, measured):
    error = np.sum(np.abs(measured - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    if error == 0:
        return float("inf")
    return 10 * math.log10(signal / error)


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


class Harness:
    """Drives jobs into the pipeline and collects result words per job."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.schedule = []
        self.jobs = {}
        self.outputs = []
        self.current = None
        self.errors = []
        self.inputs = InputPort(dut, INPUT_NAMES)
        self.result_valid = dut.result_valid
        self.result_first = dut.result_first
        self.result_last = dut.result_last
        self.result_index = dut.result_index
        self.result_data = dut.result_data
        self.result_job = dut.result_job

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle_inputs(self):
        for name in INPUT_NAMES:
            self.inputs.drive(name, 0)

    def add_job(self, job_id, samples, gap=0):
        self.schedule.extend([None] * gap)
        words = feeder_words(samples)
        self.jobs[job_id] = {"samples": samples, "points": len(samples), "words": {},
                             "order": [], "in_first": None, "in_last": None,
                             "out_first": None, "out_last": None}
        for step, (index, data) in enumerate(words):
            self.schedule.append((job_id, step, len(words), index, data))

    def sample_outputs(self):
        if not int(self.result_valid.value):
            return
        first = int(self.result_first.value)
        last = int(self.result_last.value)
        index = int(self.result_index.value)
        data = int(self.result_data.value)
        job_id = job_id_of(int(self.result_job.value))
        if first:
            if self.current is not None:
                self.errors.append(f"job {job_id} starts inside job {self.current}")
            self.current = job_id
            self.outputs.append(job_id)
            self.jobs[job_id]["out_first"] = self.cycle
        if self.current != job_id:
            self.errors.append(f"word of job {job_id} inside job {self.current}")
            return
        record = self.jobs[job_id]
        record["order"].append(index)
        record["words"][index] = data
        if last:
            record["out_last"] = self.cycle
            self.current = None

    async def run(self, drain=1500, release_reset=False):
        dut = self.dut
        drive = self.inputs.drive
        falling_edge = FallingEdge(dut.clk)
        for entry in self.schedule + [None] * drain:
            await falling_edge
            if release_reset:
                dut.rst_n.value = 1
                release_reset = False
            self.sample_outputs()
            if entry is None:
                self.idle_inputs()
            else:
                job_id, step, count, index, data = entry
                record = self.jobs[job_id]
                if step == 0:
                    record["in_first"] = self.cycle
                if step == count - 1:
                    record["in_last"] = self.cycle
                drive("rotated_valid", 1)
                drive("rotated_first", int(step == 0))
                drive("rotated_last", int(step == count - 1))
                drive("rotated_index", index)
                drive("rotated_data", data)
                drive("rotated_job", make_job(record["points"], job_id))
            self.cycle += 1
        self.schedule = []

    def check(self, job_id):
        record = self.jobs[job_id]
        points = record["points"]
        half = points // 2
        bits = int(math.log2(half))
        expected_order = [bit_reverse(position, bits) for position in range(half)]
        assert record["order"] == expected_order, f"job {job_id}: wrong word order or count"
        measured = np.zeros(points, dtype=complex)
        tags = []
        for index, word in record["words"].items():
            even, even_tag = unpack_bin(word)
            odd, odd_tag = unpack_bin(word >> 40)
            measured[2 * index] = even
            measured[2 * index + 1] = odd
            tags += [even_tag, odd_tag]
        reference = np.fft.fft(record["samples"])
        record["sqnr"] = sqnr_db(reference, measured)
        record["max_tag"] = max(tags)
        record["latency"] = record["out_first"] - record["in_first"]
        return record


async def start(dut):
    harness = Harness(dut)
    await harness.reset()
    return harness


SIZES = [256, 512, 1024, 2048]


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_each_size_alone(dut):
    """Every size alone after an idle gap, several signal classes."""
    rng = np.random.default_rng(1)
    harness = await start(dut)
    generators = [
        ("random", random_full_scale),
        ("derotated", random_derotated),
        ("tone", single_tone),
        ("bin tone", bin_tone),
        ("impulses", sparse),
        ("pilots", sparse_spectrum),
    ]
    job_id = 0
    report = []
    for points in SIZES:
        for name, generator in generators:
            harness.add_job(job_id, generator(rng, points), gap=1200)
            report.append((job_id, points, name))
            job_id += 1
    await harness.run()
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == list(range(job_id)), "jobs out of order or missing"
    worst = float("inf")
    for identity, points, name in report:
        record = harness.check(identity)
        dut._log.info("N=%4d %-9s SQNR %6.1f dB  latency %4d cycles  max tag %d",
                      points, name, record["sqnr"], record["latency"], record["max_tag"])
        worst = min(worst, record["sqnr"])
        assert record["sqnr"] >= SQNR_TARGET_DB, f"N={points} {name}: {record['sqnr']:.1f} dB"
    dut._log.info("worst SQNR %.1f dB", worst)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_large_then_small(dut):
    """A 2,048-point job followed back to back by nine 256-point jobs."""
    rng = np.random.default_rng(2)
    harness = await start(dut)
    harness.add_job(0, random_full_scale(rng, 2048), gap=10)
    for job_id in range(1, 10):
        harness.add_job(job_id, random_derotated(rng, 256))
    await harness.run(drain=2500)
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == list(range(10))
    for job_id in range(10):
        record = harness.check(job_id)
        dut._log.info("job %d N=%4d SQNR %6.1f dB latency %4d", job_id, record["points"],
                      record["sqnr"], record["latency"])
        assert record["sqnr"] >= SQNR_TARGET_DB
    # The small jobs inherit the large pipeline latency and leave back to back.
    for job_id in range(1, 10):
        previous = harness.jobs[job_id - 1]
        assert harness.jobs[job_id]["out_first"] == previous["out_last"] + 1


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_mixed_with_gaps(dut):
    """Random sizes, back to back and with gaps, including alternating 256 and 2,048."""
    rng = np.random.default_rng(3)
    pick = random.Random(3)
    harness = await start(dut)
    sizes = [256, 2048] * 3 + [pick.choice([256, 256, 512, 512, 1024, 2048]) for _ in range(14)]
    for job_id, points in enumerate(sizes):
        gap = 0 if job_id < 6 else pick.choice([0, 0, 1, 3, 40, 130, 300, 700, 1500])
        harness.add_job(job_id, random_derotated(rng, points), gap=gap)
    await harness.run(drain=2500)
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == list(range(len(sizes)))
    for job_id, points in enumerate(sizes):
        record = harness.check(job_id)
        dut._log.info("job %2d N=%4d SQNR %6.1f dB latency %4d", job_id, points,
                      record["sqnr"], record["latency"])
        assert record["sqnr"] >= SQNR_TARGET_DB


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_latency_recovers(dut):
    """Latency of each size alone and right behind a 2,048-point job."""
    rng = np.random.default_rng(4)
    harness = await start(dut)
    job_id = 0
    plan = []
    for points in SIZES:
        harness.add_job(job_id, random_derotated(rng, points), gap=1500)
        plan.append((job_id, points, "alone"))
        job_id += 1
        harness.add_job(job_id, random_derotated(rng, 2048), gap=1500)
        job_id += 1
        harness.add_job(job_id, random_derotated(rng, points))
        plan.append((job_id, points, "behind 2048"))
        job_id += 1
    await harness.run(drain=2500)
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == list(range(job_id))
    latency = {}
    for identity, points, where in plan:
        record = harness.check(identity)
        latency[(points, where)] = record["latency"]
        dut._log.info("N=%4d %-12s latency %4d cycles", points, where, record["latency"])
        assert record["sqnr"] >= SQNR_TARGET_DB
    big = latency[(2048, "alone")]
    for points in SIZES:
        assert latency[(points, "behind 2048")] == big
        assert latency[(points, "alone")] <= big


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_gap_sweep(dut):
    """256-point jobs behind a 2,048-point job with gaps around each skippable delay."""
    rng = np.random.default_rng(6)
    harness = await start(dut)
    gaps = [delay + offset for delay in (128, 256, 512) for offset in (-2, -1, 0, 1)]
    job_id = 0
    small = []
    for gap in gaps:
        harness.add_job(job_id, random_derotated(rng, 2048), gap=1200)
        harness.add_job(job_id + 1, random_derotated(rng, 256), gap=gap)
        small.append((job_id + 1, gap))
        job_id += 2
    await harness.run(drain=2500)
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == list(range(job_id))
    for identity in range(job_id):
        assert harness.check(identity)["sqnr"] >= SQNR_TARGET_DB
    for identity, gap in small:
        record = harness.jobs[identity]
        dut._log.info("256 behind 2048 after %3d idle cycles: latency %4d", gap, record["latency"])
        assert record["out_first"] > harness.jobs[identity - 1]["out_last"]


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_reset_mid_traffic(dut):
    """Reset while a job is in the pipeline, then jobs from the first cycle after reset."""
    rng = np.random.default_rng(5)
    harness = await start(dut)
    harness.add_job(0, random_derotated(rng, 2048))
    harness.add_job(1, random_derotated(rng, 256))
    await harness.run(drain=300)
    dut.rst_n.value = 0
    harness.idle_inputs()
    for _ in range(2):
        await FallingEdge(dut.clk)
        harness.cycle += 1
    harness.outputs = []
    harness.current = None
    for job_id, points in [(2, 256), (3, 2048), (4, 512), (5, 256)]:
        harness.add_job(job_id, random_derotated(rng, points))
    await harness.run(drain=2500, release_reset=True)
    assert not harness.errors, harness.errors[:5]
    assert harness.outputs == [2, 3, 4, 5], harness.outputs
    for job_id in range(2, 6):
        record = harness.check(job_id)
        dut._log.info("after reset job %d N=%4d SQNR %6.1f dB latency %4d", job_id,
                      record["points"], record["sqnr"], record["latency"])
        assert record["sqnr"] >= SQNR_TARGET_DB
