"""Stimulus, packing and checking for the FFT pipeline testbench."""

import re
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[4]
DEFS = ROOT / "rtl" / "mcf_defs.vh"

CLOCK_PS = 2034
SAMPLE_BITS = 18
SAMPLE_MIN = -(1 << (SAMPLE_BITS - 1))
SAMPLE_MAX = (1 << (SAMPLE_BITS - 1)) - 1
SIZES = (256, 512, 1024, 2048)


def read_defines(path=DEFS):
    """Return every `define of the header as an int or a (high, low) field."""
    defines = {}
    pattern = re.compile(r"^\s*`define\s+(\w+)\s+(.+?)\s*(//.*)?$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        name, text = match.group(1), match.group(2).strip()
        field = re.fullmatch(r"(\d+)\s*:\s*(\d+)", text)
        sized = re.fullmatch(r"\d+'[dDbBhH]([0-9a-fA-F_]+)", text)
        if field:
            defines[name] = (int(field.group(1)), int(field.group(2)))
        elif sized:
            base = {"d": 10, "b": 2, "h": 16}[text.split("'")[1][0].lower()]
            defines[name] = int(sized.group(1).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            defines[name] = int(text)
    return defines


DEFINES = read_defines()


def field_range(name):
    value = DEFINES[name]
    if isinstance(value, tuple):
        return value
    return value, value


def pack_job(**fields):
    """Build a job word from MCF_JOB_<NAME> fields given in lower case."""
    word = 0
    for name, value in fields.items():
        # pass is a Python keyword, so callers spell it pass_
        high, low = field_range("MCF_JOB_" + name.rstrip("_").upper())
        width = high - low + 1
        if value < 0 or value >= (1 << width):
            raise ValueError(f"job field {name}={value} does not fit {width} bits")
        word |= value << low
    return word


def job_field(word, name):
    high, low = field_range("MCF_JOB_" + name.upper())
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def size_code(size):
    return SIZES.index(size)


def random_job(rng, size, kind=0, analysis_pass=0, sequence=0):
    """Job word with random bystander fields and the sequence number as symbol."""
    return pack_job(
        kind=kind,
        pass_=analysis_pass,
        copy=int(rng.integers(2)),
        buffer=int(rng.integers(4)),
        channel=int(rng.integers(16)),
        type=int(rng.integers(3)),
        size=size_code(size),
        order=int(rng.integers(5)),
        generation=int(rng.integers(4)),
        restart=int(rng.integers(2)),
        shift=int(rng.integers(16)),
        cp=int(rng.integers(size // 4 + 1)) & ~1,
        symbol=sequence & 0xFFFF,
        start_count=int(rng.integers(1 << 32)),
        reorder_base=int(rng.integers(1 << 12)),
        epoch=int(rng.integers(16)),
        frequency=int(rng.integers(1 << 32)),
    )


# Sample and word packing


def to_field(value, bits):
    return int(value) & ((1 << bits) - 1)


def from_field(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_sample(sample):
    real, imag = int(sample.real), int(sample.imag)
    assert SAMPLE_MIN <= real <= SAMPLE_MAX and SAMPLE_MIN <= imag <= SAMPLE_MAX
    return (to_field(imag, SAMPLE_BITS) << SAMPLE_BITS) | to_field(real, SAMPLE_BITS)


def feeder_words(samples):
    """Words of one job in feeder order as (index, 72-bit word)."""
    size = len(samples)
    quarter = size // 4
    words = []
    for step in range(size // 2):
        index = step // 2 if step % 2 == 0 else (step - 1) // 2 + quarter
        low = pack_sample(samples[2 * index])
        high = pack_sample(samples[2 * index + 1])
        words.append((index, (high << 36) | low))
    return words


def unpack_bin(value):
    real = from_field(value, SAMPLE_BITS)
    imag = from_field(value >> SAMPLE_BITS, SAMPLE_BITS)
    tag = (value >> 36) & 0xF
    return complex(real, imag) * float(1 << tag), tag


def unpack_pair(word):
    low, low_tag = unpack_bin(word & ((1 << 40) - 1))
    high, high_tag = unpack_bin(word >> 40)
    return low, high, low_tag, high_tag


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def sqnr_db(reference, measured):
    signal = float(np.sum(np.abs(reference) ** 2))
    noise = float(np.sum(np.abs(measured - reference) ** 2))
    if noise == 0.0:
        return float("inf")
    return 10.0 * np.log10(signal / noise)


def quantize(samples):
    """Round to 18-bit integers, saturating."""
    real = np.clip(np.round(samples.real), SAMPLE_MIN, SAMPLE_MAX)
    imag = np.clip(np.round(samples.imag), SAMPLE_MIN, SAMPLE_MAX)
    return real + 1j * imag


# Signal classes


def random_full_scale(rng, size):
    real = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size)
    imag = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, size)
    return real + 1j * imag


def tone(size, frequency, amplitude, phase=0.0):
    n = np.arange(size)
    return quantize(amplitude * np.exp(1j * (2 * np.pi * frequency * n / size + phase)))


def sparse_tones(rng, size, count, peak):
    """Few carriers at random bins with random phases, scaled to the given peak."""
    bins = rng.choice(size, count, replace=False)
    spectrum = np.zeros(size, complex)
    spectrum[bins] = np.exp(2j * np.pi * rng.random(count))
    signal = np.fft.ifft(spectrum)
    scale = peak / np.max(np.maximum(np.abs(signal.real), np.abs(signal.imag)))
    return quantize(signal * scale)


def sparse_impulses(rng, size, count, peak):
    signal = np.zeros(size, complex)
    where = rng.choice(size, count, replace=False)
    signal[where] = rng.integers(-peak, peak + 1, count) + 1j * rng.integers(-peak, peak + 1, count)
    return signal


def gaussian(rng, size, peak):
    signal = rng.standard_normal(size) + 1j * rng.standard_normal(size)
    scale = peak / np.max(np.maximum(np.abs(signal.real), np.abs(signal.imag)))
    return quantize(signal * scale)


# Testbench

INPUT_NAMES = ("rotated_valid", "rotated_first", "rotated_last", "rotated_index", "rotated_data",
               "rotated_job")


class InputPort:
    """Cached input handles that are written only when their level changes.

    The bench is the only driver of these inputs, so a skipped write of an unchanged
    level leaves the simulation as it was, and a write costs a scheduler pass.
    """

    def __init__(self, dut, names):
        self.handles = {name: getattr(dut, name) for name in names}
        self.levels = dict.fromkeys(names)

    def drive(self, name, level):
        if self.levels[name] != level:
            self.levels[name] = level
            self.handles[name].value = level


class FftJob:
    def __init__(self, samples, job, expected=None, gap=0, label=""):
        self.samples = np.asarray(samples, complex)
        self.size = len(self.samples)
        self.job = job
        self.expected = np.fft.fft(self.samples) if expected is None else expected
        self.gap = gap
        self.label = label
        self.words = feeder_words(self.samples)
        self.bins = np.zeros(self.size, complex)
        self.tags = []
        self.indices = []
        self.input_cycle = None
        self.output_cycle = None
        self.errors = []

    @property
    def latency(self):
        return self.output_cycle - self.input_cycle

    def sqnr(self):
        return sqnr_db(self.expected, self.bins)


class FftBench:
    """Drives rotated_* one word a cycle and collects result_* per job in order."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.log = dut._log
        self.inputs = InputPort(dut, INPUT_NAMES)
        self.idle_input()

    def idle_input(self):
        for name in INPUT_NAMES:
            self.inputs.drive(name, 0)

    async def start(self, reset_cycles=8):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        self.dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def schedule(self, jobs):
        """Per-cycle input list, None for an idle cycle."""
        cycles = []
        for number, job in enumerate(jobs):
            cycles.extend([None] * job.gap)
            last = len(job.words) - 1
            for step, (index, word) in enumerate(job.words):
                cycles.append((number, step == 0, step == last, index, word, job.job))
        return cycles

    def drive_idle_noise(self):
        # Random payload on idle cycles, so a design that ignores rotated_valid is caught
        inputs = self.inputs
        inputs.drive("rotated_valid", 0)
        inputs.drive("rotated_first", 0)
        inputs.drive("rotated_last", 0)
        inputs.drive("rotated_index", int(self.rng.integers(1 << 11)))
        inputs.drive("rotated_data", int(self.rng.integers(1 << 62)) << 10 | int(self.rng.integers(1 << 10)))
        inputs.drive("rotated_job", int(self.rng.integers(1 << 63)))

    async def run(self, jobs, drain_cycles=6000, idle_noise=True):
        """Feed the jobs, collect every result word, check framing and order."""
        dut = self.dut
        cycles = self.schedule(jobs)
        expected = list(jobs)
        pending = 0
        current = None
        stray = []
        quiet = 0
        position = 0

        drive = self.inputs.drive
        clock_edge = RisingEdge(dut.clk)
        read_only = ReadOnly()
        result_valid = dut.result_valid
        result_first = dut.result_first
        result_last = dut.result_last
        result_index = dut.result_index
        result_data = dut.result_data
        result_job = dut.result_job

        while True:
            await clock_edge
            self.cycle += 1
            if position < len(cycles):
                entry = cycles[position]
                position += 1
                if entry is None:
                    if idle_noise:
                        self.drive_idle_noise()
                    else:
                        self.idle_input()
                else:
                    number, first, last, index, word, job_word = entry
                    drive("rotated_valid", 1)
                    drive("rotated_first", int(first))
                    drive("rotated_last", int(last))
                    drive("rotated_index", index)
                    drive("rotated_data", word)
                    drive("rotated_job", job_word)
                    if first:
                        jobs[number].input_cycle = self.cycle
            elif position == len(cycles):
                position += 1
                self.idle_input()

            await read_only
            if int(result_valid.value):
                quiet = 0
                first = int(result_first.value)
                last = int(result_last.value)
                index = int(result_index.value)
                data = int(result_data.value)
                job_word = int(result_job.value)
                if current is None:
                    if not expected:
                        stray.append((self.cycle, index))
                        continue
                    current = expected.pop(0)
                    current.output_cycle = self.cycle
                    if not first:
                        current.errors.append(f"first word at cycle {self.cycle} lacks result_first")
                elif first:
                    current.errors.append(f"result_first inside the job at word {len(current.indices)}")
                if job_word != current.job:
                    if not any("result_job" in text for text in current.errors):
                        current.errors.append(
                            f"result_job {job_word:#x} differs from the job fed {current.job:#x}"
                        )
                current.indices.append(index)
                if index < current.size // 2:
                    low, high, low_tag, high_tag = unpack_pair(data)
                    current.bins[2 * index] = low
                    current.bins[2 * index + 1] = high
                    current.tags.extend([low_tag, high_tag])
                words = len(current.indices)
                if last or words >= current.size // 2:
                    if not last:
                        current.errors.append(f"no result_last on word {words - 1}")
                    elif words != current.size // 2:
                        current.errors.append(f"result_last after {words} words, expected {current.size // 2}")
                    self.check_indices(current)
                    pending += 1
                    current = None
            else:
                quiet += 1
                if position > len(cycles) and quiet > drain_cycles:
                    break
                if position > len(cycles) and not expected and current is None and quiet > 256:
                    break

        missing = [job.label for job in expected]
        if current is not None:
            current.errors.append(f"job stopped after {len(current.indices)} words")
        return stray, missing

    def check_indices(self, job):
        words = job.size // 2
        if sorted(job.indices) != list(range(words)):
            repeated = len(job.indices) - len(set(job.indices))
            job.errors.append(f"indices are not a permutation of 0..{words - 1} ({repeated} repeated)")
            return
        bits = words.bit_length() - 1
        order = [bit_reverse(step, bits) for step in range(words)]
        if job.indices != order:
            job.errors.append(f"emission order is not bit-reversed k: starts {job.indices[:8]}")


def check_jobs(log, jobs, stray, missing, minimum_db=80.0):
    """Log SQNR and latency per job, and fail on any framing or accuracy fault."""
    faults = []
    if stray:
        faults.append(f"{len(stray)} result words outside any job, first at cycle {stray[0][0]}")
    if missing:
        faults.append(f"no output for {len(missing)} jobs: {missing[:4]}")
    worst = float("inf")
    for job in jobs:
        if job.output_cycle is None:
            continue
        value = job.sqnr()
        worst = min(worst, value)
        tags = f"tags {min(job.tags)}..{max(job.tags)}" if job.tags else "no tags"
        log.info(f"{job.label}: SQNR {value:.1f} dB, latency {job.latency} cycles, {tags}")
        for text in job.errors:
            faults.append(f"{job.label}: {text}")
        if value < minimum_db:
            faults.append(f"{job.label}: SQNR {value:.1f} dB under {minimum_db} dB")
    if faults:
        for text in faults[:20]:
            log.error(text)
        raise AssertionError(f"{len(faults)} faults, first: {faults[0]}")
    return worst
