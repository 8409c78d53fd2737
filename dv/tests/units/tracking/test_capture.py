"""Tracking capture against the Python model: which bins are picked, in what
order, with which tag, under random gaps on the record stream and random
estimator backpressure."""

import os
import random

import cocotb

from tracking_bench import CHANNELS, Harness
from tracking_model import (
    KIND_ANALYSIS,
    KIND_RECORD,
    TYPE_ACQUISITION,
    TYPE_DATA,
    TYPE_TRACKING,
    Record,
    config_word,
    expected_request,
    pack_bin,
)


def seed_of(name):
    return int(os.environ.get("RANDOM_SEED_BASE", "1")) * 1000 + sum(map(ord, name))


def random_bins(generator, points):
    top = 1 << 23
    return [
        pack_bin(generator.randrange(-top, top), generator.randrange(-top, top))
        for _ in range(points)
    ]


def random_positions(generator, points, count):
    """Sorted distinct positions with the wrap bins and adjacent runs favoured."""
    chosen = set()
    if generator.random() < 0.4:
        chosen.update(generator.sample([0, 1, points - 2, points - 1], generator.randint(1, 4)))
    if generator.random() < 0.4:
        start = generator.randrange(points)
        chosen.update((start + k) % points for k in range(generator.randint(2, 6)))
    while len(chosen) < count:
        chosen.add(generator.randrange(points))
    while len(chosen) > count:
        chosen.discard(generator.choice(sorted(chosen)))
    return sorted(chosen)


class CaptureBench:
    """Sends records through the capture's handshake input and checks every request."""

    def __init__(self, harness, generator, gap_probability, ready_probability):
        self.harness = harness
        self.dut = harness.dut
        self.random = generator
        self.gap_probability = gap_probability
        self.ready_probability = ready_probability
        self.ready_override = None
        self.positions = [[] for _ in range(CHANNELS)]
        self.pending_beats = []
        self.expected = []
        self.received = []
        self.partial = []
        self.table_reads = 0
        self.records_sent = 0
        harness.monitors.append(self.sample)

    async def set_channel(self, channel, automatic, positions, pilots=None):
        """Writes the channel's table and settings while no record is in flight."""
        count = len(positions) if pilots is None else pilots
        self.positions[channel] = list(positions[:count])
        self.harness.mode[channel] = int(automatic)
        self.harness.enable[channel] = 1
        self.harness.config[channel] = config_word(pilots=count)
        if positions:
            await self.harness.write_table(channel, positions)

    def queue(self, record):
        automatic = self.harness.mode[record.channel]
        request = expected_request(record, automatic, self.positions[record.channel])
        if request is not None:
            self.expected.append(request)
        job = record.job()
        beats = record.beats()
        for index, beat in enumerate(beats):
            self.pending_beats.append((beat, index == len(beats) - 1, job))

    def drive(self):
        dut = self.dut
        if self.ready_override is not None:
            ready = self.ready_override
        else:
            ready = self.random.random() < self.ready_probability
        dut.trk_ready.value = int(ready)
        if self.pending_beats and self.random.random() >= self.gap_probability:
            beat, last, job = self.pending_beats.pop(0)
            dut.record_valid.value = 1
            dut.record_data.value = beat
            dut.record_last.value = int(last)
            dut.record_job.value = job
            if last:
                self.records_sent += 1
        else:
            # Data on a cycle without a handshake must be ignored
            dut.record_data.value = self.random.getrandbits(96)
            dut.record_last.value = self.random.getrandbits(1)
            dut.record_job.value = self.random.getrandbits(129)

    def sample(self):
        dut = self.dut
        if self.harness.in_reset:
            return
        if int(dut.tracking_table_read_valid.value):
            self.table_reads += 1
        if int(dut.trk_valid.value) and int(dut.trk_ready.value):
            triple = (
                int(dut.trk_lower.value),
                int(dut.trk_peak.value),
                int(dut.trk_upper.value),
            )
            fields = {
                "first": int(dut.trk_first.value),
                "last": int(dut.trk_last.value),
                "order": int(dut.trk_order.value),
                "tag": int(dut.trk_tag.value),
                "exponent": int(dut.trk_exponent.value),
            }
            assert fields["first"] == (not self.partial), (
                f"cycle {self.harness.cycle}: first flag {fields['first']} after "
                f"{len(self.partial)} triples"
            )
            assert fields["exponent"] == 0, "exponent of a tracking triple is not zero"
            self.partial.append((triple, fields))
            if fields["last"]:
                self.check_request(self.partial)
                self.partial = []

    def check_request(self, triples):
        index = len(self.received)
        assert index < len(self.expected), f"request {index} was not expected"
        expected = self.expected[index]
        got = [triple for triple, _ in triples]
        assert len(got) == len(expected["triples"]), (
            f"request {index}: {len(got)} triples for {len(expected['triples'])}"
        )
        for pilot, (have, want) in enumerate(zip(got, expected["triples"])):
            if want is None:
                continue
            assert have == want, (
                f"request {index} pilot {pilot}: got {[hex(v) for v in have]}, "
                f"expected {[hex(v) for v in want]}"
            )
        for _, fields in triples:
            assert fields["order"] == expected["order"], f"request {index}: order"
            assert fields["tag"] == expected["tag"], (
                f"request {index}: tag {fields['tag']:#x}, expected {expected['tag']:#x}"
            )
        self.received.append(got)

    async def run(self, max_cycles):
        """Drives until every queued beat is sent and every expected request is back."""
        start = self.harness.cycle
        while self.pending_beats or len(self.received) < len(self.expected):
            await self.harness.step(self.drive)
            assert self.harness.cycle - start < max_cycles, (
                f"watchdog: {len(self.received)} of {len(self.expected)} requests after "
                f"{max_cycles} cycles"
            )
        for _ in range(40):
            await self.harness.step(self.drive)
        assert not self.partial, "a request was left open"
        assert len(self.received) == len(self.expected)


def tracking_record(generator, channel, size, symbol, symbol_type=TYPE_TRACKING,
                    kind=KIND_RECORD):
    return Record(
        channel,
        size,
        symbol_type,
        random_bins(generator, 256 << size),
        kind=kind,
        order=generator.randint(0, 4),
        generation=generator.getrandbits(2),
        epoch=generator.getrandbits(4),
        frequency=generator.getrandbits(32),
        symbol=symbol,
    )


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_wrap_and_adjacent(dut):
    """Pilots at bins 0, 1, N-2 and N-1, adjacent runs and full tables, back to back."""
    harness = Harness(dut)
    await harness.start()
    generator = random.Random(seed_of("wrap"))
    bench = CaptureBench(harness, generator, gap_probability=0.0, ready_probability=1.0)
    layouts = {
        0: [0, 1, 2, 3],
        1: [0, 255],
        2: [254, 255],
        3: [1, 254],
        4: [0, 1, 254, 255],
        5: [255],
        6: [0],
        7: list(range(16)),
        8: list(range(240, 256)),
        9: list(range(100, 116)),
        10: [1, 3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 23, 25, 27, 29, 31],
        11: [0, 2, 3, 5, 6, 128, 129, 130, 131, 200, 201, 203, 252, 253, 254, 255],
        12: [2, 4, 6, 511],
        13: [0, 510, 511],
        14: [0, 1, 509, 510, 511],
        15: [7],
    }
    for channel, positions in layouts.items():
        await bench.set_channel(channel, True, positions)
    symbol = 0
    for ready in (1.0, 0.5):
        bench.ready_probability = ready
        bench.gap_probability = 0.0 if ready == 1.0 else 0.2
        for channel in layouts:
            size = 1 if channel in (12, 13, 14) else 0
            bench.queue(tracking_record(generator, channel, size, symbol))
            symbol += 1
        await bench.run(max_cycles=20000)
    dut._log.info(f"{len(bench.received)} requests checked, {bench.table_reads} position reads")


@cocotb.test(timeout_time=20, timeout_unit="ms")  # cycle watchdog
async def test_random_stream(dut):
    """Random records of every kind, size, mode and table, with gaps and backpressure."""
    harness = Harness(dut)
    await harness.start()
    for run, (gap, ready) in enumerate([(0.0, 1.0), (0.3, 0.6), (0.05, 0.35), (0.5, 0.9)]):
        generator = random.Random(seed_of("random") + run)
        bench = CaptureBench(harness, generator, gap_probability=gap, ready_probability=ready)
        sizes = {}
        for channel in range(CHANNELS):
            size = generator.choice([0, 0, 0, 1, 1, 2, 3])
            sizes[channel] = size
            count = generator.choice([0, 1, 2, 5, 9, 16, 16, generator.randint(1, 16)])
            positions = random_positions(generator, 256 << size, count)
            await bench.set_channel(channel, generator.random() < 0.8, positions)
        for symbol in range(60):
            channel = generator.randrange(CHANNELS)
            kind = KIND_RECORD
            symbol_type = generator.choice([TYPE_TRACKING, TYPE_TRACKING, TYPE_TRACKING,
                                            TYPE_DATA, TYPE_ACQUISITION])
            if generator.random() < 0.05:
                kind = KIND_ANALYSIS
            bench.queue(tracking_record(generator, channel, sizes[channel], symbol,
                                        symbol_type=symbol_type, kind=kind))
        await bench.run(max_cycles=200000)
        dut._log.info(
            f"run {run}: {bench.records_sent} records, {len(bench.received)} requests checked"
        )
        harness.monitors.remove(bench.sample)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_no_capture(dut):
    """Host-tuned channels, other symbol types and zero pilots give no request and no reads."""
    harness = Harness(dut)
    await harness.start()
    generator = random.Random(seed_of("none"))
    bench = CaptureBench(harness, generator, gap_probability=0.1, ready_probability=1.0)
    await bench.set_channel(0, False, [3, 9, 40])
    await bench.set_channel(1, True, [3, 9, 40], pilots=0)
    await bench.set_channel(2, True, [5, 6, 7])
    bench.queue(tracking_record(generator, 0, 0, 0))
    bench.queue(tracking_record(generator, 1, 0, 1))
    bench.queue(tracking_record(generator, 2, 0, 2, symbol_type=TYPE_DATA))
    bench.queue(tracking_record(generator, 2, 0, 3, symbol_type=TYPE_ACQUISITION))
    await bench.run(max_cycles=5000)
    assert not bench.expected and bench.table_reads == 0, "a record was captured"
    bench.queue(tracking_record(generator, 2, 0, 4))
    await bench.run(max_cycles=5000)
    assert len(bench.received) == 1 and bench.table_reads == 3


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_two_records_held(dut):
    """Two full records are held while the estimator takes nothing, then drained."""
    harness = Harness(dut)
    await harness.start()
    generator = random.Random(seed_of("held"))
    bench = CaptureBench(harness, generator, gap_probability=0.0, ready_probability=1.0)
    await bench.set_channel(3, True, list(range(0, 32, 2)))
    await bench.set_channel(4, True, list(range(240, 256)))
    bench.queue(tracking_record(generator, 3, 0, 0))
    bench.queue(tracking_record(generator, 4, 0, 1))
    bench.ready_override = 0
    while len(bench.pending_beats) > 40:
        await harness.step(bench.drive)
    assert not bench.received, "a triple left while the estimator was stalled"
    bench.ready_override = None
    bench.queue(tracking_record(generator, 3, 0, 2))
    await bench.run(max_cycles=5000)
    assert len(bench.received) == 3


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_reset_mid_record(dut):
    """Reset inside a record and with triples queued, then records from the first cycle after it."""
    harness = Harness(dut)
    await harness.start()
    generator = random.Random(seed_of("reset"))
    bench = CaptureBench(harness, generator, gap_probability=0.1, ready_probability=0.4)
    for channel in range(4):
        await bench.set_channel(channel, True, random_positions(generator, 256, 16))
    for symbol in range(6):
        bench.queue(tracking_record(generator, symbol % 4, 0, symbol))
    for _ in range(400):
        await harness.step(bench.drive)
    delivered = len(bench.received)
    assert delivered < len(bench.expected), "nothing was in flight at the reset"
    bench.pending_beats = []
    bench.partial = []
    bench.expected = bench.expected[:delivered]
    # The table and settings live outside the capture and survive its reset
    first = tracking_record(generator, 1, 0, 10)
    bench.queue(first)
    later = tracking_record(generator, 2, 0, 11)

    def first_beat():
        bench.drive()

    await harness.reset(cycles=2, drive=first_beat)
    bench.queue(later)
    await bench.run(max_cycles=5000)
    assert len(bench.received) == delivered + 2


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_positions_beyond_record(dut):
    """A record shorter than the table's positions (an older generation) still gets P triples."""
    harness = Harness(dut)
    await harness.start()
    generator = random.Random(seed_of("beyond"))
    bench = CaptureBench(harness, generator, gap_probability=0.1, ready_probability=0.7)
    await bench.set_channel(9, True, [3, 100, 300, 511])
    record = tracking_record(generator, 9, 0, 0)
    bench.queue(record)
    assert bench.expected[-1]["triples"][2:] == [None, None]
    bench.queue(tracking_record(generator, 9, 1, 1))
    await bench.run(max_cycles=5000)
    assert len(bench.received) == 2
