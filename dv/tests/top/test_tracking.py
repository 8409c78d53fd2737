"""Tracking loop, lock, loss of lock and stale estimates on automatic-mode channels."""

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from env import CH_EVENT, CH_NCO_CURRENT, CH_NCO_FREQUENCY, CH_RESULT, ChannelSetup, TopEnv, channel_base, cycle_now, data_symbol, watchdog
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from tracking_env import (
    FULL_RATE,
    ChannelPoller,
    OffsetStream,
    TrackingPlan,
    commit_now,
    counter,
    data_spectrum,
    pilot_spectrum,
    send_full,
    spaced_positions,
    state_of,
    tracking_spectrum,
    wait_state,
    wait_until,
    write_shadow,
)

# Estimator error allowed on top of the model's own error on the same symbols, in spacings:
# 24-bit output bins at 70 dB SQNR, magnitudes within 2^-14 and delta rounded to 2^-17
IMPLEMENTATION_ALLOWANCE = 2e-3
RESIDUAL_SPAN = 0.15


class TrackedChannel:
    """One automatic-mode channel, its stimulus with a known offset and the model's view."""

    def __init__(self, env, channel, plan, rng, poll_interval=120):
        self.env = env
        self.channel = channel
        self.plan = plan
        self.rng = rng
        self.stream = OffsetStream(plan.points, plan.prefix)
        self.symbols = []
        self.poller = ChannelPoller(env, channel, poll_interval)
        self.faults = []

    @property
    def spacing(self):
        return tm.spacing_words(self.plan.points)

    def set_offset(self, spacings):
        self.stream.offset = int(round(spacings * self.spacing))

    async def start(self, credits=8):
        await self.env.configure(self.channel, self.plan.setup())
        self.env.scoreboard.set_mode(self.channel, "order")
        await self.env.load_credit(self.channel, credits)
        self.poller.start()

    def send(self, kind):
        points = self.plan.points
        if kind == mm.TYPE_ACQUISITION:
            spectrum = pilot_spectrum(self.rng, points, self.plan.acq_pilots)
        elif kind == mm.TYPE_TRACKING:
            spectrum = tracking_spectrum(self.rng, points, self.plan.track_pilots)
        else:
            spectrum = data_spectrum(self.rng, points)
        full = self.stream.symbol(spectrum)
        symbol = send_full(self.env, self.channel, full, kind, self.plan.prefix)
        symbol.offset = self.stream.offset
        self.symbols.append(symbol)
        return symbol

    async def read(self, offset):
        return await self.env.read(channel_base(self.channel) + offset)

    async def acquire(self, label, timeout=60000):
        """Send a pilot at the current offset and wait for its write-back; checks RESULT 0 and 1
        against the model's acquisition of the same samples. Returns (f_p, F) or None."""
        before = len(self.env.scoreboard.records[self.channel])
        pilot = self.send(mm.TYPE_ACQUISITION)
        if not await self.env.wait_records(self.channel, before + 1, timeout):
            self.faults.append(f"{label}: pilot record missing")
            return None
        frequency = await self.read(CH_NCO_CURRENT)
        status = await wait_state(self.env, self.channel, (tm.STATE_TRACKING, tm.STATE_LOCKED), timeout)
        if status is None:
            counts = [await counter(self.env, self.channel, k) for k in (mm.ACQ_SKIPPED, mm.ACQ_NO_PILOT, mm.ACQ_SPLIT)]
            self.faults.append(f"{label}: no write-back (ACQ_SKIPPED, ACQ_NO_PILOT, ACQ_SPLIT = {counts})")
            return None
        word = await self.read(CH_RESULT)
        detail = await self.read(CH_RESULT + 4)
        plan = self.plan
        model = tm.acquire(
            pilot.samples[plan.prefix:], plan.points, plan.order, plan.acq_pilots, plan.acq_range,
            plan.detect, plan.split, frequency=frequency, prefix=plan.prefix,
        )
        shift = (detail & 0xFF) - 256 if detail & 0x80 else detail & 0xFF
        grid = (detail >> 8) & 0xFF
        delta = (((detail >> 16) ^ 0x8000) - 0x8000) / 8192
        true_word = tm.wrap_signed(pilot.offset - frequency)
        error = tm.wrap_signed(word - model.word) / self.spacing
        self.env.log.info(
            f"{label}: F {tm.wrap_signed(word) / self.spacing:.5f} spacings (d* {shift}, Q {grid}, delta {delta:.5f}), "
            f"model {tm.wrap_signed(model.word) / self.spacing:.5f}, true {true_word / self.spacing:.5f}"
        )
        if model.outcome != "fine":
            self.faults.append(f"{label}: testbench pilot gives '{model.outcome}' in the model")
        elif shift != model.shift or grid != model.grid or abs(error) > IMPLEMENTATION_ALLOWANCE:
            self.faults.append(
                f"{label}: write-back d* {shift}, Q {grid}, F off the model by {error:.5f} spacings "
                f"(model d* {model.shift}, Q {model.grid})"
            )
        return frequency, word

    def tracking_records(self):
        return [r for r in self.env.scoreboard.records[self.channel] if r.type == mm.TYPE_TRACKING]

    def tracking_symbols(self):
        return [s for s in self.symbols if s.type == mm.TYPE_TRACKING]

    def estimator_bound(self):
        """Largest model estimator error over the tracking symbols sent, for residuals within
        RESIDUAL_SPAN spacings, plus the implementation allowance; in spacings."""
        plan = self.plan
        worst = 0.0
        for symbol in self.tracking_symbols():
            useful = np.asarray(symbol.samples[plan.prefix:], dtype=complex)
            for residual in np.linspace(-RESIDUAL_SPAN, RESIDUAL_SPAN, 7):
                frequency = int(round(symbol.offset - residual * self.spacing))
                bins, _ = mm.record_spectrum(useful, frequency, 0, plan.prefix, plan.order)
                estimate = tm.tracking_estimate(bins, plan.track_pilots, plan.order)
                worst = max(worst, abs(estimate.delta - residual))
        return worst + IMPLEMENTATION_ALLOWANCE

    def estimates(self, records, end_cycle):
        """For each tracking record, the poll taken last before the next tracking record left."""
        polls = []
        for index, record in enumerate(records):
            limit = records[index + 1].last_cycle if index + 1 < len(records) else end_cycle
            poll = self.poller.last_before(limit)
            if poll is None or poll.cycle <= record.last_cycle:
                self.faults.append(f"tracking record {record.symbol}: no poll between it and the next one")
                polls.append(None)
            else:
                polls.append(poll)
        return polls


def default_plan(rng, points=256, rate=8192, prefix=16):
    return TrackingPlan(
        points=points,
        order=1,
        prefix=prefix,
        rate=rate,
        acq_pilots=spaced_positions(rng, points, 8, 12, margin=12),
        track_pilots=[points // 8, 3 * points // 8, 5 * points // 8, 7 * points // 8],
    )


async def finish(env, tracked, extra=()):
    tracked.poller.stop()
    faults = list(tracked.faults) + list(extra)
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        faults.append(str(error))
    for text in faults[:40]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


async def lock_up(env, tracked, groups, offset, pattern, label):
    """Send tracking groups at a constant offset and require the lock by their end."""
    tracked.set_offset(offset)
    for _ in range(groups):
        for kind in pattern:
            tracked.send(kind)
    total = len(tracked.symbols)
    if not await env.wait_records(tracked.channel, total, 40000 * groups):
        tracked.faults.append(f"{label}: records missing")
    await ClockCycles(env.dut.clk, 2000)
    status = await tracked.read(0x2C)
    if state_of(status) != tm.STATE_LOCKED:
        tracked.faults.append(f"{label}: STATE {state_of(status)} after {groups} tracking symbols, expected locked (3)")
    return status


@cocotb.test(**watchdog(400_000))
async def doppler_ramp(dut):
    """A 256-point channel acquires a pilot at 2.3 spacings and then tracks a ramp of 0.0025
    spacings per symbol, with one tracking symbol in four. The loop is checked against the
    integer loop of the model fed with the true residual: eps (RESULT 2) within 2.0 n and the
    NCO within max|e| + 1.0 n + 2 ramp steps of the true offset, where n is the estimator error
    bound and 2.0 and 1.0 are the l1 gains from estimator error to eps and to the loop output."""
    env = TopEnv(dut, seed=81)
    rng = np.random.default_rng(81)
    await env.start()
    plan = default_plan(rng)
    tracked = TrackedChannel(env, 0, plan, rng)
    await tracked.start()
    ramp = 0.0025
    groups = 14
    start_offset = 2.3
    if not tm.loop_stable(plan.kp, plan.ki):
        tracked.faults.append("testbench: the loop gains are outside the convergence region")

    tracked.set_offset(start_offset)
    acquired = await tracked.acquire("acquisition")
    if acquired is None:
        await finish(env, tracked)
        return
    frequency, word = acquired
    index = 1
    for _ in range(groups):
        for kind in (mm.TYPE_TRACKING, mm.TYPE_DATA, mm.TYPE_DATA, mm.TYPE_DATA):
            tracked.set_offset(start_offset + ramp * index)
            tracked.send(kind)
            index += 1
    if not await env.wait_records(tracked.channel, len(tracked.symbols), 200000):
        tracked.faults.append("records missing")
    await ClockCycles(dut.clk, 4000)
    end = cycle_now()

    # Nominal loop from the write-back, with the true offset at each tracking symbol
    settings = plan.loop_settings()
    symbols = tracked.tracking_symbols()
    nominal = tm.nominal_errors([s.offset for s in symbols], frequency + word, settings)
    to_eps, to_output, _ = tm.loop_norms(plan.kp, plan.ki)
    noise = tracked.estimator_bound() * tracked.spacing
    slack = 2 * 2 ** (7 - settings.c)
    step_words = 4 * ramp * tracked.spacing
    worst_nominal = max(abs(step.eps) for step in nominal)
    lock_index = None
    run = 0
    for k, step in enumerate(nominal):
        run = run + 1 if abs(step.eps) + to_eps * noise < settings.small_words() else 0
        if run >= settings.lock_count and lock_index is None:
            lock_index = k
    env.log.info(
        f"estimator bound {noise / tracked.spacing:.5f} spacings, eps bound {to_eps * noise / tracked.spacing:.5f}, "
        f"nominal max |eps| {worst_nominal / tracked.spacing:.5f}, steady {ramp * 4 * 65536 / plan.ki:.5f}, "
        f"lock by estimate {lock_index}"
    )

    records = tracked.tracking_records()
    if len(records) != len(symbols):
        tracked.faults.append(f"{len(records)} tracking records for {len(symbols)} tracking symbols")
    polls = tracked.estimates(records, end)
    for k, (poll, step, symbol) in enumerate(zip(polls, nominal, symbols)):
        if poll is None:
            continue
        eps = tm.result2_eps(poll.result2, plan.points)
        nco_error = tm.wrap_signed(symbol.offset - poll.nco)
        state = state_of(poll.status)
        env.log.info(
            f"estimate {k}: eps {eps / tracked.spacing:+.5f} (nominal {step.eps / tracked.spacing:+.5f}), "
            f"NCO error {nco_error / tracked.spacing:+.5f} spacings, STATE {state}"
        )
        if abs(eps - step.eps) > to_eps * noise + slack:
            tracked.faults.append(f"estimate {k}: eps {eps:.0f} words, nominal {step.eps}, bound {to_eps * noise + slack:.0f}")
        nco_bound = worst_nominal + to_output * noise + 2 * step_words + slack
        if abs(nco_error) > nco_bound:
            tracked.faults.append(f"estimate {k}: NCO {abs(nco_error):.0f} words from the true offset, bound {nco_bound:.0f}")
        if state not in (tm.STATE_TRACKING, tm.STATE_LOCKED):
            tracked.faults.append(f"estimate {k}: STATE {state}")
        if lock_index is not None and k >= lock_index and state != tm.STATE_LOCKED:
            tracked.faults.append(f"estimate {k}: STATE {state}, the model locks by estimate {lock_index}")
    if lock_index is None:
        tracked.faults.append("testbench: the nominal loop never meets the lock rule with margin")

    counts = {name: await counter(env, 0, index) for name, index in (
        ("LOCK_LOSS", mm.LOCK_LOSS), ("STALE_EPOCH", mm.STALE_EPOCH), ("STALE_GENERATION", mm.STALE_GENERATION),
        ("ACQ_SUCCESS", mm.ACQ_SUCCESS))}
    if counts != {"LOCK_LOSS": 0, "STALE_EPOCH": 0, "STALE_GENERATION": 0, "ACQ_SUCCESS": 1}:
        tracked.faults.append(f"counters {counts}")
    events = await tracked.read(CH_EVENT)
    if not events & tm.EVENT_LOCKED or events & tm.EVENT_LOCK_LOST or not events & tm.EVENT_ACQ_DONE:
        tracked.faults.append(f"EVENT {events:#x}, expected ACQ_DONE and LOCKED without LOCK_LOST")
    await finish(env, tracked)


@cocotb.test(**watchdog(300_000))
async def write_back_with_records_in_flight(dut):
    """A 256-point channel at 122.88 Msps acquires 3.3 spacings while three 2,048-point records
    hold the FFT, so its two tracking symbols behind the pilot start at the old frequency before
    the write-back. m_axis is held until the write-back, so both estimates meet the new epoch:
    STALE_EPOCH counts 2, and the channel locks and stays locked."""
    env = TopEnv(dut, seed=82)
    rng = np.random.default_rng(82)
    await env.start()
    plan = default_plan(rng, rate=FULL_RATE, prefix=0)
    tracked = TrackedChannel(env, 0, plan, rng)
    await tracked.start()
    for channel in (1, 2, 3):
        await env.configure(channel, ChannelSetup(size=3, order=channel % 3, rate=FULL_RATE))
        await env.load_credit(channel, 4)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))

    tracked.set_offset(3.3)
    for _ in range(7):
        tracked.send(mm.TYPE_DATA)
    pilot = tracked.send(mm.TYPE_ACQUISITION)
    early = [tracked.send(mm.TYPE_TRACKING) for _ in range(2)]
    for channel in (1, 2, 3):
        env.source.send_symbol(channel, data_symbol(rng, 2048))

    # Hold the output from the pilot on, so no estimate can leave before the write-back
    await wait_until(env, lambda: pilot.start_cycle is not None, 20000, 8)
    env.monitor.ready_probability = 0.0
    dut.m_axis_tready.value = 0
    status = await wait_state(env, 0, (tm.STATE_TRACKING, tm.STATE_LOCKED), 40000, 32)
    released = cycle_now()
    env.monitor.ready_probability = 1.0
    dut.m_axis_tready.value = 1
    if status is None:
        tracked.faults.append("no write-back within 40,000 cycles")
        await env.drain(timeout_cycles=60000, channels=[1, 2, 3])
        await finish(env, tracked)
        return
    if any(s.last_cycle is None for s in early):
        tracked.faults.append("testbench: a tracking symbol behind the pilot was not complete at the write-back")
    dut._log.info(f"write-back seen at cycle {released}, pilot ended at {pilot.last_cycle}, tracking symbols at {[s.last_cycle for s in early]}")

    for _ in range(8):
        tracked.send(mm.TYPE_TRACKING)
        tracked.send(mm.TYPE_DATA)
    if not await env.drain(timeout_cycles=100000, channels=[1, 2, 3]):
        tracked.faults.append("2,048-point records missing")
    if not await env.wait_records(0, len(tracked.symbols), 60000):
        tracked.faults.append("tracking channel records missing")
    await ClockCycles(dut.clk, 3000)
    counts = [await counter(env, 0, k) for k in (mm.STALE_EPOCH, mm.STALE_GENERATION, mm.LOCK_LOSS, mm.ACQ_SUCCESS)]
    if counts != [2, 0, 0, 1]:
        tracked.faults.append(f"STALE_EPOCH, STALE_GENERATION, LOCK_LOSS, ACQ_SUCCESS = {counts}, expected [2, 0, 0, 1]")
    status = await tracked.read(0x2C)
    events = await tracked.read(CH_EVENT)
    if state_of(status) != tm.STATE_LOCKED or not events & tm.EVENT_LOCKED or events & tm.EVENT_LOCK_LOST:
        tracked.faults.append(f"STATE {state_of(status)}, EVENT {events:#x} at the end, expected locked")
    late = [p for p in tracked.poller.polls if p.cycle > released + 20000]
    if any(state_of(p.status) != tm.STATE_LOCKED for p in late[len(late) // 2:]):
        tracked.faults.append("the channel left the locked state in the second half of the run")
    await finish(env, tracked)


@cocotb.test(**watchdog(400_000))
async def step_beyond_half_spacing(dut):
    """A locked channel sees its offset jump by 0.8 spacings. The first estimate after the step
    has a neighbour above its pilot: LOCK_LOSS, EVENT.LOCK_LOST, STATE 1, and the NCO gets the
    unchanged loop output F once more, which the data symbols before the step already use. A new
    pilot then acquires the step and the channel locks again."""
    env = TopEnv(dut, seed=83)
    rng = np.random.default_rng(83)
    await env.start()
    plan = default_plan(rng)
    tracked = TrackedChannel(env, 0, plan, rng)
    await tracked.start()
    pattern = (mm.TYPE_TRACKING, mm.TYPE_DATA, mm.TYPE_DATA)
    offset = 2.3
    tracked.set_offset(offset)
    if await tracked.acquire("first acquisition") is None:
        await finish(env, tracked)
        return
    await lock_up(env, tracked, 6, offset, pattern, "before the step")

    tracked.set_offset(offset + 0.8)
    tracked.send(mm.TYPE_TRACKING)
    for _ in range(2):
        tracked.send(mm.TYPE_DATA)
    status = await wait_state(env, 0, (tm.STATE_ACQUIRING,), 30000, 32)
    if status is None:
        tracked.faults.append("no loss of lock within 30,000 cycles of the step")
    await env.wait_records(0, len(tracked.symbols), 30000)
    await ClockCycles(dut.clk, 1000)
    step_record = next((r for r in tracked.tracking_records() if r.symbol == len(tracked.symbols) - 3), None)
    before = None if step_record is None else tracked.poller.last_before(step_record.last_cycle)
    lost = await counter(env, 0, mm.LOCK_LOSS)
    events = await tracked.read(CH_EVENT)
    nco = await tracked.read(CH_NCO_CURRENT)
    if lost != 1 or not events & tm.EVENT_LOCK_LOST:
        tracked.faults.append(f"LOCK_LOSS {lost}, EVENT {events:#x} after the step")
    if before is not None and nco != before.nco:
        tracked.faults.append(f"NCO_CURRENT moved from the loop output {before.nco:#x} to {nco:#x} at the loss of lock")
    await env.write(channel_base(0) + CH_EVENT, 0x7F)

    if await tracked.acquire("acquisition after the loss") is None:
        await finish(env, tracked)
        return
    await lock_up(env, tracked, 6, offset + 0.8, pattern, "after the step")
    counts = [await counter(env, 0, k) for k in (mm.ACQ_SUCCESS, mm.LOCK_LOSS, mm.STALE_EPOCH)]
    if counts != [2, 1, 0]:
        tracked.faults.append(f"ACQ_SUCCESS, LOCK_LOSS, STALE_EPOCH = {counts}, expected [2, 1, 0]")
    await finish(env, tracked)


@cocotb.test(**watchdog(300_000))
async def commit_between_queue_and_estimate(dut):
    """A locked channel gets a gain change committed after tracking symbol A has started and
    before the back-to-back tracking symbol B. The commit applies at B, so A's estimate has the
    old generation: STALE_GENERATION counts 1, RESULT 2 does not change for it, and the channel
    stays locked."""
    env = TopEnv(dut, seed=84)
    rng = np.random.default_rng(84)
    await env.start()
    plan = default_plan(rng)
    tracked = TrackedChannel(env, 0, plan, rng)
    await tracked.start()
    pattern = (mm.TYPE_TRACKING, mm.TYPE_DATA, mm.TYPE_DATA)
    offset = -1.7
    tracked.set_offset(offset)
    if await tracked.acquire("acquisition") is None:
        await finish(env, tracked)
        return
    await lock_up(env, tracked, 5, offset, pattern, "before the commit")

    changed = TrackingPlan(**{**plan.__dict__, "kp": 0x1800})
    setup = changed.setup()
    await write_shadow(env, 0, setup)
    first = tracked.send(mm.TYPE_TRACKING)
    second = tracked.send(mm.TYPE_TRACKING)
    for _ in range(2):
        tracked.send(mm.TYPE_DATA)
    await wait_until(env, lambda: first.start_cycle is not None, 20000, 4)
    status = await commit_now(env, 0)
    env.model.commit(0, setup.config(), cycle_now())
    if status & 0x1C or not status & 1:
        tracked.faults.append(f"commit STATUS {status:#x}, expected accepted and pending")
    if second.start_cycle is not None:
        tracked.faults.append("testbench: symbol B started before the commit was accepted")
    await env.wait_records(0, len(tracked.symbols), 40000)
    await ClockCycles(dut.clk, 3000)
    records = tracked.tracking_records()
    record_a = next(r for r in records if r.symbol == len(tracked.symbols) - 4)
    record_b = next(r for r in records if r.symbol == len(tracked.symbols) - 3)
    at_a = tracked.poller.last_before(record_a.last_cycle)
    at_b = tracked.poller.last_before(record_b.last_cycle)
    if at_a is None or at_b is None or at_a.result2 != at_b.result2:
        tracked.faults.append("RESULT 2 changed between records A and B, so A's estimate was used")
    await lock_up(env, tracked, 4, offset, pattern, "after the commit")
    counts = [await counter(env, 0, k) for k in (mm.STALE_GENERATION, mm.STALE_EPOCH, mm.LOCK_LOSS)]
    if counts != [1, 0, 0]:
        tracked.faults.append(f"STALE_GENERATION, STALE_EPOCH, LOCK_LOSS = {counts}, expected [1, 0, 0]")
    await finish(env, tracked)


@cocotb.test(**watchdog(300_000))
async def floor_and_empty_estimates(dut):
    """Two locked 256-point channels. On channel 0 (FLOOR 0) an all-zero tracking symbol gives
    W = 0, which is dropped without a count: STATE, RESULT 2 and the NCO stay. On channel 1
    (FLOOR 0x4000) a tracking symbol with pilots 26 dB under its data puts every A_i below
    16 x FLOOR. That loses lock, and the loop output F replaces a host NCO_FREQUENCY word that
    was written while the symbol was on its way out."""
    env = TopEnv(dut, seed=85)
    rng = np.random.default_rng(85)
    await env.start()
    pattern = (mm.TYPE_TRACKING, mm.TYPE_DATA, mm.TYPE_DATA)
    plans = [default_plan(rng), default_plan(rng)]
    plans[1].floor = 0x4000
    channels = [TrackedChannel(env, channel, plan, rng) for channel, plan in enumerate(plans)]
    offsets = [2.3, -1.7]
    for tracked, offset in zip(channels, offsets):
        await tracked.start()
        tracked.set_offset(offset)
        if await tracked.acquire(f"channel {tracked.channel} acquisition") is None:
            await finish(env, tracked, [f for other in channels for f in other.faults if other is not tracked])
            return
        await lock_up(env, tracked, 5, offset, pattern, f"channel {tracked.channel} before the test symbol")
    empty, weak = channels
    faults = []

    # All-zero tracking symbol, so every weight is zero
    before = [await empty.read(0x2C), await empty.read(CH_RESULT + 8), await empty.read(CH_NCO_CURRENT)]
    full = np.zeros(plans[0].points + plans[0].prefix, dtype=complex)
    empty.stream.phase = (empty.stream.phase + empty.stream.offset * len(full) / tm.WORD) % 1.0
    zero = send_full(env, empty.channel, full, mm.TYPE_TRACKING, plans[0].prefix)
    zero.offset = empty.stream.offset
    empty.symbols.append(zero)
    for _ in range(2):
        empty.send(mm.TYPE_DATA)
    if not await env.wait_records(empty.channel, len(empty.symbols), 30000):
        faults.append("channel 0: records missing after the zero symbol")
    await ClockCycles(dut.clk, 1500)
    record = next((r for r in empty.tracking_records() if r.symbol == len(empty.symbols) - 3), None)
    if record is None or np.any(record.bins != 0):
        faults.append("channel 0: the zero tracking symbol did not give an all-zero record")
    else:
        loop = tm.TrackingLoop(plans[0].loop_settings(), before[2])
        silent = [0.0] * len(plans[0].track_pilots)
        if loop.take(silent, silent, silent, plans[0].order, before[2]) is not None:
            faults.append("testbench: the model does not drop the zero record's estimate")
    after = [await empty.read(0x2C), await empty.read(CH_RESULT + 8), await empty.read(CH_NCO_CURRENT)]
    if state_of(after[0]) != tm.STATE_LOCKED or after[1:] != before[1:]:
        faults.append(
            f"channel 0 after the W = 0 estimate: STATE {state_of(after[0])}, RESULT 2 {before[1]:#x} to {after[1]:#x}, "
            f"NCO {before[2]:#x} to {after[2]:#x}, expected locked and both unchanged"
        )
    counts = [await counter(env, empty.channel, k) for k in (mm.LOCK_LOSS, mm.STALE_EPOCH, mm.STALE_GENERATION)]
    if counts != [0, 0, 0]:
        faults.append(f"channel 0: LOCK_LOSS, STALE_EPOCH, STALE_GENERATION = {counts} after the W = 0 estimate")
    if await empty.read(CH_EVENT) & tm.EVENT_LOCK_LOST:
        faults.append("channel 0: LOCK_LOST set by a W = 0 estimate")

    # Weak pilots, with a host word pending while the record is on its way out
    loop_output = await weak.read(CH_NCO_CURRENT)
    host_word = (loop_output + 0x01230000) % tm.WORD
    full = weak.stream.symbol(tracking_spectrum(rng, plans[1].points, plans[1].track_pilots, boost=0.05))
    faint = send_full(env, weak.channel, full, mm.TYPE_TRACKING, plans[1].prefix)
    faint.offset = weak.stream.offset
    weak.symbols.append(faint)
    await wait_until(env, lambda: faint.last_cycle is not None, 20000, 1)
    await ClockCycles(dut.clk, 60)
    written = cycle_now()
    await env.write(channel_base(weak.channel) + CH_NCO_FREQUENCY, host_word)
    if await weak.read(CH_NCO_CURRENT) != loop_output:
        faults.append("testbench: the weak symbol's job had not started at the host NCO write")
    status = await wait_state(env, weak.channel, (tm.STATE_ACQUIRING,), 20000, 32)
    if status is None:
        faults.append("channel 1: no loss of lock on pilots under the floor")
    record = next((r for r in weak.tracking_records() if r.symbol == len(weak.symbols) - 1), None)
    if record is None:
        faults.append("channel 1: weak tracking record missing")
    else:
        if record.first_cycle <= written:
            faults.append(f"testbench: the weak record left {record.first_cycle - faint.last_cycle} cycles after its last beat, before the host NCO write")
        estimate = tm.tracking_estimate(record.bins, plans[1].track_pilots, plans[1].order)
        loop = tm.TrackingLoop(plans[1].loop_settings(), loop_output)
        floor = 16 * plans[1].floor
        step = None if estimate is None else loop.take(
            estimate.peaks, estimate.uppers, estimate.lowers, plans[1].order, loop_output
        )
        if step is None or not step.lost_now or estimate.neighbour_above or step.output != loop_output:
            faults.append(f"testbench: the weak record does not lose lock on the floor {floor} in the model")
        else:
            env.log.info(f"channel 1: weak pilot magnitudes {[round(a) for a in estimate.peaks]}, floor {floor}")
    lost = await counter(env, weak.channel, mm.LOCK_LOSS)
    events = await weak.read(CH_EVENT)
    if lost != 1 or not events & tm.EVENT_LOCK_LOST:
        faults.append(f"channel 1: LOCK_LOSS {lost}, EVENT {events:#x} after the weak pilots")

    # The next job takes F, never the host word
    weak.send(mm.TYPE_DATA)
    await env.wait_records(weak.channel, len(weak.symbols), 20000)
    nco = await weak.read(CH_NCO_CURRENT)
    if nco != loop_output:
        faults.append(f"channel 1: NCO_CURRENT {nco:#x} after the loss, expected the loop output {loop_output:#x} (host word {host_word:#x})")
    for tracked in channels:
        tracked.poller.stop()
    await finish(env, weak, empty.faults + faults)


async def commit_between(env, tracked, setup, label):
    """Send tracking symbols A and B back to back with data behind them, and commit setup after
    A's start mark, so it applies at B's. Returns the STATUS of the commit."""
    await write_shadow(env, tracked.channel, setup)
    first = tracked.send(mm.TYPE_TRACKING)
    second = tracked.send(mm.TYPE_TRACKING)
    for _ in range(2):
        tracked.send(mm.TYPE_DATA)
    await wait_until(env, lambda: first.start_cycle is not None, 20000, 4)
    status = await commit_now(env, tracked.channel)
    env.model.commit(tracked.channel, setup.config(), cycle_now())
    if status & 0x1C or not status & 1:
        tracked.faults.append(f"{label}: commit STATUS {status:#x}, expected accepted and pending")
    if second.start_cycle is not None:
        tracked.faults.append(f"testbench: {label} symbol B started before the commit was accepted")
    if not await env.wait_records(tracked.channel, len(tracked.symbols), 40000):
        tracked.faults.append(f"{label}: records missing")
    await ClockCycles(env.dut.clk, 2000)
    return status


@cocotb.test(**watchdog(250_000))
async def capture_follows_mode_at_first_beat(dut):
    """The capture takes a record only if its channel is in automatic mode as its first beat
    leaves. A locked channel is switched to MODE 0 at tracking symbol B while A's record is still
    to leave, so A is not captured and STALE_GENERATION stays 0. Back in MODE 1 at symbol D,
    C's record (host-tuned at its start mark) is captured and dropped on its generation, so
    STALE_GENERATION counts exactly 1 and the channel is acquiring."""
    env = TopEnv(dut, seed=86)
    rng = np.random.default_rng(86)
    await env.start()
    plan = default_plan(rng)
    tracked = TrackedChannel(env, 0, plan, rng)
    await tracked.start()
    offset = 1.4
    tracked.set_offset(offset)
    if await tracked.acquire("acquisition") is None:
        await finish(env, tracked)
        return
    await lock_up(env, tracked, 4, offset, (mm.TYPE_TRACKING, mm.TYPE_DATA, mm.TYPE_DATA), "before the mode changes")

    host_tuned = plan.setup()
    host_tuned.mode = 0
    result_before = await tracked.read(CH_RESULT + 8)
    await commit_between(env, tracked, host_tuned, "MODE 0")
    status = await tracked.read(0x2C)
    active = await tracked.read(0x40)
    counts = [await counter(env, 0, k) for k in (mm.STALE_GENERATION, mm.STALE_EPOCH, mm.LOCK_LOSS)]
    result_after = await tracked.read(CH_RESULT + 8)
    if state_of(status) != tm.STATE_HOST or active & 2:
        tracked.faults.append(f"MODE 0: STATE {state_of(status)}, ACTIVE_CONFIG {active:#x}, expected host-tuned")
    if counts != [0, 0, 0] or result_after != result_before:
        tracked.faults.append(
            f"MODE 0: STALE_GENERATION, STALE_EPOCH, LOCK_LOSS = {counts}, RESULT 2 {result_before:#x} to "
            f"{result_after:#x}; record A was captured although its channel was host-tuned as it left"
        )

    await commit_between(env, tracked, plan.setup(), "MODE 1")
    status = await tracked.read(0x2C)
    counts = [await counter(env, 0, k) for k in (mm.STALE_GENERATION, mm.STALE_EPOCH, mm.LOCK_LOSS)]
    if state_of(status) != tm.STATE_ACQUIRING:
        tracked.faults.append(f"MODE 1: STATE {state_of(status)}, expected acquiring (1)")
    if counts != [1, 0, 0]:
        tracked.faults.append(f"MODE 1: STALE_GENERATION, STALE_EPOCH, LOCK_LOSS = {counts}, expected [1, 0, 0]")
    await finish(env, tracked)
