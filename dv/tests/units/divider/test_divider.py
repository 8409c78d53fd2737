"""Divider tests: Python integer quotients, exact latency, tags, saturation, reset."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge


class DividerBench:
    def __init__(self, dut, stream):
        self.dut = dut
        seed = cocotb.RANDOM_SEED * 100 + stream
        dut._log.info(f"operand seed {seed}")
        self.random = random.Random(seed)
        self.numerator_w = len(dut.s_numerator)
        self.denominator_w = len(dut.s_denominator)
        self.tag_w = len(dut.s_tag)
        self.quotient_w = len(dut.m_quotient)
        self.fraction_w = int(dut.FRACTION_W.value)
        self.integer_w = self.quotient_w - self.fraction_w
        self.latency = self.quotient_w + 2
        self.quotient_max = (1 << self.quotient_w) - 1
        self.presented = []
        self.checked = 0
        self.dropped = 0
        self.kinds = {"zero": 0, "saturated": 0, "below_one": 0, "above_one": 0}

    def expected(self, numerator, denominator):
        if denominator == 0:
            return self.quotient_max, True, True
        quotient = (numerator << self.fraction_w) // denominator
        if quotient > self.quotient_max:
            return self.quotient_max, True, False
        return quotient, False, False

    def count_kind(self, quotient, saturated, zero):
        if zero:
            self.kinds["zero"] += 1
        elif saturated:
            self.kinds["saturated"] += 1
        elif quotient < (1 << self.fraction_w):
            self.kinds["below_one"] += 1
        else:
            self.kinds["above_one"] += 1

    def assert_all_kinds_seen(self):
        kinds = dict(self.kinds)
        if self.integer_w == 0:
            del kinds["above_one"]
        assert all(kinds.values()), self.kinds

    # Operands
    def operand(self, width):
        length = self.random.randint(0, width)
        return self.random.getrandbits(length) if length else 0

    def edges(self, width):
        top = (1 << width) - 1
        values = {0, 1, 2, 3, top, top - 1, 1 << (width - 1), (1 << (width - 1)) - 1}
        return sorted(values)

    def near_boundary(self):
        """A pair whose quotient sits next to one, next to the limit, or next to a step."""
        denominator = self.operand(self.denominator_w) or 1
        choice = self.random.randrange(3)
        if choice == 0:
            target = denominator << self.integer_w
        elif choice == 1:
            target = denominator
        else:
            target = (denominator * self.random.getrandbits(self.quotient_w)) >> self.fraction_w
        numerator = target + self.random.randint(-2, 2)
        numerator = min(max(numerator, 0), (1 << self.numerator_w) - 1)
        return numerator, denominator

    def random_request(self):
        if self.random.random() < 0.3:
            numerator, denominator = self.near_boundary()
        else:
            numerator = self.operand(self.numerator_w)
            denominator = self.operand(self.denominator_w)
            if self.random.random() < 0.02:
                denominator = 0
        return numerator, denominator, self.random.getrandbits(self.tag_w)

    # Cycle loop
    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.drive(None, reset=True)
        await RisingEdge(self.dut.clk)

    def drive(self, request, reset=False):
        dut = self.dut
        dut.rst_n.value = 0 if reset else 1
        dut.s_valid.value = 1 if request else 0
        if request:
            numerator, denominator, tag = request
        else:
            numerator = self.random.getrandbits(self.numerator_w)
            denominator = self.random.getrandbits(self.denominator_w)
            tag = self.random.getrandbits(self.tag_w)
        dut.s_numerator.value = numerator
        dut.s_denominator.value = denominator
        dut.s_tag.value = tag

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
        source = cycle - self.latency
        request = None
        if source >= 0:
            request = self.presented[source][1]
            window = self.presented[source:cycle]
            if request and any(reset for reset, _ in window):
                self.dropped += 1
                request = None
        valid = int(dut.m_valid.value)
        if request is None:
            assert valid == 0, f"cycle {cycle}: result without a request"
            return
        assert valid == 1, f"cycle {cycle}: request of cycle {source} lost"
        numerator, denominator, tag = request
        quotient, saturated, zero = self.expected(numerator, denominator)
        observed = (int(dut.m_quotient.value), int(dut.m_saturated.value),
                    int(dut.m_zero_denominator.value), int(dut.m_tag.value))
        assert observed == (quotient, int(saturated), int(zero), tag), (
            f"cycle {cycle}: {numerator} / {denominator} tag {tag} gave {observed}, "
            f"expected {(quotient, int(saturated), int(zero), tag)}")
        self.checked += 1
        self.count_kind(quotient, saturated, zero)

    async def run(self, schedule):
        """Each entry is a request, None for an idle cycle, or "reset"."""
        for entry in schedule:
            if entry == "reset":
                await self.step(reset=True)
            else:
                await self.step(entry)
        for _ in range(self.latency + 2):
            await self.step()

    def gapped(self, requests, idle_chance):
        schedule = []
        for request in requests:
            while self.random.random() < idle_chance:
                schedule.append(None)
            schedule.append(request)
        return schedule


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def edge_operands(dut):
    bench = DividerBench(dut, 1)
    await bench.start()
    requests = []
    for numerator in bench.edges(bench.numerator_w):
        for denominator in bench.edges(bench.denominator_w):
            requests.append((numerator, denominator, bench.random.getrandbits(bench.tag_w)))
    for _ in range(200):
        numerator, denominator = bench.near_boundary()
        requests.append((numerator, denominator, bench.random.getrandbits(bench.tag_w)))
    await bench.run(requests)
    assert bench.checked == len(requests)
    bench.assert_all_kinds_seen()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_stream(dut):
    bench = DividerBench(dut, 2)
    await bench.start()
    schedule = []
    total = 0
    sequence = 0
    for _ in range(40):
        burst = []
        for _ in range(bench.random.randint(1, 400)):
            numerator, denominator, _ = bench.random_request()
            burst.append((numerator, denominator, sequence % (1 << bench.tag_w)))
            sequence += 1
        total += len(burst)
        idle_chance = bench.random.choice([0.0, 0.0, 0.1, 0.5, 0.9])
        schedule += bench.gapped(burst, idle_chance)
    await bench.run(schedule)
    assert bench.checked == total
    bench.assert_all_kinds_seen()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_mid_stream(dut):
    bench = DividerBench(dut, 3)
    await bench.start()
    schedule = []
    total = 0
    for _ in range(12):
        burst = [bench.random_request() for _ in range(bench.random.randint(bench.latency, 300))]
        total += len(burst)
        schedule += bench.gapped(burst, bench.random.choice([0.0, 0.2]))
        schedule += ["reset"] * bench.random.randint(1, bench.latency + 3)
    await bench.run(schedule)
    assert bench.dropped > 0
    assert bench.checked + bench.dropped == total
