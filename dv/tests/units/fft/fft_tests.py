"""FFT pipeline tests against numpy.fft."""

import numpy as np
import cocotb

from fft_bench import (
    SAMPLE_MAX,
    SIZES,
    FftBench,
    FftJob,
    check_jobs,
    gaussian,
    quantize,
    random_full_scale,
    random_job,
    sparse_impulses,
    sparse_tones,
    sqnr_db,
    tone,
)

MINIMUM_DB = 80.0
IDLE = 4096


class Sequence:
    """Numbers jobs, so every job word in a run is distinct."""

    def __init__(self, rng):
        self.rng = rng
        self.count = 0

    def job(self, samples, gap=0, label="", kind=0, analysis_pass=0, expected=None):
        self.count += 1
        word = random_job(self.rng, len(samples), kind, analysis_pass, self.count)
        name = f"{label or 'job'} #{self.count} N={len(samples)}"
        return FftJob(samples, word, expected=expected, gap=gap, label=name)


async def run_jobs(dut, jobs, bench=None, seed=1):
    if bench is None:
        bench = FftBench(dut, seed)
        await bench.start()
    stray, missing = await bench.run(jobs)
    return check_jobs(dut._log, jobs, stray, missing, MINIMUM_DB), bench


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def random_full_scale_data(dut):
    rng = np.random.default_rng(101)
    sequence = Sequence(rng)
    jobs = []
    for size, count in ((256, 6), (512, 4), (1024, 2), (2048, 2)):
        for _ in range(count):
            jobs.append(sequence.job(random_full_scale(rng, size), label="random"))
    worst, _ = await run_jobs(dut, jobs)
    dut._log.info(f"random full-scale: worst SQNR {worst:.1f} dB")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def single_tones(dut):
    rng = np.random.default_rng(102)
    sequence = Sequence(rng)
    amplitude = SAMPLE_MAX
    jobs = []
    for size in SIZES:
        frequencies = [0, 1, size // 2, size - 1, int(rng.integers(size)), rng.random() * size, 17.5]
        for frequency in frequencies:
            # A complex tone of modulus full scale keeps I and Q inside 18 bits
            phase = 2 * np.pi * rng.random()
            jobs.append(sequence.job(tone(size, frequency, amplitude, phase), label=f"tone f={frequency:.2f}"))
    worst, _ = await run_jobs(dut, jobs)
    dut._log.info(f"single tones: worst SQNR {worst:.1f} dB")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def sparse_inputs(dut):
    rng = np.random.default_rng(103)
    sequence = Sequence(rng)
    jobs = []
    for size in SIZES:
        for count in (1, 2, 7, 32):
            jobs.append(sequence.job(sparse_tones(rng, size, count, SAMPLE_MAX), label=f"{count} carriers"))
        impulse = np.zeros(size, complex)
        impulse[0] = SAMPLE_MAX - 1j * SAMPLE_MAX
        jobs.append(sequence.job(impulse, label="impulse at 0"))
        for count in (1, 3):
            jobs.append(sequence.job(sparse_impulses(rng, size, count, SAMPLE_MAX), label=f"{count} impulses"))
    worst, _ = await run_jobs(dut, jobs)
    dut._log.info(f"sparse inputs: worst SQNR {worst:.1f} dB")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def low_level_inputs(dut):
    # Lowest level that the input normalization delivers: a peak of 2^15 on one
    # component, which a rotation by 45 degrees brings to about 2^14.5 on each.
    rng = np.random.default_rng(104)
    sequence = Sequence(rng)
    jobs = []
    for size in SIZES:
        peak = 1 << 14
        jobs.append(sequence.job(quantize(random_full_scale(rng, size) / (1 << 17) * peak), label="uniform 2^14"))
        jobs.append(sequence.job(gaussian(rng, size, peak), label="gaussian 2^14"))
        jobs.append(sequence.job(tone(size, rng.random() * size, peak), label="tone 2^14"))
        jobs.append(sequence.job(sparse_tones(rng, size, 3, peak), label="3 carriers 2^14"))
    worst, bench = await run_jobs(dut, jobs)
    dut._log.info(f"low-level inputs: worst SQNR {worst:.1f} dB")

    # All-zero input must give exactly zero bins
    zero_jobs = [sequence.job(np.zeros(size, complex), label="zero") for size in SIZES]
    stray, missing = await bench.run(zero_jobs)
    check_jobs(dut._log, zero_jobs, stray, missing, MINIMUM_DB)
    for job in zero_jobs:
        assert not np.any(job.bins), f"{job.label}: nonzero bins for zero input"


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def doubled_size(dut):
    rng = np.random.default_rng(105)
    sequence = Sequence(rng)
    # Modulus at most full scale, so the half-bin rotation keeps I and Q in range
    limit = int(SAMPLE_MAX / np.sqrt(2))
    pairs = []
    for size in SIZES:
        cases = [
            ("random", rng.integers(-limit, limit + 1, size) + 1j * rng.integers(-limit, limit + 1, size)),
            ("half-bin tone", tone(size, int(rng.integers(size)) + 0.5, limit)),
            ("3 carriers", sparse_tones(rng, size, 3, limit)),
        ]
        for name, samples in cases:
            shift = np.exp(-1j * np.pi * np.arange(size) / size)
            odd = quantize(samples * shift)
            even_job = sequence.job(samples, label=f"{name} even", kind=1, analysis_pass=0)
            odd_job = sequence.job(odd, label=f"{name} odd", kind=1, analysis_pass=1)
            pairs.append((name, samples, even_job, odd_job))

    jobs = [job for pair in pairs for job in pair[2:]]
    bench = FftBench(dut, 5)
    await bench.start()
    stray, missing = await bench.run(jobs)
    check_jobs(dut._log, jobs, stray, missing, MINIMUM_DB)

    faults = []
    for name, samples, even_job, odd_job in pairs:
        size = len(samples)
        measured = np.zeros(2 * size, complex)
        measured[0::2] = even_job.bins
        measured[1::2] = odd_job.bins
        reference = np.fft.fft(samples, 2 * size)
        value = sqnr_db(reference, measured)
        dut._log.info(f"doubled size {2 * size} {name}: SQNR {value:.1f} dB against numpy.fft(x, {2 * size})")
        if value < MINIMUM_DB:
            faults.append(f"{2 * size} {name}: {value:.1f} dB")
    assert not faults, f"doubled-size DFT under {MINIMUM_DB} dB: {faults}"


def mixed_sequences(rng, gaps):
    """The three size sequences, each with no gap or with random gaps."""
    sequences = {
        "2048 then nine 256": [2048] + [256] * 9,
        "alternating 256/2048": [256, 2048] * 4,
        "random sizes": list(rng.choice(SIZES, 24, p=[0.4, 0.3, 0.15, 0.15])),
    }
    for name, sizes in sequences.items():
        for size in sizes:
            if not gaps:
                gap = 0
            elif rng.random() < 0.3:
                gap = 0
            elif rng.random() < 0.8:
                gap = int(rng.integers(1, 64))
            else:
                gap = int(rng.integers(64, 1500))
            yield name, int(size), gap


async def mixed_sizes(dut, gaps, seed):
    rng = np.random.default_rng(seed)
    sequence = Sequence(rng)
    jobs = [
        sequence.job(random_full_scale(rng, size), gap=gap, label=name)
        for name, size, gap in mixed_sequences(rng, gaps)
    ]
    worst, _ = await run_jobs(dut, jobs, seed=seed)
    dut._log.info(f"{len(jobs)} mixed jobs, gaps {gaps}: worst SQNR {worst:.1f} dB")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def mixed_sizes_back_to_back(dut):
    await mixed_sizes(dut, False, 106)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def mixed_sizes_random_gaps(dut):
    await mixed_sizes(dut, True, 107)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def latency(dut):
    rng = np.random.default_rng(108)
    sequence = Sequence(rng)
    alone = [sequence.job(random_full_scale(rng, size), gap=IDLE, label="alone") for size in SIZES]
    behind = []
    for size in SIZES:
        behind.append(sequence.job(random_full_scale(rng, 2048), gap=IDLE, label="leader"))
        behind.append(sequence.job(random_full_scale(rng, size), label="behind 2048"))
    again = [sequence.job(random_full_scale(rng, size), gap=IDLE, label="alone again") for size in SIZES]
    jobs = alone + behind + again
    await run_jobs(dut, jobs)

    rows = []
    for index, size in enumerate(SIZES):
        rows.append((size, alone[index].latency, behind[2 * index + 1].latency, again[index].latency))
        dut._log.info(
            f"latency N={size}: alone {alone[index].latency} cycles, behind a 2048 job "
            f"{behind[2 * index + 1].latency} cycles, alone after a 2048 job and {IDLE} idle cycles "
            f"{again[index].latency} cycles"
        )

    # After enough idle input the latency must not depend on what ran before
    for size, first, _, later in rows:
        assert first == later, f"N={size}: latency {first} after reset but {later} after a 2048 job and idle"
