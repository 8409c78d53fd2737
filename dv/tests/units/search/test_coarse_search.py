"""Coarse search tests against the NumPy reference in search_model.py."""

import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

import search_model as model

NUM_RETENTION = 4
NUM_CHANNELS = 16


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
        span = (2 if doubled else 1) * range_d
        shift = self.random.choice([-span, span, self.random.randint(-span, span)])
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
    """Pilots next to bin 0 and N - 1 with the tone at the ends of the range."""
    bench = SearchBench(dut, 1)
    await bench.start()
    jobs = []
    for size in (0, 1):
        for doubled in (False, True):
            for range_d in (0, 1, 31):
                span = (2 if doubled else 1) * range_d
                for shift in (-span, span):
                    positions = bench.positions(size, bench.random.randint(1, 6), near_edges=True,
                                                spacing=3)
                    spectrum = bench.spectrum(size, doubled, positions, shift, noise_bits=6,
                                              amplitude_bits=15)
                    detect = 512 if range_d else 256
                    jobs.append(Job(f"edge {shift}", size, doubled, range_d, positions, detect,
                                    60000, spectrum))
    await bench.run(jobs)
    bench.summary()
    for job in jobs:
        span = (2 if job.doubled else 1) * job.range_d
        assert job.exact[0] == model.FOUND and abs(job.exact[1]) == span, job.describe()
        assert job.result == job.exact, job.describe()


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
        span = (2 if job.doubled else 1) * job.range_d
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
async def no_pilot_and_split_rules(dut):
    """Every outcome, each well clear of its threshold."""
    bench = SearchBench(dut, 3)
    await bench.start()
    jobs = []
    for doubled in (False, True):
        size = bench.random.choice([0, 1])
        grid = (2 if doubled else 1) * (256 << size)
        positions = bench.positions(size, 12)
        zero = (np.zeros(grid, dtype=np.int64), np.zeros(grid, dtype=np.int64),
                np.full(grid, 7, dtype=np.int64))
        jobs.append(Job("no pilots", size, doubled, 6, [], 256, 30000, zero))
        jobs.append(Job("zero spectrum", size, doubled, 6, positions, 256, 30000, zero))
        noise = bench.spectrum(size, doubled, positions, 0, noise_bits=10, amplitude_bits=10,
                               tags="flat")
        jobs.append(Job("noise only", size, doubled, 6, positions, 2048, 30000, noise))
        tone = bench.spectrum(size, doubled, positions, 3, noise_bits=4, amplitude_bits=14)
        jobs.append(Job("tone", size, doubled, 6, positions, 768, 30000, tone))
        split = bench.spectrum(size, doubled, positions, -2, shape="split", noise_bits=4,
                               amplitude_bits=14)
        jobs.append(Job("split pair", size, doubled, 6, positions, 768, 30000, split))
        if doubled:
            both = bench.spectrum(size, doubled, positions, 5, shape="both", noise_bits=4,
                                  amplitude_bits=14)
            jobs.append(Job("both neighbors", size, doubled, 6, positions, 768, 30000, both))
            one = bench.spectrum(size, doubled, positions, -7, shape="one_side", noise_bits=4,
                                 amplitude_bits=14)
            jobs.append(Job("one neighbor", size, doubled, 6, positions, 768, 30000, one))
    await bench.run(jobs)
    bench.summary()
    expected = {("no pilots", False): model.NO_PILOT, ("zero spectrum", False): model.NO_PILOT,
                ("noise only", False): model.NO_PILOT, ("tone", False): model.FOUND,
                ("split pair", False): model.SPLIT, ("no pilots", True): model.NO_PILOT,
                ("zero spectrum", True): model.NO_PILOT, ("noise only", True): model.NO_PILOT,
                ("tone", True): model.FOUND, ("split pair", True): model.FOUND,
                ("both neighbors", True): model.AMBIGUOUS, ("one neighbor", True): model.FOUND}
    for job in jobs:
        assert len(job.allowed) == 1, f"{job.describe()} is not clear of its thresholds"
        assert job.result[0] == expected[(job.name, job.doubled)], job.describe()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def random_searches(dut):
    """Back-to-back searches over random patterns, sizes, grids, tags and table backpressure."""
    bench = SearchBench(dut, 4)
    await bench.start()
    bench.table_ready_chance = 0.6
    jobs = [bench.random_job(f"random {number}") for number in range(120)]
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
    job = bench.random_job("cut", size=0, doubled=True, range_d=31)
    await bench.load(job)
    await bench.request(job)
    for _ in range(bench.random.randint(5, 200)):
        await RisingEdge(dut.clk)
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
        span = (2 if job.doubled else 1) * job.range_d
        budget = len(job.positions) * (2 * span + 3) / 2
        dut._log.info(f"{job.describe()}: {job.cycles} cycles, {job.reads} buffer reads, "
                      f"budget term P (2QD + 3) / 2 = {budget:.1f}")
        assert job.reads <= budget + 1.5 * len(job.positions), job.describe()
        assert job.cycles <= job.reads + span + 64, job.describe()
