"""Unit tests of the ingress: framing, policing, drops, rings and commits."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ingress_model import (
    DISCARD_OVERRUN,
    DISCARD_POLICED,
    DISCARD_RESERVED,
    DISCARD_SHORT,
    DROP_DISABLED,
    DROP_IDLE,
    DROP_POLICED,
    EVENT_NAMES,
    GRANULE_WORDS,
    SYMBOL_ACCEPTED,
    TYPE_ACQUISITION,
    TYPE_DATA,
    TYPE_RESERVED,
    TYPE_TRACKING,
    Config,
    IngressModel,
)

NUM_CHANNELS = 16
GRANULES = 320
WRITE_LATENCY = 3
SYMBOL_LATENCY = 7
DESC = dict(
    channel=(3, 0),
    type=(5, 4),
    size=(7, 6),
    order=(10, 8),
    generation=(12, 11),
    restart=(13, 13),
    slot=(14, 14),
    shift=(18, 15),
    prefix=(28, 19),
    symbol=(44, 29),
    first=(60, 45),
    middle=(76, 61),
    start_count=(108, 77),
    deadline=(132, 109),
    period=(150, 133),
)
CHECKED_FIELDS = [k for k in DESC if k not in ("channel", "first", "middle")]


def field(value, bits):
    high, low = bits
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = IngressModel(NUM_CHANNELS)
        self.cycle = 0
        self.memory = {}
        self.chain = {}
        self.queues = [deque() for _ in range(NUM_CHANNELS)]
        self.counts = [[0] * 8 for _ in range(NUM_CHANNELS)]
        self.beats = deque()
        self.commits = deque()
        self.hold = [False] * NUM_CHANNELS
        self.release_delay = 30
        self.forced_full = [False] * NUM_CHANNELS
        self.applies = []
        self.posted = []
        self.released = 0
        self.errors = []
        self.write_cycles = deque()
        self.release_next = None
        self.ready_low = []
        self.commit_cycles = []
        self.start_cycles = []

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tdest.value = 0
        dut.s_axis_tuser.value = 0
        dut.time_now.value = 0
        dut.commit_valid.value = 0
        dut.commit_channel.value = 0
        dut.commit_config.value = 0
        dut.commit_granules.value = 0
        dut.commit_new_ring.value = 0
        dut.commit_immediate.value = 0
        dut.queue_full.value = 0
        dut.release_valid.value = 0
        dut.release_channel.value = 0
        dut.release_slot.value = 0
        dut.release_granules.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.s_axis_tready.value) == 0
        dut.rst_n.value = 1
        self.cycle = 0

    # Stimulus
    def symbol_beats(self, channel, kind, config, useful_beats=None, amplitude=20000):
        total = (config.prefix + config.points) // 2
        if useful_beats is not None:
            total = config.prefix // 2 + useful_beats
        beats = []
        for k in range(total):
            data = 0
            for lane in range(4):
                data |= (self.rng.randint(-amplitude, amplitude) & 0xFFFF) << (16 * lane)
            beats.append((channel, data, 1 if k == 0 else 0, kind))
        return beats

    def interleave(self, streams, idle=0.0):
        streams = [deque(s) for s in streams if s]
        while streams:
            if idle and self.rng.random() < idle:
                self.beats.append(None)
                continue
            pick = self.rng.randrange(len(streams))
            self.beats.append(streams[pick].popleft())
            if not streams[pick]:
                streams.pop(pick)

    def idle(self, cycles):
        self.beats.extend([None] * cycles)

    # One cycle: sample outputs, then drive inputs
    def step(self):
        dut = self.dut
        c = self.cycle
        assert int(dut.s_axis_tready.value) == 1

        if int(dut.memory_write_valid.value):
            self.memory[int(dut.memory_write_address.value)] = int(dut.memory_write_data.value)
            if not self.write_cycles or c - self.write_cycles.popleft() != WRITE_LATENCY:
                self.error(f"cycle {c}: memory write without a useful beat {WRITE_LATENCY} cycles before")
        if int(dut.chain_write_valid.value):
            self.chain[int(dut.chain_write_granule.value)] = int(dut.chain_write_next.value)
        events = int(dut.event_valid.value)
        channels = int(dut.event_channel.value)
        for k in range(8):
            if events >> k & 1:
                self.counts[(channels >> (4 * k)) & 15][k] += 1
        if int(dut.apply_valid.value):
            self.applies.append((c, int(dut.apply_channel.value)))
        if int(dut.symbol_valid.value):
            self.receive(int(dut.symbol_descriptor.value))

        # Release the oldest record of one channel. A beat reaches its channel
        # context one cycle after a release driven with it, so the ingress gets
        # each release one cycle after the model.
        dut.release_valid.value = 0
        if self.release_next is not None:
            channel, slot, granules = self.release_next
            dut.release_valid.value = 1
            dut.release_channel.value = channel
            dut.release_slot.value = slot
            dut.release_granules.value = granules
            self.release_next = None
        order = list(range(NUM_CHANNELS))
        self.rng.shuffle(order)
        for channel in order:
            queue = self.queues[channel]
            if queue and not self.hold[channel] and c - queue[0]["arrival"] >= self.release_delay:
                record = queue.popleft()
                self.verify_memory(record)
                first = record["first"]
                granules = ((first % GRANULE_WORDS) + record["points"] // 2) // GRANULE_WORDS
                self.release_next = (channel, record["slot"], granules)
                self.model.release(channel, record["slot"])
                self.released += 1
                break

        # Commit when the ingress is ready
        if not int(dut.commit_ready.value):
            self.ready_low.append(c)
        dut.commit_valid.value = 0
        if self.commits and int(dut.commit_ready.value):
            channel, config = self.commits.popleft()
            new_ring, immediate = self.model.commit(channel, config, c)
            self.commit_cycles.append(c)
            dut.commit_valid.value = 1
            dut.commit_channel.value = channel
            dut.commit_config.value = config.word()
            dut.commit_granules.value = config.granules if new_ring else 0
            dut.commit_new_ring.value = int(new_ring)
            dut.commit_immediate.value = int(immediate)

        # Beat
        dut.time_now.value = c & 0xFFFFFF
        dut.queue_full.value = sum(1 << k for k in range(NUM_CHANNELS) if self.forced_full[k])
        beat = self.beats.popleft() if self.beats else None
        if beat is None:
            dut.s_axis_tvalid.value = 0
        elif beat[0] == "idle":
            # No transfer, but the other stream signals carry junk, as AXI4-Stream allows
            _, channel, data = beat
            dut.s_axis_tvalid.value = 0
            dut.s_axis_tdest.value = channel
            dut.s_axis_tdata.value = data
            dut.s_axis_tuser.value = 1
        else:
            channel, data, start, kind = beat
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tdest.value = channel
            dut.s_axis_tdata.value = data
            dut.s_axis_tuser.value = start | (kind << 1)
            if start:
                self.start_cycles.append(c)
            writes = self.model.writes
            self.model.beat(channel, c, data, start, kind, self.forced_full[channel])
            if self.model.writes != writes:
                self.write_cycles.append(c)
        self.cycle += 1

    def receive(self, descriptor):
        got = {k: field(descriptor, bits) for k, bits in DESC.items()}
        channel = got["channel"]
        expected_queue = self.model.channels[channel].expected
        if not expected_queue:
            self.error(f"cycle {self.cycle}: unexpected descriptor {got}")
            return
        expected = expected_queue.popleft()
        if self.cycle - expected["last_cycle"] != SYMBOL_LATENCY:
            self.error(f"cycle {self.cycle}: descriptor {self.cycle - expected['last_cycle']} cycles after the last beat")
        for key in CHECKED_FIELDS:
            if got[key] != expected[key]:
                self.error(f"cycle {self.cycle}: channel {channel} symbol {expected['symbol']} {key} {got[key]} != {expected[key]}")
        points = 256 << got["size"]
        record = dict(got, points=points, arrival=self.cycle, words=expected["words"])
        self.queues[channel].append(record)
        self.posted.append(record)
        assert len(self.queues[channel]) < 16

    def word_address(self, first, index):
        granule, offset = divmod(first, GRANULE_WORDS)
        offset += index
        while offset >= GRANULE_WORDS:
            granule = self.chain[granule]
            offset -= GRANULE_WORDS
        return granule * GRANULE_WORDS + offset

    def verify_memory(self, record):
        first = record["first"]
        words = record["words"]
        if self.word_address(first, record["points"] // 4) != record["middle"]:
            self.error(f"channel {record['channel']} symbol {record['symbol']}: middle {record['middle']:#x}")
        for index, word in enumerate(words):
            address = self.word_address(first, index)
            if self.memory.get(address) != word:
                self.error(f"channel {record['channel']} symbol {record['symbol']}: word {index} at {address:#x} wrong")
                break

    async def run(self, cycles=None):
        if cycles is None:
            while self.beats or self.commits:
                await FallingEdge(self.dut.clk)
                self.step()
            cycles = 40
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.step()

    async def drain(self, limit=5000):
        self.hold = [False] * NUM_CHANNELS
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            self.step()
            waiting = any(self.model.channels[c].expected for c in range(NUM_CHANNELS))
            if not any(self.queues) and not self.beats and not self.commits and not waiting:
                break
        await self.run(20)

    def finish(self):
        generations = int(self.dut.channel_generation.value)
        for c in range(NUM_CHANNELS):
            got = (generations >> (2 * c)) & 3
            if got != self.model.channels[c].generation:
                self.error(f"channel {c}: channel_generation {got} != {self.model.channels[c].generation}")
        totals = [sum(self.counts[c][k] for c in range(NUM_CHANNELS)) for k in range(8)]
        self.dut._log.info(
            "posted %d, released %d, applies %d, events %s",
            len(self.posted),
            self.released,
            len(self.applies),
            ", ".join(f"{EVENT_NAMES[k]} {totals[k]}" for k in range(8)),
        )
        for c in range(NUM_CHANNELS):
            if self.counts[c] != self.model.counts[c]:
                for k in range(8):
                    if self.counts[c][k] != self.model.counts[c][k]:
                        self.error(f"channel {c} {EVENT_NAMES[k]}: {self.counts[c][k]} != {self.model.counts[c][k]}")
            if self.write_cycles:
                self.error(f"{len(self.write_cycles)} useful beats never written")
                self.write_cycles.clear()
            left = self.model.channels[c].expected
            if left:
                self.error(f"channel {c}: {len(left)} expected descriptors never posted")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def free_granules(self):
        return int(self.dut.free_granules.value)


async def enable(bench, channel, config):
    bench.commits.append((channel, config))
    while bench.commits:
        await bench.run(1)
    await bench.run(2)
    while int(bench.dut.commit_ready.value) == 0:
        await bench.run(1)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def framing_and_descriptors(dut):
    """Prefix removal, descriptor fields and ring contents on interleaved channels."""
    bench = Bench(dut, seed=11)
    await bench.start()
    configs = {
        0: Config(size=0, prefix=32, rate=16384, depth=8192),
        1: Config(size=1, prefix=0, rate=16384, depth=8192),
        2: Config(size=0, prefix=64, order=1, rate=8192, depth=8192),
        7: Config(size=0, prefix=2, rate=4096, depth=8192),
    }
    for channel, config in configs.items():
        await enable(bench, channel, config)
    assert bench.free_granules() == GRANULES - sum(c.granules for c in configs.values())

    kinds = [TYPE_DATA, TYPE_ACQUISITION, TYPE_TRACKING]
    for _ in range(4):
        streams = []
        for channel, config in configs.items():
            stream = []
            for _ in range(3):
                stream += bench.symbol_beats(channel, bench.rng.choice(kinds), config, amplitude=bench.rng.choice([3, 900, 32767]))
            streams.append(stream)
        bench.interleave(streams, idle=0.2)
        await bench.run()

    # Back-to-back beats of one channel, and a single full-scale sample
    config = configs[0]
    beats = bench.symbol_beats(0, TYPE_DATA, config, amplitude=5)
    channel, data, start, kind = beats[-1]
    beats[-1] = (channel, (data & ~0xFFFF) | 0x8000, start, kind)
    bench.beats.extend(beats)
    await bench.drain()
    assert len(bench.posted) == 4 * 3 * 4 + 1
    assert bench.posted[-1]["shift"] == 0
    assert all(r["first"] % GRANULE_WORDS == 0 for r in bench.posted)
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def peak_ignores_prefix_and_idle(dut):
    """The normalization peak comes from the useful samples alone, never from prefix or idle beats."""
    bench = Bench(dut, seed=12)
    await bench.start()
    config = Config(size=0, prefix=64, rate=16384, depth=8192)
    await enable(bench, 3, config)
    for amplitude in (5, 300):
        beats = bench.symbol_beats(3, TYPE_DATA, config, amplitude=amplitude)
        loud = 0x7FFF7FFF7FFF7FFF
        for index in range(config.prefix // 2):
            channel, _, start, kind = beats[index]
            beats[index] = (channel, loud, start, kind)
        # Cycles without a transfer between the useful beats carry full-scale junk
        for index in range(len(beats) - 1, config.prefix // 2, -7):
            beats.insert(index, ("idle", 3, loud))
        bench.beats.extend(beats)
        # Idle beats of the same channel after the symbol, at full scale
        bench.beats.extend([(3, loud, 0, TYPE_DATA)] * 4)
        await bench.drain()
    assert len(bench.posted) == 2
    assert [record["shift"] for record in bench.posted] == [13, 7]
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def drops_and_policing(dut):
    """Disabled, idle, short, reserved and policed beats are dropped and counted."""
    bench = Bench(dut, seed=22)
    await bench.start()

    # Beats before any enable
    bench.beats.extend(bench.symbol_beats(5, TYPE_DATA, Config(prefix=0), useful_beats=6))
    await bench.run()

    config = Config(size=0, prefix=16, rate=16384, depth=4096)
    await enable(bench, 0, config)
    # Idle beats before the first start mark, a short symbol, a reserved one, then a good one
    stream = [(0, 1, 0, TYPE_DATA)] * 5
    stream += bench.symbol_beats(0, TYPE_DATA, config, useful_beats=40)
    stream += bench.symbol_beats(0, TYPE_RESERVED, config)
    stream += bench.symbol_beats(0, TYPE_ACQUISITION, config)
    stream += [(0, 2, 0, TYPE_DATA)] * 3
    stream += bench.symbol_beats(0, TYPE_RESERVED, config, useful_beats=4)
    stream += bench.symbol_beats(0, TYPE_DATA, config)
    bench.interleave([stream], idle=0.7)
    await bench.run()

    # Overdriven channel with a slow bucket next to a conforming one
    slow = Config(size=0, prefix=8, rate=1024, depth=64)
    await enable(bench, 3, slow)
    await enable(bench, 4, Config(size=0, prefix=0, rate=16384, depth=4096))
    overdrive = []
    for _ in range(6):
        overdrive += bench.symbol_beats(3, TYPE_DATA, slow)
    conforming = []
    for _ in range(4):
        conforming += bench.symbol_beats(4, TYPE_DATA, Config(size=0, prefix=0))
    bench.interleave([overdrive, conforming])
    await bench.run(2000)

    await bench.drain()
    counts = bench.counts
    assert counts[5][DROP_DISABLED] == 6
    assert counts[0][DROP_IDLE] == 8
    assert counts[0][DISCARD_SHORT] == 1
    assert counts[0][DISCARD_RESERVED] == 2
    assert counts[0][SYMBOL_ACCEPTED] == 2
    assert counts[3][DROP_POLICED] > 0 and counts[3][DISCARD_POLICED] > 0
    assert counts[4][SYMBOL_ACCEPTED] == 4 and counts[4][DROP_POLICED] == 0
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def overrun_rollback(dut):
    """A full ring and a full job queue discard the symbol and roll its space back."""
    bench = Bench(dut, seed=33)
    await bench.start()
    config = Config(size=0, prefix=0, rate=16384, depth=60000)
    assert config.granules == 6
    await enable(bench, 0, config)

    # No releases: six symbols fill the six granules, the seventh overruns on entering its granule
    bench.hold[0] = True
    for _ in range(7):
        bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, config))
    await bench.run()
    assert bench.counts[0][SYMBOL_ACCEPTED] == 6
    assert bench.counts[0][DISCARD_OVERRUN] == 1
    await bench.drain()

    # The next symbol lands where the discarded one would have
    last = bench.posted[-1]["first"] // GRANULE_WORDS
    bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, config))
    await bench.drain()
    assert bench.posted[-1]["first"] // GRANULE_WORDS == bench.chain[last]

    # Full job queue at completion
    bench.forced_full[0] = True
    bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, config))
    await bench.run()
    bench.forced_full[0] = False
    before = bench.posted[-1]["first"]
    bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, config))
    await bench.drain()
    assert bench.posted[-1]["first"] == bench.word_address(before, 128)
    assert bench.counts[0][DISCARD_OVERRUN] == 2
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def commit_apply_and_rings(dut):
    """Pending commits apply at a pilot start mark, old rings drain and return."""
    bench = Bench(dut, seed=44)
    await bench.start()
    small = Config(size=0, prefix=16, rate=16384, depth=8192)
    await enable(bench, 0, small)
    await enable(bench, 1, Config(size=1, prefix=0, rate=8192, depth=8192))
    used = small.granules + bench.model.channels[1].config.granules
    assert bench.free_granules() == GRANULES - used

    # A resize stays pending over data symbols and applies at the tracking start mark
    large = Config(size=1, prefix=32, rate=16384, depth=8192, order=2)
    bench.hold[0] = True
    bench.commits.append((0, large))
    await bench.run(3)
    assert bench.free_granules() == GRANULES - used - large.granules
    stream = bench.symbol_beats(0, TYPE_DATA, small) + bench.symbol_beats(0, TYPE_DATA, small, useful_beats=30)
    stream += bench.symbol_beats(0, TYPE_TRACKING, large) + bench.symbol_beats(0, TYPE_DATA, large)
    other = []
    for _ in range(3):
        other += bench.symbol_beats(1, TYPE_DATA, Config(size=1))
    bench.interleave([stream, other], idle=0.1)
    await bench.run()
    assert bench.applies and bench.applies[-1][1] == 0
    records = [r for r in bench.posted if r["channel"] == 0]
    assert [r["slot"] for r in records] == [1, 0, 0]
    assert [r["size"] for r in records] == [0, 1, 1]
    assert int(dut.slot_draining.value) & 1
    assert bench.counts[0][DISCARD_SHORT] == 1

    # The old ring returns once its record is read
    await bench.drain()
    assert int(dut.slot_draining.value) == 0
    assert bench.free_granules() == GRANULES - large.granules - bench.model.channels[1].config.granules

    # Same ring size, pending until an acquisition pilot, order only changes
    reorder = Config(size=1, prefix=32, rate=16384, depth=8192, order=4)
    assert reorder.granules == large.granules
    bench.commits.append((0, reorder))
    await bench.run(3)
    bench.beats.extend(bench.symbol_beats(0, TYPE_ACQUISITION, reorder))
    await bench.drain()
    last = [r for r in bench.posted if r["channel"] == 0][-1]
    assert last["order"] == 4 and last["slot"] == 0 and last["generation"] == 3

    # A pending resize cancelled by a disable, with a record still queued
    bench.hold[0] = True
    bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, reorder))
    await bench.run()
    bench.commits.append((0, Config(size=0, prefix=0, rate=16384, depth=8192)))
    await bench.run(3)
    bench.commits.append((0, Config(enable=False, rate=0, depth=0)))
    await bench.run(10)
    assert not int(dut.channel_enable.value) & 1
    bench.beats.extend(bench.symbol_beats(0, TYPE_TRACKING, reorder, useful_beats=3))
    await bench.drain()
    assert int(dut.slot_draining.value) == 0
    assert bench.free_granules() == GRANULES - bench.model.channels[1].config.granules

    # Re-enable and disable the other channel, everything returns to the pool
    await enable(bench, 0, Config(size=2, prefix=0, rate=16384, depth=8192))
    bench.beats.extend(bench.symbol_beats(0, TYPE_DATA, Config(size=2)))
    await bench.drain()
    first = [r for r in bench.posted if r["channel"] == 0][-1]
    assert first["restart"] == 1 and first["symbol"] == 0
    bench.commits.append((0, Config(enable=False, rate=0, depth=0)))
    bench.commits.append((1, Config(enable=False, rate=0, depth=0)))
    await bench.drain()
    assert bench.free_granules() == GRANULES
    assert int(dut.channel_enable.value) == 0
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def random_traffic(dut):
    """Random symbols, errors and commits over many channels against the model."""
    bench = Bench(dut, seed=55)
    await bench.start()
    rng = bench.rng
    configs = {}
    for channel in range(0, 16, 2):
        config = Config(
            size=rng.choice([0, 0, 1]),
            prefix=rng.choice([0, 2, 16]),
            rate=rng.choice([4096, 8192]),
            depth=rng.choice([64, 300, 2000]),
        )
        configs[channel] = config
        await enable(bench, channel, config)
    bench.release_delay = 200
    for round_index in range(8):
        streams = []
        for channel, config in configs.items():
            stream = []
            for _ in range(2):
                kind = rng.choice([TYPE_DATA, TYPE_DATA, TYPE_ACQUISITION, TYPE_TRACKING, TYPE_RESERVED])
                cut = rng.choice([None, None, None, rng.randrange(1, 64)])
                stream += bench.symbol_beats(channel, kind, config, useful_beats=cut)
            streams.append(stream)
        streams.append(bench.symbol_beats(1 + 2 * round_index, TYPE_DATA, Config(prefix=0), useful_beats=5))
        bench.interleave(streams, idle=rng.choice([0.3, 0.8]))
        if round_index == 2:
            channel = 4
            config = Config(size=1, prefix=16, rate=4096, depth=500)
            bench.commits.append((channel, config))
        await bench.run()
        if round_index == 2:
            configs[4] = bench.model.channels[4].pending[0] if bench.model.channels[4].pending else bench.model.channels[4].config
    await bench.drain()
    assert sum(bench.counts[c][SYMBOL_ACCEPTED] for c in range(16)) > 10
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def reset_in_traffic(dut):
    """A reset in mid-symbol clears every channel, and a beat right after it is counted."""
    bench = Bench(dut, seed=66)
    await bench.start()
    config = Config(size=0, prefix=16, rate=16384, depth=8192)
    await enable(bench, 0, config)
    await enable(bench, 3, Config(size=1, prefix=0, rate=8192, depth=8192))
    bench.hold[0] = True
    stream = bench.symbol_beats(0, TYPE_DATA, config) + bench.symbol_beats(0, TYPE_DATA, config)
    bench.interleave([stream], idle=0.1)
    await bench.run(200)
    assert bench.posted and bench.queues[0]

    # Reset for three cycles with beats still arriving
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.s_axis_tready.value) == 0
        dut.s_axis_tvalid.value = 0

    # A beat in the first cycle out of reset
    dut.rst_n.value = 1
    dut.s_axis_tvalid.value = 1
    dut.s_axis_tdest.value = 0
    dut.s_axis_tuser.value = 1
    fresh = Bench(dut, seed=67)
    fresh.cycle = 1
    fresh.model.count(0, DROP_DISABLED)
    await fresh.run(5)
    assert fresh.counts[0][DROP_DISABLED] == 1
    assert fresh.free_granules() == GRANULES
    assert int(dut.channel_enable.value) == 0 and int(dut.slot_draining.value) == 0

    # The channel starts again from symbol 0 with a fresh ring
    await enable(fresh, 0, config)
    fresh.beats.extend(fresh.symbol_beats(0, TYPE_ACQUISITION, config))
    await fresh.drain()
    assert fresh.posted[0]["symbol"] == 0 and fresh.posted[0]["restart"] == 1
    assert fresh.posted[0]["generation"] == 1 and fresh.posted[0]["start_count"] == 0
    fresh.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def slow_symbol_deadline(dut):
    """A slow symbol's deadline is capped at the ring-hold bound."""
    bench = Bench(dut, seed=77)
    await bench.start()
    config = Config(size=0, prefix=4, rate=1024, depth=64)
    await enable(bench, 9, config)
    for beat in bench.symbol_beats(9, TYPE_TRACKING, config):
        bench.beats.append(beat)
        bench.idle(149)
    await bench.run()
    await bench.drain()
    record = bench.posted[-1]
    assert record["period"] == 129 * 150
    assert 2 * record["period"] + 2458 > 36864
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def commit_meets_start_mark(dut):
    """A pilot start mark in the commit cycle keeps the old configuration, the next one applies."""
    bench = Bench(dut, seed=88)
    await bench.start()
    old = Config(size=0, prefix=8, rate=16384, depth=8192, order=0)
    new = Config(size=0, prefix=8, rate=16384, depth=8192, order=3)
    await enable(bench, 0, old)
    bench.commits.append((0, new))
    bench.beats.extend(bench.symbol_beats(0, TYPE_TRACKING, old))
    bench.beats.extend(bench.symbol_beats(0, TYPE_TRACKING, new))
    await bench.drain()
    assert bench.commit_cycles[-1] == bench.start_cycles[-2]
    assert [r["order"] for r in bench.posted] == [0, 3]
    assert len(bench.applies) == 2
    bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def commit_waits_for_armed_start(dut):
    """Commits wait while an armed pilot start mark is in either input register, so
    its apply and an immediate one never meet and its apply comes first."""
    bench = Bench(dut, seed=99)
    await bench.start()
    config = Config(size=0, prefix=8, rate=16384, depth=8192)
    await enable(bench, 0, config)
    await enable(bench, 1, config)
    reorder = Config(size=0, prefix=8, rate=16384, depth=8192, order=2)
    bench.commits.append((0, reorder))
    await bench.run(4)

    # The disabling commit of channel 1 is offered in the cycle after the start mark
    bench.beats.extend(bench.symbol_beats(0, TYPE_TRACKING, config))
    await bench.run(1)
    start = bench.start_cycles[-1]
    bench.commits.append((1, Config(enable=False, rate=0, depth=0)))
    await bench.drain()
    held = [c for c in bench.ready_low if start < c <= start + 2]
    assert held == [start + 1, start + 2], f"commit_ready low at {held} around start {start}"
    assert bench.commit_cycles[-1] == start + 3
    applies = bench.applies[-2:]
    assert [channel for _, channel in applies] == [0, 1]
    assert applies[1][0] - applies[0][0] == 2
    assert bench.posted[-1]["order"] == 2
    bench.finish()
