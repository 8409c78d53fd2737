"""Magnitude tests against NumPy: extreme and random I/Q, exact latency, tags, reset."""

import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

LATENCY = 14


class MagnitudeBench:
    def __init__(self, dut, stream):
        self.dut = dut
        seed = cocotb.RANDOM_SEED * 100 + stream
        dut._log.info(f"operand seed {seed}")
        self.random = random.Random(seed)
        self.width = len(dut.in_i)
        self.tag_w = len(dut.in_tag)
        self.presented = []
        self.checked = 0
        self.dropped = 0
        self.worst = 0.0

    # Operands
    def edges(self):
        low = -(1 << (self.width - 1))
        high = (1 << (self.width - 1)) - 1
        values = [low, low + 1, low + 2, -1, 0, 1, high - 1, high]
        return [(i, q) for i in values for q in values]

    def random_pair(self):
        """Magnitudes spread over every octave, and some on the axes and diagonals."""
        low = -(1 << (self.width - 1))
        high = (1 << (self.width - 1)) - 1
        bits = self.random.randint(0, self.width - 1)
        i = self.random.randint(low, high) >> (self.width - 1 - bits)
        q = self.random.randint(low, high) >> (self.width - 1 - bits)
        shape = self.random.random()
        if shape < 0.05:
            q = 0
        elif shape < 0.10:
            i = 0
        elif shape < 0.15:
            q = i if self.random.random() < 0.5 else max(-i, low)
        return i, q, self.random.getrandbits(self.tag_w)

    # Cycle loop
    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.drive(None, reset=True)
        await RisingEdge(self.dut.clk)

    def drive(self, request, reset=False):
        dut = self.dut
        dut.rst_n.value = 0 if reset else 1
        dut.in_valid.value = 1 if request else 0
        if request:
            i, q, tag = request
        else:
            i = self.random.getrandbits(self.width) - (1 << (self.width - 1))
            q = self.random.getrandbits(self.width) - (1 << (self.width - 1))
            tag = self.random.getrandbits(self.tag_w)
        dut.in_i.value = i
        dut.in_q.value = q
        dut.in_tag.value = tag

    async def step(self, request=None, reset=False):
        self.drive(request, reset)
        self.presented.append((reset, request))
        await ReadOnly()
        self.check(len(self.presented) - 1)
        await RisingEdge(self.dut.clk)

    def check(self, cycle):
        dut = self.dut
        if cycle < 1:
            return
        source = cycle - LATENCY
        request = None
        if source >= 0:
            request = self.presented[source][1]
            if request and any(reset for reset, _ in self.presented[source:cycle]):
                self.dropped += 1
                request = None
        valid = int(dut.out_valid.value)
        if request is None:
            assert valid == 0, f"cycle {cycle}: magnitude without a request"
            return
        assert valid == 1, f"cycle {cycle}: request of cycle {source} lost"
        i, q, tag = request
        exact = float(np.hypot(np.float64(i), np.float64(q)))
        observed = int(dut.out_magnitude.value)
        error = abs(observed - exact)
        bound = exact * 2.0 ** -16 + 1.0
        assert error < bound, (
            f"cycle {cycle}: |({i}, {q})| = {exact:.3f}, got {observed}, error {error:.3f}")
        assert int(dut.out_tag.value) == tag, f"cycle {cycle}: tag {int(dut.out_tag.value)} != {tag}"
        self.worst = max(self.worst, error - exact * 2.0 ** -16)
        self.checked += 1

    async def run(self, schedule):
        """Each entry is a request, None for an idle cycle, or "reset"."""
        for entry in schedule:
            if entry == "reset":
                await self.step(reset=True)
            else:
                await self.step(entry)
        for _ in range(LATENCY + 2):
            await self.step()
        self.dut._log.info(f"{self.checked} magnitudes checked, worst error beyond the "
                           f"relative term {self.worst:.3f} LSB")

    def gapped(self, requests, idle_chance):
        schedule = []
        for request in requests:
            while self.random.random() < idle_chance:
                schedule.append(None)
            schedule.append(request)
        return schedule


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def extreme_operands(dut):
    bench = MagnitudeBench(dut, 1)
    await bench.start()
    requests = [(i, q, bench.random.getrandbits(bench.tag_w)) for i, q in bench.edges()]
    await bench.run(requests)
    assert bench.checked == len(requests)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_stream(dut):
    bench = MagnitudeBench(dut, 2)
    await bench.start()
    schedule = []
    total = 0
    for _ in range(30):
        burst = [bench.random_pair() for _ in range(bench.random.randint(1, 600))]
        total += len(burst)
        schedule += bench.gapped(burst, bench.random.choice([0.0, 0.0, 0.1, 0.5]))
    await bench.run(schedule)
    assert bench.checked == total


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def reset_mid_stream(dut):
    bench = MagnitudeBench(dut, 3)
    await bench.start()
    schedule = []
    total = 0
    for _ in range(8):
        burst = [bench.random_pair() for _ in range(bench.random.randint(LATENCY, 200))]
        total += len(burst)
        schedule += bench.gapped(burst, bench.random.choice([0.0, 0.2]))
        schedule += ["reset"] * bench.random.randint(1, LATENCY + 3)
    await bench.run(schedule)
    assert bench.dropped > 0
    assert bench.checked + bench.dropped == total
