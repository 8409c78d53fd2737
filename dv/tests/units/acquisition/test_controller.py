"""Acquisition controller with the real search and estimator, against the NumPy attempt outcome.

cocotb plays the scheduler (buffer loads, pass completions, odd passes, aborts)
and the registers (pilot table with latency 1 and a random ready, settings).
"""

import logging

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, Lock, ReadOnly
from cocotb.utils import get_sim_time

import acquisition_model as am

CHANNELS = 16
BUFFERS = 4
CFG_W = 43
DELTA_TOLERANCE = 2e-3
DETECT = 2 * 256
SPLIT = int(0.6 * 65536)
BUSY_DROP_CYCLES = 2000

log = logging.getLogger("cocotb.test_controller")


def now():
    """Cycle number, one cycle per 2 ns, counted from the rising edge that starts it."""
    return int(get_sim_time("ns")) // 2


class Attempt:
    def __init__(self, buffer, channel, size_code, order, reach, positions, offset, rng,
                 snr_db=30, silent=False, frequency=None):
        self.buffer = buffer
        self.channel = channel
        self.size_code = size_code
        self.order = order
        self.reach = reach
        self.positions = positions
        self.offset = offset
        self.frequency = int(rng.integers(0, 1 << 32)) if frequency is None else frequency
        points = 256 << size_code
        samples = am.pilot_symbol(rng, points, positions, offset, snr_db=snr_db)
        if silent:
            samples = np.round(rng.standard_normal(points) * 300) + 1j * np.round(
                rng.standard_normal(points) * 300)
        even, odd = am.pass_spectra(samples)
        self.even = am.to_bins(even, rng, jitter=2)
        self.odd = am.to_bins(odd, rng, jitter=2)
        self.expected = am.acquire(self.even, self.odd, positions, order, size_code, reach, DETECT, SPLIT)
        self.odd_delay = 0
        self.abort_at = None
        self.aborted_cycle = None
        self.odd_requests = 0
        self.start_cycle = None
        self.done_cycle = None
        self.odd_cycle = None
        self.odd_done_cycle = None
        self.finished = Event()


class AcquisitionBench:
    def __init__(self, dut, seed, table_ready=0.8):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.table_ready = table_ready
        self.tasks = []
        self.result_port = Lock()
        self.positions = {}
        self.configs = [0] * CHANNELS
        self.owned = 0
        self.owner = 0
        self.aborted = 0
        self.attempts = {}
        self.log = {name: [] for name in (
            "acquired", "result", "success", "no_pilot", "split", "release", "odd", "est",
            "search_read", "estimate_read", "decide")}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("result_valid", "result_last", "analysis_done_valid", "table_read_ready"):
            getattr(dut, name).value = 0
        dut.retention_owned.value = 0
        dut.retention_owner.value = 0
        dut.retention_aborted.value = 0
        dut.acquisition_config.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.tasks = [cocotb.start_soon(self.table_port()), cocotb.start_soon(self.monitor())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def configure(self, channel, pilots, reach):
        self.configs[channel] = am.acquisition_config(pilots, reach, DETECT, SPLIT)
        self.dut.acquisition_config.value = sum(c << (CFG_W * i) for i, c in enumerate(self.configs))

    async def table_port(self):
        dut = self.dut
        read_data = dut.table_read_data
        read_ready = dut.table_read_ready
        read_valid = dut.table_read_valid
        falling_edge = FallingEdge(dut.clk)
        read_only = ReadOnly()
        pending = None
        while True:
            await falling_edge
            read_data.value = pending if pending is not None else int(self.rng.integers(0, 4096))
            read_ready.value = int(self.rng.random() < self.table_ready)
            await read_only
            pending = None
            if read_valid.value and read_ready.value:
                channel = dut.table_read_channel.value.to_unsigned()
                index = dut.table_read_index.value.to_unsigned()
                assert index < 32, f"table index {index}"
                pending = self.positions[channel][index] if index < len(self.positions[channel]) else 0

    async def monitor(self):
        dut = self.dut
        acquired_valid = dut.acquired_valid
        result_write_valid = dut.result_write_valid
        counted = [(name, getattr(dut, f"acq_{name}_valid"), getattr(dut, f"acq_{name}_channel"))
                   for name in ("success", "no_pilot", "split")]
        buffer_release_valid = dut.buffer_release_valid
        odd_request_valid = dut.odd_request_valid
        est_valid = dut.est_valid
        decide = dut.u_acquisition.decide
        search_read_valid = dut.search_read_valid
        estimate_read_valid = dut.estimate_read_valid
        estimator_busy = dut.estimator_busy
        falling_edge = FallingEdge(dut.clk)
        read_only = ReadOnly()
        while True:
            await falling_edge
            await read_only
            cycle = now()
            if acquired_valid.value:
                self.log["acquired"].append((cycle, dut.acquired_channel.value.to_unsigned(),
                                             dut.acquired_frequency.value.to_unsigned()))
            if result_write_valid.value:
                self.log["result"].append((cycle, dut.result_write_channel.value.to_unsigned(),
                                           dut.result_write_index.value.to_unsigned(),
                                           dut.result_write_value.value.to_unsigned()))
            for name, valid, channel in counted:
                if valid.value:
                    self.log[name].append((cycle, channel.value.to_unsigned()))
            if buffer_release_valid.value:
                buffer = dut.buffer_release_buffer.value.to_unsigned()
                self.log["release"].append((cycle, buffer))
                attempt = self.attempts.get(buffer)
                if attempt is not None:
                    attempt.done_cycle = cycle
                    attempt.finished.set()
            if odd_request_valid.value:
                buffer = dut.odd_request_buffer.value.to_unsigned()
                self.log["odd"].append((cycle, buffer))
                attempt = self.attempts.get(buffer)
                assert attempt is not None, f"odd pass requested for idle buffer {buffer}"
                attempt.odd_requests += 1
                attempt.odd_cycle = cycle
                self.tasks.append(cocotb.start_soon(self.odd_pass(attempt)))
            if est_valid.value:
                self.log["est"].append(cycle)
            # The controller's decision cycle, only to confirm that an abort test meets it
            if decide.value:
                self.log["decide"].append((cycle, 0))
            if search_read_valid.value:
                self.log["search_read"].append(cycle)
            if estimate_read_valid.value:
                self.log["estimate_read"].append(cycle)
            busy = estimator_busy.value.to_unsigned()
            for buffer, attempt in list(self.attempts.items()):
                if attempt.abort_at is not None and self.aborted >> buffer & 1 and not busy >> buffer & 1:
                    if not attempt.finished.is_set():
                        attempt.done_cycle = cycle
                        attempt.finished.set()

    def set_ownership(self):
        self.dut.retention_owned.value = self.owned
        self.dut.retention_owner.value = self.owner
        self.dut.retention_aborted.value = self.aborted

    async def load(self, attempt, odd):
        """One analysis pass writing its bins, with result_last on its last word."""
        dut = self.dut
        bins = attempt.odd if odd else attempt.even
        words = am.pair_words(bins)
        job = am.pack(am.JOB_FIELDS, kind=am.KIND_ANALYSIS, buffer=attempt.buffer, channel=attempt.channel,
                      size=attempt.size_code, order=attempt.order, frequency=attempt.frequency,
                      **{"pass": int(odd)})
        order = self.rng.permutation(len(words))
        # One analysis pass at a time writes, as in the FFT
        await self.result_port.acquire()
        for count, index in enumerate(order):
            await FallingEdge(dut.clk)
            dut.result_valid.value = 1
            dut.result_last.value = int(count == len(words) - 1)
            dut.result_index.value = int(index)
            dut.result_data.value = words[index]
            dut.result_job.value = job
        await FallingEdge(dut.clk)
        dut.result_valid.value = 0
        dut.result_last.value = 0
        self.result_port.release()
        # The owner reports no completed pass once an abort is registered
        if attempt.aborted_cycle is not None and attempt.aborted_cycle < now():
            return
        if odd:
            attempt.odd_done_cycle = now()
        else:
            attempt.start_cycle = now()
        dut.analysis_done_valid.value = 1
        dut.analysis_done_buffer.value = attempt.buffer
        dut.analysis_done_pass.value = int(odd)
        dut.analysis_done_channel.value = attempt.channel
        await FallingEdge(dut.clk)
        dut.analysis_done_valid.value = 0

    async def odd_pass(self, attempt):
        await FallingEdge(self.dut.clk)
        if attempt.odd_delay:
            await ClockCycles(self.dut.clk, attempt.odd_delay)
        if attempt.aborted_cycle is None:
            await self.load(attempt, odd=True)

    async def run(self, attempt, gap=0):
        """Grant the buffer, run the Q = 1 pass, and hand the buffer back when the attempt ends."""
        assert attempt.buffer not in self.attempts
        self.attempts[attempt.buffer] = attempt
        self.positions[attempt.channel] = attempt.positions
        attempt.begin_cycle = now()
        self.configure(attempt.channel, len(attempt.positions), attempt.reach)
        self.owned |= 1 << attempt.buffer
        self.owner = (self.owner & ~(0xF << 4 * attempt.buffer)) | attempt.channel << 4 * attempt.buffer
        await FallingEdge(self.dut.clk)
        self.set_ownership()
        if gap:
            await ClockCycles(self.dut.clk, gap)
        await self.load(attempt, odd=False)

    async def abort(self, attempt, at_cycle):
        """Raise retention_aborted of the attempt's buffer from cycle at_cycle on."""
        while now() < at_cycle:
            await FallingEdge(self.dut.clk)
        attempt.aborted_cycle = now()
        self.aborted |= 1 << attempt.buffer
        self.set_ownership()

    async def finish(self, attempts, limit=60000):
        for attempt in attempts:
            for _ in range(limit):
                if attempt.finished.is_set():
                    break
                await FallingEdge(self.dut.clk)
            assert attempt.finished.is_set(), f"attempt on buffer {attempt.buffer} never ended"
        await ClockCycles(self.dut.clk, 40)
        # A pass in flight keeps its buffer owned until its last word
        await self.result_port.acquire()
        self.result_port.release()
        for attempt in attempts:
            del self.attempts[attempt.buffer]
            self.owned &= ~(1 << attempt.buffer)
            self.aborted &= ~(1 << attempt.buffer)
        await FallingEdge(self.dut.clk)
        self.set_ownership()

    def events_of(self, name, channel, since=0):
        return [entry for entry in self.log[name] if entry[1] == channel and entry[0] >= since]

    def check(self, attempt):
        """Outcome, write-back words and hand-over of one attempt against the NumPy attempt."""
        kind, q, shift, delta = attempt.expected
        channel = attempt.channel
        since = attempt.begin_cycle
        acquired = self.events_of("acquired", channel, since)
        results = self.events_of("result", channel, since)
        releases = self.events_of("release", attempt.buffer, since)
        tag = f"channel {channel} buffer {attempt.buffer} ({kind}, Q {q}, d* {shift})"
        assert attempt.odd_requests <= int(q == 2), f"{tag}: {attempt.odd_requests} odd requests"
        if attempt.abort_at is not None:
            assert not acquired and not results, f"{tag}: aborted attempt wrote back"
            for name in ("success", "no_pilot", "split"):
                assert not self.events_of(name, channel, since), f"{tag}: aborted attempt counted {name}"
            assert not releases, f"{tag}: aborted buffer released by the controller"
            return None
        assert len(releases) == 1, f"{tag}: {len(releases)} releases"
        assert attempt.odd_requests == int(q == 2), f"{tag}: {attempt.odd_requests} odd requests"
        if kind != "found":
            assert not acquired and not results, f"{tag}: failed attempt wrote back"
            name = "no_pilot" if kind == "no pilot" else "split"
            assert len(self.events_of(name, channel, since)) == 1, f"{tag}: no {name} event"
            assert not self.events_of("success", channel, since)
            return None
        successes = self.events_of("success", channel, since)
        assert len(acquired) == 1 and len(successes) == 1, f"{tag}: no write-back"
        assert [entry[2] for entry in results] == [1, 0], f"{tag}: result writes {results}"
        assert results[0][0] == acquired[0][0] and results[1][0] == acquired[0][0] + 1
        assert successes[0][0] == acquired[0][0] + 1
        word, fields = results[1][3], results[0][3]
        seen_shift = am.signed(fields & 0xFF, 8)
        seen_q = fields >> 8 & 0xFF
        assert (seen_shift, seen_q) == (shift, q), f"{tag}: RESULT 1 d* {seen_shift} Q {seen_q}"
        delta_fixed = am.word_fields(word, q, attempt.size_code) - shift * (1 << am.FRACTION_BITS)
        assert am.offset_word(shift, delta_fixed, q, attempt.size_code) == word, f"{tag}: F {word:#x}"
        assert am.signed(fields >> 16, 16) == delta_fixed >> 4, f"{tag}: RESULT 1 delta {fields:#x}"
        assert acquired[0][2] == (attempt.frequency + word) & 0xFFFFFFFF, f"{tag}: acquired frequency"
        error = abs(delta_fixed / 2 ** am.FRACTION_BITS - delta)
        assert error < DELTA_TOLERANCE, f"{tag}: delta {delta_fixed / 2 ** 17:.5f} against {delta:.5f}"
        return error


def settings(rng, size_code, pilots=17):
    points = 256 << size_code
    return am.pilot_positions(rng, points, pilots)


def start_clock(dut):
    Clock(dut.clk, 2, unit="ns").start()


async def make_bench(dut, seed, **options):
    """A bench after a reset."""
    bench = AcquisitionBench(dut, seed, **options)
    await bench.start()
    return bench


@cocotb.test(timeout_time=10, timeout_unit="ms")  # cycle watchdog
async def test_outcomes(dut):
    """Found at Q = 1 and Q = 2, no pilot and a split at Q = 2, four buffers at once, every order."""
    start_clock(dut)
    bench = await make_bench(dut, 31)
    rng = bench.rng
    errors = []
    cases = [
        (0, 1, 8, 17, 3.3, {}), (1, 1, 8, 17, -2.45, {}), (0, 0, 12, 17, 5.2, {}), (1, 4, 6, 9, 1.47, {}),
        (0, 2, 31, 32, -20.1, {}), (0, 3, 8, 17, 4.38, {}), (1, 1, 8, 17, 0.0, {"silent": True}),
        (2, 0, 4, 5, -3.44, {}), (0, 4, 8, 17, -6.62, {}), (0, 1, 8, 1, 2.25, {}),
        (3, 1, 8, 17, 7.49, {}), (0, 2, 10, 17, -9.9, {}),
    ]
    for start in range(0, len(cases), BUFFERS):
        attempts = []
        for buffer, (size_code, order, reach, pilots, offset, extra) in enumerate(cases[start:start + BUFFERS]):
            positions = settings(rng, size_code, pilots)
            attempts.append(Attempt(buffer, 2 + 3 * buffer + start // BUFFERS, size_code, order, reach,
                                    positions, offset, rng, **extra))
        for attempt in attempts:
            cocotb.start_soon(bench.run(attempt, gap=int(rng.integers(0, 300))))
        await bench.finish(attempts)
        for attempt in attempts:
            log.info("channel %d: expected %s, seen %s", attempt.channel, attempt.expected,
                     {name: bench.events_of(name, attempt.channel) for name in
                      ("acquired", "no_pilot", "split")} | {"odd": attempt.odd_requests})
            error = bench.check(attempt)
            if error is not None:
                errors.append(error)
    assert errors, "no attempt was written back"
    log.info("%d write-backs of %d attempts, largest delta error %.2e bins", len(errors), len(cases),
             max(errors))


@cocotb.test(timeout_time=10, timeout_unit="ms")  # cycle watchdog
async def test_order_and_overlap(dut):
    """A split attempt waits for its odd pass while a younger one is searched, and its
    estimate still comes first."""
    start_clock(dut)
    bench = await make_bench(dut, 32)
    rng = bench.rng
    older = Attempt(0, 5, 0, 1, 8, settings(rng, 0), 2.45, rng)
    younger = Attempt(1, 9, 0, 1, 8, settings(rng, 0), -3.2, rng)
    assert older.expected[1] == 2 and younger.expected[1] == 1
    older.odd_delay = 1500
    await bench.run(older)
    await bench.run(younger)
    await bench.finish([older, younger])
    bench.check(older)
    bench.check(younger)
    older_back = bench.events_of("acquired", older.channel)[0][0]
    younger_back = bench.events_of("acquired", younger.channel)[0][0]
    assert older_back < younger_back, "estimates left the age order"
    overlap = [c for c in bench.log["search_read"] if younger.start_cycle < c < older.odd_done_cycle]
    assert overlap, "the younger attempt was not searched while the older one waited"
    log.info("younger searched in cycles %d..%d while the older waited for its odd pass until %d",
             overlap[0], overlap[-1], older.odd_done_cycle)


async def timed_attempt(dut, seed, odd, abort_offset=None):
    """One attempt of P = 17, D = 8, N = 256, Hanning, started right after a reset.

    Cycles are counted from the end of the reset, and abort_offset is one of those counts, so a
    rerun with the same seed meets the same cycles.
    """
    bench = await make_bench(dut, seed, table_ready=1.0)
    base = now()
    rng = bench.rng
    attempt = Attempt(2, 6, 0, 1, 8, settings(rng, 0), 2.45 if odd else 3.2, rng)
    if abort_offset is not None:
        attempt.abort_at = abort_offset
        cocotb.start_soon(bench.abort(attempt, base + abort_offset))
    await bench.run(attempt)
    await bench.finish([attempt])
    bench.stop()
    return bench, attempt, base


@cocotb.test(timeout_time=10, timeout_unit="ms")  # cycle watchdog
async def test_cycle_counts(dut):
    """Cycles of one attempt, P = 17, D = 8, N = 256, Hanning, at Q = 1 and with the odd pass."""
    start_clock(dut)
    for odd in (False, True):
        bench, attempt, _ = await timed_attempt(dut, 33, odd)
        bench.check(attempt)
        back = bench.events_of("acquired", attempt.channel)[0][0]
        if odd:
            log.info("Q = 2: pass done to odd request %d cycles, odd pass done to write-back %d cycles",
                     attempt.odd_cycle - attempt.start_cycle, back - attempt.odd_done_cycle)
        else:
            log.info("Q = 1: pass done to write-back %d cycles", back - attempt.start_cycle)


@cocotb.test(timeout_time=20, timeout_unit="ms")  # cycle watchdog
async def test_aborts(dut):
    """Aborts while queued, searching, waiting for the odd pass, gathering and in the cycle
    of the write-back: nothing is written back or released and estimator_busy falls."""
    start_clock(dut)
    bench, attempt, base = await timed_attempt(dut, 34, True)
    bench.check(attempt)
    write_back = bench.events_of("acquired", attempt.channel)[0][0] - base
    start = attempt.start_cycle - base
    estimate = bench.log["est"][0] - base
    gather = bench.log["estimate_read"][0] - base
    marks = {
        "before the pass ends": start - 3,
        "in the pass-done cycle": start,
        "searching": start + 20,
        "waiting for the odd pass": attempt.odd_cycle - base + 5,
        "in the second search": attempt.odd_done_cycle - base + 30,
        "gathering": gather + 10,
        "with the estimate inside": estimate - 5,
        "in the write-back cycle": write_back,
    }
    for name, cycle in marks.items():
        bench, attempt, base = await timed_attempt(dut, 34, True, abort_offset=cycle)
        bench.check(attempt)
        if name == "in the write-back cycle":
            assert (base + cycle, 0) in bench.log["decide"], "abort missed the write-back cycle"
        drop = attempt.done_cycle - (base + cycle)
        assert drop < BUSY_DROP_CYCLES, f"{name}: estimator_busy held {drop} cycles after the abort"
        log.info("abort %s (cycle %d): estimator_busy fell %d cycles later", name, cycle, drop)
    # An abort one cycle after the write-back leaves it standing
    bench, attempt, base = await timed_attempt(dut, 34, True, abort_offset=write_back + 1)
    assert len(bench.events_of("acquired", attempt.channel)) == 1, "write-back lost to a later abort"
