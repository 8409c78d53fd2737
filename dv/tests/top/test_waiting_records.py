"""Tracking records of a locked channel that wait while the host applies many commits."""

from dataclasses import replace

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from env import (
    CH_CONFIG,
    CH_EVENT,
    CH_NCO_CURRENT,
    CH_RESULT,
    CH_STATUS,
    CH_TRACK_GAINS,
    SQNR_LIMIT_DB,
    STATUS_DRAINING,
    STATUS_PENDING,
    Beat,
    ChannelSetup,
    StreamSymbol,
    channel_base,
    cycle_now,
    data_symbol,
    status_reason,
    watchdog,
)
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from test_estimate_order import EPS_TOLERANCE, aligned_sqnr, snapshot, start_channel
from test_tracking import IMPLEMENTATION_ALLOWANCE
from tracking_env import commit_now, config_word, state_of, to_edge, wait_state, wait_until

NEIGHBOUR = 1
NEIGHBOUR_RATE = 8192
ALTERNATE_KP = 0x1800
DECISION_MARGIN = 300
ACQUIRED_OFFSET = 1.3

# Offset of each waiting tracking record against the acquired one, in spacings, so that every
# estimate that is used moves RESULT 2 and the loop
RECORD_STEPS = (0.1, -0.1, 0.1, -0.1, 0.05)
LAST_APPLY = 16


class NeighbourFeed:
    """Host-tuned data symbols on another channel for the whole test, checked exactly."""

    def __init__(self, env, latency):
        self.env = env
        self.latency = latency
        self.running = False

    async def start(self):
        env = self.env
        await env.configure(NEIGHBOUR, ChannelSetup(size=0, order=2, rate=NEIGHBOUR_RATE))
        env.scoreboard.set_mode(NEIGHBOUR, "exact", latency=self.latency)
        await env.load_credit(NEIGHBOUR, 4)
        await env.set_frequency(NEIGHBOUR, int(env.rng.integers(1, 2**32)))
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            if env.source.pending(NEIGHBOUR) < 128:
                env.source.send_symbol(NEIGHBOUR, data_symbol(env.rng, 256))
            await ClockCycles(env.dut.clk, 256)

    def stop(self):
        self.running = False


def send_mark(env, tracked):
    """One start-mark beat of a tracking symbol, cut short by the next start mark. It applies a
    pending commit and takes no ring space. The stimulus phase moves on by its two samples."""
    stream = tracked.stream
    stream.phase = (stream.phase + stream.offset * 2 / tm.WORD) % 1.0
    mark = StreamSymbol(tracked.channel, mm.TYPE_TRACKING, np.zeros(2, dtype=complex), tracked.plan.prefix)
    env.source._enqueue(tracked.channel, [Beat(0, 1 | (mm.TYPE_TRACKING << 1), mark)])
    return mark


async def apply_at_mark(env, tracked, write, config, state, faults, label, carrier=None):
    """Commit through write(), then apply it at a cut tracking mark, or at the start mark of the
    symbol that carrier() sends; STATUS.PENDING must be set after the check and clear after the
    mark. Returns the symbol of the mark, or None."""
    base = channel_base(tracked.channel)
    await write()
    status = await commit_now(env, tracked.channel)
    env.model.commit(tracked.channel, config, cycle_now())
    if status_reason(status) or not status & STATUS_PENDING:
        faults.append(f"{label}: commit STATUS {status:#x}, expected accepted and pending")
        return None
    mark = send_mark(env, tracked) if carrier is None else carrier()
    if not await wait_until(env, lambda: mark.start_cycle is not None, 4000, 2):
        faults.append(f"{label}: testbench, the mark was not sent")
        return None
    await ClockCycles(env.dut.clk, 8)
    status = await env.read(base + CH_STATUS)
    if status & STATUS_PENDING:
        faults.append(f"{label}: STATUS {status:#x} still pending after the tracking mark")
        return None
    state.apply(True, config.mode)
    return mark


def return_credit(env, channel):
    env.equalizer.held[channel] += 1
    env.credits.send(channel, 1)


async def locked_start(dut, seed, latency):
    """Channel 0 acquires and locks, the neighbour runs, and a data symbol leaves the loop
    output F in use. Returns the pieces and the loop state, or faults."""
    env, tracked, trials = await start_channel(dut, seed)
    neighbour = NeighbourFeed(env, latency)
    await neighbour.start()
    tracked.set_offset(ACQUIRED_OFFSET)
    faults = []
    if not await trials.acquire("acquisition"):
        return env, tracked, trials, neighbour, None, faults
    await trials.settle("lock")
    tracked.send(mm.TYPE_DATA)
    await trials.idle("data symbol before the wait")
    before = await snapshot(env, 0)
    frequency = await env.read(channel_base(0) + CH_NCO_CURRENT)
    if before.state != tm.STATE_LOCKED:
        faults.append(f"testbench: STATE {before.state} before the wait, expected locked")

    # Loop integral after the last update, from RESULT 2 (eps x 16 at N = 256)
    last_eps = tm.wrap_signed(before.result2) >> 4
    integral = (frequency - (tracked.plan.kp * last_eps >> 16)) % tm.WORD
    loop = {"before": before, "frequency": frequency, "integral": integral}
    await env.write(channel_base(0) + CH_EVENT, 0x7F)
    return env, tracked, trials, neighbour, loop, faults


def stale_faults(label, before, after, state):
    faults = []
    seen = (
        after.stale_generation - before.stale_generation,
        after.stale_epoch - before.stale_epoch,
        after.lock_loss - before.lock_loss,
    )
    if seen != (1, 0, 0):
        faults.append(f"{label}: STALE_GENERATION, STALE_EPOCH, LOCK_LOSS rose by {seen}, expected (1, 0, 0)")
    if after.result2 != before.result2:
        faults.append(f"{label}: RESULT 2 moved from {before.result2:#x} to {after.result2:#x}")
    if after.state != state:
        faults.append(f"{label}: STATE {after.state}, expected {state}")
    if after.events & (tm.EVENT_LOCKED | tm.EVENT_LOCK_LOST):
        faults.append(f"{label}: EVENT {after.events:#x} has LOCKED or LOCK_LOST")
    return faults


async def close(env, tracked, neighbour, faults):
    neighbour.stop()
    if not await env.drain(timeout_cycles=60000, channels=[NEIGHBOUR]):
        faults.append("neighbour records missing at the end")
    env.equalizer.release(0)
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        faults.append(str(error))
    faults = list(tracked.faults) + faults
    for text in faults[:40]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(600_000))
async def records_wait_across_applies(dut):
    """A locked 256-point channel holds no credit while its tracking records R0 to R4 and a
    data symbol arrive. Sixteen gain commits apply at cut tracking marks meanwhile: three
    before R1, one before R2, four before R3 and eight up to R4, the last at R4's own start
    mark. So R0 to R3 see 16, 13, 12 and 8 applies after their start marks, and R4 is the
    first symbol of the last configuration. The offset moves by a tenth of a
    spacing or less at each record, so every estimate that is used shows. Credits then come
    back one at a time, each after the previous record's decision. R0 to R3 must each count
    STALE_GENERATION and leave RESULT 2, STATE and the NCO word alone. R4 updates the loop as
    the model does, and the data symbol takes its output. A host-tuned neighbour keeps its
    records exact and within 2T + 5 us throughout."""
    env, tracked, trials, neighbour, loop, faults = await locked_start(dut, 91, latency=True)
    if loop is None:
        await close(env, tracked, neighbour, faults)
        return
    plan = tracked.plan
    base = channel_base(0)
    frequency = loop["frequency"]
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)

    # No credit from here on, so every record waits in the ring
    await env.load_credit(0, 0)
    env.equalizer.withhold(0)
    records_before = len(env.scoreboard.records[0])

    # Waiting records with applies between them
    gains = [plan.kp, ALTERNATE_KP]
    applies = 0
    waiting = []
    started = []
    def send_record():
        tracked.set_offset(ACQUIRED_OFFSET + RECORD_STEPS[len(waiting)])
        return tracked.send(mm.TYPE_TRACKING)

    for group in (0, 3, 1, 4, 8):
        carried = None
        for _ in range(group):
            applies += 1
            kp = gains[applies % 2]
            gain_word = kp | (plan.ki << 16)
            setup = replace(plan, kp=kp).setup()

            async def write_gains(word=gain_word):
                await env.write(base + CH_TRACK_GAINS, word)

            # R4's own start mark applies the last commit, so R4 is processed with it
            carrier = send_record if applies == LAST_APPLY else None
            mark = await apply_at_mark(env, tracked, write_gains, setup.config(), state, faults, f"apply {applies}", carrier)
            if mark is None:
                await close(env, tracked, neighbour, faults)
                return
            if carrier is not None:
                carried = mark
        waiting.append(carried if carried is not None else send_record())
        started.append(state.generation)
        await wait_until(env, lambda: waiting[-1].last_cycle is not None, 20000, 8)
    data = tracked.send(mm.TYPE_DATA)
    await wait_until(env, lambda: data.last_cycle is not None, 20000, 8)
    await ClockCycles(dut.clk, 2000)
    if len(env.scoreboard.records[0]) != records_before:
        faults.append("testbench: a record left without a credit")
    env.log.info(f"{applies} applies; generations at the start marks {started}, now {state.generation}")

    # Release one record per credit, each after the decision of the one before
    settings = tm.LoopSettings(plan.points, plan.kp, plan.ki, plan.small, plan.large, plan.lock_count, plan.loss_count)
    output = frequency
    for index, symbol in enumerate(waiting + [data]):
        label = f"record {'R' + str(index) if symbol is not data else 'D'}"
        before = await snapshot(env, 0)
        return_credit(env, 0)
        if not await env.wait_records(0, records_before + index + 1, 20000):
            faults.append(f"{label} did not leave after its credit")
            break
        record = env.scoreboard.records[0][records_before + index]
        await to_edge(dut, record.last_cycle + DECISION_MARGIN)
        after = await snapshot(env, 0)
        used = await env.read(base + CH_NCO_CURRENT)

        # Each job takes the word that the decisions before it left
        if used != output:
            faults.append(f"{label}: NCO_CURRENT {used:#010x}, expected {output:#010x}")
        useful = np.asarray(symbol.samples[plan.prefix:], dtype=complex)
        sqnr = aligned_sqnr(record, useful, output, plan.prefix, plan.order)
        if sqnr < SQNR_LIMIT_DB:
            faults.append(f"{label}: bins at {sqnr:.1f} dB against the expected NCO word {output:#010x}")
        if symbol is data:
            break

        verdict = state.estimate_verdict(started[index], state.epoch)
        env.log.info(f"{label}: {state.generation - started[index]} applies after its start mark, model verdict {verdict}")
        if verdict == "stale_generation":
            faults += stale_faults(label, before, after, tm.STATE_LOCKED)
            continue
        if verdict != "use":
            faults.append(f"testbench: the model gives {verdict} for {label}")
            continue

        # The update, against the model's loop on the record's own bins
        estimate = tm.tracking_estimate(record.bins, plan.track_pilots, plan.order)
        model_loop = tm.TrackingLoop(settings, frequency)
        model_loop.integral = loop["integral"]
        model_loop.state = tm.STATE_LOCKED
        step = model_loop.take(estimate.peaks, estimate.uppers, estimate.lowers, plan.order, frequency)
        if step is None or step.lost_now:
            faults.append(f"testbench: the model does not update the loop on {label}")
            continue
        seen_eps = tm.wrap_signed(after.result2) >> 4
        if abs(seen_eps - step.eps) > EPS_TOLERANCE * tracked.spacing:
            faults.append(
                f"{label}: RESULT 2 {tm.result2_eps(after.result2, plan.points) / tracked.spacing:+.5f} spacings, "
                f"model {step.eps / tracked.spacing:+.5f}"
            )
        counts = (after.stale_generation - before.stale_generation, after.stale_epoch - before.stale_epoch,
                  after.lock_loss - before.lock_loss)
        if counts != (0, 0, 0) or after.state != step.state:
            faults.append(f"{label}: stale and loss counts rose by {counts}, STATE {after.state}, expected none and {step.state}")
        new_integral = (loop["integral"] + (plan.ki * seen_eps >> 16)) % tm.WORD
        output = (new_integral + (plan.kp * seen_eps >> 16)) % tm.WORD

    counts = [await env.counter(0, k) for k in (mm.STALE_GENERATION, mm.STALE_EPOCH, mm.LOCK_LOSS)]
    env.log.info(f"STALE_GENERATION, STALE_EPOCH, LOCK_LOSS at the end: {counts}")
    await close(env, tracked, neighbour, faults)


@cocotb.test(**watchdog(600_000))
async def record_waits_across_mode_changes(dut):
    """A locked 256-point channel's tracking record R0 is started and then held in the output
    with m_axis_tready low, while 16 commits toggle MODE at cut tracking marks, so its epoch is
    raised 16 times and its generation 16 times. The last commit leaves MODE = 1, so the
    channel is acquiring when R0 leaves and is captured. R0 must count STALE_GENERATION alone,
    RESULT 2 must stay, and the next job must keep the NCO word F. A new pilot then acquires.
    The neighbour's records are checked exactly."""
    await mode_changes(dut, 92, write_back=False)


@cocotb.test(**watchdog(600_000))
async def record_waits_across_mode_changes_and_write_back(dut):
    """As record_waits_across_mode_changes, and with the output still held an acquisition
    pilot is written back, which raises the epoch a 17th time and sets the channel tracking.
    R0 is then decided in the tracking state and must still count STALE_GENERATION alone,
    and the next job must take the write-back's word f_p + F."""
    await mode_changes(dut, 93, write_back=True)


async def mode_changes(dut, seed, write_back):
    env, tracked, trials, neighbour, loop, faults = await locked_start(dut, seed, latency=False)
    if loop is None:
        await close(env, tracked, neighbour, faults)
        return
    plan = tracked.plan
    base = channel_base(0)
    frequency = loop["frequency"]
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)
    before = loop["before"]
    records_before = len(env.scoreboard.records[0])

    # R0 is started (its job takes the current epoch) and then held in the output
    env.monitor.ready_probability = 0.0
    dut.m_axis_tready.value = 0
    symbol = tracked.send(mm.TYPE_TRACKING)
    await wait_until(env, lambda: symbol.last_cycle is not None, 20000, 8)
    await ClockCycles(dut.clk, 2000)
    if not int(dut.m_axis_tvalid.value):
        faults.append("testbench: no record waits at m_axis")
    started = (state.generation, state.epoch)

    for toggle in range(16):
        mode = toggle % 2
        setup = plan.setup()
        setup.mode = mode
        word = config_word(setup)

        async def write_config(value=word):
            await env.write(base + CH_CONFIG, value)

        mark = await apply_at_mark(env, tracked, write_config, setup.config(), state, faults, f"MODE {mode} ({toggle + 1})")
        if mark is None:
            break

    # A write-back while the output is still held
    expected_word = frequency
    final_state = tm.STATE_ACQUIRING
    if write_back:
        pilot = tracked.send(mm.TYPE_ACQUISITION)
        status = await wait_state(env, 0, (tm.STATE_TRACKING,), 40000, 32)
        if status is None:
            faults.append("no write-back with the output held")
        else:
            state.write_back()
            final_state = tm.STATE_TRACKING
            added = await env.read(base + CH_RESULT)
            model = tm.acquire(
                pilot.samples[plan.prefix:], plan.points, plan.order, plan.acq_pilots, plan.acq_range,
                plan.detect, plan.split, frequency=frequency, prefix=plan.prefix,
            )
            error = tm.wrap_signed(added - model.word) / tracked.spacing
            if model.outcome != "fine" or abs(error) > IMPLEMENTATION_ALLOWANCE:
                faults.append(f"write-back F {added:#010x}, model {model.outcome} {model.word:#010x}")
            expected_word = (frequency + added) % tm.WORD
    env.log.info(f"R0 started at generation and epoch {started}, now {(state.generation, state.epoch)}")
    if len(env.scoreboard.records[0]) != records_before:
        faults.append("testbench: R0 left while the output was held")

    # Release the output, and R0 is decided against every raise
    env.monitor.ready_probability = 1.0
    dut.m_axis_tready.value = 1
    if not await env.wait_records(0, records_before + 1, 20000):
        faults.append("R0 did not leave")
        await close(env, tracked, neighbour, faults)
        return
    record = env.scoreboard.records[0][records_before]
    await to_edge(dut, record.last_cycle + DECISION_MARGIN)
    after = await snapshot(env, 0)
    verdict = state.estimate_verdict(*started)
    env.log.info(f"R0: model verdict {verdict}")
    if verdict != "stale_generation":
        faults.append(f"testbench: the model gives {verdict} for R0")
    faults += stale_faults("R0", before, after, final_state)

    # The next job takes the word from before R0's decision
    tracked.send(mm.TYPE_DATA)
    await trials.idle("data symbol after R0")
    used = await env.read(base + CH_NCO_CURRENT)
    if used != expected_word:
        faults.append(f"NCO_CURRENT {used:#010x} after R0, expected {expected_word:#010x}")
    if not write_back:
        if not await trials.acquire("acquisition after the mode changes"):
            faults.append("no acquisition after the mode changes")
        status = await env.read(base + CH_STATUS)
        if state_of(status) not in (tm.STATE_TRACKING, tm.STATE_LOCKED):
            faults.append(f"STATE {state_of(status)} after the acquisition")
    await close(env, tracked, neighbour, faults)


@cocotb.test(**watchdog(600_000))
async def record_waits_across_disable_and_enable(dut):
    """A locked 256-point channel's tracking record R0 is started and then held in the output,
    while the channel is disabled and enabled again in automatic mode eight times (16 applies
    at once, each enable only after STATUS.DRAINING has cleared). R0 leaves after the last
    enable with its old symbol number, is captured, and must count STALE_GENERATION alone with
    RESULT 2 unchanged and the channel acquiring. A pilot then acquires."""
    env, tracked, trials, neighbour, loop, faults = await locked_start(dut, 94, latency=False)
    if loop is None:
        await close(env, tracked, neighbour, faults)
        return
    base = channel_base(0)
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)
    before = loop["before"]
    records_before = len(env.scoreboard.records[0])
    number = env.scoreboard.next_symbol[0]

    # R0 is started and then held in the output
    env.monitor.ready_probability = 0.0
    dut.m_axis_tready.value = 0
    symbol = tracked.send(mm.TYPE_TRACKING)
    await wait_until(env, lambda: symbol.last_cycle is not None, 20000, 8)
    await ClockCycles(dut.clk, 2000)
    if not int(dut.m_axis_tvalid.value):
        faults.append("testbench: no record waits at m_axis")
    started = (state.generation, state.epoch)

    # The ring drains once R0 has been read, which does not wait for the output
    for cycle in range(8):
        await env.configure(0, ChannelSetup(enable=False), pace=False)
        state.apply(False, 0)
        drained = False
        for _ in range(200):
            if not (await env.read(base + CH_STATUS)) & STATUS_DRAINING:
                drained = True
                break
            await ClockCycles(dut.clk, 32)
        if not drained:
            faults.append(f"disable {cycle + 1}: STATUS.DRAINING still set with R0 read and held in the output")
            break
        await env.configure(0, tracked.plan.setup())
        state.apply(True, 1)
    env.log.info(f"R0 started at generation and epoch {started}, now {(state.generation, state.epoch)}")

    # R0 keeps the symbol number of the enable it was accepted in
    env.scoreboard.next_symbol[0] = number
    env.monitor.ready_probability = 1.0
    dut.m_axis_tready.value = 1
    if not await env.wait_records(0, records_before + 1, 20000):
        faults.append("R0 did not leave")
        await close(env, tracked, neighbour, faults)
        return
    env.scoreboard.next_symbol[0] = 0
    record = env.scoreboard.records[0][records_before]
    await to_edge(dut, record.last_cycle + DECISION_MARGIN)
    after = await snapshot(env, 0)
    verdict = state.estimate_verdict(*started)
    if verdict != "stale_generation":
        faults.append(f"testbench: the model gives {verdict} for R0")
    faults += stale_faults("R0", before, after, tm.STATE_ACQUIRING)

    if not await trials.acquire("acquisition after the enables"):
        faults.append("no acquisition after the enables")
    await close(env, tracked, neighbour, faults)
