"""Gather against NumPy windowed bins of the buffer image, with table and estimator stalls."""

import logging

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import acquisition_model as am

BUFFERS = 4
EST_W = 24
RELATIVE_LIMIT = 2.0 ** -14

log = logging.getLogger("cocotb.test_gather")


class GatherBench:
    def __init__(self, dut, seed, table_ready=0.7, acq_ready=0.6):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.table_ready = table_ready
        self.acq_ready = acq_ready
        self.positions = {}
        self.triples = []
        self.dones = []
        self.worst = 0.0
        self.cycle = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.result_valid.value = 0
        dut.start_valid.value = 0
        dut.table_read_ready.value = 0
        dut.acq_ready.value = 0
        dut.retention_owned.value = (1 << BUFFERS) - 1
        dut.retention_owner.value = sum(self.owner(b) << (4 * b) for b in range(BUFFERS))
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.table_port())
        cocotb.start_soon(self.estimator_port())

    @staticmethod
    def owner(buffer):
        return 3 + 4 * buffer

    async def table_port(self):
        """Acquisition positions with latency 1 behind a random ready."""
        dut = self.dut
        pending = None
        while True:
            await FallingEdge(dut.clk)
            dut.table_read_data.value = pending if pending is not None else int(self.rng.integers(0, 4096))
            dut.table_read_ready.value = int(self.rng.random() < self.table_ready)
            await ReadOnly()
            pending = None
            if dut.table_read_valid.value and dut.table_read_ready.value:
                channel = dut.table_read_channel.value.to_unsigned()
                index = dut.table_read_index.value.to_unsigned()
                pending = self.positions[channel][index]

    async def estimator_port(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.acq_ready.value = int(self.rng.random() < self.acq_ready)
            await ReadOnly()
            if dut.done_valid.value:
                self.dones.append(dut.done_buffer.value.to_unsigned())
            if dut.acq_valid.value and dut.acq_ready.value:
                triple = self.sample_triple()
                triple["cycle"] = self.cycle
                self.triples.append(triple)

    def sample_triple(self):
        dut = self.dut

        def pair(signal):
            word = signal.value.to_unsigned()
            return complex(am.signed(word, EST_W), am.signed(word >> EST_W, EST_W))

        return {
            "first": int(dut.acq_first.value),
            "last": int(dut.acq_last.value),
            "values": [pair(dut.acq_lower), pair(dut.acq_peak), pair(dut.acq_upper)],
            "exponent": dut.acq_exponent.value.to_signed(),
            "order": dut.acq_order.value.to_unsigned(),
            "doubled": int(dut.acq_doubled.value),
            "tag": dut.acq_tag.value.to_unsigned(),
        }

    async def load(self, buffer, size_code, even_bins, odd_bins):
        """Write both halves through the analysis write port, as the FFT would."""
        dut = self.dut
        for odd, bins in ((0, even_bins), (1, odd_bins)):
            job = am.pack(am.JOB_FIELDS, kind=am.KIND_ANALYSIS, buffer=buffer,
                          channel=self.owner(buffer), size=size_code, **{"pass": odd})
            words = am.pair_words(bins)
            for index in self.rng.permutation(len(words)):
                await FallingEdge(dut.clk)
                dut.result_valid.value = 1
                dut.result_index.value = int(index)
                dut.result_data.value = words[index]
                dut.result_job.value = job
        await FallingEdge(dut.clk)
        dut.result_valid.value = 0

    async def launch(self, attempt):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.start_ready.value:
                break
        dut.start_valid.value = 1
        dut.start_buffer.value = attempt["buffer"]
        dut.start_channel.value = self.owner(attempt["buffer"])
        dut.start_size.value = attempt["size"]
        dut.start_order.value = attempt["order"]
        dut.start_doubled.value = int(attempt["q"] == 2)
        dut.start_shift.value = attempt["shift"] & 0x7F
        dut.start_pilots.value = len(attempt["positions"])
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0

    def make_attempt(self, buffer, size_code, order, q, pilots):
        points = 256 << size_code
        positions = am.pilot_positions(self.rng, points, pilots)
        # Pilots at the spectrum's edges test the wrap of the window
        if pilots > 2:
            positions[0] = 0
            positions[1] = points - 1 if points - 1 - 0 >= 2 else positions[1]
        reach = int(self.rng.integers(0, 32))
        # d* reaches one Q-grid bin beyond the range at Q = 2
        edge = q * reach + q - 1
        shift = int(self.rng.integers(-edge, edge + 1))
        offset = shift / q + self.rng.uniform(-0.5, 0.5)
        samples = am.pilot_symbol(self.rng, points, positions, offset, snr_db=30)
        even, odd = am.pass_spectra(samples)
        even_bins = am.to_bins(even, self.rng, jitter=3)
        odd_bins = am.to_bins(odd, self.rng, jitter=3)
        self.positions[self.owner(buffer)] = positions
        return {"buffer": buffer, "size": size_code, "order": order, "q": q, "shift": shift,
                "positions": positions, "grid": am.grid_spectrum(even_bins, odd_bins, q == 2),
                "even": even_bins, "odd": odd_bins}

    def check(self, attempts):
        """Every triple against the windowed bins, request by request in start order."""
        triples = list(self.triples)
        assert self.dones == [a["buffer"] for a in attempts], f"done order {self.dones}"
        for attempt in attempts:
            count = len(attempt["positions"])
            request, triples = triples[:count], triples[count:]
            assert len(request) == count, f"{len(request)} of {count} triples"
            for index, (triple, position) in enumerate(zip(request, attempt["positions"])):
                assert triple["first"] == int(index == 0) and triple["last"] == int(index == count - 1)
                assert triple["order"] == attempt["order"] and triple["doubled"] == int(attempt["q"] == 2)
                assert triple["tag"] == attempt["buffer"], f"tag {triple['tag']}"
                peak = attempt["q"] * position + attempt["shift"]
                expected = am.windowed(attempt["grid"], peak, attempt["order"], attempt["q"])
                scale = am.involved_peak(attempt["grid"], peak, attempt["order"], attempt["q"])
                for seen, wanted in zip(triple["values"], expected):
                    value = seen * 2.0 ** triple["exponent"]
                    error = max(abs(value.real - wanted.real), abs(value.imag - wanted.imag)) / scale
                    self.worst = max(self.worst, error)
                    assert error < RELATIVE_LIMIT, (
                        f"buffer {attempt['buffer']} pilot {index} at {position}: "
                        f"{value} against {wanted}, error {error:.3g} of the largest bin")
        assert not triples, f"{len(triples)} triples left over"


async def run_rounds(dut, seed, rounds, table_ready=0.7, acq_ready=0.6):
    """Runs the attempts round by round, checks them and returns the bench."""
    bench = GatherBench(dut, seed, table_ready, acq_ready)
    await bench.start()
    attempts = []
    for settings in rounds:
        batch = []
        for buffer, (size_code, order, q, pilots) in enumerate(settings):
            attempt = bench.make_attempt(buffer, size_code, order, q, pilots)
            await bench.load(buffer, size_code, attempt["even"], attempt["odd"])
            batch.append(attempt)
        for attempt in batch:
            await bench.launch(attempt)
        attempts.extend(batch)
        # The next round overwrites the buffers, so this one must be read out first
        for _ in range(20000):
            await FallingEdge(dut.clk)
            if len(bench.dones) == len(attempts) and dut.start_ready.value:
                break
        assert len(bench.dones) == len(attempts), "gather did not finish its attempts"
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if len(bench.triples) >= sum(len(a["positions"]) for a in attempts):
            break
    await ClockCycles(dut.clk, 20)
    bench.check(attempts)
    log.info("%d attempts, largest error %.3g of the largest bin", len(attempts), bench.worst)
    return bench, attempts


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_orders_and_grids(dut):
    """Every window order at Q = 1 and Q = 2, 256 and 512 points, 17 pilots."""
    rounds = [
        [(0, 0, 1, 17), (0, 1, 1, 17), (0, 2, 2, 17), (1, 3, 2, 17)],
        [(0, 4, 1, 17), (0, 4, 2, 17), (1, 1, 2, 17), (1, 0, 2, 17)],
        [(0, 2, 1, 17), (0, 3, 1, 17), (0, 1, 2, 17), (0, 0, 1, 17)],
    ]
    await run_rounds(dut, 21, rounds)


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_pilot_counts_and_sizes(dut):
    """One pilot and 32 pilots, 1,024 and 2,048 points, full rate on both ports."""
    rounds = [
        [(0, 1, 1, 1), (0, 4, 2, 1), (2, 1, 2, 32), (3, 4, 1, 32)],
        [(3, 2, 2, 32), (2, 0, 1, 5), (0, 3, 2, 2), (1, 4, 2, 32)],
    ]
    await run_rounds(dut, 22, rounds, table_ready=1.0, acq_ready=1.0)


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_stalls(dut):
    """A slow table port and an estimator that mostly stalls."""
    rounds = [[(0, 1, 1, 17), (0, 1, 2, 17), (1, 4, 2, 9), (0, 0, 2, 17)]]
    await run_rounds(dut, 23, rounds, table_ready=0.2, acq_ready=0.1)


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_short_pilots_full_rate(dut):
    """Pilots of two to four words back to back keep up with the estimator's triple every four cycles."""
    rounds = [
        [(0, 0, 1, 32), (0, 1, 1, 32), (1, 0, 2, 32), (0, 0, 1, 17)],
        [(0, 0, 2, 32), (1, 1, 1, 32), (0, 0, 1, 2), (0, 1, 1, 9)],
    ]
    bench, attempts = await run_rounds(dut, 24, rounds, table_ready=1.0, acq_ready=1.0)
    triples = list(bench.triples)
    slowest = 0.0
    for attempt in attempts:
        count = len(attempt["positions"])
        request, triples = triples[:count], triples[count:]
        span = request[-1]["cycle"] - request[0]["cycle"]
        assert span <= 4 * (count - 1), (
            f"order {attempt['order']} at Q = {attempt['q']}: {count} triples over {span} cycles")
        slowest = max(slowest, span / (count - 1))
    log.info("at most %.2f cycles per triple", slowest)
