"""Tracking estimates of a 256-point channel meeting an apply at a sweep of cycle offsets."""

from dataclasses import dataclass, replace

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env import (
    CH_COMMIT,
    CH_EVENT,
    CH_NCO_CURRENT,
    CH_RESULT,
    CH_STATUS,
    SQNR_LIMIT_DB,
    STATUS_DRAINING,
    ChannelSetup,
    StreamSymbol,
    TopEnv,
    channel_base,
    cycle_now,
    watchdog,
)
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from test_tracking import TrackedChannel, default_plan
from tracking_env import (
    FULL_RATE,
    IRQ_AFTER_ACCEPTANCE,
    REG_IRQ_ENABLE,
    BusWatch,
    commit_now,
    counter,
    state_of,
    to_edge,
    tracking_spectrum,
    write_shadow,
)

# Apply at a start mark S against a record whose last beat left at T: the estimate is decided
# before the apply for S - T >= 116, after it (stale by generation) for S - T <= 108, and either
# way in between
DECIDED_BEFORE = 116
DECIDED_AFTER = 108
OFFSETS = (98, 104, 108, 111, 112, 113, 114, 115, 116, 117, 118, 121)

# A disable accepted in cycle A: before for A - T >= 117, stale for A - T <= 109. The
# acceptance is not visible at the ports here. COMMIT_ACCEPTED raises irq IRQ_LAG edges after
# it, which the enable sweep of the same-cycle commit tests checks, and a disable is timed by
# the delay from the start of its COMMIT write to irq, measured once on another channel.
DISABLE_BEFORE = 117
DISABLE_AFTER = 109
DISABLE_OFFSETS = (100, 106, 110, 112, 113, 114, 115, 116, 117, 118, 120, 124)
IRQ_LAG = IRQ_AFTER_ACCEPTANCE

GAINS = (0x2000, 0x1800)
MEDIUM_STEP = 0.1
BEYOND_HALF_STEP = 0.8
EPS_TOLERANCE = 2e-3
BEAT_SPACING = 8
OUTCOME_FAULT = "registers match no allowed outcome whole"


@dataclass
class Snapshot:
    result2: int
    status: int
    events: int
    stale_epoch: int
    stale_generation: int
    lock_loss: int

    @property
    def state(self):
        return state_of(self.status)


@dataclass
class Outcome:
    """What one decision leaves at the registers: counter steps, RESULT 2 (None when
    unchanged), the state, the LOCKED and LOCK_LOST events and the next job's NCO word."""

    name: str
    stale_generation: int
    lock_loss: int
    result2_eps: object
    state: int
    locked_event: bool
    lost_event: bool
    frequency: int


async def snapshot(env, channel):
    base = channel_base(channel)
    return Snapshot(
        await env.read(base + CH_RESULT + 8),
        await env.read(base + CH_STATUS),
        await env.read(base + CH_EVENT),
        await counter(env, channel, mm.STALE_EPOCH),
        await counter(env, channel, mm.STALE_GENERATION),
        await counter(env, channel, mm.LOCK_LOSS),
    )


def aligned_sqnr(record, useful, frequency, prefix, order):
    """SQNR of a record against the symbol derotated at frequency, up to one common phase,
    which carries the channel's phase at the start mark."""
    bins, _ = mm.record_spectrum(useful, frequency, 0, prefix, order)
    inner = np.vdot(bins, record.value)
    rotation = inner / abs(inner) if inner != 0 else 1.0
    return mm.sqnr_db(bins * rotation, record.value)


class LoopTrials:
    """One automatic-mode channel and the registers it had before each trial."""

    def __init__(self, env, tracked):
        self.env = env
        self.tracked = tracked
        self.channel = tracked.channel
        self.plan = tracked.plan
        self.gain = 0
        self.fresh = True
        self.outcomes = []
        self.faults = tracked.faults
        self.watch = None
        self.disable_delay = None

    def settings(self):
        return replace(self.plan.loop_settings(), kp=GAINS[self.gain])

    def setup(self, mode=1, gain=None):
        plan = replace(self.plan, kp=GAINS[self.gain if gain is None else gain])
        setup = plan.setup()
        setup.mode = mode
        return setup

    async def idle(self, label):
        tracked = self.tracked
        if not await self.env.wait_records(self.channel, len(tracked.symbols), 60000):
            self.faults.append(f"{label}: records missing")
        await ClockCycles(self.env.dut.clk, 400)

    async def acquire(self, label):
        """A pilot that is written back, so the loop starts from f_p + F."""
        if await self.tracked.acquire(label) is None:
            return False
        await self.idle(label)
        self.fresh = True
        return True

    async def settle(self, label):
        """One tracking symbol at the present offset, so the loop's last act is an update."""
        self.tracked.send(mm.TYPE_TRACKING)
        await self.idle(label)
        self.fresh = False

    async def trial(self, kind, offset, step, mode=1, disable=False):
        try:
            return await self._trial(kind, offset, step, mode, disable)
        finally:
            self.env.monitor.ready_probability = 1.0
            self.env.dut.m_axis_tready.value = 1

    async def _trial(self, kind, offset, step, mode, disable):
        """Tracking symbol A with the stream moved by step spacings, then the meeting. For an
        apply at a start mark, a commit is made pending after A's start mark and tracking
        symbol B, placed offset cycles after A's record's last beat, applies it. For a
        disable, the COMMIT write is timed so that its acceptance comes offset cycles after
        that beat. Returns the fault texts of this trial."""
        env, dut, tracked, channel = self.env, self.env.dut, self.tracked, self.channel
        event = "A" if disable else "S"
        label = f"{kind} at {event} - T = {offset}"
        plan = self.plan
        points, prefix = plan.points, plan.prefix
        # A data symbol first, so NCO_CURRENT shows the loop output that A's job will take
        tracked.send(mm.TYPE_DATA)
        await self.idle(f"{label}, data symbol")
        before = await snapshot(env, channel)
        frequency = await env.read(channel_base(channel) + CH_NCO_CURRENT)
        await env.write(channel_base(channel) + CH_EVENT, 0x7F)
        settings = self.settings()

        # The loop integral after its last act, from RESULT 2 (eps x 16 at N = 256)
        if self.fresh:
            integral = frequency
        else:
            last_eps = tm.wrap_signed(before.result2) >> 4
            integral = (frequency - (settings.kp * last_eps >> 16)) % tm.WORD

        # Output held while A is framed and transformed, a start-mark commit pending meanwhile
        env.monitor.ready_probability = 0.0
        dut.m_axis_tready.value = 0
        tracked.set_offset(tracked.stream.offset / tracked.spacing + step)
        symbol_a = tracked.send(mm.TYPE_TRACKING)
        new_gain = 1 - self.gain
        setup = ChannelSetup(enable=False) if disable else self.setup(mode, new_gain)
        await write_shadow(env, channel, setup)
        start = cycle_now()
        while symbol_a.start_cycle is None:
            if cycle_now() - start > 20000:
                return [f"{label}: testbench, symbol A never started"]
            await ClockCycles(dut.clk, 4)
        if not disable:
            status = await commit_now(env, channel)
            env.model.commit(channel, setup.config(), cycle_now())
            if status & 0x1C or not status & 1:
                return [f"{label}: commit STATUS {status:#x}, expected accepted and pending"]
        records_before = len(env.scoreboard.records[channel])
        start = cycle_now()
        while not (int(dut.m_axis_tvalid.value) and symbol_a.last_cycle is not None):
            if cycle_now() - start > 20000:
                return [f"{label}: testbench, A's record never became ready"]
            await ClockCycles(dut.clk, 1)

        # Release A's record, and place B's start mark or the disable after its predicted last beat
        release = cycle_now() + 4
        predicted_last = release + points // 2 - 1
        if disable:
            if int(dut.irq.value):
                return [f"{label}: testbench, irq is high before the disable"]
            write_edge = predicted_last + offset + IRQ_LAG - self.disable_delay
            driver = None
        else:
            spectrum = tracking_spectrum(tracked.rng, points, plan.track_pilots)
            full_b = tracked.stream.symbol(spectrum)
            driver = cocotb.start_soon(self.drive(full_b, predicted_last + offset))
        await to_edge(dut, release - 1)
        env.monitor.ready_probability = 1.0
        dut.m_axis_tready.value = 1
        if disable:
            await to_edge(dut, write_edge)
            await env.write(channel_base(channel) + CH_COMMIT, 1)
            env.model.commit(channel, setup.config(), cycle_now())
        if not await env.wait_records(channel, records_before + 1, 4000):
            return [f"{label}: A's record did not leave"]
        record_a = env.scoreboard.records[channel][records_before]
        if disable:
            await ClockCycles(dut.clk, 40)
            irq = next((e for e in self.watch.irq_rises if e > write_edge), None)
            if irq is None:
                return [f"{label}: irq did not rise after the disable"]
            moment = irq - IRQ_LAG
        else:
            moment = await driver
        measured = moment - record_a.last_cycle
        await to_edge(dut, moment + 300)
        after = await snapshot(env, channel)

        # B's job takes the NCO word that the decision left pending. A disabled channel has
        # no next job, so no word is checked there.
        used = None
        if not disable:
            if not await env.wait_records(channel, records_before + 2, 20000):
                return [f"{label}: B's record did not leave"]
            record_b = env.scoreboard.records[channel][records_before + 1]
            used = await env.read(channel_base(channel) + CH_NCO_CURRENT)
            useful_b = np.asarray(full_b[prefix:], dtype=complex)
        await ClockCycles(dut.clk, 400)
        if not disable:
            self.gain = new_gain
        self.fresh = False

        # Outcomes allowed by the rule, from the model's loop on A's own bins
        estimate = tm.tracking_estimate(record_a.bins, plan.track_pilots, plan.order)
        loop = tm.TrackingLoop(settings, frequency)
        loop.integral = integral
        loop.output = frequency
        loop.state = before.state
        step_result = None if estimate is None else loop.take(estimate.peaks, estimate.uppers, estimate.lowers, plan.order, frequency)

        def final_state(state):
            return tm.STATE_HOST if mode == 0 or disable else state

        stale = Outcome("stale by generation", 1, 0, None, final_state(before.state), False, False, frequency)
        if step_result is None:
            return [f"{label}: testbench, the model drops A's estimate"]
        if step_result.lost_now:
            acted = Outcome("loss of lock", 0, 1, None, final_state(tm.STATE_ACQUIRING), False, True, frequency)
        else:
            seen_eps = tm.wrap_signed(after.result2) >> 4
            new_integral = (integral + (settings.ki * seen_eps >> 16)) % tm.WORD
            output = (new_integral + (settings.kp * seen_eps >> 16)) % tm.WORD
            acted = Outcome(
                "update", 0, 0, step_result.eps, final_state(step_result.state), step_result.locked_now, False, output
            )
        before_limit, after_limit = (DISABLE_BEFORE, DISABLE_AFTER) if disable else (DECIDED_BEFORE, DECIDED_AFTER)
        if measured >= before_limit:
            allowed = [acted]
        elif measured <= after_limit:
            allowed = [stale]
        else:
            allowed = [acted, stale]

        # Seen outcome
        changed = after.result2 != before.result2
        seen = {
            "STALE_GENERATION": after.stale_generation - before.stale_generation,
            "STALE_EPOCH": after.stale_epoch - before.stale_epoch,
            "LOCK_LOSS": after.lock_loss - before.lock_loss,
            "RESULT 2": f"{tm.result2_eps(after.result2, points) / tracked.spacing:+.5f}" if changed else "unchanged",
            "STATE": after.state,
            "LOCKED": bool(after.events & tm.EVENT_LOCKED),
            "LOCK_LOST": bool(after.events & tm.EVENT_LOCK_LOST),
            "NCO": "not checked" if used is None else f"{used:#010x}",
        }
        matches = []
        for outcome in allowed:
            problems = []
            if seen["STALE_GENERATION"] != outcome.stale_generation or seen["STALE_EPOCH"] != 0:
                problems.append("stale counts")
            if seen["LOCK_LOSS"] != outcome.lock_loss or seen["LOCK_LOST"] != outcome.lost_event:
                problems.append("loss of lock")
            if outcome.result2_eps is None and changed:
                problems.append("RESULT 2 written")
            if outcome.result2_eps is not None:
                seen_eps = tm.wrap_signed(after.result2) >> 4
                if not changed or abs(seen_eps - outcome.result2_eps) > EPS_TOLERANCE * tracked.spacing:
                    problems.append(f"RESULT 2 (model {outcome.result2_eps / tracked.spacing:+.5f})")
            if seen["STATE"] != outcome.state:
                problems.append(f"STATE (expected {outcome.state})")
            if seen["LOCKED"] != outcome.locked_event:
                problems.append("LOCKED event")
            if used is not None and used != outcome.frequency:
                problems.append(f"NCO_CURRENT (expected {outcome.frequency:#010x})")
            elif used is not None and aligned_sqnr(record_b, useful_b, outcome.frequency, prefix, plan.order) < SQNR_LIMIT_DB:
                problems.append("B's bins")
            matches.append((outcome, problems))
        whole = [outcome for outcome, problems in matches if not problems]
        self.outcomes.append((kind, measured, [o.name for o in whole]))
        env.log.info(
            f"{label}: measured {event} - T {measured}, allowed {[o.name for o in allowed]}, seen {seen}, "
            f"matches {[o.name for o in whole] or 'none'}"
        )
        if len(whole) == 1:
            return []
        detail = "; ".join(f"not {o.name}: {', '.join(p)}" for o, p in matches)
        return [f"{label} (measured {measured}): {OUTCOME_FAULT} ({detail}); seen {seen}"]

    async def drive(self, full, first_edge):
        """Drive B on s_axis with its start mark at first_edge and a beat every BEAT_SPACING
        cycles (the channel's rate), passing every beat to the listeners as the sample source
        does; returns the edge of the start mark."""
        env, dut, tracked = self.env, self.env.dut, self.tracked
        symbol = StreamSymbol(self.channel, mm.TYPE_TRACKING, np.asarray(full), self.plan.prefix)
        symbol.offset = tracked.stream.offset
        tracked.symbols.append(symbol)
        words = mm.pack_samples(full)
        await to_edge(dut, first_edge - 1)
        for index, word in enumerate(words):
            user = (1 | (mm.TYPE_TRACKING << 1)) if index == 0 else 0
            dut.s_axis_tdest.value = self.channel
            dut.s_axis_tdata.value = int(word)
            dut.s_axis_tuser.value = user
            dut.s_axis_tvalid.value = 1
            await RisingEdge(dut.clk)
            edge = cycle_now()
            dut.s_axis_tvalid.value = 0
            if index == 0:
                symbol.start_cycle = edge
            for listener in env.source.listeners:
                listener(edge, self.channel, int(word), user)
            if index + 1 < len(words):
                await ClockCycles(dut.clk, BEAT_SPACING - 1)
        symbol.last_cycle = edge
        return symbol.start_cycle


async def start_channel(dut, seed):
    """Channel 0 at 256 points and 122.88 Msps with LOCK_COUNT 1, checked in order."""
    env = TopEnv(dut, seed=seed)
    rng = np.random.default_rng(seed)
    await env.start()
    plan = default_plan(rng, rate=FULL_RATE, prefix=16)
    plan.lock_count = 1
    tracked = TrackedChannel(env, 0, plan, rng)
    await env.configure(0, plan.setup())
    env.scoreboard.set_mode(0, "order")
    await env.load_credit(0, 8)
    return env, tracked, LoopTrials(env, tracked)


@cocotb.test(**watchdog(1_500_000))
async def estimate_meets_apply(dut):
    """A 256-point channel at 122.88 Msps with LOCK_COUNT 1. For each offset, tracking symbol A
    is followed by tracking symbol B, whose start mark applies a commit made pending after A's
    start mark and comes that many cycles after A's record's last beat on m_axis: a gain change
    while locked (A moves the loop), MODE = 0 while locked, a gain change while tracking (A
    enters the lock), and a gain change while locked with A beyond half a spacing (A loses the
    lock). RESULT 2, STALE_GENERATION, STALE_EPOCH, LOCK_LOSS, EVENT.LOCKED and LOCK_LOST,
    STATUS.STATE and the NCO word that B's job takes (NCO_CURRENT and B's bins) must together
    give exactly one outcome that the rule allows at the measured offset."""
    env, tracked, trials = await start_channel(dut, 87)
    faults = []

    tracked.set_offset(1.3)
    if not await trials.acquire("first acquisition"):
        await close(env, tracked, faults)
        return
    await trials.settle("first lock")
    sign = 1
    for offset in OFFSETS:
        faults += await trials.trial("gain change while locked", offset, sign * MEDIUM_STEP)
        sign = -sign
        faults += await trials.trial("MODE 0 while locked", offset, sign * MEDIUM_STEP, mode=0)

        # Back to automatic mode at the next pilot, which acquires
        setup = trials.setup()
        await write_shadow(env, 0, setup)
        await commit_now(env, 0)
        env.model.commit(0, setup.config(), cycle_now())
        if not await trials.acquire(f"acquisition after MODE 0 at {offset}"):
            break
        faults += await trials.trial("gain change while tracking", offset, 0.0)
        faults += await trials.trial("gain change with A beyond half a spacing", offset, sign * BEYOND_HALF_STEP)
        if not await trials.acquire(f"acquisition after the loss at {offset}"):
            break
        await trials.settle(f"lock after the loss at {offset}")

    summary = {}
    for kind, measured, names in trials.outcomes:
        summary.setdefault(kind, []).append(f"{measured}:{'/'.join(names) or 'none'}")
    for kind, entries in summary.items():
        env.log.info(f"{kind}: " + ", ".join(entries))
    await close(env, tracked, faults)


async def close(env, tracked, faults):
    """Final checks. An outcome that the rule does not allow fails as an assertion; any other
    fault (testbench, acquisition, records, counters) raises an error."""
    verdicts = [text for text in faults if OUTCOME_FAULT in text]
    others = list(tracked.faults) + [text for text in faults if OUTCOME_FAULT not in text]
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        others.append(str(error))
    for text in (others + verdicts)[:60]:
        env.log.error(text)
    if others:
        raise RuntimeError(f"{len(others)} faults besides the outcome check, first: {others[0]}")
    assert not verdicts, f"{len(verdicts)} meetings with no allowed outcome, first: {verdicts[0]}"


@cocotb.test(**watchdog(1_500_000))
async def estimate_meets_disable(dut):
    """As estimate_meets_apply, with a disable that applies at once instead of a start-mark
    apply: the locked channel's tracking symbol A moves the loop, and the disabling COMMIT is
    timed so that its acceptance comes that many cycles after A's record's last beat. The
    outcome (STALE_GENERATION, STALE_EPOCH, LOCK_LOSS, RESULT 2, STATE, events) must be one
    that the rule allows. The channel is then enabled again, acquires and locks."""
    env, tracked, trials = await start_channel(dut, 88)
    trials.watch = BusWatch(dut)
    trials.watch.start()
    await env.write(REG_IRQ_ENABLE, tm.EVENT_COMMIT_ACCEPTED)
    faults = []

    # Delay from the start of a disabling COMMIT write to the rise of irq, on a quiet channel
    other = 1
    await env.configure(other, ChannelSetup(size=0, rate=1024), pace=False)
    await write_shadow(env, other, ChannelSetup(enable=False))
    for channel in (0, other):
        await env.write(channel_base(channel) + CH_EVENT, 0x7F)
    await ClockCycles(dut.clk, 8)
    base = cycle_now() + 4
    await to_edge(dut, base)
    await env.write(channel_base(other) + CH_COMMIT, 1)
    env.model.commit(other, ChannelSetup(enable=False).config(), cycle_now())
    await ClockCycles(dut.clk, 40)
    irq = next((edge for edge in trials.watch.irq_rises if edge > base), None)
    await env.write(channel_base(other) + CH_EVENT, 0x7F)
    if irq is None:
        faults.append("calibration: irq did not rise after the disable of channel 1")
        await close(env, tracked, faults)
        return
    trials.disable_delay = irq - base
    env.log.info(f"irq rises {trials.disable_delay} edges after the start of a disabling COMMIT write")

    tracked.set_offset(1.3)
    if not await trials.acquire("first acquisition"):
        await close(env, tracked, faults)
        return
    await trials.settle("first lock")
    sign = 1
    for offset in DISABLE_OFFSETS:
        faults += await trials.trial("disable while locked", offset, sign * MEDIUM_STEP, disable=True)
        sign = -sign

        # Enabled again once the old ring has drained, in automatic mode
        start = cycle_now()
        while (await env.read(channel_base(0) + CH_STATUS)) & STATUS_DRAINING:
            if cycle_now() - start > 20000:
                faults.append(f"after the disable at {offset}: ring still draining")
                break
            await ClockCycles(dut.clk, 32)
        await env.configure(0, trials.setup())
        await env.write(channel_base(0) + CH_EVENT, 0x7F)
        if not await trials.acquire(f"acquisition after the disable at {offset}"):
            break
        await trials.settle(f"lock after the disable at {offset}")

    env.log.info("disable while locked: " + ", ".join(f"{m}:{'/'.join(n) or 'none'}" for _, m, n in trials.outcomes))
    await close(env, tracked, faults)
