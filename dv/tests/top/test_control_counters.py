"""Cycle of the count of the ingress, credit and record counters, from the ports."""

from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from env import (
    CH_COUNTER,
    CH_CREDIT,
    CH_EVENT,
    EVENT_ERROR,
    ChannelSetup,
    channel_base,
    cycle_now,
    data_symbol,
    watchdog,
)
from model import mcf_model as mm
from test_control_events import drive_credit, start_env, to_cycle

# Cycle of the count after the beat, transfer or tlast handshake that causes it
COUNT_DELAY = {
    mm.DROP_DISABLED: 5,
    mm.DROP_IDLE: 5,
    mm.DROP_POLICED: 5,
    mm.CREDIT_OVERFLOW: 3,
    mm.RECORD_SENT: 3,
}

# Reads at the count's cycle and one before, of the counter and of EVENT
READS = [("COUNTER", -1), ("COUNTER", 0), ("EVENT", -1), ("EVENT", 0)]
# Causes that we place ourselves go to every cycle modulo PHASES
PHASES = 4
MAX_TRIALS = 12
RECORD_POINTS = 256
# A bucket of two tokens refills at RATE = 1,024 in 128 cycles
REFILL_CYCLES = 300
SETTLE_CYCLES = 20


class OutputTimes:
    """Credit transfers and m_axis handshakes by cycle, seen after the edge as PortTimes sees
    beats."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []
        self.handshakes = []

    def start(self):
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            now = cycle_now()
            if int(dut.s_axis_credit_tvalid.value) and int(dut.s_axis_credit_tready.value):
                self.transfers.append((now, int(dut.s_axis_credit_tdest.value)))
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                self.handshakes.append((now, int(dut.m_axis_tdest.value), int(dut.m_axis_tlast.value)))


@dataclass
class Counter:
    name: str
    channel: int
    index: int
    error: bool
    seen: set = field(default_factory=set)
    trials: int = 0
    failed: bool = False

    @property
    def delay(self):
        return COUNT_DELAY[self.index]

    def missing(self):
        return [read for read in READS if read not in self.seen]


async def drive_beats(dut, beats):
    """Beats of {cycle: (channel, tuser)} driven on the bus directly, zero data."""
    first, last = min(beats), max(beats)
    await to_cycle(dut, first)
    for cycle in range(first, last + 1):
        if cycle in beats:
            channel, user = beats[cycle]
            dut.s_axis_tdest.value = channel
            dut.s_axis_tuser.value = user
            dut.s_axis_tdata.value = 0
            dut.s_axis_tvalid.value = 1
        else:
            dut.s_axis_tvalid.value = 0
        await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tuser.value = 0


@cocotb.test(**watchdog(200_000))
async def counter_cycles(dut):
    """DROP_DISABLED, DROP_IDLE, DROP_POLICED, CREDIT_OVERFLOW and RECORD_SENT: a read whose
    sample cycle is one before the count's cycle returns the old count and one in that cycle the
    new count, and EVENT.ERROR follows the same edge for the error counters and stays clear for
    RECORD_SENT. Beats and transfers are placed at every cycle modulo 4."""
    env, times, host, _ = await start_env(dut, 205)
    outputs = OutputTimes(dut)
    outputs.start()
    rng = np.random.default_rng(205)
    faults = []

    def fault(counter, text):
        counter.failed = True
        faults.append(text)

    disabled = Counter("DROP_DISABLED", 3, mm.DROP_DISABLED, True)
    idle = Counter("DROP_IDLE", 4, mm.DROP_IDLE, True)
    policed = Counter("DROP_POLICED", 5, mm.DROP_POLICED, True)
    overflow = Counter("CREDIT_OVERFLOW", 9, mm.CREDIT_OVERFLOW, True)
    sent = Counter("RECORD_SENT", 12, mm.RECORD_SENT, False)
    await env.configure(idle.channel, ChannelSetup(size=0, rate=16384), pace=False)
    await env.configure(policed.channel, ChannelSetup(size=0, rate=1024, depth=2), pace=False)
    await env.configure(overflow.channel, ChannelSetup(size=0, rate=1024), pace=False)
    await env.configure(sent.channel, ChannelSetup(size=0, rate=16384))
    await host.write(channel_base(sent.channel) + CH_CREDIT, 16)

    # A start mark and a beat without tokens discard the policed channel's symbol, so later beats
    # with tokens are dropped without a count and only a beat without tokens counts
    start = cycle_now() + 4
    await drive_beats(dut, {start: (policed.channel, 1), start + 1: (policed.channel, 0)})

    async def placed(counter, phase):
        """Plans the cause in the next cycle of the phase far enough ahead for the reads, and
        returns the planned cycle and a function that finds the cycle in which it happened."""
        cause = cycle_now() + host.latency + 16
        cause += (phase - cause) % PHASES
        channel = counter.channel
        if counter is overflow:
            log = outputs.transfers
            mark = len(log)
            cocotb.start_soon(drive_credit(dut, channel, cause))
        else:
            log = times.beats
            mark = len(log)
            beats = {cause: (channel, 0)}
            if counter is policed:
                beats[cause - 1] = (channel, 0)
            cocotb.start_soon(drive_beats(dut, beats))

        async def actual():
            await ClockCycles(dut.clk, counter.delay + SETTLE_CYCLES)
            cycles = [cycle for cycle, tdest in log[mark:] if tdest == channel]
            return cycles[-1] if cycles and cycles[-1] >= cause else None
        return cause, actual

    async def record(counter, phase):
        """A symbol whose record's tlast handshake is predicted from its first beat, as the
        record leaves one beat per cycle while tready stays high."""
        channel = counter.channel
        mark = len(outputs.handshakes)
        env.source.send_symbol(channel, data_symbol(rng, RECORD_POINTS, peak=20000))
        while not any(tdest == channel for _, tdest, _ in outputs.handshakes[mark:]):
            await ClockCycles(dut.clk, 1)
        first = next(cycle for cycle, tdest, _ in outputs.handshakes[mark:] if tdest == channel)

        async def actual():
            for _ in range(4000):
                ends = [cycle for cycle, tdest, last in outputs.handshakes[mark:] if tdest == channel and last]
                if ends:
                    await ClockCycles(dut.clk, counter.delay + SETTLE_CYCLES)
                    return ends[0]
                await ClockCycles(dut.clk, 8)
            return None
        return first + RECORD_POINTS // 2 - 1, actual

    async def trial(counter, trigger, phase, register, offset):
        base = channel_base(counter.channel)
        counter_address = base + CH_COUNTER + 4 * counter.index
        address = counter_address if register == "COUNTER" else base + CH_EVENT
        label = f"{counter.name} trial {counter.trials}"
        counter.trials += 1
        if counter is policed:
            await ClockCycles(dut.clk, REFILL_CYCLES)
        await host.write(base + CH_EVENT, 0x7F)
        if counter is overflow:
            await host.write(base + CH_CREDIT, 255)
        await ClockCycles(dut.clk, 8)
        before = (await host.read(counter_address))[0] & 0xFFFF

        cause, actual = await trigger(counter, phase)
        seen = await host.read_many([(address, cause + counter.delay + offset)])
        happened = await actual()
        after = (await host.read(counter_address))[0] & 0xFFFF
        if happened is None:
            fault(counter, f"{label}: the cause was not seen at the ports")
            return
        if after != before + 1:
            fault(counter, f"{label}: count {before} before and {after} after one cause in cycle {happened}")
            return
        if not seen:
            env.log.warning(f"{label}: the read could not be aimed at cycle {cause + counter.delay + offset}")
            return

        # A read that lands off its aim is judged where it landed
        _, sample, value = seen[0]
        at = sample - happened - counter.delay
        new = at >= 0
        if register == "COUNTER":
            want = before + 1 if new else before
            if value & 0xFFFF != want:
                fault(counter, f"{label}: read sampled {at:+d} from the count's cycle (cause in cycle {happened}) "
                              f"returned {value & 0xFFFF}, expected {want}")
        else:
            want = new and counter.error
            if bool(value & EVENT_ERROR) != want:
                fault(counter, f"{label}: EVENT {value:#x} sampled {at:+d} from the count's cycle (cause in cycle "
                              f"{happened}), ERROR expected {'set' if want else 'clear'}")
        if (register, at) in READS:
            counter.seen.add((register, at))

    for counter in (disabled, idle, policed, overflow):
        for phase in range(PHASES):
            for register, offset in READS:
                await trial(counter, placed, phase, register, offset)
    while sent.missing() and sent.trials < MAX_TRIALS:
        register, offset = sent.missing()[0]
        await trial(sent, record, 0, register, offset)

    for counter in (disabled, idle, policed, overflow, sent):
        if counter.missing():
            fault(counter, f"{counter.name}: no read in " + ", ".join(f"{register} {offset:+d}" for register, offset
                                                                      in counter.missing()))
        elif not counter.failed:
            env.log.info(f"{counter.name}: {counter.trials} trials, old count up to cycle {counter.delay - 1} "
                         f"and new from {counter.delay} after the cause")
    for text in faults[:40]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
