"""Coarse search tests against the NumPy reference in search_model.py."""

import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

import search_model as model

NUM_RETENTION = 4
NUM_CHANNELS = 16
# Redraws of a stimulus that must meet conditions of its own
DRAWS = 50


def pack_config(pilots, range_d, detect, split):
    return pilots | (range_d << 6) | (detect << 11) | (split << 27)


class Job:
    """One search: settings, the Q-grid spectrum and what the reference allows."""

    def __init__(self, name, size, doubled, range_d, positions, detect, split, spectrum):
        self.name = name
        self.size = size
        self.doubled = doubled
        self.range_d = range_d
        self.positions = list(positions)
        self.detect = detect
        self.split = split
        self.spectrum = spectrum
        self.allowed = model.search(spectrum, self.positions, range_d, doubled, detect, split)
        self.exact = model.exact_result(spectrum, self.positions, range_d, doubled, detect, split)
        self.expected = None
        self.buffer = 0
        self.channel = 0
        self.loaded = Event()
        self.done = Event()
        self.result = None
        self.cycles = None
        self.reads = None

    def describe(self):
        return (f"{self.name}: N={256 << self.size} Q={2 if self.doubled else 1} D={self.range_d} "
                f"P={len(self.positions)} DETECT={self.detect} SPLIT={self.split}")


class SearchBench:
    def __init__(self, dut, stream):
        self.dut = dut
        seed = cocotb.RANDOM_SEED * 100 + stream
        dut._log.info(f"stimulus seed {seed}")
        self.random = random.Random(seed)
        self.numpy = np.random.default_rng(seed)
        self.table_ready_chance = 1.0
        self.cycle = 0
        self.started = None
        self.reads = 0
        self.results = []
        self.outcomes = {name: 0 for name in model.OUTCOME_NAMES.values()}
        self.clear = 0
        self.checked = 0

    # Stimulus
    def spectrum(self, size, doubled, positions, shift, shape="tone", noise_bits=None,
                 tags="spread", amplitude_bits=None, full_scale=False):
        """Noise on the Q grid with one tone per pilot at Q p_i + shift (mod QN)."""
        q_factor = 2 if doubled else 1
        grid = q_factor * (256 << size)
        noise_bits = self.random.randint(2, 12) if noise_bits is None else noise_bits
        sigma = 2.0 ** noise_bits
        i_values = np.rint(self.numpy.normal(0.0, sigma, grid))
        q_values = np.rint(self.numpy.normal(0.0, sigma, grid))
        if tags == "flat":
            tag_values = np.full(grid, self.random.randint(0, 15))
        elif tags == "random":
            tag_values = self.numpy.integers(0, 16, grid)
        else:
            base = self.random.randint(0, 12)
            tag_values = base + self.numpy.integers(0, 4, grid)
        amplitude_bits = (self.random.uniform(noise_bits + 1, 17.5) if amplitude_bits is None
                          else amplitude_bits)
        amplitude = 2.0 ** amplitude_bits
        weights = {"tone": [(0, 1.0)],
                   "split": [(0, 1.0), (1, self.random.uniform(0.8, 0.95))],
                   "both": [(-1, 0.9), (0, 1.0), (1, 0.9)],
                   "both_low": [(-1, 0.7), (0, 1.0), (1, 0.7)],
                   "both_mid": [(-1, 0.8), (0, 1.0), (1, 0.8)],
                   "one_side": [(0, 1.0), (1, 0.85)]}[shape]
        for position in positions:
            for offset, weight in weights:
                grid_bin = (q_factor * position + shift + offset) % grid
                phase = self.random.uniform(0, 2 * np.pi)
                i_values[grid_bin] = amplitude * weight * np.cos(phase)
                q_values[grid_bin] = amplitude * weight * np.sin(phase)
                tag_values[grid_bin] = tag_values[(q_factor * position + shift) % grid]
        i_values = np.clip(i_values, model.MANTISSA_MIN, model.MANTISSA_MAX).astype(np.int64)
        q_values = np.clip(q_values, model.MANTISSA_MIN, model.MANTISSA_MAX).astype(np.int64)
        # Some full-scale negative mantissas
        for _ in range(self.random.randint(0, 3) if full_scale else 0):
            grid_bin = self.random.randrange(grid)
            i_values[grid_bin] = model.MANTISSA_MIN
            if self.random.random() < 0.5:
                q_values[grid_bin] = model.MANTISSA_MIN
        return i_values, q_values, tag_values.astype(np.int64)

    def pilot_symbol(self, size, positions, tones, snr_db=30.0):
        """Time samples of a pilot symbol, noise included.

        tones(i) lists (offset in spacings, amplitude, phase) for pilot i,
        and every tone sits at p_i + offset.
        """
        n = 256 << size
        time = np.arange(n)
        samples = np.zeros(n, dtype=complex)
        amplitude = 2.0 ** 13
        for index, position in enumerate(positions):
            for offset, weight, phase in tones(index):
                samples += amplitude * weight * np.exp(
                    1j * (2 * np.pi * (position + offset) * time / n + phase))
        sigma = amplitude * 10.0 ** (-snr_db / 20) / np.sqrt(2)
        samples += sigma * (self.numpy.normal(size=n) + 1j * self.numpy.normal(size=n))
        return samples

    def grid_spectrum(self, samples, doubled):
        """Q-grid spectrum of the samples (zero-padded to 2N at Q = 2) as buffer bins.

        Each bin takes the smallest tag that fits its mantissas, sometimes
        one more, as the FFT's block floating point would leave it.
        """
        n = len(samples)
        values = np.fft.fft(samples, 2 * n if doubled else n)
        i_values = np.zeros(len(values), dtype=np.int64)
        q_values = np.zeros(len(values), dtype=np.int64)
        tags = np.zeros(len(values), dtype=np.int64)
        for grid_bin, value in enumerate(values):
            tag = self.random.choice([0, 0, 0, 1])
            while True:
                i_value = int(np.rint(value.real / 2.0 ** tag))
                q_value = int(np.rint(value.imag / 2.0 ** tag))
                if (model.MANTISSA_MIN <= min(i_value, q_value)
                        and max(i_value, q_value) <= model.MANTISSA_MAX):
                    break
                tag += 1
            i_values[grid_bin] = i_value
            q_values[grid_bin] = q_value
            tags[grid_bin] = tag
        assert tags.max() <= 15
        return i_values, q_values, tags

    def positions(self, size, count, near_edges=False, spacing=1):
        """Distinct positions, at least spacing apart on the circle of N bins."""
        n = 256 << size
        pool = list(range(0, 40)) + list(range(n - 40, n)) if near_edges else list(range(n))
        self.random.shuffle(pool)
        chosen = []
        for position in pool:
            if all(min((position - other) % n, (other - position) % n) >= spacing
                   for other in chosen):
                chosen.append(position)
                if len(chosen) == count:
                    break
        return chosen

    def random_job(self, name, size=None, doubled=None, range_d=None):
        size = self.random.choice([0, 0, 1]) if size is None else size
        doubled = self.random.random() < 0.4 if doubled is None else doubled
        if range_d is None:
            range_d = self.random.choice([0, 1, 2, self.random.randint(0, 31), 31])
        count = self.random.choice([1, 2, self.random.randint(1, 32), 32])
        positions = self.positions(size, count, near_edges=self.random.random() < 0.3)
        span = model.peak_span(range_d, doubled)
        shift = self.random.choice([-span, span, -span - 1, span + 1,
                                    self.random.randint(-span, span),
                                    self.random.randint(-span, span)])
        shape = self.random.choice(["tone", "tone", "split", "both"] if doubled else
                                   ["tone", "tone", "split"])
        tags = self.random.choice(["spread", "flat", "random"])
        detect = self.random.randint(256, min(2048, 128 * (2 * span + 1) + 256))
        split = self.random.randint(16384, 55000)
        spectrum = self.spectrum(size, doubled, positions, shift, shape=shape, tags=tags,
                                 full_scale=True)
        return Job(name, size, doubled, range_d, positions, detect, split, spectrum)

    # Cycle loop
    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.start_valid.value = 0
        dut.load_valid.value = 0
        dut.table_load_valid.value = 0
        dut.table_ready.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.table_ready_driver())

    async def table_ready_driver(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.dut.table_ready.value = int(self.random.random() < self.table_ready_chance)

    async def monitor(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if int(dut.rst_n.value):
                if int(dut.read_valid.value):
                    self.reads += 1
                if int(dut.start_valid.value) and int(dut.start_ready.value):
                    self.started = self.cycle
                    self.reads = 0
                if int(dut.done_valid.value):
                    self.results.append((self.cycle, int(dut.done_buffer.value),
                                         int(dut.done_outcome.value),
                                         dut.done_shift.value.to_signed(),
                                         self.cycle - self.started, self.reads))
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def load(self, job):
        dut = self.dut
        for index, position in enumerate(job.positions):
            dut.table_load_valid.value = 1
            dut.table_load_channel.value = job.channel
            dut.table_load_index.value = index
            dut.table_load_data.value = position
            await RisingEdge(dut.clk)
        dut.table_load_valid.value = 0
        words = model.buffer_words(job.spectrum, job.size, job.doubled,
                                   lambda: self.random.getrandbits(80))
        for address, word in words.items():
            dut.load_valid.value = 1
            dut.load_buffer.value = job.buffer
            dut.load_address.value = address
            dut.load_data.value = word
            await RisingEdge(dut.clk)
        dut.load_valid.value = 0
        job.loaded.set()

    async def request(self, job, gap=0):
        dut = self.dut
        for _ in range(gap):
            await RisingEdge(dut.clk)
        dut.start_valid.value = 1
        dut.start_buffer.value = job.buffer
        dut.start_channel.value = job.channel
        dut.start_size.value = job.size
        dut.start_doubled.value = int(job.doubled)
        dut.start_config.value = pack_config(len(job.positions), job.range_d, job.detect, job.split)
        while True:
            await ReadOnly()
            accepted = int(dut.start_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.start_valid.value = 0

    async def wait_result(self, count):
        while len(self.results) < count:
            await RisingEdge(self.dut.clk)

    def check(self, job, result):
        _, buffer, outcome, shift, cycles, reads = result
        job.result = (outcome, shift)
        job.cycles = cycles
        job.reads = reads
        assert buffer == job.buffer, f"{job.describe()}: result for buffer {buffer}"
        assert (outcome, shift) in job.allowed, (
            f"{job.describe()}: got {model.OUTCOME_NAMES[outcome]} d*={shift}, allowed "
            f"{sorted((model.OUTCOME_NAMES[o], d) for o, d in job.allowed)}")
        self.checked += 1
        self.outcomes[model.OUTCOME_NAMES[outcome]] += 1
        if len(job.allowed) == 1:
            self.clear += 1

    async def loader(self, jobs, first):
        """Loads each job as soon as the last search on its buffer has finished."""
        for number, job in enumerate(jobs):
            await self.wait_result(first + number + 1 - NUM_RETENTION)
            await self.load(job)

    async def run(self, jobs, gaps=False):
        """Runs the jobs back to back over the buffers and checks every result in order."""
        first = len(self.results)
        for number, job in enumerate(jobs):
            job.buffer = number % NUM_RETENTION
            job.channel = number % NUM_CHANNELS
        cocotb.start_soon(self.loader(jobs, first))
        for job in jobs:
            await job.loaded.wait()
            await self.request(job, self.random.choice([0, 0, 1, 5]) if gaps else 0)
        await self.wait_result(first + len(jobs))
        await RisingEdge(self.dut.clk)
        for job, result in zip(jobs, self.results[first:]):
            self.check(job, result)

    def summary(self):
        self.dut._log.info(f"{self.checked} searches checked, {self.clear} with one allowed "
                           f"result, outcomes {self.outcomes}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def edge_shifts_and_wrap(dut):
    """Pilots next to bin 0 and N - 1 with the tone at the ends of the peak range."""
    bench = SearchBench(dut, 1)
    await bench.start()
    jobs = []
    for size in (0, 1):
        for doubled in (False, True):
            for range_d in (0, 1, 31):
                span = model.peak_span(range_d, doubled)
                for shift in (-span, span):
                    positions = bench.positions(size, bench.random.randint(1, 6), near_edges=True,
                                                spacing=3)
                    spectrum = bench.spectrum(size, doubled, positions, shift, noise_bits=6,
                                              amplitude_bits=15)
                    detect = 512 if range_d else 256
                    job = Job(f"edge {shift}", size, doubled, range_d, positions, detect, 60000,
                              spectrum)
                    job.expected = (model.FOUND, shift)
                    jobs.append(job)
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        assert job.exact == job.expected, job.describe()
        assert job.result == job.expected, job.describe()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def ties_take_lowest_shift(dut):
    """Equal correlations everywhere, and two equal peaks of one pilot."""
    bench = SearchBench(dut, 2)
    await bench.start()
    jobs = []
    for doubled in (False, True):
        grid = (2 if doubled else 1) * 256
        flat = (np.full(grid, 1234), np.full(grid, -777), np.full(grid, 3))
        jobs.append(Job("flat", 0, doubled, 5, bench.positions(0, 7), 256, 65535, flat))
        i_values = np.zeros(grid, dtype=np.int64)
        q_values = np.zeros(grid, dtype=np.int64)
        tag_values = np.full(grid, 2, dtype=np.int64)
        position = bench.random.randrange(256)
        q_factor = 2 if doubled else 1
        for shift in (-3, 4):
            i_values[(q_factor * position + shift) % grid] = 50000
            q_values[(q_factor * position + shift) % grid] = -20000
        jobs.append(Job("two peaks", 0, doubled, 4, [position], 256, 30000,
                        (i_values, q_values, tag_values)))
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        assert len(job.allowed) == 1, job.describe()
        span = model.peak_span(job.range_d, job.doubled)
        expected_shift = -span if job.name == "flat" else -3
        assert job.result[1] == expected_shift, job.describe()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def repeated_shift_hits(dut):
    """D = 0 with pilots of alternating parity, so one shift sum is hit in adjacent cycles.

    The peak sum then only stays above its neighbor if every pilot's share of
    it arrives, which decides FOUND against SPLIT.
    """
    bench = SearchBench(dut, 8)
    await bench.start()
    jobs = []
    for size in (0, 1):
        n = 256 << size
        grid_i = np.zeros(n, dtype=np.int64)
        grid_q = np.zeros(n, dtype=np.int64)
        tags = np.full(n, 4, dtype=np.int64)
        positions = [(7 * index) % n for index in range(32)]
        for position in positions:
            grid_i[position] = 40000
            grid_q[(position + 1) % n] = -26000
        jobs.append(Job("adjacent hits", size, False, 0, positions, 256, 48000,
                        (grid_i, grid_q, tags)))
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        assert job.allowed == {(model.FOUND, 0)}, job.describe()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def outcome_rules(dut):
    """Every outcome, each well clear of its threshold.

    At Q = 1 the split test comes before DETECT, so plain noise splits and
    only a clean but weak peak ends as no pilot. At Q = 2 both neighbors
    must pass 3/4 of the peak, whatever SPLIT is.
    """
    bench = SearchBench(dut, 3)
    await bench.start()
    jobs = []
    for doubled in (False, True):
        size = bench.random.choice([0, 1])
        grid = (2 if doubled else 1) * (256 << size)
        # Spaced so that no pilot's tone bins land next to another's
        positions = bench.positions(size, 12, spacing=3)
        zero = (np.zeros(grid, dtype=np.int64), np.zeros(grid, dtype=np.int64),
                np.full(grid, 7, dtype=np.int64))
        cases = [("no pilots", [], 256, 30000, zero, model.NO_PILOT),
                 ("zero spectrum", positions, 256, 30000, zero, model.NO_PILOT)]
        noise = bench.spectrum(size, doubled, positions, 0, noise_bits=10, amplitude_bits=10,
                               tags="flat")
        cases.append(("noise only", positions, 2048, 30000, noise,
                      model.NO_PILOT if doubled else model.SPLIT))
        weak = bench.spectrum(size, doubled, positions, 4, noise_bits=10, amplitude_bits=13,
                              tags="flat")
        cases.append(("weak tone", positions, 2048, 30000, weak, model.NO_PILOT))
        tone = bench.spectrum(size, doubled, positions, 3, noise_bits=4, amplitude_bits=14)
        cases.append(("tone", positions, 768, 30000, tone, model.FOUND))
        split = bench.spectrum(size, doubled, positions, -2, shape="split", noise_bits=4,
                               amplitude_bits=14)
        cases.append(("split pair", positions, 768, 30000, split,
                      model.FOUND if doubled else model.SPLIT))
        if doubled:
            both = bench.spectrum(size, doubled, positions, 5, shape="both", noise_bits=4,
                                  amplitude_bits=14)
            cases.append(("both neighbors", positions, 768, 30000, both, model.AMBIGUOUS))
            low = bench.spectrum(size, doubled, positions, -6, shape="both_low", noise_bits=4,
                                 amplitude_bits=14)
            cases.append(("both under 3/4, SPLIT low", positions, 768, 30000, low, model.FOUND))
            middle = bench.spectrum(size, doubled, positions, 8, shape="both_mid", noise_bits=4,
                                    amplitude_bits=14)
            cases.append(("both over 3/4, SPLIT high", positions, 768, 62000, middle,
                          model.AMBIGUOUS))
            one = bench.spectrum(size, doubled, positions, -7, shape="one_side", noise_bits=4,
                                 amplitude_bits=14)
            cases.append(("one neighbor", positions, 768, 30000, one, model.FOUND))
        for name, pilots, detect, split, spectrum, outcome in cases:
            job = Job(name, size, doubled, 6, pilots, detect, split, spectrum)
            job.expected = outcome
            jobs.append(job)
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        assert len(job.allowed) == 1, f"{job.describe()} is not clear of its thresholds"
        assert job.exact[0] == job.expected, job.describe()
        assert job.result[0] == job.expected, job.describe()


def two_pass_jobs(bench, name, size, range_d, positions, samples, detect, split):
    """The Q = 1 search of a pilot symbol and the Q = 2 search that its odd pass allows."""
    return [Job(f"{name} Q=1", size, False, range_d, positions, detect, split,
                bench.grid_spectrum(samples, False)),
            Job(f"{name} Q=2", size, True, range_d, positions, detect, split,
                bench.grid_spectrum(samples, True))]


def reference_gives(job, outcome, shifts):
    """Every result the reference allows has this outcome and a shift among shifts.

    A tone half a spacing off can leave the two Q = 1 peaks inside the error
    band of each other, so both shifts may be allowed there.
    """
    return all(allowed == outcome and shift in shifts for allowed, shift in job.allowed)


def assert_outcome(job, outcome, shifts):
    assert reference_gives(job, outcome, shifts), (
        f"{job.describe()}: reference allows "
        f"{sorted((model.OUTCOME_NAMES[o], d) for o, d in job.allowed)}")
    assert job.result in job.allowed, job.describe()


def neighbor_ratios(job, shift):
    values = model.exact_values(job.spectrum, job.positions, job.range_d, job.doubled)
    return values[shift - 1] / values[shift], values[shift + 1] / values[shift]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def half_spacing_tone(dut):
    """A tone k + 1/2 spacings off splits at Q = 1 and is found at Q = 2.

    Both Q = 2 neighbors sit near 2/pi of the peak, which is above SPLIT
    here, so only the fixed 3/4 ratio keeps the outcome at FOUND.
    """
    bench = SearchBench(dut, 9)
    await bench.start()
    range_d = 8
    split = 32768
    cases = []
    for size in (0, 1):
        for k in (-range_d - 1, bench.random.randint(-range_d, range_d - 1), range_d):
            positions = bench.positions(size, 12, spacing=3)
            phases = [bench.random.uniform(0, 2 * np.pi) for _ in positions]
            samples = bench.pilot_symbol(size, positions,
                                         lambda index: [(k + 0.5, 1.0, phases[index])])
            cases.append((k, two_pass_jobs(bench, f"tone at {k} + 1/2", size, range_d,
                                           positions, samples, 512, split)))
    await bench.run([job for _, pair in cases for job in pair])
    bench.summary()
    for k, (even, doubled) in cases:
        assert_outcome(even, model.SPLIT, (k, k + 1))
        assert_outcome(doubled, model.FOUND, (2 * k + 1,))
        for ratio in neighbor_ratios(doubled, 2 * k + 1):
            assert split / 65536 < ratio < 0.7, f"{doubled.describe()}: neighbor ratio {ratio:.3f}"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def two_tones_within_a_spacing(dut):
    """Two tones 0.6 spacings apart around k + 1/2 split at Q = 1 and are ambiguous at Q = 2.

    The second tone's phase steps evenly over the pilots. SPLIT is set above
    both Q = 2 neighbors, so only the fixed 3/4 ratio gives AMBIGUOUS.
    """
    bench = SearchBench(dut, 10)
    await bench.start()
    range_d = 8
    split = 62000
    cases = []
    for size, count in ((0, 12), (1, 16)):
        k = bench.random.randint(-range_d, range_d - 1)
        positions = bench.positions(size, count, spacing=3)
        phases = [bench.random.uniform(0, 2 * np.pi) for _ in positions]

        def tones(index, k=k, phases=phases, count=count):
            step = 2 * np.pi * (index + 0.5) / count
            return [(k + 0.2, 1.0, phases[index]), (k + 0.8, 1.0, phases[index] + step)]

        samples = bench.pilot_symbol(size, positions, tones)
        cases.append((k, two_pass_jobs(bench, f"tones at {k} + 0.2 and 0.8", size, range_d,
                                       positions, samples, 512, split)))
    await bench.run([job for _, pair in cases for job in pair])
    bench.summary()
    for k, (even, doubled) in cases:
        assert_outcome(even, model.SPLIT, (k, k + 1))
        assert_outcome(doubled, model.AMBIGUOUS, (2 * k + 1,))
        for ratio in neighbor_ratios(doubled, 2 * k + 1):
            assert 0.8 < ratio < split / 65536, f"{doubled.describe()}: neighbor ratio {ratio:.3f}"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def detect_after_split(dut):
    """DETECT is applied at the final Q only.

    A tone k + 1/2 spacings off has a peak-to-mean ratio under DETECT at
    Q = 1, splits there, and passes DETECT at Q = 2. Noise alone splits at
    Q = 1 as well and ends as no pilot at Q = 2.
    """
    bench = SearchBench(dut, 11)
    await bench.start()
    range_d = 8
    detect = 1280

    # Pilots closer than D spacings put each other's tones into the other shifts and pull
    # the Q = 2 ratio down (5.76 with stimulus seed 23), so we redraw until the pattern
    # leaves DETECT well between the two grids
    for _ in range(DRAWS):
        positions = bench.positions(0, 12, spacing=3)
        phases = [bench.random.uniform(0, 2 * np.pi) for _ in positions]
        k = bench.random.randint(-range_d, range_d - 1)
        samples = bench.pilot_symbol(0, positions,
                                     lambda index: [(k + 0.5, 1.0, phases[index])])
        tone = two_pass_jobs(bench, f"tone at {k} + 1/2", 0, range_d, positions, samples,
                             detect, 32768)
        even, doubled = tone
        low = model.peak_to_mean(even.spectrum, positions, range_d, False)
        high = model.peak_to_mean(doubled.spectrum, positions, range_d, True)
        if (low < 0.8 * detect / 256 and high > 1.2 * detect / 256
                and reference_gives(even, model.SPLIT, (k, k + 1))
                and reference_gives(doubled, model.FOUND, (2 * k + 1,))):
            break
    for _ in range(DRAWS):
        noise = two_pass_jobs(bench, "noise", 0, range_d, positions,
                              bench.pilot_symbol(0, positions, lambda index: [], snr_db=-20.0),
                              detect, 32768)
        if (reference_gives(noise[0], model.SPLIT, range(-range_d, range_d + 1))
                and reference_gives(noise[1], model.NO_PILOT,
                                    range(-2 * range_d - 1, 2 * range_d + 2))):
            break

    await bench.run(tone + noise)
    bench.summary()
    dut._log.info(f"peak-to-mean {low:.2f} at Q = 1 and {high:.2f} at Q = 2, "
                  f"DETECT {detect / 256:.2f}")
    assert low < 0.8 * detect / 256 and high > 1.2 * detect / 256, "stimulus misses DETECT"
    assert_outcome(even, model.SPLIT, (k, k + 1))
    assert_outcome(doubled, model.FOUND, (2 * k + 1,))
    assert_outcome(noise[0], model.SPLIT, range(-range_d, range_d + 1))
    assert_outcome(noise[1], model.NO_PILOT, range(-2 * range_d - 1, 2 * range_d + 2))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def tone_beyond_range(dut):
    """A tone D + 0.45 spacings off lands on d* = 2D + 1 at Q = 2, both signs, D = 8 and 31."""
    bench = SearchBench(dut, 12)
    await bench.start()
    cases = []
    for size, range_d in ((0, 8), (1, 31)):
        for sign in (-1, 1):
            positions = bench.positions(size, 10, spacing=3)
            phases = [bench.random.uniform(0, 2 * np.pi) for _ in positions]
            offset = sign * (range_d + 0.45)
            samples = bench.pilot_symbol(size, positions,
                                         lambda index: [(offset, 1.0, phases[index])])
            cases.append((sign, range_d, two_pass_jobs(bench, f"tone at {offset}", size, range_d,
                                                       positions, samples, 512, 32768)))
    await bench.run([job for _, _, pair in cases for job in pair])
    bench.summary()
    for sign, range_d, (even, doubled) in cases:
        assert_outcome(even, model.SPLIT, (sign * range_d,))
        assert_outcome(doubled, model.FOUND, (sign * (2 * range_d + 1),))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def clean_pilot_at_fractional_offsets(dut):
    """Noise-free pilots at 2.3, 3.3 and -1.7 spacings with the top-level tracking settings.

    P = 8 pilots at least 12 bins apart, D = 8, DETECT 4.0 and SPLIT 0.6 must
    give FOUND at the nearest shift on the first pass.
    """
    bench = SearchBench(dut, 13)
    await bench.start()
    jobs = []
    for offset in (2.3, 3.3, -1.7):
        positions = bench.positions(0, 8, spacing=12)
        phases = [bench.random.uniform(0, 2 * np.pi) for _ in positions]
        samples = bench.pilot_symbol(0, positions, lambda index: [(offset, 1.0, phases[index])],
                                     snr_db=150.0)
        job = Job(f"clean pilot at {offset}", 0, False, 8, positions, 0x0400, 0x999A,
                  bench.grid_spectrum(samples, False))
        job.expected = (model.FOUND, round(offset))
        jobs.append(job)
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        assert job.allowed == {job.expected}, job.describe()
        assert job.result == job.expected, job.describe()


def clear_outcomes(jobs):
    """Outcomes of the jobs whose reference allows one result only."""
    return {outcome for job in jobs if len(job.allowed) == 1 for outcome, _ in job.allowed}


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def random_searches(dut):
    """Back-to-back searches over random patterns, sizes, grids, tags and table backpressure."""
    bench = SearchBench(dut, 4)
    await bench.start()
    bench.table_ready_chance = 0.6
    jobs = [bench.random_job(f"random {number}") for number in range(120)]

    # Some stimulus seeds draw no clear case of an outcome in 120 jobs, so we draw on
    while len(jobs) < 400 and clear_outcomes(jobs) != set(model.OUTCOME_NAMES):
        jobs.append(bench.random_job(f"random {len(jobs)}"))
    assert clear_outcomes(jobs) == set(model.OUTCOME_NAMES), "stimulus misses an outcome"

    await bench.run(jobs, gaps=True)
    bench.summary()
    assert bench.clear >= 0.9 * len(jobs), "too many results inside the error band"
    for name in ("FOUND", "NO_PILOT", "SPLIT", "AMBIGUOUS"):
        assert bench.outcomes[name] > 0, f"no {name} outcome in the random run"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def largest_size(dut):
    """N = 2,048 at both grids."""
    bench = SearchBench(dut, 5)
    await bench.start()
    jobs = [bench.random_job("2048 even", size=3, doubled=False),
            bench.random_job("2048 doubled", size=3, doubled=True)]
    await bench.run(jobs)
    bench.summary()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_mid_search(dut):
    """A reset cuts a search short, and the next search runs as usual."""
    bench = SearchBench(dut, 6)
    await bench.start()

    # A search over a few pilots can end inside the 200 cycles before the reset
    for _ in range(DRAWS):
        job = bench.random_job("cut", size=0, doubled=True, range_d=31)
        if len(job.positions) >= 16:
            break
    await bench.load(job)
    await bench.request(job)
    for _ in range(bench.random.randint(5, 200)):
        await RisingEdge(dut.clk)
    assert not bench.results, f"{job.describe()}: the search ended before the reset"
    dut.rst_n.value = 0
    for _ in range(bench.random.randint(1, 4)):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert not int(dut.busy.value) and not int(dut.read_valid.value)
    assert not bench.results, "a search cut by reset gave a result"
    jobs = [bench.random_job(f"after reset {number}") for number in range(3)]
    await bench.run(jobs)
    bench.summary()


def window_words(job):
    """Buffer words that hold a bin of some pilot's correlation window, counted per segment."""
    n = 256 << job.size
    low = -job.range_d - 1
    # Even bins X(k) for k = p - D - 1 .. p + D + 1, odd-pass bins j = p - D - 1 .. p + D
    segments = [job.range_d + 1] + ([job.range_d] if job.doubled else [])
    words = 0
    for position in job.positions:
        for high in segments:
            first = (position + low) % n
            words += (first + high - low) // 2 - first // 2 + 1
    return words


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def search_cycles(dut):
    """Cycles from the accepted start to the result for P = 17 and D = 8."""
    bench = SearchBench(dut, 7)
    await bench.start()
    jobs = []
    for doubled in (False, True):
        positions = bench.positions(1, 17)
        spectrum = bench.spectrum(1, doubled, positions, 3, noise_bits=5, amplitude_bits=15)
        jobs.append(Job("cycles", 1, doubled, 8, positions, 512, 60000, spectrum))
    await bench.run(jobs)
    for job in jobs:
        q_factor = 2 if job.doubled else 1
        budget = len(job.positions) * (2 * q_factor * job.range_d + 3) / 2
        needed = window_words(job)
        dut._log.info(f"{job.describe()}: {job.cycles} cycles, {job.reads} buffer reads, "
                      f"{needed} words hold window bins, P (2QD + 3) / 2 = {budget:.1f}")
        assert job.reads <= needed, job.describe()
        assert job.cycles <= job.reads + q_factor * (job.range_d + 1) + 64, job.describe()
