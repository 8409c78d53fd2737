"""Fine estimator tests against the NumPy estimate of the same triples."""

import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import estimator_model as model

EST_W = model.EST_W
MASK = (1 << EST_W) - 1
TAG_W = 48
DELTA_SCALE = 2.0 ** model.DELTA_FRACTION
SOURCES = ("acq", "trk")
ACQ, TRK = 0, 1
FRAME = 4
# Cycles from a request's last triple to its estimate, at most
LATENCY_LIMIT = 160


@dataclass
class Request:
    source: int
    triples: list
    order: int
    doubled: bool
    tag: int
    label: str
    expected: model.Estimate = None
    accepted: list = field(default_factory=list)


def pack(value):
    return ((int(value.imag) & MASK) << EST_W) | (int(value.real) & MASK)


class EstimatorBench:
    def __init__(self, dut, stream):
        self.dut = dut
        seed = cocotb.RANDOM_SEED * 100 + stream
        dut._log.info(f"stimulus seed {seed}")
        self.random = random.Random(seed)
        self.rng = np.random.default_rng(seed)
        self.pending = [deque(), deque()]
        self.awaiting = [deque(), deque()]
        self.current = [None, None]
        self.index = [0, 0]
        self.valid = [False, False]
        self.ready = [False, False]
        self.gap = [0.0, 0.0]
        self.cycle = 0
        self.added = 0
        self.checked = 0
        self.dropped = 0
        self.worst = {}
        self.latencies = []
        self.accept_cycles = [[], []]

    # Requests
    def add(self, source, triples, order, doubled, label):
        assert source == ACQ or not doubled
        request = Request(source, triples, order, doubled, self.random.getrandbits(TAG_W), label)
        request.expected = model.estimate(triples, order, doubled)
        self.pending[source].append(request)
        self.added += 1
        return request

    # Cycle loop
    async def start(self, clock=True):
        """Three cycles of reset, driven before the clock starts."""
        if not clock:
            await RisingEdge(self.dut.clk)
        for source in (ACQ, TRK):
            self.drive_idle(source)
        self.dut.rst_n.value = 0
        if clock:
            await Timer(1, unit="ns")
            Clock(self.dut.clk, 2, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def port(self, source, name):
        return getattr(self.dut, f"{SOURCES[source]}_{name}")

    def drive_idle(self, source):
        self.port(source, "valid").value = 0
        self.valid[source] = False

    def drive(self, source):
        if self.valid[source]:
            return
        if self.current[source] is None:
            if not self.pending[source]:
                self.drive_idle(source)
                return
            self.current[source] = self.pending[source].popleft()
            self.index[source] = 0
        if self.random.random() < self.gap[source]:
            self.drive_idle(source)
            return
        request = self.current[source]
        triple = request.triples[self.index[source]]
        self.port(source, "valid").value = 1
        self.port(source, "first").value = int(self.index[source] == 0)
        self.port(source, "last").value = int(self.index[source] == len(request.triples) - 1)
        self.port(source, "lower").value = pack(triple.lower)
        self.port(source, "peak").value = pack(triple.peak)
        self.port(source, "upper").value = pack(triple.upper)
        self.port(source, "exponent").value = triple.exponent & 0xFF
        self.port(source, "order").value = request.order
        self.port(source, "tag").value = request.tag
        if source == ACQ:
            self.dut.acq_doubled.value = int(request.doubled)
        self.valid[source] = True

    def accept(self, source):
        request = self.current[source]
        if self.index[source] == 0:
            self.awaiting[source].append(request)
        request.accepted.append(self.cycle)
        self.accept_cycles[source].append(self.cycle)
        self.index[source] += 1
        if self.index[source] == len(request.triples):
            self.current[source] = None
        self.valid[source] = False

    def busy(self):
        return any(self.pending[s] or self.awaiting[s] or self.current[s] or self.valid[s]
                   for s in (ACQ, TRK))

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        for source in (ACQ, TRK):
            if self.valid[source] and self.ready[source]:
                self.accept(source)
        for source in (ACQ, TRK):
            self.drive(source)
        await ReadOnly()
        self.ready = [bool(int(dut.acq_ready.value)), bool(int(dut.trk_ready.value))]
        if int(dut.est_valid.value):
            self.check_estimate()

    async def run(self, limit=200000, tail=LATENCY_LIMIT + 20):
        """Until every request has its estimate, then a quiet tail with no stray estimate."""
        start = self.cycle
        while self.busy():
            assert self.cycle - start < limit, "watchdog: estimates missing"
            await self.step()
        for _ in range(tail):
            await self.step()

    async def reset(self, cycles):
        """Reset in mid-traffic: every request inside is lost, pending ones go after it."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.rst_n.value = 0
        for source in (ACQ, TRK):
            self.drive_idle(source)
            if self.current[source] is not None and self.index[source] == 0:
                self.pending[source].appendleft(self.current[source])
            self.current[source] = None
            self.dropped += len(self.awaiting[source])
            self.awaiting[source].clear()
        self.ready = [False, False]
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert not int(dut.acq_ready.value) and not int(dut.trk_ready.value), "ready in reset"
            assert not int(dut.est_valid.value), "estimate in reset"
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.rst_n.value = 1

    # Checks
    def check_estimate(self):
        dut = self.dut
        source = int(dut.est_source.value)
        assert self.awaiting[source], f"cycle {self.cycle}: estimate of {SOURCES[source]} without request"
        request = self.awaiting[source].popleft()
        assert len(request.accepted) == len(request.triples), (
            f"{request.label}: estimate before the last triple")
        latency = self.cycle - request.accepted[-1]
        self.latencies.append(latency)
        expected = request.expected
        tag = int(dut.est_tag.value)
        delta = dut.est_delta.value.to_signed() / DELTA_SCALE
        empty = bool(int(dut.est_empty.value))
        above = bool(int(dut.est_neighbor_above.value))
        peak = int(dut.est_peak_max.value)
        label = f"{request.label} ({SOURCES[source]}, {len(request.triples)} pilots)"
        assert tag == request.tag, f"{label}: tag {tag:#x}, expected {request.tag:#x}"
        assert empty == expected.empty, f"{label}: empty {empty}, expected {expected.empty}"
        if expected.above_certain:
            assert above == expected.above, f"{label}: neighbor above {above}, expected {expected.above}"
        assert abs(peak - expected.peak_max) <= 1.0 + model.MAGNITUDE_ERROR * expected.peak_max, (
            f"{label}: peak {peak}, expected {expected.peak_max:.2f}")
        if expected.empty:
            assert delta == 0.0, f"{label}: empty estimate with delta {delta}"
        else:
            error = min(abs(delta - expected.delta), abs(delta - expected.alternative))
            assert error <= expected.tolerance, (
                f"{label}: delta {delta:.7f}, expected {expected.delta:.7f} "
                f"(other side {expected.alternative:.7f}), error {error:.2e} over "
                f"{expected.tolerance:.2e}")
            key = request.label.split(":")[0]
            self.worst[key] = max(self.worst.get(key, 0.0), error)
        assert latency <= LATENCY_LIMIT, f"{label}: latency {latency}"
        self.checked += 1

    def report(self):
        log = self.dut._log
        for key, error in sorted(self.worst.items()):
            log.info(f"worst error {key}: {error:.2e} bins")
        if self.latencies:
            log.info(f"latency from last triple to estimate: {min(self.latencies)} to "
                     f"{max(self.latencies)} cycles over {len(self.latencies)} estimates")
        log.info(f"{self.checked} estimates checked")


def all_worst(bench):
    return max(bench.worst.values()) if bench.worst else 0.0


# Stimulus helpers

def tone_request(bench, source, size, q, order, pilots, label, **options):
    triples, offset = model.tone_triples(bench.rng, size, q, order, pilots, **options)
    return bench.add(source, triples, order, q == 2, f"{label}: offset {offset:+.4f}")


def refit(triple):
    """The triple with its components brought back into 24 bits, exponent raised to match."""
    values = [triple.lower, triple.peak, triple.upper]
    exponent = triple.exponent
    while max(max(abs(v.real), abs(v.imag)) for v in values) > model.MANTISSA_MAX:
        values = [complex(round(v.real / 2), round(v.imag / 2)) for v in values]
        exponent += 1
    return model.Triple(*values, exponent)


def random_triple(rng, bits, exponent):
    def value():
        limit = 1 << (bits - 1)
        return complex(int(rng.integers(-limit, limit)), int(rng.integers(-limit, limit)))
    return model.Triple(value(), value(), value(), exponent)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def windowed_tones(dut):
    """N = 256 and 2048, Q = 1 and 2, every order, pilots of different amplitudes and exponents."""
    bench = EstimatorBench(dut, 1)
    await bench.start()
    for size in (256, 2048):
        for q in (1, 2):
            for order in range(5):
                key = f"N={size} Q={q} M={order}"
                for repeat in range(4):
                    source = ACQ if q == 2 or repeat % 2 == 0 else TRK
                    pilots = bench.random.randint(2, 8)
                    scale_bits = bench.random.randint(-60, 60)
                    tone_request(bench, source, size, q, order, pilots, key,
                                 extra_bits=bench.random.choice([0, 4, 12]),
                                 common=(repeat == 3), scale_bits=scale_bits)
    await bench.run()
    bench.report()
    assert bench.checked == 80
    assert all_worst(bench) < 2e-4


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def noiseless_offsets(dut):
    """Noise-free tones on a grid of offsets, with delta at -0.5 and +0.5 included."""
    bench = EstimatorBench(dut, 2)
    await bench.start()
    for q in (1, 2):
        for order in range(5):
            for offset in (-0.5, -0.37, -0.1, 0.0, 0.23, 0.5):
                tone_request(bench, ACQ if q == 2 else TRK, 256, q, order, 3,
                             f"noiseless Q={q} M={order}", snr_db=None, offset=offset)
    await bench.run()
    bench.report()
    assert bench.checked == 60


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def edge_cases(dut):
    """W = 0, A + U = 0, U + L = 0, t outside [0, 1], neighbor above, 1 and 32 pilots, extremes."""
    bench = EstimatorBench(dut, 3)
    await bench.start()
    rng = bench.rng
    zero = complex(0, 0)

    # No weight at all
    triples = [model.Triple(complex(5, -3), zero, complex(-7, 2), 3) for _ in range(3)]
    bench.add(ACQ, triples, 1, False, "empty")
    bench.add(TRK, [model.Triple(zero, zero, zero, -20)], 2, False, "empty single")
    bench.add(ACQ, [model.Triple(zero, zero, complex(1, 1), 0)], 1, True, "empty hanning")

    # A + U = 0 and U + L = 0 beside normal pilots
    for order, q in ((2, 1), (3, 2), (1, 1)):
        triples, _ = model.tone_triples(rng, 256, q, order, 3)
        triples[1] = model.Triple(complex(40000, -9000), zero, zero, triples[1].exponent)
        bench.add(ACQ if q == 2 else TRK, triples, order, q == 2, f"A+U=0 Q={q} M={order}")
    triples, _ = model.tone_triples(rng, 256, 2, 1, 3)
    triples[2] = model.Triple(zero, complex(-300000, 77), zero, triples[2].exponent)
    bench.add(ACQ, triples, 1, True, "U+L=0 hanning")

    # t above 1 and below 0, and a neighbor above the peak
    for order in range(1, 5):
        triples, _ = model.tone_triples(rng, 512, 1, order, 4)
        peak = triples[0].peak
        triples[0] = model.Triple(complex(round((peak * 1e-4).real), round((peak * 1e-4).imag)),
                                  peak,
                                  complex(round((peak * 2e-4).real), round((peak * 2e-4).imag)),
                                  triples[0].exponent)
        bench.add(TRK, triples, order, False, f"t above 1 M={order}")
        triples, _ = model.tone_triples(rng, 512, 1, order, 4)
        triples[2] = refit(model.Triple(triples[2].lower, triples[2].peak,
                                        triples[2].peak * complex(0, 1.5), triples[2].exponent))
        bench.add(TRK, triples, order, False, f"neighbor above M={order}")
        triples, _ = model.tone_triples(rng, 512, 2, order, 4)
        triples[1] = refit(model.Triple(triples[1].peak * -1.25, triples[1].peak,
                                        triples[1].upper, triples[1].exponent))
        bench.add(ACQ, triples, order, True, f"neighbor above Q=2 M={order}")

    # One and 32 pilots
    for q in (1, 2):
        for order in (0, 1, 4):
            tone_request(bench, ACQ, 2048, q, order, 1, f"single Q={q} M={order}")
            tone_request(bench, ACQ, 2048, q, order, 32, f"thirty-two Q={q} M={order}",
                         extra_bits=6)
    tone_request(bench, TRK, 2048, 1, 3, 32, "thirty-two tracking", extra_bits=3)

    # Full-scale and one-LSB mantissas, and exponents at both ends
    full = model.MANTISSA_MIN
    bench.add(ACQ, [model.Triple(complex(full, full), complex(full, full - 1),
                                 complex(full + 1, full), 0)], 0, False, "full scale")
    bench.add(ACQ, [model.Triple(complex(0, 1), complex(1, 0), complex(-1, 0), 0),
                    model.Triple(complex(0, -1), complex(1, 1), complex(1, 0), 0)],
              1, True, "one LSB hanning")
    bench.add(TRK, [model.Triple(complex(0, 1), complex(1, 0), complex(-1, 0), 0)], 1, False,
              "one LSB")
    triples, _ = model.tone_triples(rng, 256, 1, 1, 4)
    triples[0] = model.Triple(triples[0].lower, triples[0].peak, triples[0].upper,
                              model.EXPONENT_MAX)
    triples[3] = model.Triple(triples[3].lower, triples[3].peak, triples[3].upper,
                              model.EXPONENT_MIN)
    bench.add(TRK, triples, 1, False, "exponents at both ends")
    triples = [random_triple(rng, 24, int(rng.integers(-128, 128))) for _ in range(32)]
    bench.add(ACQ, triples, 2, True, "random words")
    triples = [random_triple(rng, int(rng.integers(2, 25)), int(rng.integers(-6, 7)))
               for _ in range(20)]
    bench.add(ACQ, triples, 1, True, "random words hanning")

    # Sums at full scale: 32 equal pilots with the largest weight and offset
    peak = complex(model.MANTISSA_MAX, 0)
    upper = complex(0, model.MANTISSA_MAX)
    bench.add(ACQ, [model.Triple(zero, peak, upper, 5) for _ in range(32)], 1, True,
              "full sums hanning")
    bench.add(TRK, [model.Triple(upper, peak, zero, -7) for _ in range(32)], 3, False,
              "full sums")
    await bench.run()
    bench.report()
    assert bench.checked == 40


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def sources_interleaved(dut):
    """Both sources at full rate: each keeps one triple every frame, as it does alone."""
    requests = []
    seed_bench = EstimatorBench(dut, 4)
    for index in range(12):
        pilots = seed_bench.random.randint(8, 32)
        q = seed_bench.random.choice([1, 2])
        order = seed_bench.random.randint(0, 4)
        triples, _ = model.tone_triples(seed_bench.rng, 512, q, order, pilots, extra_bits=3)
        requests.append((triples, order, q == 2))
    tracking = []
    for index in range(12):
        pilots = seed_bench.random.randint(8, 16)
        order = seed_bench.random.randint(0, 4)
        triples, _ = model.tone_triples(seed_bench.rng, 256, 1, order, pilots, common=True)
        tracking.append((triples, order))

    timings = []
    for with_tracking in (False, True):
        bench = EstimatorBench(dut, 5)
        await bench.start(clock=not with_tracking)
        for triples, order, doubled in requests:
            bench.add(ACQ, triples, order, doubled, "interleaved acquisition")
        if with_tracking:
            for triples, order in tracking:
                bench.add(TRK, triples, order, False, "interleaved tracking")
        start = bench.cycle
        await bench.run()
        bench.report()
        timings.append([cycle - start for cycle in bench.accept_cycles[ACQ]])
        for source in ((ACQ, TRK) if with_tracking else (ACQ,)):
            cycles = bench.accept_cycles[source]
            gaps = np.diff(cycles)
            assert min(gaps) == FRAME, f"{SOURCES[source]}: triples closer than a frame"
            count = len(requests) if source == ACQ else len(tracking)
            # Every request takes one extra slot for its final division at most
            slots = (cycles[-1] - cycles[0]) // FRAME + 1
            assert slots <= len(cycles) + count, (
                f"{SOURCES[source]}: {len(cycles)} triples took {slots} slots")
            dut._log.info(f"{SOURCES[source]}: {len(cycles)} triples of {count} requests "
                          f"in {slots} slots")
        assert bench.checked == len(requests) + (len(tracking) if with_tracking else 0)
    assert timings[0] == timings[1], "tracking traffic moved acquisition triples"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def short_requests(dut):
    """Single-pilot requests back to back fill the request queues of both sources."""
    bench = EstimatorBench(dut, 8)
    await bench.start()
    for index in range(24):
        for source in (ACQ, TRK):
            q = 2 if source == ACQ and index % 2 else 1
            tone_request(bench, source, 256, q, index % 5, 1, "short")
    await bench.run()
    bench.report()
    assert bench.checked == 48
    for source in (ACQ, TRK):
        gaps = np.diff(bench.accept_cycles[source])
        dut._log.info(f"{SOURCES[source]}: longest wait between requests {max(gaps)} cycles")
        assert max(gaps) > 2 * FRAME, "the request queue never filled"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def random_traffic(dut):
    """Random orders, Q, pilot counts and gaps on both sources."""
    bench = EstimatorBench(dut, 6)
    await bench.start()
    for phase in range(3):
        bench.gap = [bench.random.choice([0.0, 0.3, 0.8]), bench.random.choice([0.0, 0.3, 0.8])]
        for _ in range(25):
            source = bench.random.choice([ACQ, TRK])
            q = bench.random.choice([1, 2]) if source == ACQ else 1
            order = bench.random.randint(0, 4)
            pilots = bench.random.choice([1, 2, 3, 5, 8, 16, 32])
            size = bench.random.choice([256, 512, 2048])
            tone_request(bench, source, size, q, order, pilots, f"random Q={q} M={order}",
                         snr_db=bench.random.choice([20.0, 30.0, 50.0]),
                         extra_bits=bench.random.choice([0, 8]),
                         scale_bits=bench.random.randint(-30, 30))
        await bench.run()
    bench.report()
    assert bench.checked == 75


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """A reset drops every request inside; requests after it are estimated as usual."""
    bench = EstimatorBench(dut, 7)
    await bench.start()
    for _ in range(4):
        for _ in range(6):
            source = bench.random.choice([ACQ, TRK])
            q = bench.random.choice([1, 2]) if source == ACQ else 1
            tone_request(bench, source, 256, q, bench.random.randint(0, 4),
                         bench.random.randint(1, 12), "before reset")
        for _ in range(bench.random.randint(5, 120)):
            await bench.step()
        inside = sum(len(bench.awaiting[s]) for s in (ACQ, TRK))
        dut._log.info(f"reset with {inside} requests inside")
        await bench.reset(bench.random.randint(1, 4))
        for _ in range(8):
            source = bench.random.choice([ACQ, TRK])
            q = bench.random.choice([1, 2]) if source == ACQ else 1
            tone_request(bench, source, 256, q, bench.random.randint(0, 4),
                         bench.random.randint(1, 12), "after reset")
        await bench.run()
    bench.report()
    assert bench.dropped > 0
    assert bench.checked + bench.dropped == bench.added
