"""Cycle driver and monitors shared by the capture and loop tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tracking_model import CONFIG_W, STATE_ACQUIRE, TAG_FIELDS, ChannelSettings, LoopModel, pack

CHANNELS = 16
QUIET = 16


class Harness:
    """Holds every harness input in Python and drives them once per cycle.

    step() waits for the clock edge, sets every input to idle and the levels
    held here, runs the caller's drive function, and samples the outputs of
    the new cycle in the read-only phase.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.enable = [0] * CHANNELS
        self.mode = [0] * CHANNELS
        self.config = [0] * CHANNELS
        self.generation = [0] * CHANNELS
        self.epoch = [0] * CHANNELS
        self.before_drive = []
        self.monitors = []
        self.in_reset = True

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.write_levels()
        self.dut.rst_n.value = 0
        await self.reset()

    def idle(self):
        dut = self.dut
        dut.table_write_valid.value = 0
        dut.table_write_channel.value = 0
        dut.table_write_index.value = 0
        dut.table_write_data.value = 0
        dut.record_valid.value = 0
        dut.record_last.value = 0
        dut.record_data.value = 0
        dut.record_job.value = 0
        dut.trk_ready.value = 0
        dut.apply_valid.value = 0
        dut.apply_channel.value = 0
        dut.disable_valid.value = 0
        dut.disable_channel.value = 0
        dut.acquired_valid.value = 0
        dut.acquired_channel.value = 0
        dut.acquired_frequency.value = 0
        dut.est_valid.value = 0
        dut.est_source.value = 0
        dut.est_tag.value = 0
        dut.est_delta.value = 0
        dut.est_empty.value = 0
        dut.est_neighbor_above.value = 0
        dut.est_peak_max.value = 0

    def write_levels(self):
        dut = self.dut
        dut.channel_enable.value = sum(bit << c for c, bit in enumerate(self.enable))
        dut.channel_mode.value = sum(bit << c for c, bit in enumerate(self.mode))
        dut.tracking_config.value = sum(word << (CONFIG_W * c) for c, word in enumerate(self.config))
        dut.channel_generation.value = sum(g << (2 * c) for c, g in enumerate(self.generation))
        dut.channel_epoch.value = sum(e << (4 * c) for c, e in enumerate(self.epoch))

    async def step(self, drive=None):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.idle()
        for hook in self.before_drive:
            hook()
        if drive is not None:
            drive()
        self.write_levels()
        await ReadOnly()
        for monitor in self.monitors:
            monitor()

    async def reset(self, cycles=3, drive=None):
        """Holds reset for some cycles; the first cycle after it may drive traffic."""
        self.in_reset = True

        def hold():
            self.dut.rst_n.value = 0

        for _ in range(cycles):
            await self.step(hold)
        self.in_reset = False

        def release():
            self.dut.rst_n.value = 1
            if drive is not None:
                drive()

        await self.step(release)

    async def write_table(self, channel, positions):
        for index, position in enumerate(positions):

            def drive(index=index, position=position):
                self.dut.table_write_valid.value = 1
                self.dut.table_write_channel.value = channel
                self.dut.table_write_index.value = index
                self.dut.table_write_data.value = position

            await self.step(drive)


class LoopMonitor:
    """Collects the loop's outputs and stands in for the derotator's epochs."""

    def __init__(self, harness):
        self.harness = harness
        self.clear()
        self.pending_raises = []
        harness.monitors.append(self.sample)
        harness.before_drive.append(self.apply_raises)

    def clear(self):
        self.nco_writes = []
        self.result_writes = []
        self.stale_epoch = []
        self.stale_generation = []
        self.lock_loss = []

    def sample(self):
        dut = self.harness.dut
        if self.harness.in_reset:
            return
        if int(dut.estimate_write_valid.value):
            channel = int(dut.estimate_write_channel.value)
            raise_flag = int(dut.estimate_write_raise.value)
            self.nco_writes.append((channel, int(dut.estimate_write_value.value), raise_flag))
            if raise_flag:
                self.pending_raises.append(channel)
        if int(dut.error_write_valid.value):
            self.result_writes.append(
                (int(dut.error_write_channel.value), int(dut.error_write_value.value))
            )
        if int(dut.stale_epoch_valid.value):
            self.stale_epoch.append(int(dut.stale_epoch_channel.value))
        if int(dut.stale_generation_valid.value):
            self.stale_generation.append(int(dut.stale_generation_channel.value))
        if int(dut.lock_loss_valid.value):
            self.lock_loss.append(int(dut.lock_loss_channel.value))

    def apply_raises(self):
        """An NCO write with raise moves the epoch in the following cycle."""
        for channel in self.pending_raises:
            self.harness.epoch[channel] = (self.harness.epoch[channel] + 1) & 0xF
        self.pending_raises = []

    def states(self):
        word = int(self.harness.dut.channel_state.value)
        return [(word >> (2 * c)) & 3 for c in range(CHANNELS)]

    def acquiring(self):
        word = int(self.harness.dut.channel_acquiring.value)
        return [(word >> c) & 1 for c in range(CHANNELS)]


class LoopBench:
    """Drives loop events cycle by cycle and feeds the same events to the model.

    cycle() hands its events to the model in the order applies, write-back,
    estimate and drives them in one cycle. step() only drives, for tests that
    order the model's events themselves.
    """

    def __init__(self, harness):
        self.harness = harness
        self.dut = harness.dut
        self.monitor = LoopMonitor(harness)
        self.model = LoopModel(CHANNELS)
        self.raise_at = []
        for channel in range(CHANNELS):
            self.configure(channel, ChannelSettings())

    def configure(self, channel, settings):
        self.model.settings[channel] = settings
        self.harness.config[channel] = settings.word()

    def model_apply(self, channel, enable, mode):
        """The apply raises the generation, and the epoch if MODE changed or the
        channel was enabled."""
        model = self.model
        raise_epoch = mode != model.mode[channel] or (enable and not model.enable[channel])
        model.apply(channel, enable, mode)
        model.generation[channel] = (model.generation[channel] + 1) & 3
        if raise_epoch:
            model.epoch[channel] = (model.epoch[channel] + 1) & 0xF

    def estimate_fields(self, estimate):
        """The estimate's tag and data, with the channel's current generation and epoch
        unless given."""
        fields = dict(estimate)
        fields.setdefault("generation", self.model.generation[fields["channel"]])
        fields.setdefault("epoch", self.model.epoch[fields["channel"]])
        fields.setdefault("size", 0)
        fields.setdefault("empty", 0)
        fields.setdefault("neighbor_above", 0)
        fields.setdefault("peak_max", 1 << 22)
        return fields

    async def step(self, applies=(), write_back=None, estimate=None, disable=None):
        """One cycle with at most one of each event, driven only. The estimate's fields
        must be complete, and disable is the channel of a disable accepted in this cycle."""
        harness = self.harness
        dut = self.dut

        def drive():
            for due, channel in list(self.raise_at):
                if due <= harness.cycle:
                    harness.epoch[channel] = (harness.epoch[channel] + 1) & 0xF
                    self.raise_at.remove((due, channel))
            for channel, enable, mode in applies:
                # Generation, enable and mode change with the apply, and the epoch
                # raise reaches the derotator two cycles later
                raise_epoch = mode != harness.mode[channel] or (enable and not harness.enable[channel])
                if raise_epoch:
                    self.raise_at.append((harness.cycle + 2, channel))
                harness.enable[channel] = enable
                harness.mode[channel] = mode
                harness.generation[channel] = (harness.generation[channel] + 1) & 3
                dut.apply_valid.value = 1
                dut.apply_channel.value = channel
            if disable is not None:
                dut.disable_valid.value = 1
                dut.disable_channel.value = disable
            if write_back is not None:
                channel, frequency = write_back
                dut.acquired_valid.value = 1
                dut.acquired_channel.value = channel
                dut.acquired_frequency.value = frequency & 0xFFFFFFFF
            if estimate is not None:
                fields = estimate
                dut.est_valid.value = 1
                dut.est_source.value = 1
                dut.est_tag.value = pack(
                    TAG_FIELDS, channel=fields["channel"], size=fields["size"],
                    generation=fields["generation"], epoch=fields["epoch"],
                    frequency=fields["frequency"],
                )
                dut.est_delta.value = fields["delta"] & 0xFFFFF
                dut.est_empty.value = fields["empty"]
                dut.est_neighbor_above.value = fields["neighbor_above"]
                dut.est_peak_max.value = fields["peak_max"]

        await harness.step(drive)

    async def cycle(self, applies=(), write_back=None, estimate=None):
        """One cycle with at most one of each event; the model takes them in that order."""
        for channel, enable, mode in applies:
            self.model_apply(channel, enable, mode)
        if write_back is not None:
            self.model.write_back(*write_back)
        outcomes = []
        fields = None
        if estimate is not None:
            fields = self.estimate_fields(estimate)
            outcomes.append(self.model.estimate(**fields))
        await self.step(applies, write_back, fields)
        return outcomes

    async def quiet(self, cycles=QUIET):
        for _ in range(cycles):
            await self.cycle()

    def check(self, label=""):
        """Every output so far matches the model, in order, and so do the states."""
        model = self.model
        monitor = self.monitor
        assert monitor.stale_generation == model.stale_generation, (
            f"{label}: STALE_GENERATION {monitor.stale_generation} != {model.stale_generation}"
        )
        assert monitor.stale_epoch == model.stale_epoch, (
            f"{label}: STALE_EPOCH {monitor.stale_epoch} != {model.stale_epoch}"
        )
        assert monitor.lock_loss == model.lock_loss, (
            f"{label}: LOCK_LOSS {monitor.lock_loss} != {model.lock_loss}"
        )
        assert monitor.result_writes == model.result_writes, (
            f"{label}: RESULT 2 {[(c, hex(v)) for c, v in monitor.result_writes]} != "
            f"{[(c, hex(v)) for c, v in model.result_writes]}"
        )
        assert monitor.nco_writes == model.nco_writes, (
            f"{label}: NCO writes {[(c, hex(v), r) for c, v, r in monitor.nco_writes]} != "
            f"{[(c, hex(v), r) for c, v, r in model.nco_writes]}"
        )
        assert monitor.states() == model.state, f"{label}: states {monitor.states()} != {model.state}"
        acquiring = [int(state == STATE_ACQUIRE) for state in model.state]
        assert monitor.acquiring() == acquiring, f"{label}: acquiring flags"

    async def enter_tracking(self, channel, frequency, settings=None):
        if settings is not None:
            self.configure(channel, settings)
        await self.cycle(applies=[(channel, 1, 1)])
        await self.quiet(4)
        await self.cycle(write_back=(channel, frequency))
        await self.quiet()
