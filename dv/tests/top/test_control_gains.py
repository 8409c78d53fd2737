"""Commit check of the loop gains at the top level."""

import random

import cocotb

from env import (
    CH_ACTIVE_CONFIG,
    CH_ACTIVE_PREFIX,
    CH_ACTIVE_RATE,
    CH_CREDIT,
    CH_RING,
    CH_STATUS,
    CH_TRACK_GAINS,
    REG_FREE_GRANULES,
    REG_IRQ_ENABLE,
    REG_TOTAL_RATE,
    STATUS_DRAINING,
    STATUS_ENABLED,
    STATUS_PENDING,
    channel_base,
    watchdog,
)
from test_control import (
    COMMIT_REJECTED,
    PENDING,
    RANGE,
    RATE_LIMIT,
    TOTAL_GRANULES,
    config_word,
    expect_commit,
    ring_granules,
    send_symbol,
    start_env,
    status_reason,
    wait_idle,
)

GAINS = 6
GAINS_LIMIT = 131072
STATE_HOST, STATE_ACQUIRING = 0, 1
TRACKING_SYMBOL = 2
STABLE = (0x2000, 0x0400)

# (KP, KI) around KI = 0 and 2 KP + KI = 131,072, with KP = 0, the largest KI and the
# largest sum among them
BOUNDARY_GAINS = [
    (0, 0),
    (1, 0),
    (0x2000, 0),
    (65535, 0),
    (0, 1),
    (0x2000, 1),
    (0, 65535),
    (32767, 65535),
    (32768, 65535),
    (65535, 1),
    (40000, 51071),
    (50001, 31069),
    (32769, 65534),
    (65535, 2),
    (40000, 51072),
    (50001, 31070),
    (65534, 4),
    (65535, 3),
    (65535, 65535),
]


def gains_word(kp, ki):
    return kp | (ki << 16)


def stable(kp, ki):
    return ki != 0 and 2 * kp + ki < GAINS_LIMIT


def gains_misread():
    """Readings of the stable region that are easy to get wrong, as predicates on (KP, KI)."""
    return {
        "KI = 0 allowed": lambda kp, ki: 2 * kp + ki < GAINS_LIMIT,
        "2 KP + KI = 131,072 allowed": lambda kp, ki: ki != 0 and 2 * kp + ki <= GAINS_LIMIT,
        "2 KP + KI = 131,071 rejected": lambda kp, ki: ki != 0 and 2 * kp + ki < GAINS_LIMIT - 1,
        "carry of the sum lost": lambda kp, ki: ki != 0,
        "KP and KI swapped": lambda kp, ki: kp != 0 and 2 * ki + kp < GAINS_LIMIT,
        "KP + KI below 1": lambda kp, ki: ki != 0 and kp + ki < GAINS_LIMIT // 2,
        "KP = 0 rejected": lambda kp, ki: kp != 0 and stable(kp, ki),
    }


def expected_reason(enable=True, mode=1, kp=STABLE[0], ki=STABLE[1], range_ok=True, pending=False, rate_over=False):
    """First failing check in the order RANGE, GAINS, PENDING, RATE, for the cases used here."""
    if not enable:
        return 0
    if not range_ok:
        return RANGE
    if mode == 1 and not stable(kp, ki):
        return GAINS
    if pending:
        return PENDING
    if rate_over:
        return RATE_LIMIT
    return 0


async def active_view(host, channel):
    """Everything a commit may change, without STATUS.REASON and CHECKING."""
    base = channel_base(channel)
    return {
        "ACTIVE_CONFIG": await host.read(base + CH_ACTIVE_CONFIG),
        "ACTIVE_PREFIX": await host.read(base + CH_ACTIVE_PREFIX),
        "ACTIVE_RATE": await host.read(base + CH_ACTIVE_RATE),
        "RING": await host.read(base + CH_RING),
        "STATUS": await host.read(base + CH_STATUS) & ~0x1E,
        "FREE_GRANULES": await host.read(REG_FREE_GRANULES),
        "TOTAL_RATE": await host.read(REG_TOTAL_RATE),
    }


async def try_commit(host, channel, label, expected, gains=STABLE, **shadow):
    """Write the shadow registers and gains, commit and check the reason, the events and irq.
    A rejection must leave the active view as it was. Returns (STATUS, faults)."""
    before = await active_view(host, channel)
    await host.shadow(channel, **shadow)
    await host.write(channel_base(channel) + CH_TRACK_GAINS, gains_word(*gains))
    status, faults = await expect_commit(host, channel, expected, host.env.log, label)
    if expected and status_reason(status) == 0:
        await put_back(host, channel, before)
    elif expected:
        after = await active_view(host, channel)
        changed = [f"{name} {before[name]:#x} to {after[name]:#x}" for name in before if after[name] != before[name]]
        if changed:
            faults.append(f"{label}: rejected commit changed {', '.join(changed)}")
    return status, faults


async def put_back(host, channel, before):
    """Restore the active configuration after a commit that should have been rejected, so that
    one fault does not run on into the later cases. A disable also cancels a pending commit."""
    base = channel_base(channel)
    await host.shadow(channel, config_word(enable=0))
    await host.commit(channel)
    if not before["STATUS"] & STATUS_ENABLED:
        return
    while await host.read(base + CH_STATUS) & STATUS_DRAINING:
        await host.env.cycles(16)
    await host.shadow(channel, before["ACTIVE_CONFIG"], prefix=before["ACTIVE_PREFIX"], rate=before["ACTIVE_RATE"])
    await host.write(base + CH_TRACK_GAINS, gains_word(*STABLE))
    await host.commit(channel)


async def apply_at_mark(env, host, channel, rng):
    """Send a tracking symbol, whose start mark applies the pending commit, and wait for it."""
    await send_symbol(env, rng, channel, TRACKING_SYMBOL, 128)
    await wait_idle(env)
    for _ in range(100):
        if not await host.read(channel_base(channel) + CH_STATUS) & STATUS_PENDING:
            return []
        await env.cycles(16)
    return [f"channel {channel}: commit still pending after a tracking start mark"]


def state_of(status):
    return (status >> 6) & 3


@cocotb.test(**watchdog(80_000))
async def gains_boundaries(dut):
    env, host, _ = await start_env(dut, 61)
    faults = []
    await host.write(REG_IRQ_ENABLE, COMMIT_REJECTED)
    channel = 0
    base = channel_base(channel)
    ring = ring_granules(0, 0, 16384)

    for name, misread in gains_misread().items():
        if all(misread(kp, ki) == stable(kp, ki) for kp, ki in BOUNDARY_GAINS):
            faults.append(f"testbench: no gains case tells '{name}' from the rule")

    # Each case enables the disabled channel, and an accepted one is disabled again
    for mode in (1, 0):
        for kp, ki in BOUNDARY_GAINS:
            label = f"MODE {mode} KP {kp} KI {ki} (2 KP + KI = {2 * kp + ki})"
            expected = expected_reason(mode=mode, kp=kp, ki=ki)
            config = config_word(mode=mode, size=0)
            status, found = await try_commit(host, channel, label, expected, (kp, ki), config=config)
            faults += found
            if expected:
                if status & (STATUS_ENABLED | STATUS_PENDING):
                    faults.append(f"{label}: STATUS {status:#x} after the rejection")
                continue
            if status & STATUS_PENDING or not status & STATUS_ENABLED:
                faults.append(f"{label}: accepted enable left STATUS {status:#x}")
            if state_of(status) != (STATE_ACQUIRING if mode else STATE_HOST):
                faults.append(f"{label}: STATUS.STATE {state_of(status)} after the enable")
            if await host.read(base + CH_ACTIVE_CONFIG) != config or await host.read(base + CH_RING) != ring:
                faults.append(f"{label}: ACTIVE_CONFIG or RING not the enabled configuration")

            # A disable skips every check, so the unstable gains of its shadow are no reason
            _, found = await try_commit(host, channel, f"{label}, disable", 0, (65535, 0), config=config_word(enable=0, mode=1))
            faults += found
            if await host.read(REG_FREE_GRANULES) != TOTAL_GRANULES:
                faults.append(f"{label}: FREE_GRANULES {await host.read(REG_FREE_GRANULES)} after the disable")
    for text in faults:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(120_000))
async def gains_against_other_checks(dut):
    env, host, _ = await start_env(dut, 62)
    faults = []
    rng = random.Random(62)
    await host.write(REG_IRQ_ENABLE, COMMIT_REJECTED)

    # RANGE comes before GAINS
    channel = 2
    range_faults = [
        ("ORDER 5", dict(config=config_word(mode=1, order=5))),
        ("DEPTH 1", dict(config=config_word(mode=1), depth=1)),
        ("LOCK_COUNT 0", dict(config=config_word(mode=1), track=0x1000)),
    ]
    for label, shadow in range_faults:
        for gains in ((0x2000, 0), (65535, 65535)):
            expected = expected_reason(kp=gains[0], ki=gains[1], range_ok=False)
            _, found = await try_commit(host, channel, f"{label}, gains {gains}", expected, gains, **shadow)
            faults += found

    # Channel 1 is enabled host-tuned with a second commit pending
    channel = 1
    base = channel_base(channel)
    env.source.set_rate(channel, 16384 / 65536)
    first = config_word(size=0)
    _, found = await try_commit(host, channel, "enable", 0, config=first)
    faults += found
    await host.write(base + CH_CREDIT, 8)
    ring = await host.read(base + CH_RING)
    second = config_word(size=0, order=1)
    status, found = await try_commit(host, channel, "order 1, pending", 0, config=second)
    faults += found
    if not status & STATUS_PENDING:
        faults.append(f"order change of an enabled channel not pending (STATUS {status:#x})")

    # GAINS comes before PENDING, and a rejection keeps the pending commit
    cases = [
        ("KI 0", 1, (0x2000, 0)),
        ("2 KP + KI = 131,072", 1, (32769, 65534)),
        ("2 KP + KI = 131,071", 1, (32768, 65535)),
        ("MODE 0 with KI 0", 0, (0x2000, 0)),
    ]
    for label, mode, gains in cases:
        expected = expected_reason(mode=mode, kp=gains[0], ki=gains[1], pending=True)
        status, found = await try_commit(host, channel, f"{label} while pending", expected, gains,
                                         config=config_word(mode=mode, size=0, order=2))
        faults += found
        if not status & STATUS_PENDING:
            faults.append(f"{label} while pending: STATUS.PENDING cleared ({status:#x})")

    # RANGE still comes first with a commit pending
    expected = expected_reason(kp=0, ki=0, range_ok=False, pending=True)
    _, found = await try_commit(host, channel, "ORDER 5, KI 0 while pending", expected, (0, 0),
                                config=config_word(mode=1, order=5))
    faults += found

    # The mark applies the commit that was pending, not a rejected one
    faults += await apply_at_mark(env, host, channel, rng)
    if await host.read(base + CH_ACTIVE_CONFIG) != second or await host.read(base + CH_RING) != ring:
        faults.append(f"ACTIVE_CONFIG {await host.read(base + CH_ACTIVE_CONFIG):#x} after the mark, expected {second:#x}")

    # An automatic-mode commit with unstable gains leaves the host-tuned channel alone
    status, found = await try_commit(host, channel, "MODE 1, largest gains", GAINS, (65535, 65535),
                                     config=config_word(mode=1, size=0, order=1))
    faults += found
    if status & STATUS_PENDING or state_of(status) != STATE_HOST:
        faults.append(f"MODE 1 with unstable gains: STATUS {status:#x}")

    # A good one is accepted and applied at the next mark
    automatic = config_word(mode=1, size=0, order=1)
    status, found = await try_commit(host, channel, "MODE 1, KP 32768 KI 65535", 0, (32768, 65535), config=automatic)
    faults += found
    if not status & STATUS_PENDING:
        faults.append(f"MODE 1 with stable gains not pending (STATUS {status:#x})")
    faults += await apply_at_mark(env, host, channel, rng)
    status = await host.read(base + CH_STATUS)
    if await host.read(base + CH_ACTIVE_CONFIG) != automatic or state_of(status) != STATE_ACQUIRING:
        faults.append(f"after the mark ACTIVE_CONFIG {await host.read(base + CH_ACTIVE_CONFIG):#x} and "
                      f"STATUS {status:#x}, expected {automatic:#x} and acquiring")

    # The automatic channel rejects unstable gains too, and keeps acquiring
    for gains in ((32768, 0), (65535, 2)):
        status, found = await try_commit(host, channel, f"automatic channel, gains {gains}", GAINS, gains, config=automatic)
        faults += found
        if status & STATUS_PENDING or state_of(status) != STATE_ACQUIRING:
            faults.append(f"automatic channel, gains {gains}: STATUS {status:#x}")

    # MODE = 0 takes any gains, and a disable takes any fields
    _, found = await try_commit(host, channel, "MODE 0, largest gains", 0, (65535, 65535), config=second)
    faults += found
    faults += await apply_at_mark(env, host, channel, rng)
    if state_of(await host.read(base + CH_STATUS)) != STATE_HOST:
        faults.append("MODE 0 with unstable gains did not return the channel to host-tuned")
    status, found = await try_commit(host, channel, "disable, MODE 1 KI 0", 0, (0x2000, 0),
                                     config=config_word(enable=0, mode=1, size=0))
    faults += found
    if status & (STATUS_ENABLED | STATUS_PENDING):
        faults.append(f"disable with unstable gains left STATUS {status:#x}")

    # GAINS comes before RATE: four channels fill the admitted rate
    for other in (3, 4, 5, 6):
        _, found = await try_commit(host, other, f"channel {other} at 16384", 0, config=config_word(size=0))
        faults += found
    channel = 7
    for gains in ((0x2000, 0), (65535, 3), STABLE):
        expected = expected_reason(kp=gains[0], ki=gains[1], rate_over=True)
        _, found = await try_commit(host, channel, f"fifth channel, gains {gains}", expected, gains,
                                    config=config_word(mode=1, size=0), rate=1024)
        faults += found

    # Room made by a disable lets the same stable commit in
    _, found = await try_commit(host, 6, "disable channel 6", 0, config=config_word(enable=0))
    faults += found
    status, found = await try_commit(host, channel, "fifth channel after a disable", 0, STABLE,
                                     config=config_word(mode=1, size=0), rate=1024)
    faults += found
    if not status & STATUS_ENABLED or state_of(status) != STATE_ACQUIRING:
        faults.append(f"fifth channel after a disable: STATUS {status:#x}")

    for text in faults:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
