"""Stale marks of tracking records that wait through a whole turn of the generation or epoch."""

import cocotb

from tracking_bench import Harness, LoopMonitor
from tracking_model import TYPE_TRACKING, ChannelSettings, Record

GENERATIONS = 4
EPOCHS = 16
POSITION = 40
ESTIMATE_DELAY = 20


class StaleHarness(Harness):
    def idle(self):
        super().idle()
        dut = self.dut
        dut.post_valid.value = 0
        dut.post_channel.value = 0
        dut.start_valid.value = 0
        dut.start_channel.value = 0
        dut.epoch_raise_valid.value = 0
        dut.epoch_raise_channel.value = 0


class StaleBench:
    """Drives posts, starts, applies, write-backs, record beats and estimates.

    An apply raises the generation in its own cycle, and one that changes MODE
    or enables the channel raises the epoch two cycles later with the raise
    strobe one cycle before, as the register block and the derotator do.
    """

    def __init__(self, harness):
        self.harness = harness
        self.dut = harness.dut
        self.monitor = LoopMonitor(harness)
        self.beats = []
        self.requests = []
        self.partial_tag = None
        self.estimates = []
        self.epoch_strobes = []
        self.epoch_bumps = []
        harness.before_drive.append(self.pump)
        harness.monitors.append(self.sample)

    def pump(self):
        harness = self.harness
        dut = self.dut
        dut.trk_ready.value = 1
        for due, channel in list(self.epoch_strobes):
            if due == harness.cycle:
                dut.epoch_raise_valid.value = 1
                dut.epoch_raise_channel.value = channel
                self.epoch_strobes.remove((due, channel))
        for due, channel in list(self.epoch_bumps):
            if due == harness.cycle:
                harness.epoch[channel] = (harness.epoch[channel] + 1) % EPOCHS
                self.epoch_bumps.remove((due, channel))
        if self.beats:
            beat, last, job = self.beats.pop(0)
            dut.record_valid.value = 1
            dut.record_data.value = beat
            dut.record_last.value = int(last)
            dut.record_job.value = job
        if self.estimates and self.estimates[0][0] <= harness.cycle:
            _, tag = self.estimates.pop(0)
            dut.est_valid.value = 1
            dut.est_source.value = 1
            dut.est_tag.value = tag
            dut.est_delta.value = 64
            dut.est_empty.value = 0
            dut.est_neighbor_above.value = 0
            dut.est_peak_max.value = 1 << 22

    def sample(self):
        dut = self.dut
        if self.harness.in_reset:
            return
        if int(dut.trk_valid.value) and int(dut.trk_ready.value):
            if int(dut.trk_first.value):
                self.partial_tag = int(dut.trk_tag.value)
            if int(dut.trk_last.value):
                self.requests.append(self.partial_tag)

    async def step(self, drive=None):
        await self.harness.step(drive)

    async def quiet(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def apply(self, channel, enable=1, mode=1):
        harness = self.harness
        raise_epoch = mode != harness.mode[channel] or (enable and not harness.enable[channel])

        def drive():
            self.dut.apply_valid.value = 1
            self.dut.apply_channel.value = channel
            harness.enable[channel] = enable
            harness.mode[channel] = mode
            harness.generation[channel] = (harness.generation[channel] + 1) % GENERATIONS
            if raise_epoch:
                self.epoch_strobes.append((harness.cycle + 1, channel))
                self.epoch_bumps.append((harness.cycle + 2, channel))

        await self.step(drive)
        await self.quiet(3)

    async def write_back(self, channel, frequency):
        def drive():
            self.dut.acquired_valid.value = 1
            self.dut.acquired_channel.value = channel
            self.dut.acquired_frequency.value = frequency

        await self.step(drive)
        await self.quiet(3)

    async def post_and_start(self, channel, frequency):
        """A tracking record as the ingress posts it and the derotator starts it: it
        takes the generation at the post and the epoch at the start."""
        harness = self.harness
        record = {"channel": channel, "frequency": frequency,
                  "generation": harness.generation[channel]}

        def post():
            self.dut.post_valid.value = 1
            self.dut.post_channel.value = channel

        def start():
            self.dut.start_valid.value = 1
            self.dut.start_channel.value = channel
            record["epoch"] = harness.epoch[channel]

        await self.step(post)
        await self.quiet(2)
        await self.step(start)
        await self.quiet(2)
        return record

    async def send(self, record):
        """The record's 128 beats through the capture, then the capture's request if
        it took the record. Returns the request's tag, or None."""
        bins = [(index * 977) & 0xFFFF for index in range(256)]
        job = Record(record["channel"], 0, TYPE_TRACKING, bins, generation=record["generation"],
                     epoch=record["epoch"], frequency=record["frequency"])
        beats = job.beats()
        word = job.job()
        requests = len(self.requests)
        self.beats += [(beat, index == len(beats) - 1, word) for index, beat in enumerate(beats)]
        while self.beats:
            await self.step()
        await self.quiet(40)
        assert len(self.requests) <= requests + 1
        return self.requests[-1] if len(self.requests) > requests else None

    async def estimate(self, tag):
        self.estimates.append((self.harness.cycle + 1, tag))
        await self.quiet(ESTIMATE_DELAY)

    def outcomes(self, channel):
        monitor = self.monitor
        return {
            "stale_generation": monitor.stale_generation.count(channel),
            "stale_epoch": monitor.stale_epoch.count(channel),
            "update": sum(1 for written, _ in monitor.result_writes if written == channel),
        }


async def tracking_channel(bench, channel, frequency):
    harness = bench.harness
    harness.config[channel] = ChannelSettings(pilots=1).word()
    await harness.write_table(channel, [POSITION])
    await bench.apply(channel, enable=1, mode=1)
    await bench.quiet(4)
    await bench.write_back(channel, frequency)
    await bench.quiet(4)


async def start_bench(dut):
    harness = StaleHarness(dut)
    await harness.start()
    bench = StaleBench(harness)
    await bench.quiet(4)
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_generation_turn_before_capture(dut):
    """Four applies while records wait for the capture: the one posted before them is
    stale by generation although its generation equals the channel's again, the one
    posted after them updates the loop, and one the capture skips takes its mark along."""
    bench = await start_bench(dut)
    channel = 5
    frequency = 0x01000000
    await tracking_channel(bench, channel, frequency)
    generation = bench.harness.generation[channel]

    skipped = await bench.post_and_start(channel, frequency)
    waiting = await bench.post_and_start(channel, frequency)
    for _ in range(GENERATIONS):
        await bench.apply(channel)
    assert bench.harness.generation[channel] == generation
    fresh = await bench.post_and_start(channel, frequency)

    # No tracking pilots as the first record leaves, so the capture does not take it
    bench.harness.config[channel] = ChannelSettings(pilots=0).word()
    assert await bench.send(skipped) is None
    bench.harness.config[channel] = ChannelSettings(pilots=1).word()
    waiting_tag = await bench.send(waiting)
    fresh_tag = await bench.send(fresh)
    assert waiting_tag is not None and fresh_tag is not None
    await bench.estimate(waiting_tag)
    await bench.estimate(fresh_tag)
    await bench.quiet(20)

    outcomes = bench.outcomes(channel)
    assert outcomes == {"stale_generation": 1, "stale_epoch": 0, "update": 1}, (
        f"record posted before {GENERATIONS} applies, then one after them: {outcomes}"
    )


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_generation_turn_after_capture(dut):
    """Four applies between the capture and the decision mark the captured record."""
    bench = await start_bench(dut)
    channel = 6
    frequency = 0x02000000
    await tracking_channel(bench, channel, frequency)

    record = await bench.post_and_start(channel, frequency)
    tag = await bench.send(record)
    assert tag is not None
    for _ in range(GENERATIONS):
        await bench.apply(channel)
    await bench.estimate(tag)
    await bench.quiet(20)

    outcomes = bench.outcomes(channel)
    assert outcomes == {"stale_generation": 1, "stale_epoch": 0, "update": 0}, outcomes


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_epoch_turn(dut):
    """Sixteen write-backs while one record waits for the capture and another sits
    between the capture and the decision: both are stale by epoch, and a record
    started after the write-backs updates the loop."""
    bench = await start_bench(dut)
    channel = 7
    frequency = 0x03000000
    await tracking_channel(bench, channel, frequency)
    epoch = bench.harness.epoch[channel]

    captured = await bench.post_and_start(channel, frequency)
    captured_tag = await bench.send(captured)
    waiting = await bench.post_and_start(channel, frequency)
    for _ in range(EPOCHS):
        await bench.write_back(channel, frequency)
    assert bench.harness.epoch[channel] == epoch
    fresh = await bench.post_and_start(channel, frequency)
    waiting_tag = await bench.send(waiting)
    fresh_tag = await bench.send(fresh)
    await bench.estimate(captured_tag)
    await bench.estimate(waiting_tag)
    await bench.estimate(fresh_tag)
    await bench.quiet(20)

    outcomes = bench.outcomes(channel)
    assert outcomes == {"stale_generation": 0, "stale_epoch": 2, "update": 1}, outcomes


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_records_of_other_channels(dut):
    """Raises of one channel leave another channel's waiting records current."""
    bench = await start_bench(dut)
    await tracking_channel(bench, 2, 0x04000000)
    await tracking_channel(bench, 3, 0x05000000)

    other = await bench.post_and_start(2, 0x04000000)
    for _ in range(GENERATIONS):
        await bench.apply(3)
    for _ in range(EPOCHS):
        await bench.write_back(3, 0x05000000)
    tag = await bench.send(other)
    await bench.estimate(tag)
    await bench.quiet(20)

    assert bench.outcomes(2) == {"stale_generation": 0, "stale_epoch": 0, "update": 1}
    assert all(count == 0 for count in bench.outcomes(3).values())
