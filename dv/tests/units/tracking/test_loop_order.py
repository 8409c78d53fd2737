"""Tracking estimates meeting applies, write-backs and losses of lock, with the second
event at every cycle from two before to twelve after the estimate reaches the loop."""

import cocotb

from tracking_bench import QUIET, Harness, LoopBench
from tracking_model import STATE_ACQUIRE, STATE_HOST, STATE_LOCKED, STATE_TRACK, ChannelSettings

# The loop decides an estimate nine cycles after it reaches an idle loop. An
# apply or a write-back in that cycle or before it is seen by the decision,
# and a decision that falls in a write-back's cycle waits one cycle.
DECISION = 9
OFFSETS = range(-2, 13)


def seen(offset):
    return offset <= DECISION


async def meeting(bench, channel, estimate, event, offset):
    """Drives the estimate and the event `offset` cycles apart, and hands both to the
    model in the order of the rule. Returns the estimate's outcome in the model."""
    model = bench.model
    fields = bench.estimate_fields(estimate)
    kind, payload = event

    def model_event():
        if kind == "apply":
            bench.model_apply(channel, *payload)
        else:
            model.write_back(channel, payload)

    if seen(offset):
        model_event()
        outcome = model.estimate(**fields)
    else:
        outcome = model.estimate(**fields)
        model_event()

    arrival = max(0, -offset)
    for index in range(arrival + max(offset, 0) + 1):
        applies = [(channel,) + tuple(payload)] if kind == "apply" and index == arrival + offset else []
        write_back = (channel, payload) if kind == "write_back" and index == arrival + offset else None
        await bench.step(applies, write_back, fields if index == arrival else None)
    await bench.quiet(2 * QUIET)
    return outcome


def check_whole(bench, channel, write_backs, label):
    """At the loop's ports, without the model: every RESULT 2 write of the channel came
    with a plain NCO write, and every raising NCO write with a write-back or a LOCK_LOSS."""
    monitor = bench.monitor
    results = sum(1 for written, _ in monitor.result_writes if written == channel)
    plain = sum(1 for written, _, raised in monitor.nco_writes if written == channel and not raised)
    raising = sum(1 for written, _, raised in monitor.nco_writes if written == channel and raised)
    losses = monitor.lock_loss.count(channel)
    assert results == plain, f"{label}: {results} RESULT 2 writes but {plain} loop NCO writes"
    assert raising == losses + write_backs, (
        f"{label}: {raising} raising NCO writes for {losses} LOCK_LOSS and {write_backs} write-backs"
    )


async def sweep(dut, setup, estimate_of, event_of, expected):
    """One channel per offset: setup, the meeting, then every output checked against the
    model and the outcome against the expected pair (event seen, not seen)."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    outcomes = {}
    for channel, offset in enumerate(OFFSETS):
        await setup(bench, channel)
        event = event_of(bench, channel)
        write_backs = int(bench.model.state[channel] != STATE_ACQUIRE) + int(event[0] == "write_back")
        outcome = await meeting(bench, channel, estimate_of(bench, channel), event, offset)
        check_whole(bench, channel, write_backs, f"offset {offset}")
        bench.check(f"offset {offset}")
        outcomes[offset] = outcome
        want = expected[0] if seen(offset) else expected[1]
        assert outcome == want, f"offset {offset}: model outcome {outcome}, rule gives {want}"
    counts = {outcome: sum(1 for value in outcomes.values() if value == outcome)
              for outcome in set(outcomes.values())}
    dut._log.info(f"outcomes by offset: {outcomes}, totals {counts}")
    return bench


async def tracking(bench, channel):
    await bench.enter_tracking(channel, 0x01000000 * (channel + 1))


async def locked(bench, channel):
    await bench.enter_tracking(channel, 0x01000000 * (channel + 1), ChannelSettings(lock_count=1))
    await bench.cycle(estimate=dict(channel=channel, frequency=bench.model.output[channel], delta=20))
    await bench.quiet()
    assert bench.model.state[channel] == STATE_LOCKED


async def acquiring(bench, channel):
    await bench.cycle(applies=[(channel, 1, 1)])
    await bench.quiet(4)


def update_estimate(bench, channel):
    return dict(channel=channel, frequency=bench.model.output[channel], delta=300)


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_apply_raising_epoch(dut):
    """MODE = 0 applied while an estimate with the new generation and the old epoch is
    on its way: stale by epoch once the apply is seen, even while the derotator still
    shows the old epoch, else stale by generation."""

    def estimate(bench, channel):
        fields = update_estimate(bench, channel)
        fields["generation"] = (bench.model.generation[channel] + 1) & 3
        return fields

    bench = await sweep(dut, tracking, estimate, lambda bench, channel: ("apply", (1, 0)),
                        ("stale_epoch", "stale_generation"))
    assert all(state == STATE_HOST for state in bench.model.state[:len(OFFSETS)])


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_apply_generation_only(dut):
    """A commit that keeps MODE = 1: the estimate updates the loop before it and is
    stale by generation after it, and the channel keeps tracking."""
    bench = await sweep(dut, tracking, update_estimate, lambda bench, channel: ("apply", (1, 1)),
                        ("stale_generation", "update"))
    assert all(state == STATE_TRACK for state in bench.model.state[:len(OFFSETS)])


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_host_mode(dut):
    """A change to host-tuned mode: an update before it writes RESULT 2 and the NCO
    together, after it the estimate is stale by generation."""
    await sweep(dut, tracking, update_estimate, lambda bench, channel: ("apply", (1, 0)),
                ("stale_generation", "update"))


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_disable(dut):
    """A disable keeping MODE = 1, which raises no epoch: update or stale by generation."""
    await sweep(dut, tracking, update_estimate, lambda bench, channel: ("apply", (0, 1)),
                ("stale_generation", "update"))


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_write_back_while_acquiring(dut):
    """A write-back to an acquiring channel: the estimate is dropped without a count
    before it and stale by epoch after it."""
    await sweep(dut, acquiring, update_estimate,
                lambda bench, channel: ("write_back", 0x00400000 * (channel + 1)),
                ("stale_epoch", "dropped"))


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_write_back_while_tracking(dut):
    """A write-back to a tracking channel: the update comes whole before it, with the
    write-back's frequency pending last, or the estimate is stale by epoch."""
    await sweep(dut, tracking, update_estimate,
                lambda bench, channel: ("write_back", 0x00500000 * (channel + 1)),
                ("stale_epoch", "update"))


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_loss_meets_write_back(dut):
    """A neighbor above its peak on a locked channel meets a write-back: either the loss
    (LOCK_LOSS and a raising NCO write) and then the write-back, or the estimate is
    stale by epoch. The channel ends tracking at the write-back's frequency."""

    def estimate(bench, channel):
        fields = update_estimate(bench, channel)
        fields["neighbor_above"] = 1
        return fields

    bench = await sweep(dut, locked, estimate,
                        lambda bench, channel: ("write_back", 0x00600000 * (channel + 1)),
                        ("stale_epoch", "loss"))
    for channel in range(len(OFFSETS)):
        assert bench.model.state[channel] == STATE_TRACK
        assert bench.model.output[channel] == 0x00600000 * (channel + 1)
    assert STATE_ACQUIRE not in bench.model.state[:len(OFFSETS)]
