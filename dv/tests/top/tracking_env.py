"""Helpers of the tracking, reconfiguration and fairness tests: stimulus with a carrier offset,
host polling, cycle-exact port actions and the bus watch that times them."""

import random
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

from env import (
    CH_COMMIT,
    CH_CONFIG,
    CH_COUNTER,
    CH_CREDIT,
    CH_EVENT,
    CH_NCO_CURRENT,
    CH_RESULT,
    CH_STATUS,
    STATUS_CHECKING,
    Beat,
    ChannelSetup,
    StreamSymbol,
    channel_base,
    cycle_now,
    status_reason,
    TopEnv,
    data_symbol,
    table_base,
)
from model import mcf_model as mm
from model import mcf_tracking_model as tm

CH_CREDIT_ADD = 0x50
REG_IRQ_ENABLE = 0x000C
REG_RESERVE_TIMEOUT = 0x001C
FULL_RATE = 16384
# A commit accepted in cycle A sets COMMIT_ACCEPTED in A + 3 and irq rises in A + 4. The bus
# watch stamps a beat and irq alike with the edge after their cycle, so a beat in cycle A is
# stamped this many edges before the rise of irq.
IRQ_AFTER_ACCEPTANCE = 4


def rate_code(msps):
    return int(round(msps / 491.52 * 65536))


def nominal_period(points, prefix, rate):
    """P = (N + CP) x 65,536 / RATE cycles."""
    return (points + prefix) * 65536 / rate


def latency_limit(points, prefix, rate):
    """2P + 5 us in cycles, the requirement's bound on a record after its last sample."""
    return 2 * nominal_period(points, prefix, rate) + mm.LATENCY_EXTRA


def state_of(status):
    return (status >> 6) & 3


async def wait_until(env, condition, timeout, step=16):
    start = cycle_now()
    while not condition():
        if cycle_now() - start > timeout:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


# Stimulus
def spaced_positions(rng, points, count, spacing, margin=0):
    """count distinct bins at least spacing apart (cyclically), away from the ends by margin."""
    for _ in range(1000):
        chosen = sorted(int(p) for p in rng.choice(np.arange(margin, points - margin), count, replace=False))
        gaps = np.diff(chosen + [chosen[0] + points])
        if min(gaps) >= spacing:
            return chosen
    raise ValueError("no pilot layout found")


def pilot_spectrum(rng, points, positions):
    spectrum = np.zeros(points, dtype=complex)
    spectrum[positions] = np.exp(1j * np.pi / 2 * rng.integers(0, 4, len(positions)) + 1j * np.pi / 4)
    return spectrum


def tracking_spectrum(rng, points, positions, guard=4, boost=2.0):
    """QPSK data on every carrier except within guard bins of a tracking pilot; pilots boosted."""
    spectrum = np.exp(1j * np.pi / 2 * rng.integers(0, 4, points) + 1j * np.pi / 4)
    for p in positions:
        for k in range(-guard, guard + 1):
            spectrum[(p + k) % points] = 0
        spectrum[p] = boost * np.exp(1j * np.pi / 2 * rng.integers(0, 4) + 1j * np.pi / 4)
    return spectrum


def data_spectrum(rng, points):
    return np.exp(1j * np.pi / 2 * rng.integers(0, 4, points) + 1j * np.pi / 4)


class OffsetStream:
    """Time-domain symbols of one channel seen through a carrier offset with continuous phase.

    The offset is in NCO words (cycles per sample times 2^32) and applies from the first sample
    of the next symbol. The phase counts every sample sent, prefix included.
    """

    def __init__(self, points, prefix, peak=12000):
        self.points = points
        self.prefix = prefix
        self.peak = peak
        self.phase = 0.0
        self.offset = 0

    def symbol(self, spectrum):
        useful = np.fft.ifft(spectrum)
        full = np.concatenate([useful[self.points - self.prefix:], useful]) if self.prefix else useful
        n = np.arange(len(full))
        turns = self.phase + self.offset * n / tm.WORD
        rotated = full * np.exp(2j * np.pi * turns)
        self.phase = (self.phase + self.offset * len(full) / tm.WORD) % 1.0
        top = max(np.max(np.abs(rotated.real)), np.max(np.abs(rotated.imag)))
        return np.round(rotated.real * self.peak / top) + 1j * np.round(rotated.imag * self.peak / top)


def send_full(env, channel, full, symbol_type, prefix):
    """Queue a symbol whose samples already include the prefix; returns its StreamSymbol."""
    symbol = StreamSymbol(channel, symbol_type, np.asarray(full), prefix)
    words = mm.pack_samples(full)
    beats = [Beat(w, 0, symbol) for w in words]
    beats[0].user = 1 | (symbol_type << 1)
    beats[-1].last = True
    env.source._enqueue(channel, beats)
    return symbol


# Host
def config_word(setup):
    return int(setup.enable) | (setup.mode << 1) | (setup.size << 2) | (setup.order << 4)


async def write_shadow(env, channel, setup):
    base = channel_base(channel)
    await env.write(base + CH_CONFIG, config_word(setup))
    await env.write(base + 0x04, setup.prefix)
    await env.write(base + 0x08, setup.rate)
    await env.write(base + 0x0C, setup.depth)
    await env.write(base + 0x10, len(setup.acq_pilots) | (setup.acq_range << 8))
    await env.write(base + 0x14, setup.detect_threshold | (setup.split_threshold << 16))
    await env.write(base + 0x18, len(setup.track_pilots) | (setup.lock_count << 8) | (setup.loss_count << 12))
    await env.write(base + 0x1C, setup.gains)
    await env.write(base + 0x20, setup.limits)
    await env.write(base + 0x24, setup.floor)
    for i, position in enumerate(setup.acq_pilots):
        await env.write(table_base(channel) + 4 * i, position)
    for i, position in enumerate(setup.track_pilots):
        await env.write(table_base(channel) + 0x80 + 4 * i, position)


async def commit_now(env, channel, timeout=400):
    """Write COMMIT and wait for CHECKING to fall; returns STATUS."""
    base = channel_base(channel)
    await env.write(base + CH_COMMIT, 1)
    for _ in range(timeout):
        status = await env.read(base + CH_STATUS)
        if not status & STATUS_CHECKING:
            return status
    raise AssertionError(f"channel {channel}: commit check did not finish")


async def commit_expect(env, channel, setup, expected, draining=False, faults=None, label="", base_model=True):
    """Shadow, COMMIT and check the reason against the expected one and the base model's; the
    base model takes the commit. Appends to faults (or raises) on a mismatch; returns STATUS.
    base_model=False leaves the base model out, for commits whose reason it cannot tell (its
    free-granule count ignores the new rings of pending commits)."""
    await write_shadow(env, channel, setup)
    was_enabled = env.model.channels[channel].active.enable
    status = await commit_now(env, channel)
    reason = status_reason(status)
    if base_model:
        model_reason = env.model.commit(channel, setup.config(), cycle_now(), draining=draining)
    else:
        model_reason = expected
    text = None
    if reason != expected or model_reason != expected:
        text = f"{label}: channel {channel} commit reason {reason}, model {model_reason}, expected {expected}"
    if reason == mm.REASON_NONE and setup.enable and not was_enabled:
        env.scoreboard.next_symbol[channel] = 0
    if reason == mm.REASON_NONE:
        env.setups[channel] = setup
    if text:
        if faults is None:
            raise AssertionError(text)
        faults.append(text)
        env.log.error(text)
    return status


async def read_credit(env, channel):
    return (await env.read(channel_base(channel) + CH_CREDIT)) & 0xFF


async def counter(env, channel, index):
    return (await env.read(channel_base(channel) + CH_COUNTER + 4 * index)) & 0xFFFF


async def clear_events(env, channel):
    await env.write(channel_base(channel) + CH_EVENT, 0x7F)


@dataclass
class Poll:
    cycle: int
    status: int
    result2: int
    nco: int


class ChannelPoller:
    """Reads STATUS, RESULT 2 and NCO_CURRENT of one channel in a loop."""

    def __init__(self, env, channel, interval=120):
        self.env = env
        self.channel = channel
        self.interval = interval
        self.polls = []
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        base = channel_base(self.channel)
        while self.running:
            status = await self.env.read(base + CH_STATUS)
            result2 = await self.env.read(base + CH_RESULT + 8)
            nco = await self.env.read(base + CH_NCO_CURRENT)
            self.polls.append(Poll(cycle_now(), status, result2, nco))
            await ClockCycles(self.env.dut.clk, self.interval)

    def last_before(self, cycle):
        chosen = None
        for poll in self.polls:
            if poll.cycle < cycle:
                chosen = poll
            else:
                break
        return chosen

    def between(self, first, last):
        return [p for p in self.polls if first <= p.cycle < last]


# Cycle-exact port actions
class BusWatch:
    """Edge numbers of AXI4-Lite write handshakes, credit transfers, irq and start marks.

    The edge number is cycle_now() just after the rising edge at which a handshake is sampled.
    """

    def __init__(self, dut):
        self.dut = dut
        self.aw = []
        self.w = []
        self.credits = []
        self.irq_rises = []
        self.marks = []
        self.last_irq = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        valids = (dut.s_axil_awvalid, dut.s_axil_wvalid, dut.s_axis_credit_tvalid, dut.s_axis_tvalid)
        while True:
            await RisingEdge(dut.clk)
            edge = cycle_now()
            if not int(dut.rst_n.value):
                self.last_irq = 0
                continue
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.aw.append((edge, int(dut.s_axil_awaddr.value)))
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                self.w.append((edge, int(dut.s_axil_wdata.value)))
            if int(dut.s_axis_credit_tvalid.value) and int(dut.s_axis_credit_tready.value):
                self.credits.append((edge, int(dut.s_axis_credit_tdest.value), int(dut.s_axis_credit_tdata.value)))
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value) and int(dut.s_axis_tuser.value) & 1:
                self.marks.append((edge, int(dut.s_axis_tdest.value), (int(dut.s_axis_tuser.value) >> 1) & 3))
            irq = int(dut.irq.value)
            if irq and not self.last_irq:
                self.irq_rises.append(edge)
            self.last_irq = irq

            # Sleep while no handshake or irq edge can come at the next edge. Every value is
            # checked again after the edge's writes, because a driver may raise a valid in
            # this cycle and irq may change with this edge.
            if any(int(signal.value) for signal in valids):
                continue
            await ReadOnly()
            if any(int(signal.value) for signal in valids) or int(dut.irq.value) != irq:
                continue
            await First(*(RisingEdge(signal) for signal in valids), dut.irq.value_change, FallingEdge(dut.rst_n))

    def write_edge(self, address, after):
        """Edge at which the write to address that started after edge 'after' completed both
        of its address and data handshakes."""
        aw = next((e for e, a in self.aw if e > after and (a & ~3) == (address & ~3)), None)
        if aw is None:
            return None
        w = next((e for e, _ in self.w if e > after), None)
        return None if w is None else max(aw, w)


async def to_edge(dut, edge):
    """Return just after the rising edge numbered edge (cycle_now() == edge)."""
    while cycle_now() < edge:
        await RisingEdge(dut.clk)


async def pulse_credit(dut, edge, channel, count):
    """Drive one credit transfer sampled at the given edge (tready is high out of reset)."""
    await to_edge(dut, edge - 1)
    dut.s_axis_credit_tdest.value = channel
    dut.s_axis_credit_tdata.value = count
    dut.s_axis_credit_tvalid.value = 1
    await RisingEdge(dut.clk)
    dut.s_axis_credit_tvalid.value = 0


async def drive_symbol(dut, channel, words, symbol_type, first_edge, spacing):
    """Drive a symbol's beats on s_axis with the start mark sampled at first_edge and one beat
    every spacing edges; returns the edges of the first and the last beat."""
    await to_edge(dut, first_edge - 1)
    edges = []
    for index, word in enumerate(words):
        dut.s_axis_tdest.value = channel
        dut.s_axis_tdata.value = int(word)
        dut.s_axis_tuser.value = (1 | (symbol_type << 1)) if index == 0 else 0
        dut.s_axis_tvalid.value = 1
        await RisingEdge(dut.clk)
        edges.append(cycle_now())
        dut.s_axis_tvalid.value = 0
        if index + 1 < len(words) and spacing > 1:
            await ClockCycles(dut.clk, spacing - 1)
    return edges[0], edges[-1]


class NullEqualizer:
    """Takes records and returns nothing; the test sends every credit itself."""

    def __init__(self):
        self.records = []
        self.errors = []

    def reset(self):
        pass

    def grant(self, channel, count):
        pass

    def on_record(self, record):
        self.records.append(record)

    async def run(self, clk):
        return


class PairEqualizer:
    """Equalizer with record slots per channel that reports its counts as one set.

    A record takes a slot; after a processing delay the slot frees and its credit is owed until
    it is sent. granted is the number of free slots whose credit has gone back, which is what the
    block must hold. returned counts the credit transfers accepted since the block's reset and
    received the whole records taken since then (a record cut by the reset is not one).
    """

    def __init__(self, credit_source, slots, delay, seed):
        self.credit_source = credit_source
        self.slots = dict(slots)
        self.occupied = {c: 0 for c in slots}
        self.owed = {c: 0 for c in slots}
        self.returned = {c: 0 for c in slots}
        self.in_flight = {c: 0 for c in slots}
        self.received = {c: 0 for c in slots}
        self.finishing = []
        self.delay = delay
        self.rng = random.Random(seed)
        self.paused = False
        self.errors = []
        credit_source.listeners.append(self._accepted)

    def _accepted(self, cycle, channel, count):
        if channel in self.returned:
            self.returned[channel] += count
            self.in_flight[channel] -= count

    def block_reset(self):
        for channel in self.returned:
            self.returned[channel] = 0
            self.received[channel] = 0

    def reset(self):
        pass

    def grant(self, channel, count):
        pass

    def granted(self, channel):
        return self.slots[channel] - self.occupied[channel] - self.owed[channel] - self.in_flight[channel]

    def counts(self, channel):
        """(free slots, credits returned, records received), read together."""
        return self.granted(channel), self.returned[channel], self.received[channel]

    def on_record(self, record):
        channel = record.channel
        if channel not in self.slots:
            self.errors.append(f"record of unmanaged channel {channel}")
            return
        self.occupied[channel] += 1
        self.received[channel] += 1
        if self.occupied[channel] + self.owed[channel] > self.slots[channel]:
            self.errors.append(f"channel {channel} symbol {record.symbol}: record arrived with no free slot")
        self.finishing.append((cycle_now() + self.rng.randint(*self.delay), channel))
        self.finishing.sort()

    def send_owed(self, channel, count=1):
        count = min(count, self.owed[channel])
        if count:
            self.owed[channel] -= count
            self.in_flight[channel] += count
            self.credit_source.send(channel, count)
        return count

    async def run(self, clk):
        while True:
            await RisingEdge(clk)
            now = cycle_now()
            while self.finishing and self.finishing[0][0] <= now:
                _, channel = self.finishing.pop(0)
                self.occupied[channel] -= 1
                self.owed[channel] += 1
            if self.paused:
                continue
            for channel in self.owed:
                self.send_owed(channel, self.owed[channel])


class JitterPacer:
    """Moves a paced channel's start marks a few beats early against its nominal grid.

    Symbol s starts at base + s x beats x interval minus early[s] beats; within a symbol the
    beats keep the channel's interval. The bucket of DEPTH samples absorbs the early beats.
    """

    def __init__(self, source, channel, beats_per_symbol, early):
        self.source = source
        self.channel = channel
        self.beats = beats_per_symbol
        self.early = list(early)
        self.count = 0
        self.base = None
        source.listeners.append(self._beat)

    def _beat(self, cycle, channel, data, user):
        if channel != self.channel:
            return
        stream = self.source.streams[channel]
        if self.base is None:
            self.base = cycle
        self.count += 1
        if self.count % self.beats == 0:
            symbol = self.count // self.beats
            shift = self.early[symbol] if symbol < len(self.early) else 0
            stream.next_due = self.base + symbol * self.beats * stream.interval - shift * stream.interval


@dataclass
class TrackingPlan:
    """Register settings of an automatic-mode channel and its pilot layouts."""

    points: int = 256
    order: int = 1
    prefix: int = 16
    rate: int = 8192
    acq_pilots: list = field(default_factory=list)
    acq_range: int = 8
    detect: int = 0x0400
    split: int = 0x999A
    track_pilots: list = field(default_factory=list)
    kp: int = 0x2000
    ki: int = 0x8000
    small: int = 0x0CCD
    large: int = 0x4000
    lock_count: int = 3
    loss_count: int = 3
    floor: int = 0

    def setup(self):
        return ChannelSetup(
            size=tm.size_code(self.points),
            order=self.order,
            prefix=self.prefix,
            rate=self.rate,
            depth=128,
            mode=1,
            acq_pilots=list(self.acq_pilots),
            acq_range=self.acq_range,
            detect_threshold=self.detect,
            split_threshold=self.split,
            track_pilots=list(self.track_pilots),
            lock_count=self.lock_count,
            loss_count=self.loss_count,
            gains=self.kp | (self.ki << 16),
            limits=self.small | (self.large << 16),
            floor=self.floor,
        )

    def loop_settings(self):
        return tm.LoopSettings(
            self.points, self.kp, self.ki, self.small, self.large, self.lock_count, self.loss_count, self.floor
        )


async def wait_state(env, channel, states, timeout, step=64):
    """Poll STATUS until STATE is in states; returns the last STATUS read or None on timeout."""
    start = cycle_now()
    while cycle_now() - start < timeout:
        status = await env.read(channel_base(channel) + CH_STATUS)
        if state_of(status) in states:
            return status
        await ClockCycles(env.dut.clk, step)
    return None


async def commit_mark_sweep(dut, seed, channel, mark_type, offsets=range(-6, 4)):
    """Shared body of the same-cycle commit tests; returns the faults.

    The acceptance cycle is not visible at the ports, so both sweeps are timed against the rise
    of irq, with EVENT.COMMIT_ACCEPTED as the only enabled event. An enable of a disabled channel
    acts on beats from the cycle of its acceptance on, so the first beat that sees it enabled
    marks that cycle. A pending commit applies only at a mark in a later cycle, so a mark in
    the same cycle as that beat keeps the old configuration and the next cycle takes the new one.
    """
    env = TopEnv(dut, seed=seed)
    rng = np.random.default_rng(seed)
    await env.start()
    env.source.listeners = []
    env.credits.listeners = []
    records = []
    env.monitor.listeners = [records.append]
    watch = BusWatch(dut)
    watch.start()
    faults = []
    order = 1
    setup = ChannelSetup(size=0, order=order, rate=FULL_RATE)
    await write_shadow(env, channel, setup)
    await env.write(channel_base(channel) + 0x28, 1)
    await ClockCycles(dut.clk, 900)
    await env.write(channel_base(channel) + CH_CREDIT, 200)
    await env.write(REG_IRQ_ENABLE, tm.EVENT_COMMIT_ACCEPTED)
    sent = []

    async def pilot_at(edge, expected_order=None):
        samples = data_symbol(rng, 256, peak=int(rng.integers(3000, 30000)))
        entry = [samples, None, expected_order]
        sent.append(entry)
        first, _ = await drive_symbol(dut, channel, mm.pack_samples(samples), mark_type, edge, 8)
        entry[1] = first
        return entry

    async def commit_with_mark(new_order, lead):
        """COMMIT started at a known edge, mark lead edges after the write handshake plus the
        calibrated acceptance delay; returns (handshake, irq edge, mark edge)."""
        await write_shadow(env, channel, ChannelSetup(size=0, order=new_order, rate=FULL_RATE))
        await clear_events(env, channel)
        await ClockCycles(dut.clk, 8)
        base = cycle_now() + 4
        mark_task = None
        if lead is not None:
            mark_task = cocotb.start_soon(pilot_at(base + lead))
        await to_edge(dut, base)
        await env.write(channel_base(channel) + 0x28, 1)
        entry = await mark_task if mark_task is not None else None
        await ClockCycles(dut.clk, 40)
        handshake = watch.write_edge(channel_base(channel) + 0x28, base - 1)
        irq = next((e for e in watch.irq_rises if e > base), None)
        return base, handshake, irq, entry

    async def active_order():
        return (await env.read(channel_base(channel) + 0x40) >> 4) & 7

    # Reference: an enable of a disabled channel applies at once, and a lone start mark swept
    # around it shows the acceptance edge, the first whose beat sees the channel enabled
    other = channel + 1
    enable_edges = []
    await clear_events(env, channel)
    for offset in [0] + list(offsets):
        await clear_events(env, other)
        await write_shadow(env, other, ChannelSetup(size=0, order=1, rate=FULL_RATE))
        await ClockCycles(dut.clk, 8)
        base = cycle_now() + 4
        dropped = await env.read(channel_base(other) + 0x80)
        lead = (enable_edges[0][2] if enable_edges else 19) + offset
        beat = cocotb.start_soon(drive_symbol(dut, other, [0x1234], mark_type, base + lead, 1))
        await to_edge(dut, base)
        await env.write(channel_base(other) + 0x28, 1)
        first, _ = await beat
        await ClockCycles(dut.clk, 40)
        irq = next((e for e in watch.irq_rises if e > base), None)
        enabled = (await env.read(channel_base(other) + 0x80)) == dropped
        if irq is not None:
            enable_edges.append((first - irq, enabled, irq - base))
        await clear_events(env, other)
        await write_shadow(env, other, ChannelSetup(enable=False))
        await env.write(channel_base(other) + 0x28, 1)
        await ClockCycles(dut.clk, 80)
    await clear_events(env, other)
    seen = sorted((r, e) for r, e, _ in enable_edges)
    enable_boundary = next((r for r, e in seen if e), None)
    if enable_boundary is None or any(e != (r >= enable_boundary) for r, e in seen):
        faults.append(f"enable sweep (beat edge minus irq edge, enabled): {seen}")
    elif enable_boundary != -IRQ_AFTER_ACCEPTANCE:
        faults.append(f"enable: first beat to see the channel enabled is {enable_boundary} edges from irq, "
                      f"expected {-IRQ_AFTER_ACCEPTANCE}")
    dut._log.info(f"enable: first beat to see the channel enabled is {enable_boundary} edges from irq ({seen})")

    # Calibration with no mark nearby, then a mark to apply it
    base, handshake, irq, _ = await commit_with_mark(2, None)
    if handshake is None or irq is None:
        return [f"calibration commit: handshake {handshake}, irq rise {irq}"]
    lead_to_irq = irq - base
    await pilot_at(cycle_now() + 16, 2)
    await ClockCycles(dut.clk, 200)
    if await active_order() != 2:
        faults.append("calibration commit not applied at the next pilot start mark")
    order = 2
    dut._log.info(f"irq rises {irq - handshake} edges after the COMMIT write handshake, {lead_to_irq} after its start")

    outcomes = []
    for offset in list(offsets) * 2:
        new_order = 1 if order == 2 else 2
        base, handshake, irq, entry = await commit_with_mark(new_order, lead_to_irq + offset)
        await ClockCycles(dut.clk, 300)
        applied_now = await active_order() == new_order
        status = await env.read(channel_base(channel) + 0x2C)
        if handshake is None or irq is None:
            faults.append(f"offset {offset}: handshake {handshake}, irq {irq}")
            continue
        mark = entry[1]
        entry[2] = new_order if applied_now else order
        outcomes.append((mark - irq, applied_now))
        if enable_boundary is not None:
            want = mark - irq > enable_boundary
            if applied_now != want:
                faults.append(
                    f"mark {mark - irq - enable_boundary} edges after the acceptance edge (where an enable shows): "
                    f"{'applied' if applied_now else 'left pending'}, expected {'applied' if want else 'pending until the next mark'}"
                )
        if not applied_now:
            if not status & 1:
                faults.append(f"offset {offset}: commit neither applied nor pending (STATUS {status:#x})")
            await pilot_at(cycle_now() + 16, new_order)
            await ClockCycles(dut.clk, 300)
            if await active_order() != new_order:
                faults.append(f"offset {offset}: commit not applied at the following mark")
        order = new_order
    dut._log.info("mark edge minus irq edge, applied at that mark: " + ", ".join(f"{r}:{int(a)}" for r, a in sorted(outcomes)))

    # Each pilot's record uses the order active at its start mark
    await ClockCycles(dut.clk, 2000)
    if len(records) != len(sent):
        faults.append(f"{len(records)} records for {len(sent)} pilots")
    return faults + await check_orders(env, records, sent)


async def check_orders(env, records, sent):
    """Every pilot's record must carry the window order that ACTIVE_CONFIG showed after its
    start mark, at 70 dB; returns faults."""
    faults = []
    for index, (record, (samples, _, order)) in enumerate(zip(records, sent)):
        bins, _ = mm.record_spectrum(samples, 0, 0, 0, order)
        sqnr = mm.sqnr_db(bins, record.value)
        if sqnr < 70:
            faults.append(f"record {index}: SQNR {sqnr:.1f} dB against window order {order}")
    return faults
