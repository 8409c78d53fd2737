"""Testbench harness of the scheduler unit: stimulus, FFT and readout model, reference EDF."""

import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_CHANNELS = 16
NUM_RETENTION = 4
TIME_MASK = (1 << 24) - 1
HOLD_BOUND = 36864
LATENCY_EXTRA = 2458
ANALYSIS_SLACK = 65536

# Read latency of the input memory, which the feed follows
DEFS = Path(__file__).resolve().parents[4] / "rtl" / "mcf_defs.vh"
INPUT_MEMORY_LATENCY = int(
    re.search(r"`define MCF_INPUT_MEMORY_LATENCY (\d+)", DEFS.read_text()).group(1))

TYPE_DATA = 0
TYPE_ACQUISITION = 1

# Descriptor fields (low bit, width)
DESC = {
    "channel": (0, 4),
    "type": (4, 2),
    "size": (6, 2),
    "order": (8, 3),
    "generation": (11, 2),
    "restart": (13, 1),
    "slot": (14, 1),
    "shift": (15, 4),
    "cp": (19, 10),
    "symbol": (29, 16),
    "first": (45, 16),
    "middle": (61, 16),
    "start_count": (77, 32),
    "deadline": (109, 24),
    "period": (133, 18),
}

# Job fields (low bit, width)
JOB = {
    "kind": (0, 1),
    "pass": (1, 1),
    "copy": (2, 1),
    "buffer": (3, 2),
    "channel": (5, 4),
    "type": (9, 2),
    "size": (11, 2),
    "order": (13, 3),
    "generation": (16, 2),
    "restart": (18, 1),
    "shift": (19, 4),
    "cp": (23, 10),
    "symbol": (33, 16),
    "start_count": (49, 32),
    "reorder_base": (81, 12),
}


def pack(fields, layout):
    word = 0
    for name, value in fields.items():
        low, width = layout[name]
        assert 0 <= value < (1 << width), name
        word |= value << low
    return word


def field(word, layout, name):
    low, width = layout[name]
    return (word >> low) & ((1 << width) - 1)


def earlier(a, b):
    """Wrap-safe a < b on 24-bit times."""
    difference = (a - b) & TIME_MASK
    return difference >= (1 << 23)


def value(signal):
    return int(signal.value)


# Bits of the testbench's monitor_flags
FLAG_FEED_VALID = 1 << 0
FLAG_MEMORY_READ = 1 << 1
FLAG_RETENTION_READ = 1 << 2
FLAG_RELEASE = 1 << 3
FLAG_ANALYSIS_DONE = 1 << 4
FLAG_SKIPPED = 1 << 5
FLAG_ABORTED = 1 << 6
FLAG_OVERFLOW = 1 << 7
FLAG_PERF_BUSY = 1 << 8
FLAG_PERF_READY = 1 << 9
FLAG_COMMIT = (1 << 10) | (1 << 11)
FLAG_FEED_FIRST = 1 << 12
FLAG_FEED_LAST = 1 << 13
FLAG_OTHER_EVENTS = (FLAG_RETENTION_READ | FLAG_RELEASE | FLAG_ANALYSIS_DONE | FLAG_SKIPPED
                     | FLAG_ABORTED | FLAG_OVERFLOW)


class Harness:
    """Drives the scheduler, models FFT results and reorder readout, and logs what it sees."""

    def __init__(self, dut):
        self.dut = dut
        self.clock_edge = RisingEdge(dut.clk)
        self.cycle = 0
        self.jobs = []
        self.current = None
        self.memory_reads = []
        self.retention_reads = []
        self.releases = []
        self.done_events = []
        self.skipped = []
        self.aborted = []
        self.overflows = []
        self.result_queue = []
        self.result_latency = 300
        self.auto_results = True
        self.auto_release = True
        self.release_backlog = 0
        self.symbols = [0] * NUM_CHANNELS
        self.busy_cycles = 0
        self.ready_cycles = 0
        self.commits = []
        self.records_fed = 0
        self.trace = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in [
            "symbol_valid", "symbol_descriptor", "s_axis_credit_tvalid", "s_axis_credit_tdata",
            "s_axis_credit_tdest", "credit_load_valid", "credit_load_channel",
            "credit_load_value", "apply_valid", "apply_channel", "channel_enable",
            "channel_acquiring", "memory_write_valid", "memory_write_address",
            "memory_write_data", "chain_write_valid", "chain_write_granule", "chain_write_next",
            "retention_write_valid", "retention_write_address", "retention_write_data",
            "reorder_release_valid", "result_valid", "result_last", "result_job",
            "odd_request_valid", "odd_request_buffer", "buffer_release_valid",
            "buffer_release_buffer", "estimator_busy", "credit_add_valid", "credit_add_channel",
            "credit_add_value",
        ]:
            getattr(dut, name).value = 0
        dut.channel_enable.value = (1 << NUM_CHANNELS) - 1
        dut.reserve_timeout.value = 0x1000
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.fft_model())
        await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        flags = dut.monitor_flags
        feed_index = dut.feed_index
        feed_data = dut.feed_data
        feed_job = dut.feed_job
        memory_read_address = dut.memory_read_address
        commit_channel = dut.u_scheduler.commit_channel
        clock_edge = RisingEdge(dut.clk)
        read_only = ReadOnly()
        while True:
            await clock_edge
            await read_only
            self.cycle += 1
            bits = int(flags.value)
            if bits & FLAG_FEED_VALID:
                if bits & FLAG_FEED_FIRST:
                    self.current = {
                        "start": self.cycle,
                        "job": int(feed_job.value),
                        "index": [],
                        "data": [],
                    }
                self.current["index"].append(int(feed_index.value))
                self.current["data"].append(int(feed_data.value))
                if bits & FLAG_FEED_LAST:
                    self.current["end"] = self.cycle
                    self.jobs.append(self.current)
                    job = self.current["job"]
                    if field(job, JOB, "kind") == 0:
                        self.records_fed += 1
                    if self.auto_results:
                        self.result_queue.append((self.cycle + self.result_latency, job))
                    if self.auto_release and field(job, JOB, "kind") == 0:
                        self.release_backlog += 128 << field(job, JOB, "size")
                    self.current = None
            if bits & FLAG_MEMORY_READ:
                self.memory_reads.append(int(memory_read_address.value))
            if bits & FLAG_OTHER_EVENTS:
                self.sample_events(bits)
            if bits & FLAG_PERF_BUSY:
                self.busy_cycles += 1
            if bits & FLAG_PERF_READY:
                self.ready_cycles += 1
            if bits & FLAG_COMMIT == FLAG_COMMIT:
                self.commits.append((self.cycle, int(commit_channel.value)))
            if self.trace is not None:
                self.trace[self.cycle] = (value(dut.retention_aborted), value(dut.retention_owned))

    def sample_events(self, bits):
        dut = self.dut
        if bits & FLAG_RETENTION_READ:
            self.retention_reads.append(
                (value(dut.retention_read_buffer), value(dut.retention_read_address)))
        if bits & FLAG_RELEASE:
            self.releases.append((value(dut.release_channel), value(dut.release_slot),
                                  value(dut.release_granules)))
        if bits & FLAG_ANALYSIS_DONE:
            self.done_events.append((value(dut.analysis_done_buffer),
                                     value(dut.analysis_done_pass),
                                     value(dut.analysis_done_channel)))
        if bits & FLAG_SKIPPED:
            self.skipped.append(value(dut.acq_skipped_channel))
        if bits & FLAG_ABORTED:
            self.aborted.append(value(dut.acq_aborted_channel))
        if bits & FLAG_OVERFLOW:
            self.overflows.append(value(dut.credit_overflow_channel))

    async def fft_model(self):
        """Result ends after a fixed latency, and reorder words read one a cycle."""
        dut = self.dut
        result_valid = dut.result_valid
        result_last = dut.result_last
        result_job = dut.result_job
        release_valid = dut.reorder_release_valid
        clock_edge = RisingEdge(dut.clk)
        # Inputs are written only when their level changes, because nothing else drives
        # them once the harness runs and every write costs a scheduler pass
        result_level = 0
        release_level = 0
        while True:
            await clock_edge
            due = None
            for entry in self.result_queue:
                if entry[0] <= self.cycle:
                    due = entry
                    break
            if due is not None:
                self.result_queue.remove(due)
                result_valid.value = 1
                result_last.value = 1
                result_job.value = due[1]
                result_level = 1
            elif result_level:
                result_valid.value = 0
                result_last.value = 0
                result_level = 0
            if self.release_backlog > 0:
                self.release_backlog -= 1
                if not release_level:
                    release_valid.value = 1
                    release_level = 1
            elif release_level:
                release_valid.value = 0
                release_level = 0

    async def cycles(self, count):
        for _ in range(count):
            await self.clock_edge

    async def pulse(self, **signals):
        for name, level in signals.items():
            getattr(self.dut, name).value = level
        await self.clock_edge
        for name in signals:
            getattr(self.dut, name).value = 0

    def now(self):
        return value(self.dut.time_now)

    async def until(self, label):
        """Returns at the clock edge that starts cycle `label`, as the monitor counts cycles."""
        while True:
            await self.clock_edge
            if self.cycle + 1 >= label:
                assert self.cycle + 1 == label, f"cycle {label} already passed"
                return

    async def drive_at(self, label, **signals):
        """Holds the signals for exactly cycle `label`."""
        await self.until(label)
        for name, level in signals.items():
            getattr(self.dut, name).value = level
        await self.clock_edge
        for name in signals:
            getattr(self.dut, name).value = 0

    def descriptor(self, channel, deadline, size=0, period=1000, kind=TYPE_DATA, first=0,
                   middle=None, slot=0):
        half = 128 << size
        symbol = self.symbols[channel]
        self.symbols[channel] = (symbol + 1) & 0xFFFF
        word = pack({
            "channel": channel, "type": kind, "size": size, "symbol": symbol,
            "first": first, "middle": (first + half // 2) if middle is None else middle,
            "deadline": deadline & TIME_MASK, "period": period, "slot": slot,
            "start_count": symbol * 7, "order": 1, "shift": 3, "cp": 16,
        }, DESC)
        return symbol, word

    async def post(self, channel, deadline, **options):
        symbol, word = self.descriptor(channel, deadline, **options)
        await self.pulse(symbol_valid=1, symbol_descriptor=word)
        return symbol

    async def post_at(self, label, channel, deadline, **options):
        symbol, word = self.descriptor(channel, deadline, **options)
        await self.drive_at(label, symbol_valid=1, symbol_descriptor=word)
        return symbol

    async def result(self, job):
        self.result_queue.append((self.cycle, job))
        await self.cycles(2)

    async def load_credit(self, channel, count):
        await self.pulse(credit_load_valid=1, credit_load_channel=channel,
                         credit_load_value=count)

    async def send_credit(self, channel, count):
        await self.pulse(s_axis_credit_tvalid=1, s_axis_credit_tdest=channel,
                         s_axis_credit_tdata=count)

    def credit(self, channel):
        return (value(self.dut.credit_count) >> (8 * channel)) & 0xFF

    def owned(self):
        owned = value(self.dut.retention_owned)
        owners = value(self.dut.retention_owner)
        return {buffer: (owners >> (4 * buffer)) & 0xF
                for buffer in range(NUM_RETENTION) if (owned >> buffer) & 1}

    async def wait_jobs(self, count, limit=50000):
        for _ in range(limit):
            if len(self.jobs) >= count:
                return
            await self.clock_edge
        scheduler = self.dut.u_scheduler
        self.dut._log.info("records fed %s", record_order(self.jobs))
        for name in ["head_valid", "leaf_valid_reg", "reorder_free_reg", "settle_reg",
                     "next_valid_reg", "winner_valid", "starved_reg"]:
            self.dut._log.info("%s = %x", name, value(getattr(scheduler, name)))
        raise AssertionError(f"only {len(self.jobs)} of {count} jobs fed")


def edf_model(queues, floors):
    """Reference EDF over channel queues of (deadline, period, symbol, backlog), records only.

    Every record queued before the first decision. A backlog record (one that arrived while its
    channel had no credit) is placed at the later of its deadline and its channel's floor, and
    starting it raises the floor to that key plus its period. Other records keep their deadline.
    `floors` holds the floor that each channel with a backlog got when its credits came back.
    """
    order = []
    heads = {channel: list(entries) for channel, entries in queues.items() if entries}
    while heads:
        best = None
        for channel in sorted(heads):
            deadline, _, _, backlog = heads[channel][0]
            floor = floors.get(channel) if backlog else None
            key = floor if (floor is not None and earlier(deadline, floor)) else deadline
            if best is None or earlier(key, best[1]):
                best = (channel, key)
        channel, key = best
        _, period, symbol, backlog = heads[channel].pop(0)
        if backlog:
            floor = floors.get(channel)
            raised = (key + period) & TIME_MASK
            if floor is None or not earlier(raised, floor):
                floors[channel] = raised
        order.append((channel, symbol))
        if not heads[channel]:
            del heads[channel]
    return order


def expiry(period):
    """E of a record with measured period T."""
    return min(2 * period + LATENCY_EXTRA, HOLD_BOUND)


def record_order(jobs):
    return [(field(job["job"], JOB, "channel"), field(job["job"], JOB, "symbol"))
            for job in jobs if field(job["job"], JOB, "kind") == 0]


def assert_back_to_back(jobs):
    for previous, following in zip(jobs, jobs[1:]):
        assert following["start"] == previous["end"] + 1, (
            f"gap of {following['start'] - previous['end'] - 1} cycles before job at "
            f"{following['start']}")
