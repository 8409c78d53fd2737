"""Scheduling fairness, credit resynchronisation, buffer reservation and same-cycle commits."""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env import (
    CH_CREDIT,
    CH_STATUS,
    REG_FREE_GRANULES,
    REG_TOTAL_RATE,
    ChannelSetup,
    TopEnv,
    channel_base,
    cycle_now,
    data_symbol,
    to_samples,
    watchdog,
)
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from tracking_env import (
    CH_CREDIT_ADD,
    FULL_RATE,
    IRQ_AFTER_ACCEPTANCE,
    REG_IRQ_ENABLE,
    REG_RESERVE_TIMEOUT,
    BusWatch,
    JitterPacer,
    NullEqualizer,
    OffsetStream,
    PairEqualizer,
    commit_mark_sweep,
    counter,
    drive_symbol,
    latency_limit,
    pilot_spectrum,
    pulse_credit,
    read_credit,
    send_full,
    spaced_positions,
    state_of,
    to_edge,
    wait_state,
    wait_until,
    write_shadow,
)


def report(dut, faults):
    for text in faults[:40]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def check_latency(symbols, records, points, prefix, rate, label):
    """Record i belongs to symbol i; each must leave within 2P + 5 us of its last sample."""
    faults = []
    limit = latency_limit(points, prefix, rate)
    worst = 0
    for symbol, record in zip(symbols, records):
        latency = record.last_cycle - symbol.last_cycle
        worst = max(worst, latency)
        if latency > limit:
            faults.append(f"{label} record {record.symbol}: {latency} cycles after its last sample, bound {limit:.0f}")
    return faults, worst, limit


@cocotb.test(**watchdog(400_000))
async def early_marks_beside_overdrive_and_withhold(dut):
    """Two conforming 256-point channels at 122.88 Msps whose start marks come up to four beats
    early keep 2P + 5 us on every record, beside an overdriving channel, a 2,048-point channel
    and a 2,048-point channel whose credits stall past E and then come back three at once."""
    env = TopEnv(dut, seed=71)
    rng = np.random.default_rng(71)
    await env.start()
    early_a, early_b, overdrive, stalled, large = 0, 4, 1, 2, 3
    small_symbols = 64
    layout = {
        early_a: ChannelSetup(size=0, order=1, prefix=0, rate=FULL_RATE),
        early_b: ChannelSetup(size=0, order=2, prefix=16, rate=FULL_RATE),
        overdrive: ChannelSetup(size=1, order=0, rate=4096),
        stalled: ChannelSetup(size=3, order=1, rate=FULL_RATE),
        large: ChannelSetup(size=3, order=3, prefix=64, rate=8192),
    }
    for channel, setup in layout.items():
        await env.configure(channel, setup, pace=channel != overdrive)
    env.source.set_rate(overdrive, 4096 / 65536, overdrive=True)
    for channel in (early_a, early_b, large):
        env.scoreboard.set_mode(channel, "exact")
        await env.load_credit(channel, 6)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    for channel in (overdrive, stalled):
        env.scoreboard.set_mode(channel, "subsequence")
    await env.load_credit(overdrive, 6)
    await env.set_frequency(overdrive, 0)
    await env.set_frequency(stalled, 0)
    env.equalizer.withhold(stalled)
    await env.load_credit(stalled, 2)

    # Start marks up to four beats early, never two symbols in a row on the same grid slot
    jitter = random.Random(71)
    for channel, setup in ((early_a, layout[early_a]), (early_b, layout[early_b])):
        beats = (256 + setup.prefix) // 2
        JitterPacer(env.source, channel, beats, [0] + [jitter.randint(0, 4) for _ in range(small_symbols)])

    sent = {early_a: [], early_b: [], large: []}
    for channel in (early_a, early_b):
        for _ in range(small_symbols):
            samples = data_symbol(rng, 256, peak=int(rng.integers(3000, 30000)))
            sent[channel].append(env.source.send_symbol(channel, samples, mm.TYPE_DATA, layout[channel].prefix))
    for _ in range(4):
        sent[large].append(env.source.send_symbol(large, data_symbol(rng, 2048), mm.TYPE_DATA, 64))
    stalled_symbols = [env.source.send_symbol(stalled, data_symbol(rng, 2048)) for _ in range(8)]
    for _ in range(60):
        env.source.send_symbol(overdrive, data_symbol(rng, 512))

    faults = []

    # The stall: credits stay at zero until the oldest waiting record is well past its E
    head = stalled_symbols[2]
    if not await wait_until(env, lambda: head.last_cycle is not None, 60000, 64):
        faults.append("testbench: the stalled channel's third symbol never finished")
    else:
        period = head.last_cycle - head.start_cycle
        await ClockCycles(dut.clk, max(1, head.last_cycle + mm.deadline_slack(period) + 2000 - cycle_now()))
        if await read_credit(env, stalled) != 0:
            faults.append("the stalled channel's credit count is not zero during the stall")

        # Three credits in the cycle after a small symbol's last beat
        target = next((s for s in sent[early_a] if s.last_cycle is None), None)
        if target is None:
            faults.append("testbench: no small symbol left to release against")
        else:
            while target.last_cycle is None:
                await RisingEdge(dut.clk)
            before = len(env.scoreboard.records[stalled])
            env.equalizer.held[stalled] += 3
            env.equalizer.owed[stalled] = max(0, env.equalizer.owed[stalled] - 3)
            env.credits.send(stalled, 3)
            release = cycle_now()
            ok = await wait_until(env, lambda: len(env.scoreboard.records[stalled]) >= before + 3, 3 * 8192 + 4506)
            if not ok:
                got = len(env.scoreboard.records[stalled]) - before
                faults.append(f"{got} records of the stalled channel within {3 * 8192 + 4506} cycles of three credits")
            dut._log.info(f"three credits returned at cycle {release}, {release - head.last_cycle} cycles after the backlog head")

    if not await env.drain(timeout_cycles=120000, channels=[early_a, early_b, large]):
        faults.append("conforming channels still miss records")
    await wait_until(env, lambda: env.source.pending() == 0, 100000, 256)
    env.equalizer.release(stalled)
    await ClockCycles(dut.clk, 30000)

    for channel in (early_a, early_b, large):
        setup = layout[channel]
        points = mm.size_points(setup.size)
        found, worst, limit = check_latency(
            sent[channel], env.scoreboard.records[channel], points, setup.prefix, setup.rate, f"channel {channel}"
        )
        faults += found
        dut._log.info(f"channel {channel}: {len(env.scoreboard.records[channel])} records, worst {worst} of {limit:.0f} cycles")
        if len(env.scoreboard.records[channel]) != len(sent[channel]):
            faults.append(f"channel {channel}: {len(env.scoreboard.records[channel])} records for {len(sent[channel])} symbols")
    for channel in (overdrive, stalled):
        dut._log.info(f"channel {channel}: {len(env.scoreboard.records[channel])} records of {len(env.model.channels[channel].sent)} framed")
    try:
        await env.finish()
    except AssertionError as error:
        faults.append(str(error))
    report(dut, faults)


@cocotb.test(**watchdog(60_000))
async def credit_add_same_cycle_as_transfer(dut):
    """A credit transfer swept across the cycle in which a CREDIT_ADD takes effect. From count
    10, amount -20 and a transfer of 250, a transfer before the write gives 235 (with an
    overflow count), one in the same cycle 240 and one after it 250, so the cycle shows."""
    env = TopEnv(dut, seed=72)
    env.equalizer = NullEqualizer()
    await env.start()
    watch = BusWatch(dut)
    watch.start()
    channel = 5
    address = channel_base(channel) + CH_CREDIT_ADD
    expected = tm.credit_add_orders(10, -20, 250)
    outcomes = []
    faults = []
    for offset in range(-4, 14):
        await env.write(channel_base(channel) + CH_CREDIT, 10)
        overflows = await counter(env, channel, mm.CREDIT_OVERFLOW)
        await ClockCycles(dut.clk, 4)
        base = cycle_now() + 6
        transfer_edge = base + offset
        pulse = cocotb.start_soon(pulse_credit(dut, transfer_edge, channel, 250))
        await to_edge(dut, base)
        write = cocotb.start_soon(env.write(address, -20 & 0x1FF))
        response = await write
        await pulse
        if response:
            faults.append(f"CREDIT_ADD write answered {response}, the register is not mapped")
            break
        await ClockCycles(dut.clk, 8)
        value = await read_credit(env, channel)
        overflowed = await counter(env, channel, mm.CREDIT_OVERFLOW) - overflows
        edge = watch.write_edge(address, base - 1)
        if edge is None:
            faults.append(f"testbench: no handshake seen for the CREDIT_ADD write of offset {offset}")
            continue
        label = next((name for name, count in expected.items() if count == value), None)
        outcomes.append((transfer_edge - edge, label, value, overflowed))
        if label is None:
            faults.append(f"transfer {transfer_edge - edge} cycles after the write handshake: count {value}, expected one of {expected}")
        if label == "before" and overflowed != 1:
            faults.append(f"transfer before the CREDIT_ADD overflowed the count but CREDIT_OVERFLOW rose by {overflowed}")
        if label == "after" and overflowed:
            faults.append(f"CREDIT_OVERFLOW rose by {overflowed} without an overflow")

    outcomes.sort()
    dut._log.info("offset to write handshake, outcome: " + ", ".join(f"{r}:{l}" for r, l, _, _ in outcomes))
    labels = [label for _, label, _, _ in outcomes]
    same = [r for r, label, _, _ in outcomes if label == "same"]
    if len(same) != 1:
        faults.append(f"the same-cycle sum appeared at offsets {same}, expected at exactly one")
    else:
        split = same[0]
        for r, label, value, _ in outcomes:
            want = "before" if r < split else "same" if r == split else "after"
            if label != want:
                faults.append(f"offset {r}: {label} ({value}), expected {want} with the write effective at offset {split}")
        if split < 0:
            faults.append(f"CREDIT_ADD took effect {-split} cycles before its handshake")
        overflow_same = [o for r, label, _, o in outcomes if label == "same"]
        dut._log.info(f"write effective {split} cycles after its handshake; CREDIT_OVERFLOW in that cycle rose by {overflow_same}")
    if "before" not in labels or "after" not in labels:
        faults.append(f"testbench: the sweep did not reach both sides of the write ({labels})")
    report(dut, faults)


@cocotb.test(**watchdog(200_000))
async def credit_add_return_between_read_and_write(dut):
    """The block alone is reset mid-traffic, and a record flows after the reset on a credit the
    equalizer still owed. The host reads the equalizer's counts (free slots, credits returned and
    records received since the reset), one more credit comes back, and the host writes CREDIT_ADD
    with free - returned + received. The count must equal the equalizer's free slots, and no
    record is lost or extra."""
    env = TopEnv(dut, seed=73)
    rng = np.random.default_rng(73)
    channel = 3
    slots = 4
    equalizer = PairEqualizer(env.credits, {channel: slots}, (1500, 2200), 73)
    env.equalizer = equalizer
    await env.start()
    setup = ChannelSetup(size=0, order=1, rate=FULL_RATE)
    await env.configure(channel, setup, credits=slots)
    await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    for _ in range(14):
        env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))

    def mid_record():
        return len(env.monitor.records) >= 5 and len(env.monitor.beats) >= 8 and equalizer.occupied[channel] > 0

    faults = []
    assert await wait_until(env, mid_record, 60000, 1), "no record in mid-transfer to reset on"
    equalizer.paused = True
    assert await wait_until(env, lambda: not env.credits.busy(), 200, 1)
    equalizer.block_reset()
    await env.reset(12, equalizer_too=False)
    env.scoreboard.set_mode(channel, "exact")

    await env.configure(channel, setup)
    await env.set_frequency(channel, int(rng.integers(1, 2**32)))

    # One record after the reset, on a credit that was still owed, so the amount needs its
    # records term
    equalizer.paused = False
    env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))
    before_resync = 1
    if not await wait_until(env, lambda: equalizer.received[channel] >= 1, 20000):
        faults.append("testbench: no record after the reset on the owed credits")
    equalizer.paused = True
    await wait_until(env, lambda: not env.credits.busy(), 200, 1)
    if not await wait_until(env, lambda: equalizer.owed[channel] >= 1, 8000):
        faults.append("testbench: no slot freed to return between the read and the write")
    else:
        free, returned, received = equalizer.counts(channel)
        equalizer.send_owed(channel, 1)
        await wait_until(env, lambda: not env.credits.busy(), 200, 1)
        await ClockCycles(dut.clk, 4)
        amount = tm.credit_add_amount(free, returned, received)
        response = await env.write(channel_base(channel) + CH_CREDIT_ADD, amount & 0x1FF)
        if response:
            faults.append(f"CREDIT_ADD write answered {response}, the register is not mapped")
        await ClockCycles(dut.clk, 4)
        seen = await read_credit(env, channel)
        model = equalizer.granted(channel)
        dut._log.info(
            f"counts ({free}, {returned}, {received}), CREDIT_ADD {amount}, count {seen}, equalizer grants {model}"
        )
        if received < 1:
            faults.append("testbench: the counts read no record received since the reset")
        if seen != model:
            faults.append(f"CREDIT {seen} after the resynchronisation, the equalizer has granted {model}")
    equalizer.paused = False

    symbols = 12
    for _ in range(symbols):
        env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))
    if not await env.drain(timeout_cycles=80000):
        faults.append("records missing after the resynchronisation")
    await wait_until(env, lambda: equalizer.occupied[channel] == 0 and not env.credits.busy() and not equalizer.owed[channel], 10000)
    await ClockCycles(dut.clk, 64)
    records = len(env.scoreboard.records[channel])
    if records != symbols + before_resync:
        faults.append(f"{records} records for {symbols + before_resync} symbols after the reset")
    final = await read_credit(env, channel)
    if final != slots:
        faults.append(f"CREDIT {final} with every slot free again, expected {slots}")
    faults += equalizer.errors
    try:
        await env.finish()
    except AssertionError as error:
        faults.append(str(error))
    report(dut, faults)


@cocotb.test(**watchdog(200_000))
async def zero_credit_load_at_dispatch(dut):
    """A CREDIT write of 0 swept across the dispatch of the channel's only ready record, which
    holds the one credit. Either the record started (count 0, record out) or it waits; after one
    credit transfer every symbol has exactly one record and the count follows the model."""
    env = TopEnv(dut, seed=74)
    rng = np.random.default_rng(74)
    env.equalizer = NullEqualizer()
    await env.start()
    watch = BusWatch(dut)
    watch.start()
    channel = 6
    await env.configure(channel, ChannelSetup(size=0, order=0, rate=FULL_RATE))
    await env.set_frequency(channel, 0)
    faults = []
    started = []
    for offset in range(0, 26):
        await env.load_credit(channel, 1)
        count = tm.CreditCount(1)
        before = len(env.scoreboard.records[channel])
        symbol = env.source.send_symbol(channel, data_symbol(rng, 256))
        while symbol.last_cycle is None:
            await RisingEdge(dut.clk)
        await to_edge(dut, symbol.last_cycle + offset)
        mark = cycle_now()
        await env.write(channel_base(channel) + CH_CREDIT, 0)
        env.model.credit_load(channel, 0)
        edge = watch.write_edge(channel_base(channel) + CH_CREDIT, mark - 1)
        await ClockCycles(dut.clk, 2500)
        early = len(env.scoreboard.records[channel]) > before
        if early:
            count.cycle(start=True)
        count.cycle(load=0)
        env.credits.send(channel, 1)
        await ClockCycles(dut.clk, 2500)
        if early:
            count.cycle(transfer=1)
        else:
            count.cycle(transfer=1)
            count.cycle(start=True)
        delivered = len(env.scoreboard.records[channel]) - before
        value = await read_credit(env, channel)
        relative = None if edge is None else edge - symbol.last_cycle
        started.append((relative, early))
        if delivered != 1:
            faults.append(f"CREDIT 0 written {relative} cycles after the last beat: {delivered} records for one symbol")
        if value != count.value:
            faults.append(f"CREDIT 0 written {relative} cycles after the last beat: count {value}, model {count.value} (record {'started' if early else 'waited'})")
        await env.write(channel_base(channel) + CH_CREDIT, 0)
        env.model.credit_load(channel, 0)
    dut._log.info("write handshake after last beat, record started first: " + ", ".join(f"{r}:{int(e)}" for r, e in started))
    if all(e for _, e in started) or not any(e for _, e in started):
        faults.append("testbench: the sweep did not cross the dispatch decision")
    try:
        await env.finish()
    except AssertionError as error:
        faults.append(str(error))
    report(dut, faults)


@cocotb.test(**watchdog(400_000))
async def reservation_handover(dut):
    """Seven acquiring channels with noise pilots, channel A (7) that holds no credit after its
    first pilot and channel B (8) behind it, four buffers, one pilot each per 8,192-cycle period.
    A's reservation must pass to B when A's pilot waits without a credit, so B starts its attempt
    at its second pilot (the third without the rule), and A acquires once its credits return."""
    env = TopEnv(dut, seed=75)
    rng = np.random.default_rng(75)
    await env.start()
    channels = list(range(9))
    hogs, holder, behind = channels[:7], 7, 8
    rate = 4096
    points = 512
    periods = 7
    release_after = 3
    await env.write(REG_RESERVE_TIMEOUT, 0xFFFF)

    positions = spaced_positions(rng, points, 8, 12, margin=12)
    offsets = {holder: 1.25, behind: -2.2}
    streams = {}
    for channel in channels:
        setup = ChannelSetup(size=1, order=1, rate=rate, depth=128, mode=1)
        setup.acq_pilots = positions
        setup.acq_range = 8
        setup.detect_threshold = 0x0400
        setup.split_threshold = 0x999A
        await env.configure(channel, setup)
        env.scoreboard.set_mode(channel, "order")
        streams[channel] = OffsetStream(points, 0)
        streams[channel].offset = int(round(offsets.get(channel, 0.0) * tm.spacing_words(points)))
    for channel in channels:
        if channel == holder:
            env.equalizer.withhold(holder)
            await env.load_credit(holder, 1)
        else:
            await env.load_credit(channel, 6)

    for _ in range(periods):
        for channel in channels:
            if channel in hogs:
                noise = rng.normal(size=points) + 1j * rng.normal(size=points)
                samples = to_samples(noise, 3000)
            else:
                samples = streams[channel].symbol(pilot_spectrum(rng, points, positions))
            send_full(env, channel, samples, mm.TYPE_ACQUISITION, 0)

    model = tm.ReservationModel(4)
    bound = 3 * 8192 + 8192
    acquiring = set(channels)
    faults = []
    released_at = None
    for period in range(periods):
        credited = set(channels) - ({holder} if 1 <= period < release_after else set())
        if period < release_after:
            model.period(channels, credited, set(acquiring))
            if period == 1:
                acquiring.discard(behind)
        for channel in channels:
            if channel == holder and period < release_after:
                continue
            if not await env.wait_records(channel, period + 1, 40000):
                faults.append(f"period {period}: channel {channel} has no record")
        seen = {c: await counter(env, c, mm.ACQ_SKIPPED) for c in channels}
        if period < release_after:
            want = {c: model.skips.get(c, 0) for c in channels}
            dut._log.info(f"period {period}: ACQ_SKIPPED {seen}, model {want}")
            if seen != want:
                faults.append(f"period {period}: ACQ_SKIPPED {seen}, model {want}")
        else:
            dut._log.info(f"period {period}: ACQ_SKIPPED {seen}")
        if period == 1:
            # The write-back follows the analysis pass, so it may come after the pilot's record
            status = await wait_state(env, behind, (tm.STATE_TRACKING, tm.STATE_LOCKED), 6000, 64)
            status = await env.read(channel_base(behind) + CH_STATUS) if status is None else status
            success = await counter(env, behind, mm.ACQ_SUCCESS)
            if success != 1 or state_of(status) != tm.STATE_TRACKING:
                faults.append(f"channel B: ACQ_SUCCESS {success}, STATE {state_of(status)} after its second pilot, expected 1 and tracking")
        if period == release_after - 1:
            env.equalizer.release(holder)
            await env.load_credit(holder, 6)
            released_at = cycle_now()
            watcher = cocotb.start_soon(first_success(env, holder, bound))

    # A is queued at its first pilot after the release, which is reserved a buffer within two
    # periods at four frees per period, and takes it at its next pilot
    success_cycle = None if released_at is None else await watcher
    if success_cycle is None:
        faults.append(f"channel A did not acquire within {bound} cycles of its credits returning")
    else:
        dut._log.info(f"channel A acquired {success_cycle - released_at} cycles after its credits returned")
    for channel in channels:
        outcomes = [await counter(env, channel, k) for k in (mm.ACQ_SUCCESS, mm.ACQ_NO_PILOT, mm.ACQ_SPLIT, mm.ACQ_SKIPPED)]
        state = state_of(await env.read(channel_base(channel) + CH_STATUS))
        dut._log.info(f"channel {channel}: ACQ_SUCCESS, ACQ_NO_PILOT, ACQ_SPLIT, ACQ_SKIPPED = {outcomes}, STATE {state}")
    aborted = [await counter(env, c, mm.ACQ_ABORTED) for c in channels]
    if any(aborted):
        faults.append(f"ACQ_ABORTED {aborted} without any abort")
    await env.drain(timeout_cycles=40000)
    try:
        await env.finish(check_counters=False)
    except AssertionError as error:
        faults.append(str(error))
    report(dut, faults)


async def first_success(env, channel, bound):
    """Cycle at which ACQ_SUCCESS of the channel is first seen nonzero, or None after bound cycles."""
    start = cycle_now()
    while cycle_now() - start < bound:
        if await counter(env, channel, mm.ACQ_SUCCESS):
            return cycle_now()
        await ClockCycles(env.dut.clk, 256)
    return None


@cocotb.test(**watchdog(120_000))
async def commit_in_cycle_of_pilot_mark(dut):
    """An order change is committed while an acquisition pilot's start mark is driven at edges
    around the acceptance. A mark in a later cycle than the acceptance takes the commit; a mark
    in the same cycle or earlier leaves it pending for the next mark."""
    faults = await commit_mark_sweep(dut, seed=76, channel=2, mark_type=mm.TYPE_ACQUISITION)
    report(dut, faults)


@cocotb.test(**watchdog(120_000))
async def reset_during_commit_broadcast(dut):
    """A reset that hits a channel's enable commit at edges around its acceptance, with a start
    mark, a credit transfer and host reads in the first cycle after the reset. The channel must
    come out disabled with every register at reset, the beat counted as DROP_DISABLED, and a
    later enable must work."""
    env = TopEnv(dut, seed=77)
    rng = np.random.default_rng(77)
    await env.start()
    env.source.listeners = []
    env.credits.listeners = []
    records = []
    env.monitor.listeners = [records.append]
    watch = BusWatch(dut)
    watch.start()
    channel = 4
    faults = []
    setup = ChannelSetup(size=0, order=1, rate=FULL_RATE)

    # Calibration: an enable applies at its acceptance, which irq marks IRQ_AFTER_ACCEPTANCE
    # edges later
    await ClockCycles(dut.clk, 800)
    await env.write(REG_IRQ_ENABLE, tm.EVENT_COMMIT_ACCEPTED)
    await write_shadow(env, channel, setup)
    base = cycle_now() + 4
    await to_edge(dut, base)
    await env.write(channel_base(channel) + 0x28, 1)
    await ClockCycles(dut.clk, 80)
    handshake = watch.write_edge(channel_base(channel) + 0x28, base - 1)
    irq = next((e for e in watch.irq_rises if e > base), None)
    if handshake is None or irq is None:
        report(dut, [f"calibration: handshake {handshake}, irq {irq}"])
    start_to_accept = irq - IRQ_AFTER_ACCEPTANCE - base

    for shift in range(-2, 3):
        # Back to a clean block, then the enable with a reset around its acceptance
        await reset_block(dut, 8)
        await ClockCycles(dut.clk, 800)
        await env.write(REG_IRQ_ENABLE, tm.EVENT_COMMIT_ACCEPTED)
        await write_shadow(env, channel, setup)
        base = cycle_now() + 4
        first_reset_edge = base + start_to_accept + shift
        resetter = cocotb.start_soon(reset_block(dut, 6, at_edge=first_reset_edge, first_cycle=first_cycle_actions))
        await to_edge(dut, base)
        cocotb.start_soon(env.write(channel_base(channel) + 0x28, 1))
        release = await resetter
        await ClockCycles(dut.clk, 4)
        label = f"reset from {shift:+d} edges around the acceptance"
        status = await env.read(channel_base(channel) + CH_STATUS)
        if status & ((1 << 8) | 1):
            faults.append(f"{label}: STATUS {status:#x} after the reset, channel enabled or pending")
        if await env.read(channel_base(channel) + 0x40):
            faults.append(f"{label}: ACTIVE_CONFIG not 0 after the reset")
        if await env.read(REG_FREE_GRANULES) != mm.TOTAL_GRANULES or await env.read(REG_TOTAL_RATE):
            faults.append(f"{label}: FREE_GRANULES or TOTAL_RATE not at reset")
        dropped = await counter(env, channel, mm.DROP_DISABLED)
        accepted = await counter(env, channel, mm.SYMBOL_ACCEPTED)
        idle = await counter(env, channel, mm.DROP_IDLE)
        if (dropped, idle, accepted) != (1, 0, 0):
            faults.append(f"{label}: first-cycle beat gave DROP_DISABLED {dropped}, DROP_IDLE {idle}, SYMBOL_ACCEPTED {accepted}")
        if await read_credit(env, channel) != 3:
            faults.append(f"{label}: first-cycle credit transfer not counted")
        dut._log.info(f"{label}: reset ended at edge {release}")

    # A normal enable after all that works end to end
    await ClockCycles(dut.clk, 800)
    await write_shadow(env, channel, setup)
    await env.write(channel_base(channel) + 0x28, 1)
    await ClockCycles(dut.clk, 100)
    samples = data_symbol(rng, 256)
    await drive_symbol(dut, channel, mm.pack_samples(samples), mm.TYPE_DATA, cycle_now() + 4, 8)
    await ClockCycles(dut.clk, 3000)
    if len(records) != 1:
        faults.append(f"{len(records)} records after the final enable, expected 1")
    else:
        bins, _ = mm.record_spectrum(samples, 0, 0, 0, 1)
        sqnr = mm.sqnr_db(bins, records[0].value)
        if sqnr < 70:
            faults.append(f"record after the final enable: SQNR {sqnr:.1f} dB")
    report(dut, faults)


def first_cycle_actions(dut):
    dut.s_axis_tdest.value = 4
    dut.s_axis_tdata.value = 0x0001_0002_0003_0004
    dut.s_axis_tuser.value = 1 | (mm.TYPE_ACQUISITION << 1)
    dut.s_axis_tvalid.value = 1
    dut.s_axis_credit_tdest.value = 4
    dut.s_axis_credit_tdata.value = 3
    dut.s_axis_credit_tvalid.value = 1


async def reset_block(dut, edges, at_edge=None, first_cycle=None):
    """Hold rst_n low for the given number of sampling edges, starting at at_edge (or now), and
    run first_cycle(dut) so that its transfers are sampled at the first edge out of reset;
    returns that edge."""
    if at_edge is not None:
        await to_edge(dut, at_edge - 1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, edges)
    dut.rst_n.value = 1
    if first_cycle is not None:
        first_cycle(dut)
    await RisingEdge(dut.clk)
    edge = cycle_now()
    dut.s_axis_tvalid.value = 0
    dut.s_axis_credit_tvalid.value = 0
    return edge
