"""Register map, commit check, ingress error counters, credits and reset of mcf_top."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, ReadOnly, RisingEdge

from env import (
    CH_COMMIT,
    CH_CONFIG,
    CH_COUNTER,
    CH_CREDIT,
    CH_DEPTH,
    CH_EVENT,
    CH_PREFIX,
    CH_RATE,
    CH_STATUS,
    PERIOD_PS,
    REG_CONTROL,
    REG_FREE_GRANULES,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_TOTAL_RATE,
    TopEnv,
    channel_base,
    cycle_now,
    table_base,
    watchdog,
)

NUM_CHANNELS = 16
NUM_RETENTION = 4
TOTAL_GRANULES = 320
ID_VALUE = 0x4D434601
REG_VERSION = 0x0028
VERSION_BLOCK = 0x4D43
VERSION_MAJOR = 1
VERSION_MINOR = 0
VERSION_VALUE = (VERSION_BLOCK << 16) | (VERSION_MAJOR << 8) | VERSION_MINOR
HEADER = Path(__file__).resolve().parents[3] / "sw" / "mcf_regs.h"
OKAY = 0
SLVERR = 2

# Event bits
COMMIT_ACCEPTED = 1 << 0
COMMIT_REJECTED = 1 << 1
EVENT_ERROR = 1 << 6

# Commit reasons
RANGE, RATE_LIMIT, MEMORY, PENDING, DRAINING = 1, 2, 3, 4, 5

# Counter ids
DROP_DISABLED, DROP_IDLE, DROP_POLICED, DISCARD_POLICED = 0, 1, 2, 3
DISCARD_SHORT, DISCARD_RESERVED, DISCARD_OVERRUN, SYMBOL_ACCEPTED = 4, 5, 6, 7
RECORD_SENT, CREDIT_OVERFLOW = 8, 9
COUNTERS = 18


# Register map: (offset, name, access, reset value, writable mask)
GLOBAL_REGISTERS = [
    (0x00, "ID", "RO", ID_VALUE, 0),
    (0x04, "PARAMS", "RO", NUM_CHANNELS | (NUM_RETENTION << 8) | (TOTAL_GRANULES << 16), 0),
    (0x08, "CONTROL", "WO", 0, 0),
    (0x0C, "IRQ_ENABLE", "RW", 0, 0x7F),
    (0x10, "IRQ_STATUS", "RO", 0, 0),
    (0x14, "FREE_GRANULES", "RO", TOTAL_GRANULES, 0),
    (0x18, "TOTAL_RATE", "RO", 0, 0),
    (0x1C, "RESERVE_TIMEOUT", "RW", 4, 0xFFFF),
    (0x20, "PERF_READY", "RO", 0, 0),
    (0x24, "PERF_BUSY", "RO", 0, 0),
    (0x28, "VERSION", "RO", VERSION_VALUE, 0),
]

CHANNEL_REGISTERS = [
    (0x00, "CONFIG", "RW", 0, 0x7F),
    (0x04, "PREFIX", "RW", 0, 0x3FF),
    (0x08, "RATE", "RW", 0, 0xFFFF),
    (0x0C, "DEPTH", "RW", 0, 0xFFFF),
    (0x10, "ACQ_CONFIG", "RW", 0, 0x1F3F),
    (0x14, "ACQ_THRESHOLD", "RW", 0, 0xFFFFFFFF),
    (0x18, "TRACK_CONFIG", "RW", 0, 0xFF1F),
    (0x1C, "TRACK_GAINS", "RW", 0, 0xFFFFFFFF),
    (0x20, "TRACK_LIMITS", "RW", 0, 0xFFFFFFFF),
    (0x24, "TRACK_FLOOR", "RW", 0, 0xFFFF),
    (0x28, "COMMIT", "WO", 0, 0),
    (0x2C, "STATUS", "RO", 0, 0),
    (0x30, "NCO_FREQUENCY", "RW", 0, 0xFFFFFFFF),
    (0x34, "NCO_CURRENT", "RO", 0, 0),
    (0x38, "CREDIT", "RW", 0, 0xFF),
    (0x3C, "EVENT", "W1C", 0, 0),
    (0x40, "ACTIVE_CONFIG", "RO", 0, 0),
    (0x44, "ACTIVE_PREFIX", "RO", 0, 0),
    (0x48, "ACTIVE_RATE", "RO", 0, 0),
    (0x4C, "RING", "RO", 0, 0),
    (0x50, "CREDIT_ADD", "WO", 0, 0),
]
CHANNEL_REGISTERS += [(0x60 + 4 * i, f"RESULT{i}", "RO", 0, 0) for i in range(8)]
CHANNEL_REGISTERS += [(0x80 + 4 * k, f"COUNTER{k}", "RO", 0, 0) for k in range(COUNTERS)]

TABLE_REGISTERS = [(4 * i, f"ACQ_PILOT{i}", "RW", 0, 0xFFF) for i in range(32)]
TABLE_REGISTERS += [(0x80 + 4 * i, f"TRACK_PILOT{i}", "RW", 0, 0xFFF) for i in range(16)]


def register_map():
    """Every mapped register as (address, name, access, reset, mask)."""
    entries = [(offset, name, access, reset, mask) for offset, name, access, reset, mask in GLOBAL_REGISTERS]
    for c in range(NUM_CHANNELS):
        for offset, name, access, reset, mask in CHANNEL_REGISTERS:
            entries.append((channel_base(c) + offset, f"CH{c}.{name}", access, reset, mask))
        for offset, name, access, reset, mask in TABLE_REGISTERS:
            entries.append((table_base(c) + offset, f"CH{c}.{name}", access, reset, mask))
    return entries


def unmapped_addresses():
    """Holes of the map: global block tail, channel and table block tails, and the space above."""
    mapped = {entry[0] for entry in register_map()}
    addresses = list(range(0x2C, 0x100, 4)) + [0x100, 0x400, 0x800, 0xFFC]
    for c in range(NUM_CHANNELS):
        addresses += [channel_base(c) + offset for offset in range(0x54, 0x60, 4)]
        addresses += [channel_base(c) + offset for offset in (0xC8, 0xCC, 0xE0, 0xFC)]
        addresses += [table_base(c) + offset for offset in (0xC0, 0xC4, 0xF0, 0xFC)]
    addresses += [0x3000, 0x3004, 0x30C0, 0x4000, 0x7FFC, 0x8000, 0x9000, 0xFFFC]
    assert not mapped.intersection(addresses)
    return addresses


def ring_granules(size, prefix, rate, depth=128):
    """G of the specification: ceil(S / 256) with
    S = N + DEPTH + min(2 (N + CP) + ceil(RATE 2458 / 2^16), ceil(RATE 36864 / 2^16))."""
    points = 256 << size
    latency = 2 * (points + prefix) + (rate * 2458 + 65535) // 65536
    hold = (rate * 36864 + 65535) // 65536
    return (points + depth + min(latency, hold) + 255) // 256


def config_word(enable=1, mode=0, size=0, order=0):
    return enable | (mode << 1) | (size << 2) | (order << 4)


def status_reason(status):
    return (status >> 2) & 7


class Host:
    """Host helpers over the environment's AXI4-Lite master."""

    def __init__(self, env):
        self.env = env

    async def read(self, address):
        return await self.env.read(address)

    async def read_response(self, address):
        response = await self.env.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        return await self.env.write(address, value)

    async def write_lane(self, address, lane, byte):
        """Write one byte lane only (wstrb has one bit set)."""
        response = await self.env.axil.write(address + lane, bytes([byte & 0xFF]))
        return int(response.resp)

    async def counters(self, channel):
        return [(await self.read(channel_base(channel) + CH_COUNTER + 4 * k)) & 0xFFFF for k in range(COUNTERS)]

    async def shadow(self, channel, config, prefix=0, rate=16384, depth=128, acq=0, track=0x1100):
        """Shadow registers that pass every range check unless a test breaks one."""
        base = channel_base(channel)
        await self.write(base + CH_CONFIG, config)
        await self.write(base + CH_PREFIX, prefix)
        await self.write(base + CH_RATE, rate)
        await self.write(base + CH_DEPTH, depth)
        await self.write(base + 0x10, acq)
        await self.write(base + 0x18, track)

    async def commit(self, channel, timeout=200):
        """Write COMMIT, wait for CHECKING to fall and return STATUS."""
        base = channel_base(channel)
        assert await self.write(base + CH_COMMIT, 1) == OKAY
        for _ in range(timeout):
            status = await self.read(base + CH_STATUS)
            if not status & 2:
                return status
        raise AssertionError(f"channel {channel}: CHECKING still set after {timeout} reads")

    async def clear_events(self, channel):
        await self.write(channel_base(channel) + CH_EVENT, 0x7F)


async def start_env(dut, seed):
    env = TopEnv(dut, seed=seed)
    await env.start()
    records = []
    # These tests keep their own expectations, so the model does not see the traffic
    env.source.listeners = []
    env.credits.listeners = []
    env.monitor.listeners = [records.append]
    return env, Host(env), records


async def check_reset_values(read, log, skip=()):
    """Read the whole map and compare with the reset values; returns the faults."""
    faults = []
    for address, name, access, reset, _ in register_map():
        if address in skip:
            continue
        value = await read(address)
        if value != reset:
            faults.append(f"{name} ({address:#06x}) reads {value:#x}, reset value {reset:#x}")
    for text in faults[:20]:
        log.error(text)
    return faults


@cocotb.test(**watchdog(60_000))
async def register_reset_values(dut):
    env, host, _ = await start_env(dut, 31)
    faults = await check_reset_values(host.read, dut._log)
    assert int(dut.irq.value) == 0, "irq set after reset"
    assert not faults, f"{len(faults)} registers off their reset value, first: {faults[0]}"


@cocotb.test(**watchdog(250_000))
async def register_access(dut):
    env, host, _ = await start_env(dut, 32)
    rng = random.Random(32)
    faults = []

    # RW registers keep exactly their field bits
    rw = [entry for entry in register_map() if entry[2] == "RW"]
    for address, name, _, reset, mask in rw:
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, rng.getrandbits(32)):
            response = await host.write(address, pattern)
            value = await host.read(address)
            if response != OKAY or value != pattern & mask:
                faults.append(f"{name}: wrote {pattern:#x} ({response}), read {value:#x}, expected {pattern & mask:#x}")
        await host.write(address, reset)

    # RO and WO registers ignore writes and answer OKAY
    fixed = [entry for entry in register_map() if entry[2] in ("RO", "WO") and "COMMIT" not in entry[1]]
    fixed = [entry for entry in fixed if not entry[1].startswith("CONTROL")]
    for address, name, access, reset, _ in fixed:
        response = await host.write(address, 0xFFFFFFFF)
        value = await host.read(address)
        if response != OKAY or value != reset:
            faults.append(f"{name} ({access}): write answered {response}, then reads {value:#x}, expected {reset:#x}")
    for c in range(NUM_CHANNELS):
        value = await host.read(channel_base(c) + CH_COMMIT)
        if value != 0:
            faults.append(f"CH{c}.COMMIT reads {value:#x}")
    assert await host.write(REG_CONTROL, 3) == OKAY
    if await host.read(REG_CONTROL) != 0:
        faults.append("CONTROL does not read 0")

    # Byte lanes of RW registers
    base = channel_base(4)
    for address, mask in ((base + 0x14, 0xFFFFFFFF), (base + 0x30, 0xFFFFFFFF), (base + 0x18, 0xFF1F)):
        await host.write(address, 0x11223344)
        expected = 0x11223344 & mask
        for lane in range(4):
            byte = rng.getrandbits(8)
            await host.write_lane(address, lane, byte)
            expected = (expected & ~(0xFF << (8 * lane))) | ((byte << (8 * lane)) & mask)
            value = await host.read(address)
            if value != expected:
                faults.append(f"{address:#06x}: lane {lane} write gives {value:#x}, expected {expected:#x}")
        await host.write(address, 0)

    # CREDIT write loads, read returns the count
    for value in (7, 0xFFFFFF80, 0):
        await host.write(channel_base(9) + CH_CREDIT, value)
        seen = await host.read(channel_base(9) + CH_CREDIT)
        if seen != value & 0xFF:
            faults.append(f"CREDIT load {value:#x} reads {seen:#x}")

    for text in faults[:20]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} access faults, first: {faults[0]}"


@cocotb.test(**watchdog(120_000))
async def unmapped_addresses_slverr(dut):
    env, host, _ = await start_env(dut, 33)
    addresses = unmapped_addresses()

    # Put some state into the map so a stray write has something to hit
    await host.write(REG_IRQ_ENABLE, 0x55)
    for c in (0, 15):
        await host.write(channel_base(c) + 0x14, 0x12345678)
        await host.write(table_base(c) + 0x7C, 0xABC)
        await host.write(channel_base(c) + CH_CREDIT, 3)
    before = [await host.read(entry[0]) for entry in register_map()]

    faults = []
    for address in addresses:
        response = await host.write(address, 0xFFFFFFFF)
        if response != SLVERR:
            faults.append(f"write to {address:#06x} answered {response}")
        _, response = await host.read_response(address)
        if response != SLVERR:
            faults.append(f"read of {address:#06x} answered {response}")
    # Partial strobes and the unaligned bytes of a hole answer SLVERR too
    for address in (0x002C, channel_base(3) + 0x54):
        if await host.write_lane(address, 2, 0xFF) != SLVERR:
            faults.append(f"byte write to {address + 2:#06x} not SLVERR")

    after = [await host.read(entry[0]) for entry in register_map()]
    for entry, old, new in zip(register_map(), before, after):
        if old != new:
            faults.append(f"{entry[1]} changed from {old:#x} to {new:#x} after unmapped accesses")
    if int(dut.irq.value):
        faults.append("irq set by unmapped accesses")
    for text in faults[:20]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


async def expect_commit(host, channel, reason, log, label):
    """Commit, then check REASON, the event bit and the shadow being kept."""
    base = channel_base(channel)
    shadow = [await host.read(base + offset) for offset in range(0, 0x28, 4)]
    await host.clear_events(channel)
    status = await host.commit(channel)
    event = await host.read(base + CH_EVENT)
    log.info(f"commit {label}: STATUS {status:#x}, EVENT {event:#x}")
    faults = []
    if status_reason(status) != reason:
        faults.append(f"{label}: REASON {status_reason(status)}, expected {reason} (STATUS {status:#x})")
    wanted = COMMIT_ACCEPTED if reason == 0 else COMMIT_REJECTED
    if event & (COMMIT_ACCEPTED | COMMIT_REJECTED) != wanted:
        faults.append(f"{label}: EVENT {event:#x}, expected bit {wanted:#x} alone of the commit bits")
    kept = [await host.read(base + offset) for offset in range(0, 0x28, 4)]
    if kept != shadow:
        faults.append(f"{label}: shadow registers changed by the commit")

    # Interrupt follows EVENT and IRQ_ENABLE
    enable = await host.read(REG_IRQ_ENABLE)
    irq_status = await host.read(REG_IRQ_STATUS)
    wanted_status = bool(event & enable & 0x7F)
    if bool(irq_status >> channel & 1) != wanted_status:
        faults.append(f"{label}: IRQ_STATUS {irq_status:#x} with EVENT {event:#x} and IRQ_ENABLE {enable:#x}")
    if int(host.env.dut.irq.value) != int(irq_status != 0):
        faults.append(f"{label}: irq {int(host.env.dut.irq.value)} with IRQ_STATUS {irq_status:#x}")
    for text in faults:
        log.error(text)
    return status, faults


@cocotb.test(**watchdog(60_000))
async def commit_range_rejections(dut):
    env, host, _ = await start_env(dut, 34)
    log = dut._log
    channel = 2
    base = channel_base(channel)
    tables = table_base(channel)
    faults = []

    # Only COMMIT_REJECTED raises the interrupt
    await host.write(REG_IRQ_ENABLE, COMMIT_REJECTED)

    good = dict(config=config_word(size=0), prefix=0, rate=16384, depth=128, acq=0, track=0x1100)
    cases = [
        ("ORDER 5", dict(config=config_word(order=5))),
        ("odd CP", dict(prefix=3)),
        ("CP over N/4", dict(prefix=66)),
        ("RATE 1023", dict(rate=1023)),
        ("RATE 16385", dict(rate=16385)),
        ("DEPTH 1", dict(depth=1)),
        ("DEPTH 129", dict(depth=129)),
        ("P 33", dict(acq=33)),
        ("tracking count 17", dict(track=0x1100 | 17)),
        ("LOCK_COUNT 0", dict(track=0x1000)),
        ("LOSS_COUNT 0", dict(track=0x0100)),
        ("acquisition position N", dict(acq=2), [(tables + 4, 256)]),
        ("tracking position N", dict(track=0x1100 | 2), [(tables + 0x80, 5), (tables + 0x84, 256)]),
        ("tracking not increasing", dict(track=0x1100 | 3), [(tables + 0x80, 5), (tables + 0x84, 9), (tables + 0x88, 9)]),
    ]
    for case in cases:
        label, changes = case[0], case[1]
        entries = case[2] if len(case) > 2 else []
        for i in range(48):
            await host.write(tables + 4 * i, 0)
        for address, value in entries:
            await host.write(address, value)
        await host.shadow(channel, **{**good, **changes})
        status, found = await expect_commit(host, channel, RANGE, log, label)
        faults += found
        if status & (1 << 8) or await host.read(base + 0x40):
            faults.append(f"{label}: channel enabled by a rejected commit")
        if await host.read(REG_IRQ_STATUS) != 1 << channel or int(dut.irq.value) != 1:
            faults.append(f"{label}: IRQ_STATUS or irq not set for the rejection")
        await host.clear_events(channel)
        if await host.read(REG_IRQ_STATUS) != 0 or int(dut.irq.value) != 0:
            faults.append(f"{label}: IRQ_STATUS or irq still set after EVENT was cleared")

    # Same rejection with the interrupt disabled
    await host.write(REG_IRQ_ENABLE, COMMIT_ACCEPTED)
    await host.shadow(channel, **{**good, "rate": 999})
    _, found = await expect_commit(host, channel, RANGE, log, "RATE 999, irq masked")
    faults += found
    if int(dut.irq.value) or await host.read(REG_IRQ_STATUS):
        faults.append("masked COMMIT_REJECTED raised irq")

    # EVENT clears only on lanes whose strobe is set
    await host.write_lane(base + CH_EVENT, 1, 0xFF)
    if not await host.read(base + CH_EVENT) & COMMIT_REJECTED:
        faults.append("EVENT cleared by a write without lane 0 strobe")
    await host.write_lane(base + CH_EVENT, 0, COMMIT_REJECTED)
    if await host.read(base + CH_EVENT) & COMMIT_REJECTED:
        faults.append("EVENT.COMMIT_REJECTED not cleared by write one")

    # A disabling commit skips every check
    await host.shadow(channel, **{**good, "config": config_word(enable=0, order=7), "rate": 5})
    _, found = await expect_commit(host, channel, 0, log, "ENABLE 0 with bad fields")
    faults += found

    # Edges of every range are accepted
    for i in range(32):
        await host.write(tables + 4 * i, 255 - i)
    for i in range(16):
        await host.write(tables + 0x80 + 4 * i, 3 * i + 1)
    await host.write(base + 0x14, 0xFFFFFFFF)
    edge = dict(config=config_word(size=0, order=4), prefix=64, rate=1024, depth=128, acq=32 | (31 << 8), track=16 | (15 << 8) | (15 << 12))
    await host.shadow(channel, **edge)
    status, found = await expect_commit(host, channel, 0, log, "range edges")
    faults += found
    if not status & (1 << 8):
        faults.append(f"range edges: accepted enable but STATUS {status:#x}")
    if int(dut.irq.value) != 1:
        faults.append("COMMIT_ACCEPTED with its enable bit set did not raise irq")

    # Write of COMMIT without lane 0 strobe does not commit
    await host.clear_events(channel)
    await host.write_lane(base + CH_COMMIT, 1, 0x01)
    await env.cycles(80)
    if await host.read(base + CH_EVENT) & (COMMIT_ACCEPTED | COMMIT_REJECTED):
        faults.append("COMMIT write with lane 0 strobe low started a commit")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(40_000))
async def commit_pending_and_rate(dut):
    env, host, _ = await start_env(dut, 35)
    log = dut._log
    faults = []
    await host.write(REG_IRQ_ENABLE, 0x7F)

    # PENDING: the second commit of an enabled channel waits for a pilot, the third is rejected
    await host.shadow(1, config_word(size=0))
    status, found = await expect_commit(host, 1, 0, log, "enable channel 1")
    faults += found
    if not status & (1 << 8) or status & 1:
        faults.append(f"enable of a disabled channel not applied at once (STATUS {status:#x})")
    if int(dut.irq.value) != 1:
        faults.append("COMMIT_ACCEPTED with its enable bit set did not raise irq")
    await host.shadow(1, config_word(size=0, order=1))
    status, found = await expect_commit(host, 1, 0, log, "reorder channel 1")
    faults += found
    if not status & 1:
        faults.append(f"commit of an enabled channel not PENDING (STATUS {status:#x})")
    await host.shadow(1, config_word(size=0, order=2))
    status, found = await expect_commit(host, 1, PENDING, log, "second pending commit")
    faults += found
    if not status & 1:
        faults.append("PENDING cleared by a rejected commit")
    if await host.read(channel_base(1) + 0x40) != config_word(size=0):
        faults.append("ACTIVE_CONFIG changed before the pilot start mark")

    # The shadow table of a channel with a pending commit refuses writes
    before = await host.read(table_base(1) + 4)
    response = await host.write(table_base(1) + 4, before ^ 0x155)
    after = await host.read(table_base(1) + 4)
    if response != SLVERR or after != before:
        faults.append(f"table write with a pending commit answered {response}, entry {before:#x} became {after:#x}")

    # A disabling commit applies at once and cancels the pending one
    await host.shadow(1, config_word(enable=0))
    status, found = await expect_commit(host, 1, 0, log, "disable channel 1")
    faults += found
    if status & 1 or status & (1 << 8):
        faults.append(f"disable left PENDING or ENABLED set (STATUS {status:#x})")
    if await host.write(table_base(1) + 4, 0x155) != OKAY or await host.read(table_base(1) + 4) != 0x155:
        faults.append("table write refused after the pending commit was cancelled")

    # RATE: four channels fill the admitted rate exactly
    for c, rate in ((3, 16384), (4, 16384), (5, 16384), (6, 16384)):
        await host.shadow(c, config_word(size=0), rate=rate)
        _, found = await expect_commit(host, c, 0, log, f"channel {c} at {rate}")
        faults += found
    if await host.read(REG_TOTAL_RATE) != 65536:
        faults.append(f"TOTAL_RATE {await host.read(REG_TOTAL_RATE)}, expected 65536")
    await host.shadow(7, config_word(size=0), rate=1024)
    _, found = await expect_commit(host, 7, RATE_LIMIT, log, "fifth channel")
    faults += found

    # A pending decrease counts only from its apply, so it makes no room
    await host.shadow(3, config_word(size=0), rate=8192)
    _, found = await expect_commit(host, 3, 0, log, "channel 3 lowered to 8192, pending")
    faults += found
    if await host.read(REG_TOTAL_RATE) != 65536:
        faults.append(f"TOTAL_RATE {await host.read(REG_TOTAL_RATE)} after a pending decrease, expected 65536")
    await host.shadow(7, config_word(size=0), rate=8192)
    _, found = await expect_commit(host, 7, RATE_LIMIT, log, "8192 beside a pending decrease")
    faults += found

    # A disable frees its rate at once, and a pending increase counts at once
    await host.shadow(4, config_word(enable=0))
    _, found = await expect_commit(host, 4, 0, log, "disable channel 4")
    faults += found
    await host.shadow(7, config_word(size=0), rate=8192)
    _, found = await expect_commit(host, 7, 0, log, "8192 into 16384 of room")
    faults += found
    await host.shadow(7, config_word(size=0), rate=16384)
    _, found = await expect_commit(host, 7, 0, log, "channel 7 raised to 16384, pending")
    faults += found
    if await host.read(REG_TOTAL_RATE) != 65536:
        faults.append(f"TOTAL_RATE {await host.read(REG_TOTAL_RATE)} after a pending increase, expected 65536")
    await host.shadow(8, config_word(size=0), rate=1024)
    _, found = await expect_commit(host, 8, RATE_LIMIT, log, "1024 beside a pending increase")
    faults += found
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(60_000))
async def commit_memory(dut):
    env, host, _ = await start_env(dut, 36)
    log = dut._log
    faults = []
    await host.write(REG_IRQ_ENABLE, COMMIT_REJECTED)
    large = ring_granules(3, 512, 4096)
    small = ring_granules(3, 512, 2048)
    free = TOTAL_GRANULES

    # Sixteen 2048-point channels fill most of the input memory
    for c in range(NUM_CHANNELS):
        await host.shadow(c, config_word(size=3), prefix=512, rate=4096)
        _, found = await expect_commit(host, c, 0, log, f"channel {c} large")
        faults += found
        free -= large
        seen = await host.read(REG_FREE_GRANULES)
        if seen != free:
            faults.append(f"FREE_GRANULES {seen} after channel {c}, expected {free}")
        ring = await host.read(channel_base(c) + 0x4C)
        if ring != large:
            faults.append(f"channel {c}: RING {ring}, expected {large}")

    # Pending resizes take new rings until the pool runs dry
    channel = 0
    while free >= small:
        await host.shadow(channel, config_word(size=3), prefix=512, rate=2048)
        _, found = await expect_commit(host, channel, 0, log, f"channel {channel} resize")
        faults += found
        free -= small
        seen = await host.read(REG_FREE_GRANULES)
        if seen != free:
            faults.append(f"FREE_GRANULES {seen} after the resize of channel {channel}, expected {free}")
        channel += 1
    await host.shadow(channel, config_word(size=3), prefix=512, rate=2048)
    status, found = await expect_commit(host, channel, MEMORY, log, f"channel {channel} resize with {free} granules free")
    faults += found
    if status & 1:
        faults.append("MEMORY rejection left PENDING set")
    if await host.read(REG_FREE_GRANULES) != free:
        faults.append("FREE_GRANULES changed by a rejected commit")
    if await host.read(channel_base(channel) + 0x48) != 4096:
        faults.append("ACTIVE_RATE changed by a rejected commit")
    dut._log.info(f"G large {large}, G small {small}, {channel} resizes fit, {free} granules left")
    for text in faults:
        log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


# Ring sizes at the edges of the formula: S a multiple of 256 and one above, rate terms whose
# rounding moves G, the hold term smaller than the latency term, and the extremes of N, RATE
# and DEPTH, as (size code, CP, RATE, DEPTH)
RING_CASES = [
    (1, 38, 15246, 120),
    (1, 48, 10731, 14),
    (3, 194, 4777, 128),
    (3, 510, 4325, 128),
    (0, 0, 1024, 2),
    (0, 64, 16384, 128),
    (3, 512, 16384, 128),
    (3, 0, 1024, 2),
    (2, 256, 5000, 77),
    (1, 128, 12345, 128),
]


def ring_granules_misread(size, prefix, rate, depth):
    """Readings of the ring formula that are easy to get wrong, each one distinct from G on at
    least one of RING_CASES (checked by the test itself)."""
    points = 256 << size

    def terms(prefix_used, rounding):
        return (2 * (points + prefix_used) + rounding(rate * 2458, 65536), rounding(rate * 36864, 65536))

    exact = terms(prefix, lambda a, b: -(-a // b))
    floored = terms(prefix, lambda a, b: a // b)
    no_prefix = terms(0, lambda a, b: -(-a // b))
    return {
        "rate terms rounded down": -(-(points + depth + min(floored)) // 256),
        "S / 256 rounded down": (points + depth + min(exact)) // 256,
        "S / 256 plus one": (points + depth + min(exact)) // 256 + 1,
        "prefix left out": -(-(points + depth + min(no_prefix)) // 256),
        "latency term alone": -(-(points + depth + exact[0]) // 256),
        "hold term alone": -(-(points + depth + exact[1]) // 256),
        "symbol left out": -(-(depth + min(exact)) // 256),
        "DEPTH left out": -(-(points + min(exact)) // 256),
    }


def policed_beats(cycles, rate, depth):
    """Beats without two tokens among beats at the given cycles, the bucket full at the first.
    Fails when a beat's tokens are within one cycle's gain of two, where timing would decide."""
    tokens = depth << 16
    previous = cycles[0]
    policed = 0
    for cycle in cycles:
        tokens = min(depth << 16, tokens + rate * (cycle - previous))
        previous = cycle
        assert abs(tokens - (2 << 16)) > 2 * rate, f"beat at cycle {cycle} has {tokens / 65536:.3f} tokens, too close to 2"
        if tokens >= 2 << 16:
            tokens -= 2 << 16
        else:
            policed += 1
    return policed


def symbol_words(rng, beats):
    return [rng.getrandbits(64) for _ in range(beats)]


async def send(env, channel, words, user=0):
    env.source.send_beats(channel, words, user)


async def send_symbol(env, rng, channel, symbol_type, beats):
    words = symbol_words(rng, beats)
    env.source.send_beats(channel, words[:1], 1 | (symbol_type << 1))
    env.source.send_beats(channel, words[1:], 0)


async def wait_idle(env, extra=32):
    while env.source.pending():
        await env.cycles(16)
    await env.cycles(extra)


@cocotb.test(**watchdog(150_000))
async def ring_size_formula(dut):
    env, host, _ = await start_env(dut, 45)
    log = dut._log
    faults = []

    # The cases must tell every misreading apart from the formula
    for name in ring_granules_misread(*RING_CASES[0]):
        if all(ring_granules_misread(*case)[name] == ring_granules(*case) for case in RING_CASES):
            faults.append(f"testbench: no ring case tells '{name}' from the formula")

    # Each case enables a fresh channel alone, with every granule free
    for index, (size, prefix, rate, depth) in enumerate(RING_CASES * 2):
        channel = index % NUM_CHANNELS
        expected = ring_granules(size, prefix, rate, depth)
        for _ in range(200):
            if await host.read(REG_FREE_GRANULES) == TOTAL_GRANULES:
                break
            await env.cycles(16)
        await host.shadow(channel, config_word(size=size), prefix=prefix, rate=rate, depth=depth)
        label = f"N {256 << size}, CP {prefix}, RATE {rate}, DEPTH {depth}"
        _, found = await expect_commit(host, channel, 0, log, label)
        faults += found
        ring = await host.read(channel_base(channel) + 0x4C)
        free = await host.read(REG_FREE_GRANULES)
        if ring != expected or free != TOTAL_GRANULES - expected:
            misread = [name for name, value in ring_granules_misread(size, prefix, rate, depth).items() if value == ring]
            faults.append(
                f"{label}: RING {ring}, FREE_GRANULES {free}, expected G = {expected}"
                + (f" (matches '{', '.join(misread)}')" if misread else "")
            )
        await host.shadow(channel, config_word(enable=0))
        _, found = await expect_commit(host, channel, 0, log, f"{label}, disable")
        faults += found
    for text in faults:
        log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(40_000))
async def commit_draining(dut):
    env, host, records = await start_env(dut, 37)
    log = dut._log
    await host.write(REG_IRQ_ENABLE, 0x7F)
    rng = random.Random(37)
    faults = []
    channel = 0
    env.source.set_rate(channel, 8192 / 65536)
    first = ring_granules(0, 0, 16384)
    second = ring_granules(0, 0, 8192)
    third = ring_granules(0, 0, 1024)
    assert len({first, second, third}) == 3

    await host.shadow(channel, config_word(size=0), rate=16384)
    _, found = await expect_commit(host, channel, 0, log, "enable")
    faults += found

    # One record waits without a credit in the first ring
    await send_symbol(env, rng, channel, 0, 128)
    await wait_idle(env)
    await host.shadow(channel, config_word(size=0), rate=8192)
    status, found = await expect_commit(host, channel, 0, log, "resize to 8192")
    faults += found
    if not status & 1:
        faults.append("resize of an enabled channel not PENDING")
    if await host.read(REG_FREE_GRANULES) != TOTAL_GRANULES - first - second:
        faults.append("FREE_GRANULES does not count both rings of a pending resize")

    # A tracking symbol applies it, and the first ring drains behind the waiting record
    await send_symbol(env, rng, channel, 2, 128)
    await wait_idle(env)
    status = await host.read(channel_base(channel) + CH_STATUS)
    if status & 1 or not status & (1 << 5):
        faults.append(f"after the tracking start mark STATUS is {status:#x}, expected PENDING low and DRAINING high")
    if await host.read(channel_base(channel) + 0x48) != 8192 or await host.read(channel_base(channel) + 0x4C) != second:
        faults.append("ACTIVE_RATE or RING not the applied configuration")
    await host.shadow(channel, config_word(size=0), rate=1024)
    _, found = await expect_commit(host, channel, DRAINING, log, "resize while draining")
    faults += found

    # Credits let both records out, the first ring returns, and the same resize is accepted
    await host.write(channel_base(channel) + CH_CREDIT, 2)
    for _ in range(400):
        if len(records) >= 2:
            break
        await env.cycles(16)
    if len(records) != 2:
        faults.append(f"{len(records)} records after two credits, expected 2")
    await env.cycles(64)
    status = await host.read(channel_base(channel) + CH_STATUS)
    if status & (1 << 5):
        faults.append(f"DRAINING still set after every record of the old ring left (STATUS {status:#x})")
    if await host.read(REG_FREE_GRANULES) != TOTAL_GRANULES - second:
        faults.append(f"FREE_GRANULES {await host.read(REG_FREE_GRANULES)} after the drain, expected {TOTAL_GRANULES - second}")
    _, found = await expect_commit(host, channel, 0, log, "resize after the drain")
    faults += found
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(60_000))
async def ingress_error_counters(dut):
    env, host, records = await start_env(dut, 38)
    log = dut._log
    rng = random.Random(38)
    faults = []

    framed, policed, disabled = 1, 2, 5
    env.source.set_rate(framed, 16384 / 65536)
    for channel in (policed, disabled):
        env.source.set_rate(channel, 2.0)
    await host.shadow(framed, config_word(size=0), prefix=16, rate=16384)
    faults += (await expect_commit(host, framed, 0, log, "framed channel"))[1]
    await host.shadow(policed, config_word(size=0), prefix=0, rate=1024, depth=64)
    faults += (await expect_commit(host, policed, 0, log, "policed channel"))[1]
    granules = ring_granules(0, 16, 16384)
    await env.cycles(200)

    symbol = 8 + 128
    # Beats before the first start mark, a good symbol, beats after it
    await send(env, framed, symbol_words(rng, 3))
    await send_symbol(env, rng, framed, 0, symbol)
    await send(env, framed, symbol_words(rng, 2))
    # A symbol cut short by the next start mark, which completes
    await send_symbol(env, rng, framed, 0, 50)
    await send_symbol(env, rng, framed, 2, symbol)
    # A reserved symbol, then good symbols until the ring is full
    await send_symbol(env, rng, framed, 3, symbol)
    # Every symbol fills one granule exactly, and the ring overruns only when a symbol needs a
    # granule that still holds unread data, so G symbols fit
    fitting = granules
    for _ in range(fitting - 2):
        await send_symbol(env, rng, framed, 0, symbol)
    # Two symbols that find the ring full
    await send_symbol(env, rng, framed, 0, symbol)
    await send_symbol(env, rng, framed, 1, symbol)
    await wait_idle(env, 200)

    # Policing: 64 tokens pay for 32 beats of a 40-beat burst, and the symbol is lost
    policed_cycles = []
    env.source.listeners.append(lambda cycle, channel, data, user: channel == policed and policed_cycles.append(cycle))
    await send_symbol(env, rng, policed, 0, 40)
    await wait_idle(env)
    # About five tokens later six more beats of that symbol come: two find tokens and are
    # dropped without a count, four find none and count DROP_POLICED only
    await env.cycles(max(0, policed_cycles[-1] + 278 - cycle_now()))
    await send(env, policed, symbol_words(rng, 6))
    await wait_idle(env)
    policed_drops = policed_beats(policed_cycles, rate=1024, depth=64)
    if policed_drops != 12:
        faults.append(f"testbench: policed beats {policed_drops} from the beat timing, planned 12")
    # Beats of a disabled channel
    await send(env, disabled, symbol_words(rng, 7), 1)
    await wait_idle(env, 100)

    expected = {
        framed: {DROP_IDLE: 5, DISCARD_SHORT: 1, DISCARD_RESERVED: 1, DISCARD_OVERRUN: 2, SYMBOL_ACCEPTED: fitting},
        policed: {DROP_POLICED: policed_drops, DISCARD_POLICED: 1},
        disabled: {DROP_DISABLED: 7},
    }
    for channel, counts in expected.items():
        seen = await host.counters(channel)
        wanted = [counts.get(k, 0) for k in range(COUNTERS)]
        if seen != wanted:
            faults.append(f"channel {channel}: counters {seen}, expected {wanted}")
        event = await host.read(channel_base(channel) + CH_EVENT)
        if not event & EVENT_ERROR:
            faults.append(f"channel {channel}: EVENT.ERROR not set ({event:#x})")
    if records:
        faults.append(f"{len(records)} records left without credits")

    # With credits the accepted symbols leave, numbered without gaps
    await host.write(channel_base(framed) + CH_CREDIT, 16)
    for _ in range(200):
        if len(records) >= fitting:
            break
        await env.cycles(32)
    numbers = [record.symbol for record in records]
    if numbers != list(range(fitting)) or any(record.channel != framed for record in records):
        faults.append(f"records {[(r.channel, r.symbol) for r in records]}, expected symbols 0..{fitting - 1} of channel {framed}")
    await send_symbol(env, rng, framed, 0, symbol)
    await wait_idle(env)
    for _ in range(100):
        if len(records) > fitting:
            break
        await env.cycles(32)
    if len(records) != fitting + 1 or records[-1].symbol != fitting:
        faults.append("the symbol after the ring drained did not leave as the next record")
    seen = await host.counters(framed)
    if seen[RECORD_SENT] != len(records) or seen[SYMBOL_ACCEPTED] != fitting + 1:
        faults.append(f"RECORD_SENT {seen[RECORD_SENT]} / SYMBOL_ACCEPTED {seen[SYMBOL_ACCEPTED]} after the drain")

    # COUNTER_CLEAR empties every counter
    await host.write(REG_CONTROL, 1)
    for channel in expected:
        seen = await host.counters(channel)
        if any(seen):
            faults.append(f"channel {channel}: counters {seen} after COUNTER_CLEAR")
    for text in faults:
        log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(30_000))
async def credit_overflow_and_load(dut):
    env, host, _ = await start_env(dut, 39)
    faults = []
    channel = 3
    credit = channel_base(channel) + CH_CREDIT
    await host.shadow(channel, config_word(size=0))
    faults += (await expect_commit(host, channel, 0, dut._log, "enable"))[1]

    async def transfer(count, expected_credit, expected_overflows):
        env.credits.send(channel, count)
        await env.cycles(8)
        value = await host.read(credit)
        overflows = (await host.counters(channel))[CREDIT_OVERFLOW]
        if value != expected_credit or overflows != expected_overflows:
            faults.append(
                f"transfer {count}: CREDIT {value}, CREDIT_OVERFLOW {overflows}, "
                f"expected {expected_credit} and {expected_overflows}"
            )

    await host.write(credit, 7)
    if await host.read(credit) != 7:
        faults.append("CREDIT load of 7 not read back")
    await transfer(200, 207, 0)
    await transfer(100, 255, 1)
    await transfer(1, 255, 2)
    await transfer(0, 255, 2)
    await host.write(credit, 0)
    await transfer(255, 255, 2)
    await host.write(credit, 54)
    await transfer(201, 255, 2)
    await transfer(0, 255, 2)
    await host.write(credit, 1)
    await transfer(3, 4, 2)
    if not await host.read(channel_base(channel) + CH_EVENT) & EVENT_ERROR:
        faults.append("CREDIT_OVERFLOW did not set EVENT.ERROR")
    for text in faults:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(250_000))
async def counter_saturation(dut):
    env, host, _ = await start_env(dut, 40)
    channel = 9
    env.source.set_rate(channel, 2.0)
    await send(env, channel, [0] * 65537)
    await wait_idle(env)
    seen = await host.counters(channel)
    expected = [0xFFFF] + [0] * (COUNTERS - 1)
    assert seen == expected, f"counters {seen} after 65,537 beats of a disabled channel, expected {expected}"


class PortDriver:
    """Sole driver of every input in the reset tests, cycle by cycle.

    It runs random traffic on s_axis, s_axis_credit and m_axis_tready, serves host reads and
    writes on independent AXI4-Lite read and write slots, drives rst_n, and checks every ready
    and valid while reset is asserted. Handshakes are judged on values sampled in the read-only
    phase before each edge.
    """

    INPUTS = ("s_axis_tready", "s_axis_credit_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")
    OUTPUTS = ("m_axis_tvalid", "s_axil_bvalid", "s_axil_rvalid", "irq")
    SAMPLED = INPUTS + OUTPUTS + (
        "rst_n",
        "s_axis_tvalid",
        "s_axis_credit_tvalid",
        "s_axil_rdata",
        "s_axil_rresp",
        "s_axil_bresp",
        "m_axis_tready",
        "m_axis_tlast",
    )

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.traffic = False
        self.cycle = 0
        self.faults = []
        self.reset_edges = 0
        self.reset_left = 0
        self.release_actions = None
        self.released = Event()
        self.release_cycle = None
        self.slowest = (0, None, 0, 0)
        self.records = 0
        self.queues = {"read": [], "write": []}
        self.slots = {"read": None, "write": None}
        self.symbol_left = {}
        self.last = None
        for name in ("s_axis_tvalid", "s_axis_credit_tvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"):
            getattr(dut, name).value = 0
        for name in ("s_axis_tdata", "s_axis_tdest", "s_axis_tuser", "s_axis_credit_tdata", "s_axis_credit_tdest"):
            getattr(dut, name).value = 0
        for name in ("s_axil_awaddr", "s_axil_wdata", "s_axil_araddr", "s_axil_awprot", "s_axil_arprot"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        dut.m_axis_tready.value = 1

    def reset(self, cycles, release_actions=None):
        """Assert rst_n for cycles edges; release_actions(driver) runs in the first cycle after."""
        self.reset_left = cycles
        self.release_actions = release_actions
        self.released.clear()

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            snap = self.last
            if snap is not None:
                self.take_transfers(snap)

            # Reset control
            if self.reset_left > 0:
                dut.rst_n.value = 0
                self.reset_left -= 1
                if self.reset_left == 0:
                    self.reset_left = -1
            elif self.reset_left == -1:
                self.reset_left = 0
                dut.rst_n.value = 1
                self.release_cycle = self.cycle
                self.stop_traffic()
                for kind in self.queues:
                    self.queues[kind].clear()
                if self.release_actions is not None:
                    self.release_actions(self)
                    self.release_actions = None
                self.released.set()

            for kind in ("read", "write"):
                if self.slots[kind] is None and self.queues[kind]:
                    self.start_access(self.queues[kind].pop(0))
            if self.traffic:
                self.drive_traffic()

            await ReadOnly()
            self.last = {name: int(getattr(dut, name).value) for name in self.SAMPLED}
            if not self.last["rst_n"]:
                self.check_reset(snap is not None and not snap["rst_n"])

    def take_transfers(self, snap):
        dut = self.dut
        if not snap["rst_n"]:
            for kind, request in self.slots.items():
                if request is not None:
                    request["lost"] = True
                    self.slots[kind] = None
            dut.s_axil_arvalid.value = 0
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            return
        if snap["m_axis_tvalid"] and snap["m_axis_tready"] and snap["m_axis_tlast"]:
            self.records += 1
        read = self.slots["read"]
        if read is not None:
            if not read["address_done"] and snap["s_axil_arready"]:
                read["address_done"] = True
                dut.s_axil_arvalid.value = 0
            elif read["address_done"] and snap["s_axil_rvalid"]:
                read.update(data=snap["s_axil_rdata"], resp=snap["s_axil_rresp"], end=self.cycle)
                self.slots["read"] = None
        write = self.slots["write"]
        if write is not None:
            if not write["address_done"] and snap["s_axil_awready"]:
                write["address_done"] = True
                dut.s_axil_awvalid.value = 0
            if not write["data_done"] and snap["s_axil_wready"]:
                write["data_done"] = True
                dut.s_axil_wvalid.value = 0
            elif write["address_done"] and write["data_done"] and write.get("sent") and snap["s_axil_bvalid"]:
                write.update(resp=snap["s_axil_bresp"], end=self.cycle)
                self.slots["write"] = None
            if write["address_done"] and write["data_done"]:
                write["sent"] = True

    def start_access(self, request):
        dut = self.dut
        request.update(start=self.cycle, address_done=False, data_done=False)
        self.slots[request["kind"]] = request
        if request["kind"] == "read":
            dut.s_axil_araddr.value = request["address"]
            dut.s_axil_arvalid.value = 1
        else:
            dut.s_axil_awaddr.value = request["address"]
            dut.s_axil_wdata.value = request["data"]
            dut.s_axil_wstrb.value = request.get("strobe", 0xF)
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1

    def drive_traffic(self):
        dut = self.dut
        if self.rng.random() < 0.3:
            channel = self.rng.choice((0, 1, 4))
            left = self.symbol_left.get(channel, 0)
            self.symbol_left[channel] = 127 if left == 0 else left - 1
            dut.s_axis_tdest.value = channel
            dut.s_axis_tdata.value = self.rng.getrandbits(64)
            dut.s_axis_tuser.value = int(left == 0)
            dut.s_axis_tvalid.value = 1
        else:
            dut.s_axis_tvalid.value = 0
        dut.s_axis_credit_tvalid.value = int(self.rng.random() < 0.3)
        dut.s_axis_credit_tdest.value = self.rng.choice((0, 1))
        dut.s_axis_credit_tdata.value = 1
        dut.m_axis_tready.value = int(self.rng.random() < 0.6)
        if self.slots["read"] is None and not self.queues["read"]:
            self.queues["read"].append({"kind": "read", "address": channel_base(0) + CH_STATUS})
        if self.slots["write"] is None and not self.queues["write"]:
            address = self.rng.choice((REG_IRQ_ENABLE, channel_base(3) + 0x14, table_base(3) + 0x40))
            self.queues["write"].append({"kind": "write", "address": address, "data": self.rng.getrandbits(12)})

    def stop_traffic(self):
        self.traffic = False
        self.symbol_left = {}
        dut = self.dut
        dut.s_axis_tvalid.value = 0
        dut.s_axis_credit_tvalid.value = 0
        dut.m_axis_tready.value = 1

    def check_reset(self, after_reset_edge):
        self.reset_edges += 1
        # No input is accepted at an edge that sees reset
        for name in self.INPUTS:
            if self.last[name]:
                self.faults.append(f"cycle {self.cycle}: {name} high while rst_n is low")
        # Outputs are quiet once a reset edge has passed
        if after_reset_edge:
            for name in self.OUTPUTS:
                if self.last[name]:
                    self.faults.append(f"cycle {self.cycle}: {name} high after a reset edge")

    async def wait_release(self, timeout=1000):
        """Wait for the end of the reset started with reset(); fails after timeout cycles. The
        caller resumes in the cycle of the release, as the first-cycle tests need."""
        await First(self.released.wait(), ClockCycles(self.dut.clk, timeout))
        if not self.released.is_set():
            raise AssertionError(f"reset did not end within {timeout} cycles")

    def request(self, kind, address, data=0, strobe=0xF):
        request = {"kind": kind, "address": address, "data": data, "strobe": strobe}
        self.queues[kind].append(request)
        return request

    async def wait(self, request, timeout=2000):
        for _ in range(timeout):
            await RisingEdge(self.dut.clk)
            if request.get("lost"):
                raise AssertionError(f"host {request['kind']} of {request['address']:#06x} lost to a reset")
            if "end" in request:
                latency = request["end"] - request["start"]
                if latency > self.slowest[0]:
                    self.slowest = (latency, request["kind"], request["address"], request["start"])
                return request
        raise AssertionError(f"host {request['kind']} of {request['address']:#06x} took over {timeout} cycles")

    async def read(self, address):
        request = await self.wait(self.request("read", address))
        assert request["resp"] == OKAY, f"read of {address:#06x} answered {request['resp']}"
        return request["data"]

    async def write(self, address, value):
        request = await self.wait(self.request("write", address, value))
        assert request["resp"] == OKAY, f"write of {address:#06x} answered {request['resp']}"

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)


async def start_ports(dut, seed):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    ports = PortDriver(dut, seed)
    dut.rst_n.value = 0
    cocotb.start_soon(ports.run())
    ports.reset(16)
    await ports.wait_release()
    await ports.cycles(2)
    ports.faults.clear()
    ports.reset_edges = 0
    return ports


async def enable_channel(ports, channel, credit=None):
    base = channel_base(channel)
    await ports.write(base + CH_CONFIG, config_word(size=0))
    await ports.write(base + CH_RATE, 16384)
    await ports.write(base + CH_DEPTH, 128)
    await ports.write(base + 0x18, 0x1100)
    if credit is not None:
        await ports.write(base + CH_CREDIT, credit)
    await ports.write(base + CH_COMMIT, 1)
    for _ in range(400):
        status = await ports.read(base + CH_STATUS)
        if not status & 2:
            break
    assert status_reason(status) == 0 and status & (1 << 8), f"channel {channel} not enabled ({status:#x})"


async def traffic_until_records(ports, minimum_records=2, timeout=40000):
    """Run traffic until records are leaving and one is in the middle of its transfer."""
    for channel in (0, 1):
        await enable_channel(ports, channel, credit=4)
    await ports.write(REG_IRQ_ENABLE, 0x7F)
    ports.traffic = True
    dut = ports.dut
    for _ in range(timeout):
        await RisingEdge(dut.clk)
        if ports.records >= minimum_records and ports.last["m_axis_tvalid"] and not ports.last["m_axis_tlast"]:
            return
    raise AssertionError(f"only {ports.records} records left under traffic")


async def reset_and_wait(ports, cycles, release_actions=None):
    ports.reset(cycles, release_actions)
    await ports.wait_release()


@cocotb.test(**watchdog(150_000))
async def reset_in_mid_traffic(dut):
    ports = await start_ports(dut, 41)
    await traffic_until_records(ports)

    # Every source keeps driving through the reset and stops as it ends
    await reset_and_wait(ports, 8)
    faults = list(ports.faults)
    if ports.reset_edges != 8:
        faults.append(f"reset seen on {ports.reset_edges} edges, expected 8")

    # Nothing from before the reset comes out afterwards
    records = ports.records
    await ports.cycles(3000)
    if ports.records != records or ports.last["m_axis_tvalid"]:
        faults.append("m_axis sent data after reset with every channel disabled")
    faults += await check_reset_values(ports.read, dut._log)

    # Credits are void: a symbol waits until a credit is loaded again
    await enable_channel(ports, 0)
    for beat in range(128):
        dut.s_axis_tdest.value = 0
        dut.s_axis_tdata.value = ports.rng.getrandbits(64)
        dut.s_axis_tuser.value = int(beat == 0)
        dut.s_axis_tvalid.value = 1
        await RisingEdge(dut.clk)
        # One beat per 8 cycles is the channel's rate of 0.25 samples per cycle
        dut.s_axis_tvalid.value = 0
        await ports.cycles(7)
    await ports.cycles(3000)
    if ports.records != records:
        faults.append("record left after reset without a credit")
    await ports.write(channel_base(0) + CH_CREDIT, 1)
    await ports.cycles(3000)
    if ports.records != records + 1:
        faults.append(f"{ports.records - records} records after one credit load, expected 1")
    for text in faults[:20]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def first_cycle_accesses(ports):
    dut = ports.dut
    dut.s_axis_tdest.value = 6
    dut.s_axis_tdata.value = 0x1234
    dut.s_axis_tuser.value = 0
    dut.s_axis_tvalid.value = 1
    dut.s_axis_credit_tdest.value = 2
    dut.s_axis_credit_tdata.value = 5
    dut.s_axis_credit_tvalid.value = 1
    ports.first_write = ports.request("write", REG_IRQ_ENABLE, 0x55)
    ports.first_read = ports.request("read", REG_ID)


@cocotb.test(**watchdog(100_000))
async def access_in_first_cycle_after_reset(dut):
    ports = await start_ports(dut, 42)
    await traffic_until_records(ports)
    await reset_and_wait(ports, 8, first_cycle_accesses)
    faults = await first_cycle_faults(dut, ports)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(100_000))
async def access_in_first_cycle_after_one_cycle_reset(dut):
    """rst_n is low for one edge only, in mid-traffic, so the readies must drop at the very
    edge that sees it."""
    ports = await start_ports(dut, 45)
    await traffic_until_records(ports)
    await reset_and_wait(ports, 1, first_cycle_accesses)
    faults = await first_cycle_faults(dut, ports)
    if ports.reset_edges != 1:
        faults.append(f"reset seen on {ports.reset_edges} edges, expected 1")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(100_000))
async def access_in_first_cycle_after_power_on(dut):
    """The reset from the random initial state, with every ready and valid checked from the
    first edge on and the same accesses in the first cycle after it."""
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    ports = PortDriver(dut, 46)
    dut.rst_n.value = 0
    cocotb.start_soon(ports.run())
    ports.reset(16, first_cycle_accesses)
    await ports.wait_release()
    faults = await first_cycle_faults(dut, ports)
    if ports.reset_edges != 16:
        faults.append(f"reset seen on {ports.reset_edges} edges, expected 16")
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


async def first_cycle_faults(dut, ports):
    """Checks of the accesses that first_cycle_accesses put in the first cycle after a reset;
    returns the faults, with those of the reset itself."""
    # One beat and one credit transfer go in the first cycle, then the inputs go quiet
    await ReadOnly()
    faults = list(ports.faults)
    if not int(dut.s_axis_tready.value) or not int(dut.s_axis_credit_tready.value):
        faults.append("s_axis_tready or s_axis_credit_tready low in the first cycle after reset")
    if not int(dut.s_axil_arvalid.value) or not int(dut.s_axil_awvalid.value):
        faults.append("testbench did not present the host accesses in the first cycle")
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
        if not int(getattr(dut, name).value):
            faults.append(f"{name} low in the first cycle after reset")
    await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_credit_tvalid.value = 0

    write = await ports.wait(ports.first_write)
    read = await ports.wait(ports.first_read)
    if write["resp"] != OKAY:
        faults.append(f"first write after reset answered {write['resp']}")
    if read["resp"] != OKAY or read["data"] != ID_VALUE:
        faults.append(f"first read after reset gave {read['data']:#x} ({read['resp']})")
    dut._log.info(f"first write done after {write['end'] - write['start']} cycles, read after {read['end'] - read['start']}")

    # The three effects, and every other register at its reset value
    if await ports.read(REG_IRQ_ENABLE) != 0x55:
        faults.append("IRQ_ENABLE write in the first cycle after reset lost")
    if await ports.read(channel_base(2) + CH_CREDIT) != 5:
        faults.append("credit transfer in the first cycle after reset lost")
    if (await ports.read(channel_base(6) + CH_COUNTER)) & 0xFFFF != 1:
        faults.append("beat in the first cycle after reset not counted as DROP_DISABLED")
    if await ports.read(channel_base(6) + CH_EVENT) != EVENT_ERROR:
        faults.append("DROP_DISABLED did not set EVENT.ERROR alone")
    if await ports.read(REG_IRQ_STATUS) != 1 << 6 or not int(dut.irq.value):
        faults.append("EVENT.ERROR with its enable bit set did not raise IRQ_STATUS[6] and irq")
    skip = {
        REG_IRQ_ENABLE,
        REG_IRQ_STATUS,
        channel_base(2) + CH_CREDIT,
        channel_base(6) + CH_COUNTER,
        channel_base(6) + CH_EVENT,
    }
    faults += await check_reset_values(ports.read, dut._log, skip)
    latency, kind, address, start = ports.slowest
    dut._log.info(f"slowest host access: {kind} of {address:#06x} started at cycle {start}, {latency} cycles")
    for text in faults[:20]:
        dut._log.error(text)
    return faults


@cocotb.test(**watchdog(20_000))
async def table_write_during_apply(dut):
    env, host, _ = await start_env(dut, 43)
    channel = 2
    tables = table_base(channel)
    for i in range(4):
        await host.write(tables + 4 * i, 10 * (i + 1))
    await host.shadow(channel, config_word(size=0), acq=4)

    # The enable applies at once and copies the table; the host writes the shadow meanwhile
    await host.write(channel_base(channel) + CH_COMMIT, 1)
    for i in range(4):
        await host.write(tables + 4 * i, 99 - i)
    await env.cycles(100)
    status = await host.read(channel_base(channel) + CH_STATUS)
    shadow = [await host.read(tables + 4 * i) for i in range(4)]
    assert status_reason(status) == 0 and status & (1 << 8), f"enable not applied (STATUS {status:#x})"
    assert shadow == [99, 98, 97, 96], f"shadow table reads {shadow} after writes during the apply"


TABLE_CLEAR_CYCLES = 768
CHECK_CYCLES = 64


async def start_commit(ports, channel):
    """Write the shadow of an enable and COMMIT; returns the COMMIT write request."""
    base = channel_base(channel)
    await ports.write(base + CH_CONFIG, config_word(size=0))
    await ports.write(base + CH_RATE, 16384)
    await ports.write(base + CH_DEPTH, 128)
    await ports.write(base + 0x18, 0x1100)
    return await ports.wait(ports.request("write", base + CH_COMMIT, 1))


async def check_commit(ports, channel, commit, ready_cycle, label):
    """CHECKING must be low CHECK_CYCLES after the later of the COMMIT write and ready_cycle."""
    base = channel_base(channel)
    deadline = max(commit["end"], ready_cycle) + CHECK_CYCLES
    if ports.cycle < deadline:
        await ports.cycles(deadline - ports.cycle)
    status = await ports.read(base + CH_STATUS)
    faults = []
    if status & 2:
        for _ in range(1000):
            status = await ports.read(base + CH_STATUS)
            if not status & 2:
                break
        faults.append(
            f"{label}: commit written at cycle {commit['end']}, CHECKING still set at cycle {deadline} "
            f"and low only by cycle {ports.cycle}"
        )
    if status_reason(status) != 0 or not status & (1 << 8):
        faults.append(f"{label}: STATUS {status:#x} after an enable commit")
    return faults


@cocotb.test(**watchdog(20_000))
async def commit_check_time(dut):
    ports = await start_ports(dut, 44)
    release = ports.release_cycle
    clear_end = release + TABLE_CLEAR_CYCLES
    faults = []

    # The first commit arrives while the tables are cleared and may wait for the clear
    first = await start_commit(ports, 0)

    # Other registers are served at once meanwhile, pilot table accesses wait for the clear
    table_write = ports.request("write", table_base(5) + 0x10, 0x123)
    identity = await ports.wait(ports.request("read", REG_ID))
    if identity["data"] != ID_VALUE or identity["end"] - identity["start"] > 32:
        faults.append(
            f"ID read started at cycle {identity['start']} during the clear gave {identity['data']:#x} "
            f"after {identity['end'] - identity['start']} cycles"
        )
    table_read = await ports.wait(ports.request("read", table_base(5) + 0x14))
    table_write = await ports.wait(table_write)
    if table_write["start"] >= clear_end or first["end"] >= clear_end:
        faults.append("testbench: the first commit or the table write did not start during the clear")
    if table_write["resp"] != OKAY or table_read["resp"] != OKAY or table_read["data"] != 0:
        faults.append(
            f"table accesses during the clear: write answered {table_write['resp']}, "
            f"read answered {table_read['resp']} with {table_read['data']:#x}"
        )
    dut._log.info(
        f"reset ended at cycle {release}; during the clear the table write took "
        f"{table_write['end'] - table_write['start']} cycles and the table read {table_read['end'] - table_read['start']}"
    )
    faults += await check_commit(ports, 0, first, clear_end, "commit during the table clear")
    await ports.cycles(max(0, clear_end + 16 - ports.cycle))
    kept = await ports.read(table_base(5) + 0x10)
    if kept != 0x123:
        faults.append(f"table write made during the clear reads {kept:#x} after it, expected 0x123")

    # A commit that starts after the clear gets the plain 64-cycle bound
    second = await start_commit(ports, 1)
    if second["start"] < clear_end:
        faults.append("testbench: second commit started before the clear ended")
    faults += await check_commit(ports, 1, second, 0, "commit after the table clear")
    for text in faults:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def version_faults(value, label):
    block, major, minor = value >> 16, (value >> 8) & 0xFF, value & 0xFF
    if (block, major, minor) == (VERSION_BLOCK, VERSION_MAJOR, VERSION_MINOR):
        return []
    return [f"{label}: VERSION reads {value:#010x}, block {block:#06x} at {major}.{minor}, "
            f"expected block {VERSION_BLOCK:#06x} at {VERSION_MAJOR}.{VERSION_MINOR}"]


def header_faults():
    """The register header must give VERSION the address, fields and value of the map."""
    defines = {name: int(value, 16) for name, value in
               re.findall(r"#define\s+(MCF_VERSION\w*)\s+0x([0-9A-Fa-f]+)u", HEADER.read_text())}
    defines.update({name: int(value) for name, value in
                    re.findall(r"#define\s+(MCF_VERSION\w*_SHIFT)\s+(\d+)\b", HEADER.read_text())})
    expected = {
        "MCF_VERSION": REG_VERSION,
        "MCF_VERSION_VALUE": VERSION_VALUE,
        "MCF_VERSION_MINOR_MASK": 0xFF,
        "MCF_VERSION_MINOR_SHIFT": 0,
        "MCF_VERSION_MAJOR_MASK": 0xFF00,
        "MCF_VERSION_MAJOR_SHIFT": 8,
        "MCF_VERSION_BLOCK_MASK": 0xFFFF0000,
        "MCF_VERSION_BLOCK_SHIFT": 16,
    }
    return [f"{HEADER.name}: {name} is {defines.get(name)}, expected {value:#x}"
            for name, value in expected.items() if defines.get(name) != value]


@cocotb.test(**watchdog(100_000))
async def version_register(dut):
    """VERSION reads block 0x4D43 at 1.0 in the first cycle after the power-on reset, under
    traffic, and in the first cycle after a reset in mid-traffic. Writes to it, whole or one
    byte lane at a time, answer OKAY and change nothing in the map."""
    faults = header_faults()
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    ports = PortDriver(dut, 47)
    dut.rst_n.value = 0
    cocotb.start_soon(ports.run())
    first = {}

    def read_version(driver):
        first["read"] = driver.request("read", REG_VERSION)
        first["write"] = driver.request("write", REG_VERSION, 0xFFFFFFFF)

    async def first_accesses(label):
        read = await ports.wait(first["read"])
        write = await ports.wait(first["write"])
        found = []
        if read["start"] != ports.release_cycle or write["start"] != ports.release_cycle:
            found.append(f"testbench: {label} accesses did not start in the first cycle")
        if read["resp"] != OKAY or write["resp"] != OKAY:
            found.append(f"{label}: read answered {read['resp']}, write answered {write['resp']}")
        found += version_faults(read["data"], f"{label}, first cycle")
        found += version_faults(await ports.read(REG_VERSION), f"{label}, after the first-cycle write")
        return found

    # Power-on reset
    ports.reset(16, read_version)
    await ports.wait_release()
    faults += await first_accesses("power-on reset")

    # Writes whole and by byte lane
    for pattern in (0xFFFFFFFF, 0, 0xB2BF3EFE, 0x4D430101):
        response = await ports.wait(ports.request("write", REG_VERSION, pattern))
        if response["resp"] != OKAY:
            faults.append(f"write of {pattern:#x} answered {response['resp']}")
        faults += version_faults(await ports.read(REG_VERSION), f"after a write of {pattern:#x}")
    for lane in range(4):
        response = await ports.wait(ports.request("write", REG_VERSION, 0x5A5A5A5A, strobe=1 << lane))
        if response["resp"] != OKAY:
            faults.append(f"write of lane {lane} answered {response['resp']}")
        faults += version_faults(await ports.read(REG_VERSION), f"after a write of lane {lane}")
    faults += await check_reset_values(ports.read, dut._log)

    # Under traffic, then a reset in its middle
    await traffic_until_records(ports)
    await ports.write(REG_VERSION, 0)
    faults += version_faults(await ports.read(REG_VERSION), "under traffic")
    await reset_and_wait(ports, 8, read_version)
    faults += await first_accesses("reset in mid-traffic")
    faults += list(ports.faults)
    faults += await check_reset_values(ports.read, dut._log)
    for text in faults[:20]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
