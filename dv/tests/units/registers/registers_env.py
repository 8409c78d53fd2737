"""Testbench environment of mcf_registers: map, reference rules and ingress model."""

import logging
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

NUM_CHANNELS = 16
NUM_RETENTION = 4
INPUT_WORDS = 40960
TOTAL_GRANULES = INPUT_WORDS // 128
COUNTERS = 18

# Global block
ID = 0x0000
PARAMS = 0x0004
CONTROL = 0x0008
IRQ_ENABLE = 0x000C
IRQ_STATUS = 0x0010
FREE_GRANULES = 0x0014
TOTAL_RATE = 0x0018
RESERVE_TIMEOUT = 0x001C
PERF_READY = 0x0020
PERF_BUSY = 0x0024
VERSION = 0x0028
ID_VALUE = 0x4D434601
VERSION_VALUE = 0x4D430100

# Channel block offsets
CONFIG = 0x00
PREFIX = 0x04
RATE = 0x08
DEPTH = 0x0C
ACQ_CONFIG = 0x10
ACQ_THRESHOLD = 0x14
TRACK_CONFIG = 0x18
TRACK_GAINS = 0x1C
TRACK_LIMITS = 0x20
TRACK_FLOOR = 0x24
COMMIT = 0x28
STATUS = 0x2C
NCO_FREQUENCY = 0x30
NCO_CURRENT = 0x34
CREDIT = 0x38
EVENT = 0x3C
ACTIVE_CONFIG = 0x40
ACTIVE_PREFIX = 0x44
ACTIVE_RATE = 0x48
RING = 0x4C
CREDIT_ADD = 0x50
RESULT = 0x60
COUNTER = 0x80

# Implemented bits of the host-writable channel registers
SHADOW_MASKS = {
    CONFIG: 0x7F,
    PREFIX: 0x3FF,
    RATE: 0xFFFF,
    DEPTH: 0xFFFF,
    ACQ_CONFIG: 0x1F3F,
    ACQ_THRESHOLD: 0xFFFFFFFF,
    TRACK_CONFIG: 0xFF1F,
    TRACK_GAINS: 0xFFFFFFFF,
    TRACK_LIMITS: 0xFFFFFFFF,
    TRACK_FLOOR: 0xFFFF,
}
CHANNEL_RW_MASKS = dict(SHADOW_MASKS)
CHANNEL_RW_MASKS[NCO_FREQUENCY] = 0xFFFFFFFF

# STATUS fields
STATUS_PENDING = 1 << 0
STATUS_CHECKING = 1 << 1
STATUS_REASON_SHIFT = 2
STATUS_DRAINING = 1 << 5
STATUS_STATE_SHIFT = 6
STATUS_ENABLED = 1 << 8

# EVENT bits
EVENT_COMMIT_ACCEPTED = 1 << 0
EVENT_COMMIT_REJECTED = 1 << 1
EVENT_ACQ_DONE = 1 << 2
EVENT_ACQ_FAILED = 1 << 3
EVENT_LOCKED = 1 << 4
EVENT_LOCK_LOST = 1 << 5
EVENT_ERROR = 1 << 6

# Reasons
REASON_NONE = 0
REASON_RANGE = 1
REASON_RATE = 2
REASON_MEMORY = 3
REASON_PENDING = 4
REASON_DRAINING = 5
REASON_GAINS = 6

# Counter ids
COUNT_ACQ_SUCCESS = 11
COUNT_ACQ_NO_PILOT = 12
COUNT_ACQ_SPLIT = 13
COUNT_LOCK_LOSS = 17
ERROR_COUNTERS = [0, 1, 2, 3, 4, 5, 6, 9, 10, 12, 13, 14, 15, 16, 17]

STATE_LOCKED = 3

TABLE_ENTRIES = 48
ACQ_ENTRIES = 32
RESERVE_TIMEOUT_RESET = 4

# Watchdog of one host access, far above the table clear and the longest check
ACCESS_TIMEOUT_US = 20


def channel_address(channel, offset):
    return 0x1000 + 0x100 * channel + offset


def table_address(channel, index):
    """Index 0..31 acquisition, 32..47 tracking."""
    if index < 32:
        return 0x2000 + 0x100 * channel + 4 * index
    return 0x2000 + 0x100 * channel + 0x80 + 4 * (index - 32)


def ceil_div(value, divisor):
    return -(-value // divisor)


def ring_granules(size, prefix, rate, depth):
    """Ring size G of the specification, in plain integer math."""
    n = 256 << size
    latency = 2 * (n + prefix) + ceil_div(rate * 2458, 65536)
    hold = ceil_div(rate * 36864, 65536)
    return ceil_div(n + depth + min(latency, hold), 256)


def lane_mask(strobe):
    mask = 0
    for lane in range(4):
        if strobe & (1 << lane):
            mask |= 0xFF << (8 * lane)
    return mask


class Settings:
    """Host view of one channel's shadow registers."""

    def __init__(self):
        self.words = {offset: 0 for offset in SHADOW_MASKS}

    def copy(self):
        other = Settings()
        other.words = dict(self.words)
        return other

    @property
    def enable(self):
        return self.words[CONFIG] & 1

    @property
    def mode(self):
        return (self.words[CONFIG] >> 1) & 1

    @property
    def size(self):
        return (self.words[CONFIG] >> 2) & 3

    @property
    def order(self):
        return (self.words[CONFIG] >> 4) & 7

    @property
    def prefix(self):
        return self.words[PREFIX]

    @property
    def rate(self):
        return self.words[RATE]

    @property
    def depth(self):
        return self.words[DEPTH]

    @property
    def acq_pilots(self):
        return self.words[ACQ_CONFIG] & 0x3F

    @property
    def acq_range(self):
        return (self.words[ACQ_CONFIG] >> 8) & 0x1F

    @property
    def track_pilots(self):
        return self.words[TRACK_CONFIG] & 0x1F

    @property
    def lock_count(self):
        return (self.words[TRACK_CONFIG] >> 8) & 0xF

    @property
    def loss_count(self):
        return (self.words[TRACK_CONFIG] >> 12) & 0xF

    def config_word(self):
        """MCF_CFG layout sent to the ingress."""
        return (self.enable | (self.mode << 1) | (self.size << 2) | (self.order << 4)
                | (self.prefix << 7) | (self.rate << 17) | (self.depth << 33))

    def acquisition_word(self):
        threshold = self.words[ACQ_THRESHOLD]
        return (self.acq_pilots | (self.acq_range << 6) | ((threshold & 0xFFFF) << 11)
                | ((threshold >> 16) << 27))

    def tracking_word(self):
        gains = self.words[TRACK_GAINS]
        limits = self.words[TRACK_LIMITS]
        return (self.track_pilots | ((gains & 0xFFFF) << 5) | ((gains >> 16) << 21)
                | (self.lock_count << 37) | (self.loss_count << 41)
                | ((limits & 0xFFFF) << 45) | ((limits >> 16) << 61)
                | (self.words[TRACK_FLOOR] << 77))


def range_ok(settings, table):
    """RANGE rule of the commit check, fields and pilot positions."""
    s = settings
    n = 256 << s.size
    if s.order > 4 or s.prefix % 2 or s.prefix > n // 4:
        return False
    if not 1024 <= s.rate <= 16384 or not 2 <= s.depth <= 128:
        return False
    if s.acq_pilots > 32 or s.acq_range > 31 or s.track_pilots > 16:
        return False
    if s.lock_count < 1 or s.loss_count < 1:
        return False
    for index in range(s.acq_pilots):
        if table[index] >= n:
            return False
    track = [table[32 + k] for k in range(s.track_pilots)]
    for k, position in enumerate(track):
        if position >= n:
            return False
        if k and position <= track[k - 1]:
            return False
    return True


def gains_ok(settings):
    """GAINS rule of the commit check: the loop is stable for KI > 0 and 2 KP + KI < 2,
    both unsigned 0.16. Only an automatic-mode commit is checked."""
    gains = settings.words[TRACK_GAINS]
    kp, ki = gains & 0xFFFF, gains >> 16
    return not settings.mode or (ki > 0 and 2 * kp + ki < 2 * 65536)


class Inputs:
    """Cached input handles that are written only when their level changes.

    Only the ingress model drives these inputs once it runs, so skipping a write of an
    unchanged level leaves the simulation as it was and saves a scheduler pass a cycle.
    """

    def __init__(self, dut, names):
        self.handles = {name: getattr(dut, name) for name in names}
        self.levels = dict.fromkeys(names)

    def drive(self, name, level):
        if self.levels[name] != level:
            self.levels[name] = level
            self.handles[name].value = level


class Commit:
    def __init__(self, cycle, channel, config, granules, new_ring, immediate):
        self.cycle = cycle
        self.channel = channel
        self.config = config
        self.granules = granules
        self.new_ring = new_ring
        self.immediate = immediate

    @property
    def enable(self):
        return self.config & 1

    @property
    def mode(self):
        return (self.config >> 1) & 1

    @property
    def rate(self):
        return (self.config >> 17) & 0xFFFF


class IngressModel:
    """Commit and apply side of the ingress, cycle by cycle. The ingress registers
    a commit on entry, so an immediate commit applies two cycles after
    commit_valid, and commit_ready is low in the cycle after a commit."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.enabled = [0] * NUM_CHANNELS
        self.active = [None] * NUM_CHANNELS
        self.pending = [None] * NUM_CHANNELS
        self.free = TOTAL_GRANULES
        self.draining = [0] * NUM_CHANNELS
        self.hold_ready = False
        self.ready_low = 0
        self.build_stall = False
        self.commits = []
        self.applies = []
        self.apply_queue = deque()
        self.commit_register = None

    def effective_rate(self, channel):
        """Larger of the active and the pending RATE, 0 for a disabled or disabling one."""
        rates = [commit.rate for commit in (self.active[channel], self.pending[channel])
                 if commit is not None and commit.enable]
        return max(rates, default=0)

    def active_granules(self, channel):
        commit = self.active[channel]
        if commit is None or not commit.enable:
            return 0
        return commit.granules

    def start_mark(self, channel):
        """Pilot start mark of a channel: apply its pending commit."""
        if self.pending[channel] is not None:
            self.apply_queue.append((channel, self.pending[channel]))
            self.pending[channel] = None

    async def run(self):
        dut = self.dut
        inputs = Inputs(dut, ("apply_valid", "apply_channel", "commit_ready", "free_granules",
                              "slot_draining", "channel_enable"))
        commit_valid = dut.commit_valid
        pulses = self.env.pulses
        clock_edge = RisingEdge(dut.clk)
        read_only = ReadOnly()
        draining = enabled = None
        while True:
            await clock_edge
            registered = self.commit_register
            self.commit_register = None
            if self.apply_queue:
                channel, commit = self.apply_queue.popleft()
                inputs.drive("apply_valid", 1)
                inputs.drive("apply_channel", channel)
                self.active[channel] = commit
                self.enabled[channel] = commit.enable
                self.applies.append((self.env.cycle, channel, commit))
            else:
                inputs.drive("apply_valid", 0)
            ready = not self.hold_ready and self.ready_low == 0 and registered is None
            if self.ready_low:
                self.ready_low -= 1
            inputs.drive("commit_ready", int(ready))
            inputs.drive("free_granules", self.free)
            if draining != self.draining:
                draining = list(self.draining)
                inputs.drive("slot_draining", sum(bit << c for c, bit in enumerate(draining)))
            if enabled != self.enabled:
                enabled = list(self.enabled)
                inputs.drive("channel_enable", sum(bit << c for c, bit in enumerate(enabled)))
            await read_only
            if int(commit_valid.value):
                assert ready, "commit_valid without commit_ready"
                commit = Commit(self.env.cycle, int(dut.commit_channel.value),
                                int(dut.commit_config.value), int(dut.commit_granules.value),
                                int(dut.commit_new_ring.value), int(dut.commit_immediate.value))
                self.commits.append(commit)
                if commit.new_ring:
                    self.free -= commit.granules
                    if self.build_stall:
                        self.ready_low = commit.granules
                self.commit_register = commit
            if registered is not None:
                if registered.immediate:
                    self.pending[registered.channel] = None
                    self.apply_queue.append((registered.channel, registered))
                else:
                    self.pending[registered.channel] = registered

            # The pulse outputs are sampled here rather than by a task of their own,
            # which saves two task switches a cycle
            pulses.sample()


class PulseMonitor:
    """Collects the one-cycle outputs toward the other units."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.frequency_writes = []
        self.credit_loads = []
        self.credit_adds = []
        self.epoch_raises = []
        self.frequency_write_valid = dut.frequency_write_valid
        self.credit_load_valid = dut.credit_load_valid
        self.credit_add_valid = dut.credit_add_valid
        self.epoch_raise_valid = dut.epoch_raise_valid

    def sample(self):
        """Called in the ReadOnly phase of every cycle."""
        dut = self.dut
        if int(self.frequency_write_valid.value):
            self.frequency_writes.append((int(dut.frequency_write_channel.value),
                                          int(dut.frequency_write_value.value)))
        if int(self.credit_load_valid.value):
            self.credit_loads.append((int(dut.credit_load_channel.value),
                                      int(dut.credit_load_value.value)))
        if int(self.credit_add_valid.value):
            self.credit_adds.append((int(dut.credit_add_channel.value),
                                     int(dut.credit_add_value.value)))
        if int(self.epoch_raise_valid.value):
            self.epoch_raises.append((self.env.cycle, int(dut.epoch_raise_channel.value)))


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.ingress = IngressModel(dut, self)
        self.pulses = PulseMonitor(dut, self)
        self.axil = None

    async def _count(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            await clock_edge
            self.cycle += 1

    def drive_idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid",
                     "s_axil_rready", "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata",
                     "s_axil_wstrb", "s_axil_araddr", "s_axil_arprot", "commit_ready",
                     "free_granules", "slot_draining", "apply_valid", "apply_channel",
                     "channel_enable", "channel_state", "channel_frequency", "credit_count",
                     "table_read_valid", "table_read_channel", "table_read_index",
                     "tracking_table_read_valid", "tracking_table_read_channel",
                     "tracking_table_read_index", "result_write_valid", "result_write_channel",
                     "result_write_index", "result_write_value", "error_write_valid",
                     "error_write_channel", "error_write_value", "event_valid", "event_channel",
                     "perf_busy", "perf_ready"):
            getattr(dut, name).value = 0

    async def start(self, with_master=True):
        dut = self.dut
        self.drive_idle_inputs()
        Clock(dut.clk, 2, unit="ns").start()
        cocotb.start_soon(self._count())
        if with_master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
            for log in (self.axil.write_if.log, self.axil.read_if.log):
                log.setLevel(logging.WARNING)
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.ingress.run())
        await RisingEdge(dut.clk)

    async def read(self, address):
        response = await with_timeout(self.axil.read(address, 4), ACCESS_TIMEOUT_US, "us")
        return int.from_bytes(response.data, "little"), response.resp

    async def read_ok(self, address):
        value, response = await self.read(address)
        assert response == AxiResp.OKAY, f"read 0x{address:04x} answered {response}"
        return value

    async def write(self, address, value, strobe=0xF):
        """Write the contiguous lanes set in strobe."""
        lanes = [lane for lane in range(4) if strobe & (1 << lane)]
        first, last = lanes[0], lanes[-1]
        assert lanes == list(range(first, last + 1))
        data = value.to_bytes(4, "little")[first:last + 1]
        response = await with_timeout(self.axil.write(address + first, data), ACCESS_TIMEOUT_US,
                                      "us")
        return response.resp

    async def write_ok(self, address, value, strobe=0xF):
        response = await self.write(address, value, strobe)
        assert response == AxiResp.OKAY, f"write 0x{address:04x} answered {response}"

    async def pulse_events(self, events):
        """One cycle of counter events, a list of (id, channel) with distinct ids."""
        dut = self.dut
        valid = 0
        channels = 0
        for event_id, channel in events:
            valid |= 1 << event_id
            channels |= channel << (4 * event_id)
        await RisingEdge(dut.clk)
        dut.event_valid.value = valid
        dut.event_channel.value = channels
        await RisingEdge(dut.clk)
        dut.event_valid.value = 0

    async def wait_check(self, channel, limit=2000):
        """Waits for CHECKING to drop and returns STATUS."""
        for _ in range(limit):
            status = await self.read_ok(channel_address(channel, STATUS))
            if not status & STATUS_CHECKING:
                return status
        raise AssertionError(f"channel {channel} still checking")
