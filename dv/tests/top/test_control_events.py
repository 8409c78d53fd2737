"""EVENT bits and irq against the event timing of the specification, from the ports."""

from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge

from env import (
    CH_COMMIT,
    CH_COUNTER,
    CH_CREDIT,
    CH_EVENT,
    CH_NCO_FREQUENCY,
    CH_RESULT,
    CH_STATUS,
    EVENT_ACQ_DONE,
    EVENT_ACQ_FAILED,
    EVENT_COMMIT_ACCEPTED,
    EVENT_COMMIT_REJECTED,
    EVENT_ERROR,
    EVENT_LOCK_LOST,
    EVENT_LOCKED,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    STATUS_CHECKING,
    STATUS_PENDING,
    ChannelSetup,
    TopEnv,
    channel_base,
    cycle_now,
    status_reason,
    to_samples,
    watchdog,
)
from model import mcf_acquisition_model as am
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from test_acquisition import DETECT, RANGE, pilot_positions, spacing, triple_pilot
from test_tracking import TrackedChannel, default_plan
from tracking_env import FULL_RATE, write_shadow

# A read returns the registers of its sample cycle, two cycles before RVALID rises
SAMPLE_LEAD = 2
# A bit is set three cycles after an event that has a cycle of its own (A, B, F and D)
EVENT_DELAY = 3
IRQ_DELAY = 1
# PENDING reads 1 from A + 1 and, for a commit that applies at once, 0 again from A + 3
PENDING_DELAY = 1
# STATUS.STATE shows a decision from D + 1 and a write-back from B + 1, RESULT 1 from B + 1 and
# RESULT 0 from B + 2
STATE_DELAY = 1
RESULT_DELAY = 2
RESULT_ONE_DELAY = 1

# Trials of one kind stop once every rule has been read on both sides of its edge
MAX_TRIALS = 14
MIN_TRIALS = 3
# Where the delay from the reference to X varies, X has kept one phase of a four-cycle frame in
# our runs, so reads are aimed at the next cycle of that phase
FRAME = 4
IRQ_TIMEOUT = 20000
BEYOND_HALF_STEP = 0.8


def state_of(status):
    return (status >> 6) & 3


class PortTimes:
    """Per cycle, after the edge: host responses, input beats and irq. A value seen here in
    cycle t is the value the block holds or is given in cycle t."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.beats = []
        self.irq = [(0, 0)]

    def start(self):
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        self.read_rise = None
        self.write_rise = None
        wakers = (dut.s_axil_rvalid, dut.s_axil_bvalid, dut.s_axis_tvalid)
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.sample(cycle_now())

            # Sleep until a response, a beat or irq can show. The change wakes us in the cycle
            # it belongs to, which is then sampled as if we had not slept.
            while not any(int(signal.value) for signal in wakers) and int(dut.irq.value) == self.irq[-1][1]:
                await First(*(RisingEdge(signal) for signal in wakers), dut.irq.value_change, dut.rst_n.value_change)
                await ReadOnly()
                self.sample(cycle_now())

    def sample(self, now):
        dut = self.dut
        if not int(dut.rst_n.value):
            self.read_rise = self.write_rise = None
            return

        if int(dut.s_axil_rvalid.value):
            self.read_rise = now if self.read_rise is None else self.read_rise
            if int(dut.s_axil_rready.value):
                self.reads.append((self.read_rise, dut.s_axil_rdata.value.to_unsigned()))
                self.read_rise = None
        if int(dut.s_axil_bvalid.value):
            self.write_rise = now if self.write_rise is None else self.write_rise
            if int(dut.s_axil_bready.value):
                self.writes.append(self.write_rise)
                self.write_rise = None

        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            self.beats.append((now, int(dut.s_axis_tdest.value)))
        level = int(dut.irq.value)
        if level != self.irq[-1][1]:
            self.irq.append((now, level))

    def irq_at(self, cycle):
        level = 0
        for when, value in self.irq:
            if when > cycle:
                break
            level = value
        return level

    def irq_change_after(self, cycle, level):
        return next((when for when, value in self.irq if when > cycle and value == level), None)


async def to_cycle(dut, cycle):
    if cycle > cycle_now():
        await ClockCycles(dut.clk, cycle - cycle_now())


class TimedHost:
    """Host accesses with their cycles: a read gives its sample cycle and a write the cycle
    from which its value holds. Reads overlap only within read_many."""

    def __init__(self, env, times):
        self.env = env
        self.dut = env.dut
        self.times = times
        self.latency = None
        self.period = None

    async def _response(self, log, count):
        for _ in range(4):
            if len(log) > count:
                return log[count]
            await RisingEdge(self.dut.clk)
        raise AssertionError("testbench: a host response was not seen at the ports")

    async def read(self, address):
        count = len(self.times.reads)
        issued = cycle_now()
        value = await self.env.read(address)
        rise, data = await self._response(self.times.reads, count)
        if data != value:
            raise AssertionError(f"testbench: read of {address:#06x} gave {value:#x}, the port {data:#x}")
        sample = rise - SAMPLE_LEAD
        self.latency = sample - issued
        return value, sample

    async def write(self, address, value):
        count = len(self.times.writes)
        await self.env.write(address, value)
        return await self._response(self.times.writes, count)

    async def read_many(self, plan):
        """Reads of (address, sample) in order, each started when it would sample on time, so
        that a read may start before the one ahead of it has returned. Returns (address, sample,
        value) as seen."""
        count = len(self.times.reads)
        tasks = []
        for address, sample in plan:
            if sample - self.latency < cycle_now():
                continue
            await to_cycle(self.dut, sample - self.latency)
            tasks.append((address, cocotb.start_soon(self.env.read(address))))
        seen = []
        for index, (address, task) in enumerate(tasks):
            value = await task
            rise, data = await self._response(self.times.reads, count + index)
            if data != value:
                raise AssertionError(f"testbench: read of {address:#06x} gave {value:#x}, the port {data:#x}")
            seen.append((address, rise - SAMPLE_LEAD, value))
        return seen

    async def measure(self):
        """Latency from a call to the sample cycle, and the spacing of reads that overlap."""
        await self.read(REG_IRQ_ENABLE)
        seen = await self.read_many([(REG_IRQ_ENABLE, cycle_now() + 8), (REG_IRQ_ENABLE, cycle_now() + 8)])
        self.period = seen[1][1] - seen[0][1]


@dataclass
class Rule:
    """A register field that must read true exactly from X + start (and up to X + end, if
    given), where X is the cycle in which the bit is set. Reads before X + valid_from are not
    checked. holds returns None where a read cannot tell, for example an old and a new RESULT
    that happen to be equal."""

    name: str
    address: int
    holds: object
    start: int
    end: int = None
    valid_from: int = None

    def expected(self, offset):
        return self.start <= offset and (self.end is None or offset < self.end)

    def checked(self, offset):
        return self.valid_from is None or offset >= self.valid_from

    def points(self):
        edges = [self.start] if self.end is None else [self.start, self.end]
        return [edge + side for edge in edges for side in (-1, 0) if self.checked(edge + side)]


@dataclass
class Kind:
    """One way of setting a bit, with its rules and the offsets from X read so far on either
    side of each rule's edges."""

    name: str
    bit: int
    channel: int
    rules: list
    settle: object = None
    covered: set = field(default_factory=set)
    history: list = field(default_factory=list)
    trials: int = 0

    def predict(self, reference):
        """X from the earlier trials' (reference, X), or None before the first."""
        if not self.history:
            return None
        delays = sorted(x - r for r, x in self.history)
        phases = {x % FRAME for _, x in self.history}
        if len(set(delays)) == 1 or len(phases) != 1:
            return reference + delays[len(delays) // 2]
        return reference + delays[0] + (phases.pop() - reference - delays[0]) % FRAME

    def points(self):
        return {(rule.name, offset) for rule in self.rules for offset in rule.points()}

    def missing(self):
        return sorted(self.points() - self.covered, key=lambda point: (point[1], point[0]))

    def complete(self):
        return self.trials >= MIN_TRIALS and not self.missing()


class EventChecker:
    """Runs trials of each kind: the bit's enable alone in IRQ_ENABLE, a trigger, reads aimed at
    either side of each rule's edges, and the rise of irq, which puts X one cycle before it.
    Every read must agree with its rule for that X."""

    def __init__(self, env, times, host):
        self.env = env
        self.dut = env.dut
        self.times = times
        self.host = host
        self.faults = []
        self.clear_by_enable = False

    def fault(self, text):
        self.faults.append(text)
        self.env.log.error(text)

    def targets(self, kind, reference):
        """Reads of the offsets not yet seen, at the cycles the earlier trials predict, as many
        as the read spacing allows."""
        rules = {rule.name: rule for rule in kind.rules}
        chosen = []
        for name, offset in kind.missing():
            sample = kind.predict(reference) + offset
            address = rules[name].address
            if any(address == a and sample == s for a, s in chosen):
                continue
            if chosen and sample - chosen[-1][1] < self.host.period:
                continue
            chosen.append((address, sample))
        return chosen

    async def run(self, kind, trigger, anchor=None, enable=True):
        """trigger() starts the event and returns (reference, floor): reads are aimed from the
        reference cycle, and reads before the floor cycle (an int or an async function giving
        it) are not checked. anchor(), if given, returns the cycle in which the bit must be set,
        found independently at the ports. Returns False when the trial could not finish."""
        host, times = self.host, self.times
        event = channel_base(kind.channel) + CH_EVENT
        label = f"{kind.name} trial {kind.trials}{'' if enable else ' (bit disabled)'}"
        kind.trials += 1
        await host.write(event, 0x7F)
        enabled_at = await host.write(REG_IRQ_ENABLE, kind.bit if enable else 0)
        await ClockCycles(self.dut.clk, 4)
        if times.irq_at(cycle_now()):
            self.fault(f"{label}: testbench, irq high before the trigger")
            return False
        start = max(cycle_now(), enabled_at + 1)

        # Aimed reads once a trial has given the delay, else EVENT polled until it shows the bit
        reference, floor = await trigger()
        reads = []
        if not kind.history or not enable:
            while True:
                value, sample = await host.read(event)
                reads.append((event, sample, value))
                if value & kind.bit or cycle_now() - reference > IRQ_TIMEOUT:
                    break
        else:
            reads += await host.read_many(self.targets(kind, reference))

        # X from irq, or from the EVENT reads where the bit is disabled
        rise = None
        if enable:
            deadline = cycle_now() + IRQ_TIMEOUT
            rise = times.irq_change_after(start, 1)
            while rise is None and cycle_now() < deadline:
                await ClockCycles(self.dut.clk, 8)
                rise = times.irq_change_after(start, 1)
            if rise is None:
                self.fault(f"{label}: irq did not rise")
                return False
        await ClockCycles(self.dut.clk, 8)
        for address in dict.fromkeys(rule.address for rule in kind.rules):
            value, sample = await host.read(address)
            reads.append((address, sample, value))
        if not isinstance(floor, int):
            floor = await floor()
        if kind.settle is not None:
            await kind.settle()

        set_cycle = None
        if enable:
            set_cycle = rise - IRQ_DELAY
        else:
            late = times.irq_change_after(start, 1)
            if late is not None:
                self.fault(f"{label}: irq rose in cycle {late}")
            for address, sample, value in reads:
                if address == REG_IRQ_STATUS and value >> kind.channel & 1:
                    self.fault(f"{label}: IRQ_STATUS {value:#x}")
            clear = [s for a, s, v in reads if a == event and s >= floor and not v & kind.bit]
            seen = [s for a, s, v in reads if a == event and v & kind.bit]
            if not seen:
                self.fault(f"{label}: EVENT bit {kind.bit:#x} never read set")
                return False
            if clear and max(clear) + 1 == min(seen):
                set_cycle = min(seen)
        if set_cycle is not None:
            self.check_reads(kind, label, reads, set_cycle, floor, enable)
            if anchor is not None:
                expected = await anchor()
                if expected is not None and expected != set_cycle:
                    self.fault(f"{label}: bit set in cycle {set_cycle}, {set_cycle - expected:+d} from the rule")
            if enable:
                kind.history.append((reference, set_cycle))
                self.env.log.info(f"{label}: X {set_cycle - reference} cycles after the reference")
        await self.release(kind, label, enable, rise)
        return True

    def check_reads(self, kind, label, reads, set_cycle, floor, enable):
        faults = len(self.faults)
        self.check_each(kind, label, reads, set_cycle, floor, enable)
        if len(self.faults) > faults:
            self.env.log.info(f"{label}: reads as (address, X offset, value): " +
                              ", ".join(f"({a:#06x}, {s - set_cycle:+d}, {v:#x})" for a, s, v in reads))

    def check_each(self, kind, label, reads, set_cycle, floor, enable):
        for address, sample, value in reads:
            if sample < floor:
                continue
            offset = sample - set_cycle
            for rule in kind.rules:
                if rule.address != address or not rule.checked(offset):
                    continue
                if address == REG_IRQ_STATUS and not enable:
                    continue
                got = rule.holds(value)
                if got is None:
                    continue
                want = rule.expected(offset)
                if got != want:
                    self.fault(f"{label}: {rule.name} read {value:#x} in X {offset:+d}, expected "
                               f"{'true' if want else 'false'} (X = cycle {set_cycle})")
                if offset in rule.points():
                    kind.covered.add((rule.name, offset))

    async def release(self, kind, label, enabled, rise):
        """Take irq down by a clear of the bit or by its disable, and check that it falls in the
        next cycle. With the bit disabled, an enable must raise irq in the next cycle first."""
        host, times = self.host, self.times
        event = channel_base(kind.channel) + CH_EVENT
        if not enabled:
            when = await host.write(REG_IRQ_ENABLE, kind.bit)
            await ClockCycles(self.dut.clk, 2)
            rise = times.irq_change_after(when - 1, 1)
            if rise != when + IRQ_DELAY:
                self.fault(f"{label}: enable written from cycle {when}, irq rose in {rise}")
                return
        by_enable = self.clear_by_enable
        self.clear_by_enable = not by_enable
        if by_enable:
            when = await host.write(REG_IRQ_ENABLE, 0)
        else:
            when = await host.write(event, kind.bit)
        await ClockCycles(self.dut.clk, 4)
        fall = times.irq_change_after(rise, 0)
        how = "IRQ_ENABLE cleared" if by_enable else "EVENT cleared"
        if fall != when + IRQ_DELAY:
            self.fault(f"{label}: {how} from cycle {when}, irq high from {rise} fell in {fall}")
        await host.write(event, 0x7F)
        await host.write(REG_IRQ_ENABLE, 0)

    async def repeat(self, kind, trigger, anchor=None):
        """Trials until every edge of the kind has been read on both sides, the second of them
        with the bit disabled."""
        while kind.trials < MAX_TRIALS and not kind.complete():
            if not await self.run(kind, trigger, anchor, enable=kind.trials != 1):
                break
        self.coverage(kind)

    def coverage(self, kind):
        missing = kind.missing()
        if missing:
            self.fault(f"{kind.name}: after {kind.trials} trials no read in " +
                       ", ".join(f"X {offset:+d} of {name}" for name, offset in missing))
        else:
            self.env.log.info(f"{kind.name}: every edge read on both sides in {kind.trials} trials")


# Rules shared by the kinds
def event_rules(channel, bit):
    return [
        Rule("EVENT", channel_base(channel) + CH_EVENT, lambda value: bool(value & bit), 0),
        Rule("IRQ_STATUS", REG_IRQ_STATUS, lambda value: bool(value >> channel & 1), 0),
    ]


def counter_rule(channel, index, before):
    return Rule(f"COUNTER {index}", channel_base(channel) + CH_COUNTER + 4 * index,
                lambda value: (value & 0xFFFF) != before[0], 0)


def commit_rules(channel, reason, at_once, pending_before):
    """STATUS around a commit: CHECKING until X, REASON from X, PENDING from A + 1 = X - 2 and,
    for a commit that applies at once, up to A + 3 = X. A pending commit that a disable cancels
    keeps PENDING up before that."""
    status = channel_base(channel) + CH_STATUS
    rules = [Rule("CHECKING", status, lambda value: not value & STATUS_CHECKING, 0)]
    if reason != mm.REASON_NONE:
        rules.append(Rule("REASON", status, lambda value: status_reason(value) == reason, 0))
    pending = PENDING_DELAY - EVENT_DELAY
    if reason == mm.REASON_NONE and at_once:
        rules.append(Rule("PENDING", status, lambda value: bool(value & STATUS_PENDING), pending, 0,
                          valid_from=pending if pending_before else None))
    elif reason == mm.REASON_NONE and not pending_before:
        rules.append(Rule("PENDING", status, lambda value: bool(value & STATUS_PENDING), pending))
    return rules


async def drive_beats(dut, channel, first, count):
    """Idle beats of channel in every cycle from first on, driven on the bus directly."""
    await to_cycle(dut, first)
    for _ in range(count):
        dut.s_axis_tdest.value = channel
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tvalid.value = 1
        await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0


async def drive_credit(dut, channel, first):
    await to_cycle(dut, first)
    dut.s_axis_credit_tdest.value = channel
    dut.s_axis_credit_tdata.value = 1
    dut.s_axis_credit_tvalid.value = 1
    await RisingEdge(dut.clk)
    dut.s_axis_credit_tvalid.value = 0


async def last_beat(dut, symbol):
    while symbol.last_cycle is None:
        await ClockCycles(dut.clk, 4)
    return symbol.last_cycle


async def start_env(dut, seed, quiet=True):
    """The testbench without the model for quiet=True, where the test drives the ports itself."""
    env = TopEnv(dut, seed=seed)
    await env.start()
    if quiet:
        env.source.listeners = []
        env.credits.listeners = []
        env.monitor.listeners = []
    times = PortTimes(dut)
    times.start()
    host = TimedHost(env, times)
    await ClockCycles(dut.clk, 800)
    await host.measure()
    env.log.info(f"reads sample {host.latency} cycles after the call, back-to-back reads {host.period} apart")
    return env, times, host, EventChecker(env, times, host)


def report(env, checker, extra=()):
    faults = list(checker.faults) + list(extra)
    for text in faults[:40]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def changed_to(values):
    """Holds for the new value of a register whose (old, new) values are in values, and cannot
    tell where they are equal."""
    def holds(value):
        if values[0] == values[1]:
            return None
        return value == values[1]
    return holds


async def read_counter(host, channel, index):
    return (await host.read(channel_base(channel) + CH_COUNTER + 4 * index))[0] & 0xFFFF


@cocotb.test(**watchdog(600_000))
async def commit_events(dut):
    """COMMIT_ACCEPTED for enables and disables, which apply at once, and for a commit left
    pending, and COMMIT_REJECTED for RANGE and PENDING, each against STATUS.CHECKING, REASON and
    PENDING. Idle beats in every cycle around the enables and disables count as DROP_DISABLED
    exactly while the channel is disabled, which gives A, and their bit must be set in A + 3."""
    env, times, host, checker = await start_env(dut, 201)
    channel = 3
    base = channel_base(channel)
    lead = 16
    beat_lead = 6
    beat_count = 80
    state = {}

    def committer(setup, beats):
        async def trigger():
            await to_cycle(dut, state.get("beats_end", 0))
            await write_shadow(env, channel, setup)
            state["dropped"] = await read_counter(host, channel, mm.DROP_DISABLED)
            issued = cycle_now() + lead
            if beats:
                state["first_beat"] = issued - beat_lead
                state["beats_end"] = issued - beat_lead + beat_count + 2
                cocotb.start_soon(drive_beats(dut, channel, issued - beat_lead, beat_count))

            async def write():
                await to_cycle(dut, issued)
                return await host.write(base + CH_COMMIT, 1)

            state["written"] = cocotb.start_soon(write())

            async def floor():
                return await state["written"]
            return issued, floor
        return trigger

    def acceptance(enable):
        """A from the beats that DROP_DISABLED counted, plus three."""
        async def anchor():
            await to_cycle(dut, state["beats_end"])
            dropped = await read_counter(host, channel, mm.DROP_DISABLED) - state["dropped"]
            first = state["first_beat"]
            beats = [cycle for cycle, tdest in times.beats if tdest == channel and cycle >= first]
            if len(beats) != beat_count or not 0 < dropped < beat_count:
                checker.fault(f"testbench: {dropped} of {len(beats)} idle beats counted DROP_DISABLED")
                return None
            accepted = beats[dropped] if enable else beats[beat_count - dropped]
            return accepted + EVENT_DELAY
        return anchor

    steps = (
        ("COMMIT_ACCEPTED, enable", ChannelSetup(size=0, order=1, rate=FULL_RATE), True, mm.REASON_NONE, False),
        ("COMMIT_ACCEPTED, left pending", ChannelSetup(size=0, order=2, rate=FULL_RATE), False, mm.REASON_NONE, False),
        ("COMMIT_REJECTED, PENDING", ChannelSetup(size=0, order=1, rate=FULL_RATE), False, mm.REASON_PENDING, True),
        ("COMMIT_ACCEPTED, disable", ChannelSetup(enable=False), True, mm.REASON_NONE, True),
        ("COMMIT_REJECTED, RANGE", ChannelSetup(size=0, order=5, rate=FULL_RATE), False, mm.REASON_RANGE, False),
    )
    kinds = []
    for name, setup, beats, reason, pending_before in steps:
        bit = EVENT_COMMIT_ACCEPTED if reason == mm.REASON_NONE else EVENT_COMMIT_REJECTED
        rules = event_rules(channel, bit) + commit_rules(channel, reason, beats, pending_before)
        kinds.append(Kind(name, bit, channel, rules))

    for _ in range(MAX_TRIALS):
        if all(kind.complete() for kind in kinds):
            break
        for kind, (name, setup, beats, reason, _) in zip(kinds, steps):
            anchor = acceptance(setup.enable) if beats else None
            if not await checker.run(kind, committer(setup, beats), anchor, enable=kind.trials != 1):
                report(env, checker)
            status, _ = await host.read(base + CH_STATUS)
            if status_reason(status) != reason or status & STATUS_CHECKING:
                checker.fault(f"{name}: STATUS {status:#x} after the trial, expected reason {reason}")
    for kind in kinds:
        checker.coverage(kind)
    report(env, checker)


@cocotb.test(**watchdog(300_000))
async def error_events(dut):
    """ERROR against DROP_DISABLED for a beat of a disabled channel and against CREDIT_OVERFLOW
    for a transfer onto a full count, and irq staying high until the last enabled bit of two
    channels is cleared."""
    env, times, host, checker = await start_env(dut, 202)
    beat_channel = 6
    credit_channel = 9
    await env.configure(credit_channel, ChannelSetup(size=0, rate=1024), pace=False)
    dropped = [0]
    overflowed = [0]
    beat_kind = Kind("ERROR, DROP_DISABLED", EVENT_ERROR, beat_channel,
                     event_rules(beat_channel, EVENT_ERROR) + [counter_rule(beat_channel, mm.DROP_DISABLED, dropped)])
    credit_kind = Kind("ERROR, CREDIT_OVERFLOW", EVENT_ERROR, credit_channel,
                       event_rules(credit_channel, EVENT_ERROR)
                       + [counter_rule(credit_channel, mm.CREDIT_OVERFLOW, overflowed)])

    async def beat():
        dropped[0] = await read_counter(host, beat_channel, mm.DROP_DISABLED)
        first = cycle_now() + 4
        cocotb.start_soon(drive_beats(dut, beat_channel, first, 1))
        return first, first

    async def credit():
        await host.write(channel_base(credit_channel) + CH_CREDIT, 255)
        overflowed[0] = await read_counter(host, credit_channel, mm.CREDIT_OVERFLOW)
        first = cycle_now() + 4
        cocotb.start_soon(drive_credit(dut, credit_channel, first))
        return first, first

    await checker.repeat(beat_kind, beat)
    await checker.repeat(credit_kind, credit)
    if await read_counter(host, beat_channel, mm.DROP_DISABLED) != beat_kind.trials:
        checker.fault(f"DROP_DISABLED does not count the {beat_kind.trials} beats")
    if await read_counter(host, credit_channel, mm.CREDIT_OVERFLOW) != credit_kind.trials:
        checker.fault(f"CREDIT_OVERFLOW does not count the {credit_kind.trials} transfers")

    # Two channels with the bit set, cleared one at a time
    for channel in (beat_channel, credit_channel):
        await host.write(channel_base(channel) + CH_EVENT, 0x7F)
    await host.write(REG_IRQ_ENABLE, EVENT_ERROR)
    await beat()
    await credit()
    await ClockCycles(dut.clk, 40)
    first = await host.write(channel_base(beat_channel) + CH_EVENT, EVENT_ERROR)
    await ClockCycles(dut.clk, 4)
    if not times.irq_at(first) or times.irq_change_after(first - 1, 0) is not None:
        checker.fault(f"irq not high or fell after one of two enabled bits was cleared from cycle {first}")
    second = await host.write(channel_base(credit_channel) + CH_EVENT, EVENT_ERROR)
    await ClockCycles(dut.clk, 4)
    fall = times.irq_change_after(second - 1, 0)
    if fall != second + IRQ_DELAY:
        checker.fault(f"last enabled bit cleared from cycle {second}, irq fell in {fall}")
    report(env, checker)


@cocotb.test(**watchdog(2_000_000))
async def acquisition_events(dut):
    """ACQ_FAILED against ACQ_NO_PILOT (noise) and ACQ_SPLIT (a pilot whose Q = 2 peak has both
    neighbours high) on an acquiring channel. Then a channel that acquires, locks on one tracking
    symbol and loses lock on a step beyond half a spacing, over and over: ACQ_DONE against STATE
    (tracking from B + 1), RESULT 0 (from B + 2) and ACQ_SUCCESS, LOCKED against STATE (locked
    from D + 1), LOCK_LOST against STATE (acquiring from D + 1) and LOCK_LOSS. RESULT 1 has a
    test of its own."""
    env, times, host, checker = await start_env(dut, 203, quiet=False)
    rng = np.random.default_rng(203)

    # Failures on channel 2, which stays acquiring
    failing = 2
    points = 256
    setup = ChannelSetup(size=0, order=1, rate=FULL_RATE, depth=128,
                         acq_pilots=pilot_positions(rng, points, 16, spacing(points, 1)),
                         acq_range=RANGE, detect_threshold=DETECT, split_threshold=0x8000)
    await env.configure(failing, setup)
    env.scoreboard.set_mode(failing, "order")
    await env.load_credit(failing, 8)
    await host.write(channel_base(failing) + CH_NCO_FREQUENCY, 0)
    setup.mode = 1
    await env.commit_config(failing, setup)
    config = am.AcquisitionConfig.from_channel(setup.config())
    before = [0]

    def failure(index):
        async def trigger():
            before[0] = await read_counter(host, failing, index)
            if index == mm.ACQ_SPLIT:
                samples = triple_pilot(rng, setup, float(rng.integers(-4, 5)), 0)
                outcome = am.SPLIT
            else:
                samples = to_samples(rng.normal(size=points) + 1j * rng.normal(size=points), 6000)
                outcome = am.NO_PILOT
            model = am.acquire(samples, 0, config)
            if model.outcome != outcome:
                checker.fault(f"testbench: the model gives '{model.outcome}' for a pilot meant as '{outcome}'")
            symbol = env.source.send_symbol(failing, samples, mm.TYPE_ACQUISITION)
            return await last_beat(dut, symbol), symbol.start_cycle
        return trigger

    for index, name in ((mm.ACQ_NO_PILOT, "ACQ_NO_PILOT"), (mm.ACQ_SPLIT, "ACQ_SPLIT")):
        kind = Kind(f"ACQ_FAILED, {name}", EVENT_ACQ_FAILED, failing,
                    event_rules(failing, EVENT_ACQ_FAILED) + [counter_rule(failing, index, before)])
        await checker.repeat(kind, failure(index))

    # Write-back, lock and loss of lock on channel 0
    plan = default_plan(rng, rate=FULL_RATE, prefix=16)
    plan.lock_count = 1
    tracked = TrackedChannel(env, 0, plan, rng)
    await env.configure(0, plan.setup())
    env.scoreboard.set_mode(0, "order")
    await env.load_credit(0, 8)
    base = channel_base(0)
    results = [0, 0]

    async def settle():
        results[1] = (await host.read(base + CH_RESULT))[0]

    done = Kind("ACQ_DONE", EVENT_ACQ_DONE, 0, event_rules(0, EVENT_ACQ_DONE) + [
        Rule("STATE", base + CH_STATUS, lambda value: state_of(value) == tm.STATE_TRACKING,
             STATE_DELAY - EVENT_DELAY),
        Rule("RESULT 0", base + CH_RESULT, changed_to(results), RESULT_DELAY - EVENT_DELAY),
        counter_rule(0, mm.ACQ_SUCCESS, before),
    ], settle=settle)
    locked = Kind("LOCKED", EVENT_LOCKED, 0, event_rules(0, EVENT_LOCKED) + [
        Rule("STATE", base + CH_STATUS, lambda value: state_of(value) == tm.STATE_LOCKED,
             STATE_DELAY - EVENT_DELAY),
    ])
    lost = Kind("LOCK_LOST", EVENT_LOCK_LOST, 0, event_rules(0, EVENT_LOCK_LOST) + [
        Rule("STATE", base + CH_STATUS, lambda value: state_of(value) == tm.STATE_ACQUIRING,
             STATE_DELAY - EVENT_DELAY),
        counter_rule(0, mm.LOCK_LOSS, before),
    ])

    async def pilot():
        before[0] = await read_counter(host, 0, mm.ACQ_SUCCESS)
        results[0] = (await host.read(base + CH_RESULT))[0]
        symbol = tracked.send(mm.TYPE_ACQUISITION)
        return await last_beat(dut, symbol), symbol.start_cycle

    async def tracking():
        before[0] = await read_counter(host, 0, mm.LOCK_LOSS)
        count = len(env.scoreboard.records[0])
        symbol = tracked.send(mm.TYPE_TRACKING)
        if not await env.wait_records(0, count + 1, 20000):
            checker.fault("testbench: tracking record missing")
        return env.scoreboard.records[0][-1].last_cycle, symbol.start_cycle

    offset = 1.3
    sign = 1
    tracked.set_offset(offset)
    kinds = (done, locked, lost)
    while not all(kind.complete() for kind in kinds) and done.trials < MAX_TRIALS:
        if not await checker.run(done, pilot, enable=done.trials != 1):
            break
        if not await checker.run(locked, tracking, enable=locked.trials != 1):
            break
        offset += sign * BEYOND_HALF_STEP
        sign = -sign
        tracked.set_offset(offset)
        if not await checker.run(lost, tracking, enable=lost.trials != 1):
            break
    for kind in kinds:
        checker.coverage(kind)
    extra = list(tracked.faults)
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        extra.append(str(error))
    report(env, checker, extra)


@cocotb.test(**watchdog(1_000_000))
async def result_one_at_write_back(dut):
    """RESULT 1 against ACQ_DONE: the written value from B + 1. The channel is disabled and
    enabled again after each write-back, and its offset moves between 1.3 and 2.1 spacings, so
    that every write-back changes RESULT 1."""
    env, times, host, checker = await start_env(dut, 204, quiet=False)
    rng = np.random.default_rng(204)
    plan = default_plan(rng, rate=FULL_RATE, prefix=16)
    tracked = TrackedChannel(env, 0, plan, rng)
    await env.configure(0, plan.setup())
    env.scoreboard.set_mode(0, "order")
    await env.load_credit(0, 8)
    address = channel_base(0) + CH_RESULT + 4
    results = [0, 0]
    offsets = [1.3, 2.1]

    async def settle():
        results[1] = (await host.read(address))[0]

    kind = Kind("ACQ_DONE, RESULT 1", EVENT_ACQ_DONE, 0, event_rules(0, EVENT_ACQ_DONE) + [
        Rule("RESULT 1", address, changed_to(results), RESULT_ONE_DELAY - EVENT_DELAY),
    ], settle=settle)

    async def pilot():
        results[0] = (await host.read(address))[0]
        tracked.set_offset(offsets[kind.trials % 2])
        symbol = tracked.send(mm.TYPE_ACQUISITION)
        return await last_beat(dut, symbol), symbol.start_cycle

    while kind.trials < MAX_TRIALS and not kind.complete():
        if not await checker.run(kind, pilot, enable=kind.trials != 1):
            break
        await env.disable(0)
        await env.configure(0, plan.setup())
        env.scoreboard.set_mode(0, "order")
    checker.coverage(kind)
    extra = list(tracked.faults)
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        extra.append(str(error))
    report(env, checker, extra)
