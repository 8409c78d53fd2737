"""Derotator unit tests: phase continuity, pending frequency, restart, shift and
rounding, half-bin shift, stamps, back-to-back jobs, reset, and error against NumPy."""

import math
import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from derotator_model import (
    KIND_ANALYSIS,
    JOB_FIELDS,
    KIND_RECORD,
    MASK,
    STAMP_LOW,
    DerotatorModel,
    expected_samples,
    feeder_order,
    norm_shift,
    pack_analysis_word,
    pack_job,
    pack_record_word,
    unpack_job,
    unpack_rotated_word,
    words_of,
)

LATENCY = 16
ERROR_LIMIT_DB = -80.0
# Peak error of the NCO's unit vector, from its table and rounding
NCO_PEAK_ERROR = 1.2e-5


def component_bound(references):
    """Largest allowed component error: rounding plus the NCO peak error."""
    return 0.51 + NCO_PEAK_ERROR * float(np.max(np.abs(references)))


def error_db(errors, reference):
    signal = float(np.sum(np.abs(reference) ** 2))
    noise = float(np.sum(np.abs(errors) ** 2))
    if noise == 0.0:
        return -math.inf
    return 10.0 * math.log10(noise / signal)


class Bench:
    """Drives one feed word and any NCO writes per cycle and checks every output."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.model = DerotatorModel()
        self.cycle = 0
        self.expected = {}
        self.jobs = []
        self.current = None
        self.observed_words = 0
        self.started = False

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.idle_inputs()
        self.dut.rst_n.value = 0
        # The outputs hold their random initial state until the first reset edge
        for index in range(4):
            await self.step(reset=True, check=index > 0)
        self.started = True

    def idle_inputs(self):
        dut = self.dut
        dut.feed_valid.value = 0
        dut.feed_first.value = self.random.getrandbits(1)
        dut.feed_last.value = self.random.getrandbits(1)
        dut.feed_index.value = self.random.getrandbits(11)
        dut.feed_data.value = self.random.getrandbits(72)
        dut.feed_job.value = self.random.getrandbits(129)
        dut.frequency_write_valid.value = 0
        dut.estimate_write_valid.value = 0
        dut.estimate_write_raise.value = self.random.getrandbits(1)
        dut.epoch_raise_valid.value = 0

    def check_output(self):
        dut = self.dut
        if self.started:
            epochs = dut.channel_epoch.value.to_unsigned()
            for channel in range(16):
                assert (epochs >> (4 * channel)) & 0xF == self.model.epoch[channel], (
                    f"cycle {self.cycle}: epoch of channel {channel}"
                )
        expected = self.expected.pop(self.cycle, None)
        valid = int(dut.rotated_valid.value)
        if expected is None:
            assert valid == 0, f"cycle {self.cycle}: unexpected output word"
            return
        assert valid == 1, f"cycle {self.cycle}: missing output word fed at {expected['cycle']}"
        job_record = expected["record"]
        assert int(dut.rotated_first.value) == expected["first"], f"cycle {self.cycle}: first"
        assert int(dut.rotated_last.value) == expected["last"], f"cycle {self.cycle}: last"
        assert int(dut.rotated_index.value) == expected["index"], f"cycle {self.cycle}: index"
        job = unpack_job(dut.rotated_job.value.to_unsigned())
        feed_job = job_record["job"]
        mask = (1 << STAMP_LOW) - 1
        assert dut.rotated_job.value.to_unsigned() & mask == job_record["packed"] & mask
        assert job["frequency"] == job_record["constants"]["stamp_frequency"], (
            f"cycle {self.cycle}: stamped frequency {job['frequency']:#x}, "
            f"expected {job_record['constants']['stamp_frequency']:#x}"
        )
        assert job["epoch"] == job_record["constants"]["stamp_epoch"], f"cycle {self.cycle}: epoch"
        samples = unpack_rotated_word(dut.rotated_data.value.to_unsigned())
        reference = expected_samples(
            feed_job, job_record["constants"], expected["index"], expected["samples"]
        )
        if job_record["constants"]["identity"]:
            assert samples == reference, f"cycle {self.cycle}: even pass changed the data"
        job_record["outputs"][expected["index"]] = samples
        job_record["references"][expected["index"]] = reference
        self.observed_words += 1

    async def step(self, feed=None, host=None, estimate=None, raise_channel=None, reset=False,
                   check=True):
        await FallingEdge(self.dut.clk)
        if check:
            self.check_output()
        self.idle_inputs()
        dut = self.dut
        dut.rst_n.value = 0 if reset else 1
        if reset:
            self.model.reset()
            for cycle in range(self.cycle + 1, self.cycle + LATENCY + 1):
                self.expected.pop(cycle, None)
            self.cycle += 1
            return
        if host is not None:
            dut.frequency_write_valid.value = 1
            dut.frequency_write_channel.value = host[0]
            dut.frequency_write_value.value = host[1]
        if estimate is not None:
            dut.estimate_write_valid.value = 1
            dut.estimate_write_channel.value = estimate[0]
            dut.estimate_write_value.value = estimate[1]
            dut.estimate_write_raise.value = int(len(estimate) < 3 or estimate[2])
        if raise_channel is not None:
            dut.epoch_raise_valid.value = 1
            dut.epoch_raise_channel.value = raise_channel
        self.model.writes(host=host, estimate=estimate, raise_channel=raise_channel)
        if feed is not None:
            job_record, step, index, samples, word = feed
            first = step == 0
            last = step == len(job_record["order"]) - 1
            if first:
                job_record["constants"] = self.model.start(job_record["job"])
            dut.feed_valid.value = 1
            dut.feed_first.value = int(first)
            dut.feed_last.value = int(last)
            dut.feed_index.value = index
            dut.feed_data.value = word
            dut.feed_job.value = job_record["packed"]
            self.expected[self.cycle + LATENCY] = {
                "record": job_record,
                "first": int(first),
                "last": int(last),
                "index": index,
                "samples": samples,
                "cycle": self.cycle,
            }
        self.cycle += 1

    def make_job(self, samples, **fields):
        """Wraps a job and its N useful samples; fields follow the job layout."""
        job = {name: 0 for name in JOB_FIELDS}
        job.update(fields)
        # Frequency and epoch in the feed are overwritten by the stamp
        job["frequency"] = self.random.getrandbits(32)
        job["epoch"] = self.random.getrandbits(4)
        job.setdefault("reorder_base", self.random.getrandbits(12))
        job.setdefault("symbol", self.random.getrandbits(16))
        size = job["size"]
        assert len(samples) == 2 * words_of(size)
        pack = pack_record_word if job["kind"] == KIND_RECORD else pack_analysis_word
        words = [pack(samples[2 * k], samples[2 * k + 1]) for k in range(words_of(size))]
        record = {
            "job": job,
            "packed": pack_job(job),
            "samples": samples,
            "words": words,
            "order": feeder_order(size),
            "outputs": {},
            "references": {},
        }
        self.jobs.append(record)
        return record

    def feeds(self, job_record):
        for step, index in enumerate(job_record["order"]):
            samples = job_record["samples"][2 * index : 2 * index + 2]
            yield (job_record, step, index, samples, job_record["words"][index])

    async def run_job(self, job_record, writes=None):
        """Feeds a job back to back; writes maps a step to keyword arguments of step()."""
        writes = writes or {}
        for feed in self.feeds(job_record):
            await self.step(feed=feed, **writes.get(feed[1], {}))

    async def drain(self, cycles=LATENCY + 4):
        for _ in range(cycles):
            await self.step()
        assert not self.expected, "words still expected after drain"

    def job_error(self, job_record):
        words = words_of(job_record["job"]["size"])
        assert len(job_record["outputs"]) == words, "job incomplete"
        outputs = np.array([s for k in range(words) for s in job_record["outputs"][k]])
        references = np.array([s for k in range(words) for s in job_record["references"][k]])
        return outputs, references

    def check_error(self, job_record, label, limit_db=ERROR_LIMIT_DB):
        outputs, references = self.job_error(job_record)
        errors = outputs - references
        level = error_db(errors, references)
        worst = float(np.max(np.abs(np.concatenate([errors.real, errors.imag]))))
        self.dut._log.info(f"{label}: error {level:.1f} dB, worst component {worst:.3f} LSB")
        assert level <= limit_db, f"{label}: error {level:.1f} dB above {limit_db} dB"
        bound = component_bound(references)
        assert worst <= bound, f"{label}: component error {worst:.3f} LSB over {bound:.3f}"
        return level


def tone(amplitude, cycles_per_sample, count, start=0):
    numbers = np.arange(start, start + count)
    values = amplitude * np.exp(2j * np.pi * cycles_per_sample * numbers)
    return [complex(round(v.real), round(v.imag)) for v in values]


def random_samples(generator, peak, count):
    return [
        complex(generator.randint(-peak, peak - 1), generator.randint(-peak, peak - 1))
        for _ in range(count)
    ]


def sample_peak(samples):
    return max(max(abs(int(s.real)), abs(int(s.imag))) for s in samples)


def seed_of(name):
    return int(os.environ.get("RANDOM_SEED_BASE", "1")) * 1000 + sum(map(ord, name))


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_error_tone_and_random(dut):
    """Error against NumPy double precision for full-scale tones and random input."""
    bench = Bench(dut, seed_of("error"))
    await bench.start()
    generator = bench.random
    levels = {"tone": [], "random": []}
    count_by_channel = {}
    for trial, size in enumerate([0, 1, 3, 0, 2, 1]):
        channel = trial % 4
        frequency = generator.getrandbits(32)
        await bench.step(host=(channel, frequency))
        start_count = count_by_channel.get(channel, 0)
        n = 256 << size
        samples = tone(32767, generator.random() - 0.5, n)
        shift = norm_shift(sample_peak(samples))
        job = bench.make_job(
            samples, channel=channel, size=size, shift=shift, cp=n // 8, start_count=start_count
        )
        await bench.run_job(job)
        count_by_channel[channel] = start_count + n + n // 8
        peak = 32768 if trial % 2 == 0 else 1 << generator.randint(6, 14)
        samples = random_samples(generator, peak, n)
        shift = norm_shift(sample_peak(samples))
        job_random = bench.make_job(
            samples,
            channel=channel,
            size=size,
            shift=shift,
            cp=0,
            start_count=count_by_channel[channel],
        )
        await bench.run_job(job_random)
        count_by_channel[channel] += n
        await bench.drain()
        levels["tone"].append(bench.check_error(job, f"tone N={n} shift={job['job']['shift']}"))
        levels["random"].append(
            bench.check_error(job_random, f"random N={n} peak={peak} shift={shift}")
        )
    dut._log.info(
        "worst error: tone %.1f dB, random %.1f dB" % (max(levels["tone"]), max(levels["random"]))
    )


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_phase_continuity(dut):
    """A tone derotated at its own frequency stays constant across prefixes and gaps."""
    bench = Bench(dut, seed_of("continuity"))
    await bench.start()
    generator = bench.random
    channel = 5
    for frequency_turns, size in [(0.01234, 0), (-0.3071, 1), (0.4499, 0)]:
        frequency = int(round(frequency_turns * 2**32)) & MASK
        exact = frequency / 2**32
        await bench.step(host=(channel, frequency))
        n = 256 << size
        start_count = generator.getrandbits(32)
        jobs = []
        for symbol in range(5):
            prefix = 2 * generator.randint(0, n // 8)
            numbers = (start_count + prefix + np.arange(n)) & MASK
            values = 20000 * np.exp(2j * np.pi * exact * numbers)
            samples = [complex(round(v.real), round(v.imag)) for v in values]
            job = bench.make_job(
                samples,
                channel=channel,
                size=size,
                shift=1,
                cp=prefix,
                start_count=start_count,
                restart=int(symbol == 0),
            )
            await bench.run_job(job)
            jobs.append(job)
            for _ in range(generator.randint(0, 6)):
                await bench.step()
            # Prefix, useful part and an idle gap of whole beats
            start_count = (start_count + prefix + n + 2 * generator.randint(0, 300)) & MASK
        await bench.drain()
        outputs = np.concatenate([bench.job_error(job)[0] for job in jobs])
        for job in jobs:
            bench.check_error(job, f"continuity tone {frequency_turns}")
        # Restart sets the first mark's phase to zero, so the constant is
        # 2^shift times the tone's phase at that start mark
        first_start = jobs[0]["job"]["start_count"]
        constant = 40000 * np.exp(2j * np.pi * exact * first_start)
        spread = float(np.max(np.abs(outputs - constant)))
        dut._log.info(f"continuity {frequency_turns}: worst deviation {spread:.2f} LSB of 40000")
        assert spread < 4.0, f"phase not continuous, deviation {spread:.2f}"


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_pending_frequency(dut):
    """A written frequency is taken at the channel's next record job and nowhere else."""
    bench = Bench(dut, seed_of("pending"))
    await bench.start()
    generator = bench.random
    n = 256

    def record(channel, start_count, **fields):
        samples = random_samples(generator, 1 << 14, n)
        return bench.make_job(
            samples, channel=channel, size=0, shift=1, cp=16, start_count=start_count, **fields
        )

    first = record(2, 1000)
    second = record(2, 1400)
    third = record(2, 1800)
    fourth = record(2, 2200)
    fifth = record(2, 2600)
    other = record(7, 500)
    analysis = bench.make_job(
        random_samples(generator, 1 << 15, n), kind=KIND_ANALYSIS, pass_odd=1, buffer=1, size=0
    )
    old = 0x01234567
    new = 0x76543210
    newer = 0x0BADCAFE
    await bench.step(host=(2, old))
    await bench.run_job(first)
    # Mid-job write stays pending through another channel's job and an analysis job
    await bench.run_job(second, writes={40: {"host": (2, new)}})
    await bench.run_job(other)
    await bench.run_job(analysis)
    await bench.run_job(third)
    # A write in the cycle of the first word is taken, one a cycle later is not
    await bench.run_job(fourth, writes={0: {"host": (2, newer)}, 1: {"host": (2, old)}})
    await bench.run_job(fifth)
    await bench.drain()
    records = (first, second, third, fourth, fifth)
    stamps = [job["constants"]["stamp_frequency"] for job in records]
    assert stamps == [old, old, new, newer, old], [hex(s) for s in stamps]
    assert other["constants"]["stamp_frequency"] == 0
    for job in records + (other, analysis):
        bench.check_error(job, "pending")
    frequencies = dut.channel_frequency.value.to_unsigned()
    assert (frequencies >> 64) & MASK == old
    assert (frequencies >> (7 * 32)) & MASK == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_restart_and_epoch(dut):
    """Restart zeroes the mark phase, and estimates and raises advance the epoch."""
    bench = Bench(dut, seed_of("restart"))
    await bench.start()
    generator = bench.random
    n = 256
    channel = 9
    frequency = 0x12345678
    await bench.step(host=(channel, frequency))
    jobs = []
    for symbol, restart in enumerate([0, 0, 1, 0]):
        samples = [complex(1 << 12, 0)] * n
        job = bench.make_job(
            samples,
            channel=channel,
            size=0,
            shift=2,
            cp=0,
            start_count=7777 + 600 * symbol,
            restart=restart,
        )
        writes = {}
        if symbol == 1:
            writes = {10: {"estimate": (channel, frequency)}, 20: {"raise_channel": channel}}
        await bench.run_job(job, writes=writes)
        jobs.append(job)
    await bench.drain()
    for job in jobs:
        bench.check_error(job, "restart")
    # Without a prior job, and after restart, sample 0 has phase zero
    for job in (jobs[0], jobs[2]):
        sample = job["outputs"][0][0]
        assert abs(sample - (1 << 14)) <= 1, f"restart phase not zero: {sample}"
    assert abs(jobs[1]["outputs"][0][0] - (1 << 14)) > 100
    assert [job["constants"]["stamp_epoch"] for job in jobs] == [0, 0, 2, 2]
    assert unpack_job(dut.rotated_job.value.to_unsigned())["epoch"] == 2


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_estimate_raise_flag(dut):
    """An estimate write raises the epoch only with its raise flag, and is pending either way."""
    bench = Bench(dut, seed_of("raise flag"))
    await bench.start()
    n = 256
    channel = 13
    frequencies = [0x01010101, 0x02020202, 0x03030303]
    writes = [(channel, frequencies[0], 0), (channel, frequencies[1], 1), (channel, frequencies[2], 0)]
    jobs = []
    for symbol, write in enumerate(writes):
        await bench.step(estimate=write)
        samples = [complex(1 << 12, 0)] * n
        job = bench.make_job(samples, channel=channel, size=0, shift=2, cp=0,
                             start_count=1000 + 300 * symbol)
        await bench.run_job(job)
        jobs.append(job)
    # Raise flag set and an apply raise in the same cycle count once
    await bench.step(estimate=(channel, frequencies[2], 1), raise_channel=channel)
    await bench.drain()
    assert [job["constants"]["stamp_epoch"] for job in jobs] == [0, 1, 1]
    assert [job["constants"]["stamp_frequency"] for job in jobs] == frequencies
    assert bench.model.epoch[channel] == 2
    for job in jobs:
        bench.check_error(job, "raise flag")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_shift_and_rounding(dut):
    """Every shift scales by 2^shift, rounds half up, and clamps at the 18-bit range."""
    bench = Bench(dut, seed_of("shift"))
    await bench.start()
    generator = bench.random
    n = 256
    jobs = []
    for shift in range(16):
        frequency = generator.getrandbits(32)
        await bench.step(host=(shift, frequency))
        peak = max(1, 1 << (12 - shift)) if shift <= 12 else 1
        samples = random_samples(generator, peak, n)
        job = bench.make_job(
            samples, channel=shift, size=0, shift=shift, cp=2 * generator.randint(0, 32),
            start_count=generator.getrandbits(32),
        )
        await bench.run_job(job)
        jobs.append(job)
    # Zero frequency and phase: a plain shift of integers is exact
    await bench.step(host=(0, 0))
    exact = bench.make_job(
        random_samples(generator, 1 << 11, n), channel=0, size=0, shift=5, cp=0,
        start_count=0, restart=1,
    )
    await bench.run_job(exact)
    # Oversized input for its shift clamps rather than wrapping
    clamp_samples = [complex(32767, -32768), complex(-32768, 32767)] * (n // 2)
    clamp = bench.make_job(
        clamp_samples, channel=0, size=0, shift=15, cp=0, start_count=0, restart=1
    )
    await bench.run_job(clamp)
    await bench.drain()
    all_errors = []
    for job in jobs:
        outputs, references = bench.job_error(job)
        errors = outputs - references
        components = np.concatenate([errors.real, errors.imag])
        all_errors.append(components)
        worst = float(np.max(np.abs(components)))
        bound = component_bound(references)
        assert worst <= bound, f"shift {job['job']['shift']}: error {worst:.3f} LSB"
    components = np.concatenate(all_errors)
    bias = float(np.mean(components))
    dut._log.info(f"rounding: mean error {bias:.4f} LSB over {components.size} components")
    assert abs(bias) < 0.02, f"rounding bias {bias:.4f} LSB"
    outputs, references = bench.job_error(exact)
    assert np.array_equal(outputs, references), "exact shift differs"
    outputs, _ = bench.job_error(clamp)
    assert set(outputs.real) == {131071.0, -131072.0}
    assert set(outputs.imag) == {131071.0, -131072.0}


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_analysis_passes(dut):
    """Half-bin shift on the odd pass, exact even pass, per-buffer stamps."""
    bench = Bench(dut, seed_of("analysis"))
    await bench.start()
    generator = bench.random
    for buffer, size in enumerate([0, 1, 2, 3]):
        channel = 4 + buffer
        frequency = generator.getrandbits(32)
        await bench.step(estimate=(channel, frequency))
        n = 256 << size
        pilot = bench.make_job(
            random_samples(generator, 1 << 13, n), channel=channel, size=size, shift=2, cp=0,
            start_count=generator.getrandbits(32), copy=1, buffer=buffer,
        )
        await bench.run_job(pilot)
        # The channel moves on before its analysis, which keeps the pilot's stamp
        await bench.step(host=(channel, generator.getrandbits(32)), raise_channel=channel)
        later = bench.make_job(
            random_samples(generator, 1 << 13, n), channel=channel, size=size, shift=2, cp=0,
            start_count=generator.getrandbits(32),
        )
        await bench.run_job(later)
        samples = random_samples(generator, 92000, n)
        even = bench.make_job(samples, kind=KIND_ANALYSIS, pass_odd=0, buffer=buffer, size=size,
                              channel=channel, shift=3)
        odd = bench.make_job(samples, kind=KIND_ANALYSIS, pass_odd=1, buffer=buffer, size=size,
                             channel=channel, shift=3)
        await bench.run_job(even)
        await bench.run_job(odd)
        await bench.drain()
        for job in (even, odd):
            stamp = job["constants"]
            assert stamp["stamp_frequency"] == frequency
            assert stamp["stamp_epoch"] == pilot["constants"]["stamp_epoch"] == 1
        assert later["constants"]["stamp_epoch"] == 2
        bench.check_error(pilot, f"pilot N={n}")
        bench.check_error(odd, f"odd pass N={n}")
        outputs, references = bench.job_error(even)
        assert np.array_equal(outputs, references)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_random_back_to_back(dut):
    """Random records and analysis passes, back to back, with writes at random cycles."""
    bench = Bench(dut, seed_of("random"))
    await bench.start()
    generator = bench.random
    counts = [generator.getrandbits(32) for _ in range(16)]
    for channel in range(16):
        await bench.step(host=(channel, generator.getrandbits(32)))
    owners = {}
    jobs = []
    for _ in range(40):
        size = generator.choice([0, 0, 1, 1, 2])
        n = 256 << size
        if owners and generator.random() < 0.25:
            buffer = generator.choice(sorted(owners))
            samples = random_samples(generator, 80000, n)
            job = bench.make_job(
                samples, kind=KIND_ANALYSIS, pass_odd=generator.getrandbits(1), buffer=buffer,
                size=size, channel=owners[buffer], shift=generator.randint(0, 15),
            )
        else:
            channel = generator.randint(0, 15)
            shift = generator.randint(0, 15)
            peak = 1 << (15 - shift)
            samples = random_samples(generator, peak, n)
            prefix = 2 * generator.randint(0, n // 8)
            copy = int(generator.random() < 0.2)
            buffer = generator.randint(0, 3)
            if copy:
                owners[buffer] = channel
            job = bench.make_job(
                samples, channel=channel, size=size, shift=shift, cp=prefix,
                start_count=counts[channel], restart=int(generator.random() < 0.1),
                copy=copy, buffer=buffer,
            )
            counts[channel] = (counts[channel] + prefix + n + 2 * generator.randint(0, 50)) & MASK
        writes = {}
        for _ in range(generator.randint(0, 4)):
            step = generator.randint(0, n // 2 - 1)
            kind = generator.choice(["host", "estimate", "raise_channel"])
            channel = generator.randint(0, 15)
            writes.setdefault(step, {})
            if kind == "raise_channel":
                writes[step][kind] = channel
            elif kind == "estimate":
                writes[step][kind] = (channel, generator.getrandbits(32), generator.getrandbits(1))
            else:
                writes[step][kind] = (channel, generator.getrandbits(32))
        await bench.run_job(job, writes=writes)
        jobs.append(job)
        if generator.random() < 0.3:
            for _ in range(generator.randint(1, 20)):
                await bench.step()
    await bench.drain()
    worst = max(bench.check_error(job, "random") for job in jobs)
    dut._log.info(f"random back to back: {len(jobs)} jobs, worst error {worst:.1f} dB")
    frequencies = dut.channel_frequency.value.to_unsigned()
    for channel in range(16):
        assert (frequencies >> (32 * channel)) & MASK == bench.model.frequency[channel]


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_reset_mid_job(dut):
    """Reset in the middle of a job drops its words and clears every context."""
    bench = Bench(dut, seed_of("reset"))
    await bench.start()
    generator = bench.random
    n = 512
    await bench.step(host=(1, 0x11111111))
    await bench.step(host=(3, 0x22222222))
    job = bench.make_job(
        random_samples(generator, 1 << 14, n), channel=1, size=1, shift=1, cp=8,
        start_count=100,
    )
    feeds = list(bench.feeds(job))
    bench.jobs.remove(job)
    for feed in feeds[:100]:
        await bench.step(feed=feed)
    for _ in range(3):
        await bench.step(reset=True)
    # A job in the first cycle after reset sees cleared contexts
    after = bench.make_job(
        random_samples(generator, 1 << 14, n), channel=3, size=1, shift=1, cp=8,
        start_count=5000,
    )
    await bench.run_job(after, writes={0: {"host": (1, 0x33333333)}})
    await bench.drain()
    assert after["constants"]["stamp_frequency"] == 0
    bench.check_error(after, "after reset")
    frequencies = dut.channel_frequency.value.to_unsigned()
    assert frequencies == 0, "contexts not cleared by reset"
