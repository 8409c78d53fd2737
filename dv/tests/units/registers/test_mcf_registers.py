"""Unit tests of mcf_registers."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiResp

from registers_env import (
    ACQ_ENTRIES, CREDIT_ADD, RESERVE_TIMEOUT_RESET, ACQ_CONFIG, ACQ_THRESHOLD, ACTIVE_CONFIG, ACTIVE_PREFIX, ACTIVE_RATE, CHANNEL_RW_MASKS,
    COMMIT, CONFIG, CONTROL, COUNT_ACQ_NO_PILOT, COUNT_ACQ_SPLIT, COUNT_ACQ_SUCCESS,
    COUNT_LOCK_LOSS, COUNTER, COUNTERS, CREDIT, DEPTH, ERROR_COUNTERS, EVENT, EVENT_ACQ_DONE,
    EVENT_ACQ_FAILED, EVENT_COMMIT_ACCEPTED, EVENT_COMMIT_REJECTED, EVENT_ERROR, EVENT_LOCK_LOST,
    EVENT_LOCKED, FREE_GRANULES, ID, ID_VALUE, IRQ_ENABLE, IRQ_STATUS, NCO_CURRENT,
    NCO_FREQUENCY, NUM_CHANNELS, NUM_RETENTION, PARAMS, PERF_BUSY, PERF_READY, PREFIX, RATE,
    VERSION, VERSION_VALUE,
    REASON_DRAINING, REASON_GAINS, REASON_MEMORY, REASON_NONE, REASON_PENDING, REASON_RANGE,
    REASON_RATE,
    RESERVE_TIMEOUT, RESULT, RING, SHADOW_MASKS, STATE_LOCKED, STATUS, STATUS_CHECKING,
    STATUS_DRAINING, STATUS_ENABLED, STATUS_PENDING, STATUS_REASON_SHIFT, STATUS_STATE_SHIFT,
    TABLE_ENTRIES, TOTAL_GRANULES, TOTAL_RATE, TRACK_CONFIG, TRACK_FLOOR, TRACK_GAINS,
    TRACK_LIMITS, Env, Settings, ceil_div, channel_address, gains_ok, lane_mask, range_ok,
    ring_granules,
    table_address)

REPO_ROOT = Path(__file__).resolve().parents[4]

CONTIGUOUS_STROBES = [0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE, 0xF]


def random_strobe(rng):
    return rng.choice(CONTIGUOUS_STROBES)


def stable_gains(bits):
    """TRACK_GAINS from 32 random bits, folded to KI > 0 and 2 KP + KI < 2 so that any
    MODE passes GAINS."""
    ki = (bits >> 16) or 1
    kp = (bits & 0xFFFF) % ((2 * 65536 - 1 - ki) // 2 + 1)
    return kp | (ki << 16)


def valid_settings(rng, size=None, enable=1, mode=None):
    s = Settings()
    size = rng.randrange(4) if size is None else size
    n = 256 << size
    mode = rng.randrange(2) if mode is None else mode
    s.words[CONFIG] = enable | (mode << 1) | (size << 2) | (rng.randrange(5) << 4)
    s.words[PREFIX] = 2 * rng.randrange(n // 8 + 1)
    s.words[RATE] = rng.randint(1024, 16384)
    s.words[DEPTH] = rng.randint(2, 128)
    s.words[ACQ_CONFIG] = rng.randint(0, 32) | (rng.randint(0, 31) << 8)
    s.words[ACQ_THRESHOLD] = rng.getrandbits(32)
    s.words[TRACK_CONFIG] = (rng.randint(0, 16) | (rng.randint(1, 15) << 8)
                             | (rng.randint(1, 15) << 12))
    s.words[TRACK_GAINS] = stable_gains(rng.getrandbits(32))
    s.words[TRACK_LIMITS] = rng.getrandbits(32)
    s.words[TRACK_FLOOR] = rng.getrandbits(16)
    return s


def valid_table(rng, size):
    n = 256 << size
    table = [rng.randrange(n) for _ in range(32)]
    table += sorted(rng.sample(range(n), 16))
    return table


async def program(env, channel, settings, table=None, table_model=None, table_locked=False):
    """Writes the shadow registers and the table. A locked table answers SLVERR and keeps
    its content, so the model is left alone then."""
    for offset in SHADOW_MASKS:
        await env.write_ok(channel_address(channel, offset), settings.words[offset])
    if table is not None:
        for index, position in enumerate(table):
            if table_locked:
                response = await env.write(table_address(channel, index), position)
                assert response == AxiResp.SLVERR, \
                    f"table {channel}/{index} write while pending answered {response}"
                continue
            await env.write_ok(table_address(channel, index), position)
            if table_model is not None:
                table_model[channel][index] = position


class CommitChecker:
    """Predicts every commit from the specification and checks the outcome."""

    def __init__(self, env):
        self.env = env
        self.shadow = [Settings() for _ in range(NUM_CHANNELS)]
        self.tables = [[0] * TABLE_ENTRIES for _ in range(NUM_CHANNELS)]
        self.reasons = {}

    async def program(self, channel, settings, table=None):
        self.shadow[channel] = settings.copy()
        locked = self.env.ingress.pending[channel] is not None
        await program(self.env, channel, settings, table, self.tables, locked)

    def expect(self, channel):
        ingress = self.env.ingress
        s = self.shadow[channel]
        if not s.enable:
            return REASON_NONE, 0, 0, 1
        if not range_ok(s, self.tables[channel]):
            return REASON_RANGE, None, None, None
        if not gains_ok(s):
            return REASON_GAINS, None, None, None
        if ingress.pending[channel] is not None:
            return REASON_PENDING, None, None, None
        others = sum(ingress.effective_rate(c) for c in range(NUM_CHANNELS) if c != channel)
        if others + s.rate > 65536:
            return REASON_RATE, None, None, None
        granules = ring_granules(s.size, s.prefix, s.rate, s.depth)
        enabled = ingress.enabled[channel]
        new_ring = int(not enabled or granules != ingress.active_granules(channel))
        if new_ring and ingress.draining[channel]:
            return REASON_DRAINING, None, None, None
        if new_ring and granules > ingress.free:
            return REASON_MEMORY, None, None, None
        return REASON_NONE, granules, new_ring, int(not enabled)

    async def commit(self, channel, expected_reason=None):
        env = self.env
        reason, granules, new_ring, immediate = self.expect(channel)
        if expected_reason is not None:
            assert reason == expected_reason, f"case setup gives reason {reason}"
        commits_before = len(env.ingress.commits)
        await env.write_ok(channel_address(channel, EVENT), 0x3)
        await env.write_ok(channel_address(channel, COMMIT), 1)
        status = await env.wait_check(channel)
        got_reason = (status >> STATUS_REASON_SHIFT) & 7
        assert got_reason == reason, f"channel {channel}: REASON {got_reason}, expected {reason}"
        event = await env.read_ok(channel_address(channel, EVENT))
        new_commits = env.ingress.commits[commits_before:]
        if reason == REASON_NONE:
            assert event & 3 == EVENT_COMMIT_ACCEPTED, f"EVENT 0x{event:x}"
            assert len(new_commits) == 1
            commit = new_commits[0]
            assert commit.channel == channel
            assert commit.config == self.shadow[channel].config_word()
            assert commit.granules == granules, f"G {commit.granules}, expected {granules}"
            assert commit.new_ring == new_ring
            assert commit.immediate == immediate
        else:
            assert event & 3 == EVENT_COMMIT_REJECTED, f"EVENT 0x{event:x}"
            assert not new_commits
        self.reasons[reason] = self.reasons.get(reason, 0) + 1
        return reason, status


def bits_of(value, width):
    return [(value >> k) & 1 for k in range(width)]


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_header_matches_map(dut):
    """The C header carries the register map used here."""
    env = Env(dut)
    await env.start(with_master=False)
    text = (REPO_ROOT / "sw" / "mcf_regs.h").read_text()
    defines = {name: int(value, 0) for name, value in
               re.findall(r"#define\s+(MCF_\w+)\s+\(?\s*(0x[0-9A-Fa-f]+|\d+)u?\s*\)?\s*$",
                          text, re.M)}
    expected = {
        "MCF_ID": ID, "MCF_PARAMS": PARAMS, "MCF_CONTROL": CONTROL, "MCF_IRQ_ENABLE": IRQ_ENABLE,
        "MCF_IRQ_STATUS": IRQ_STATUS, "MCF_FREE_GRANULES": FREE_GRANULES,
        "MCF_TOTAL_RATE": TOTAL_RATE, "MCF_RESERVE_TIMEOUT": RESERVE_TIMEOUT,
        "MCF_PERF_READY": PERF_READY, "MCF_PERF_BUSY": PERF_BUSY, "MCF_ID_VALUE": ID_VALUE,
        "MCF_VERSION": VERSION, "MCF_VERSION_VALUE": VERSION_VALUE,
        "MCF_CH_CONFIG": CONFIG, "MCF_CH_PREFIX": PREFIX, "MCF_CH_RATE": RATE,
        "MCF_CH_DEPTH": DEPTH, "MCF_CH_ACQ_CONFIG": ACQ_CONFIG,
        "MCF_CH_ACQ_THRESHOLD": ACQ_THRESHOLD, "MCF_CH_TRACK_CONFIG": TRACK_CONFIG,
        "MCF_CH_TRACK_GAINS": TRACK_GAINS, "MCF_CH_TRACK_LIMITS": TRACK_LIMITS,
        "MCF_CH_TRACK_FLOOR": TRACK_FLOOR, "MCF_CH_COMMIT": COMMIT, "MCF_CH_STATUS": STATUS,
        "MCF_CH_NCO_FREQUENCY": NCO_FREQUENCY, "MCF_CH_NCO_CURRENT": NCO_CURRENT,
        "MCF_CH_CREDIT": CREDIT, "MCF_CH_EVENT": EVENT, "MCF_CH_ACTIVE_CONFIG": ACTIVE_CONFIG,
        "MCF_CH_ACTIVE_PREFIX": ACTIVE_PREFIX, "MCF_CH_ACTIVE_RATE": ACTIVE_RATE,
        "MCF_CH_RING": RING, "MCF_CH_CREDIT_ADD": CREDIT_ADD, "MCF_CH_RESULT0": RESULT, "MCF_CH_COUNTER0": COUNTER,
        "MCF_CH_BASE": 0x1000, "MCF_CH_STRIDE": 0x100, "MCF_PILOT_BASE": 0x2000,
        "MCF_PILOT_STRIDE": 0x100, "MCF_PILOT_TRACK0": 0x80,
        "MCF_STATUS_REASON_SHIFT": STATUS_REASON_SHIFT,
        "MCF_STATUS_STATE_SHIFT": STATUS_STATE_SHIFT,
        "MCF_STATUS_PENDING": STATUS_PENDING, "MCF_STATUS_CHECKING": STATUS_CHECKING,
        "MCF_STATUS_DRAINING": STATUS_DRAINING, "MCF_STATUS_ENABLED": STATUS_ENABLED,
        "MCF_EVENT_COMMIT_ACCEPTED": EVENT_COMMIT_ACCEPTED,
        "MCF_EVENT_COMMIT_REJECTED": EVENT_COMMIT_REJECTED,
        "MCF_EVENT_ACQ_DONE": EVENT_ACQ_DONE, "MCF_EVENT_ACQ_FAILED": EVENT_ACQ_FAILED,
        "MCF_EVENT_LOCKED": EVENT_LOCKED, "MCF_EVENT_LOCK_LOST": EVENT_LOCK_LOST,
        "MCF_EVENT_ERROR": EVENT_ERROR, "MCF_REASON_RANGE": REASON_RANGE,
        "MCF_REASON_RATE": REASON_RATE, "MCF_REASON_MEMORY": REASON_MEMORY,
        "MCF_REASON_PENDING": REASON_PENDING, "MCF_REASON_DRAINING": REASON_DRAINING,
        "MCF_REASON_GAINS": REASON_GAINS,
        "MCF_COUNT_ACQ_SUCCESS": COUNT_ACQ_SUCCESS, "MCF_COUNT_LOCK_LOSS": COUNT_LOCK_LOSS,
        "MCF_COUNTERS": COUNTERS, "MCF_RESERVE_TIMEOUT_RESET": RESERVE_TIMEOUT_RESET,
        "MCF_CREDIT_ADD_MASK": 0x1FF, "MCF_ACQ_DETECT_FRACTION": 8,
        "MCF_ACQ_SPLIT_FRACTION": 16, "MCF_RESULT_ERROR": 2, "MCF_RESULT1_DELTA_FRACTION": 13,
        "MCF_RESULT2_FRACTION": 28,
    }
    for name, value in expected.items():
        assert name in defines, f"{name} missing from the header"
        assert defines[name] == value, f"{name} = 0x{defines[name]:x}, map says 0x{value:x}"


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_reset_values(dut):
    """Every register and table entry reads its reset value."""
    env = Env(dut)
    await env.start()
    expected_globals = {
        ID: ID_VALUE, PARAMS: NUM_CHANNELS | (NUM_RETENTION << 8) | (TOTAL_GRANULES << 16),
        CONTROL: 0, IRQ_ENABLE: 0, IRQ_STATUS: 0, FREE_GRANULES: TOTAL_GRANULES,
        TOTAL_RATE: 0, RESERVE_TIMEOUT: RESERVE_TIMEOUT_RESET, PERF_READY: 0, PERF_BUSY: 0,
        VERSION: VERSION_VALUE,
    }
    for address, value in expected_globals.items():
        got = await env.read_ok(address)
        assert got == value, f"0x{address:04x} reads 0x{got:x}, reset value 0x{value:x}"
    assert int(dut.reserve_timeout.value) == RESERVE_TIMEOUT_RESET
    assert int(dut.irq.value) == 0
    assert int(dut.acquisition_config.value) == 0
    assert int(dut.tracking_config.value) == 0
    offsets = list(range(0, CREDIT_ADD + 4, 4)) + list(range(RESULT, RESULT + 32, 4)) + \
        list(range(COUNTER, COUNTER + 4 * COUNTERS, 4))
    for channel in range(NUM_CHANNELS):
        for offset in offsets:
            got = await env.read_ok(channel_address(channel, offset))
            assert got == 0, f"channel {channel} offset 0x{offset:02x} reads 0x{got:x}"
        for index in range(TABLE_ENTRIES):
            got = await env.read_ok(table_address(channel, index))
            assert got == 0, f"table {channel}/{index} reads 0x{got:x}"

    # Active tables are cleared as well
    for channel in range(NUM_CHANNELS):
        assert await read_active_table(env, channel) == [0] * TABLE_ENTRIES


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_register_access(dut):
    """Read/write, read-only and write-only behaviour with byte strobes."""
    rng = random.Random(11)
    env = Env(dut)
    await env.start()
    model = {}
    for channel in range(NUM_CHANNELS):
        for offset in CHANNEL_RW_MASKS:
            model[channel_address(channel, offset)] = 0
    model[IRQ_ENABLE] = 0
    model[RESERVE_TIMEOUT] = RESERVE_TIMEOUT_RESET
    masks = {address: CHANNEL_RW_MASKS[address & 0xFF] for address in model
             if address >= 0x1000}
    masks[IRQ_ENABLE] = 0x7F
    masks[RESERVE_TIMEOUT] = 0xFFFF

    # Random writes with strobes to every read/write register
    addresses = list(model)
    for _ in range(3):
        rng.shuffle(addresses)
        for address in addresses:
            value = rng.getrandbits(32)
            strobe = random_strobe(rng)
            writes_before = len(env.pulses.frequency_writes)
            await env.write_ok(address, value, strobe)
            lanes = lane_mask(strobe)
            model[address] = ((model[address] & ~lanes) | (value & lanes)) & masks[address]
            if address >= 0x1000 and address & 0xFF == NCO_FREQUENCY:
                await ClockCycles(dut.clk, 2)
                assert env.pulses.frequency_writes[writes_before:] == \
                    [((address >> 8) & 0xF, model[address])]
    for address in sorted(model):
        got = await env.read_ok(address)
        assert got == model[address], f"0x{address:04x} reads 0x{got:x}, model 0x{model[address]:x}"
    assert int(dut.reserve_timeout.value) == model[RESERVE_TIMEOUT]

    # Settings reach nobody before a commit
    assert int(dut.acquisition_config.value) == 0
    assert int(dut.tracking_config.value) == 0

    # Read-only and write-only registers
    read_only_global = [ID, PARAMS, IRQ_STATUS, FREE_GRANULES, TOTAL_RATE, PERF_READY, PERF_BUSY,
                        VERSION]
    for address in read_only_global:
        before = await env.read_ok(address)
        await env.write_ok(address, rng.getrandbits(32))
        assert await env.read_ok(address) == before
    assert await env.read_ok(CONTROL) == 0
    read_only_channel = [STATUS, NCO_CURRENT, ACTIVE_CONFIG, ACTIVE_PREFIX, ACTIVE_RATE, RING,
                         CREDIT_ADD] + \
        [RESULT + 4 * k for k in range(8)] + [COUNTER + 4 * k for k in range(COUNTERS)]
    for channel in rng.sample(range(NUM_CHANNELS), 4):
        for offset in read_only_channel:
            address = channel_address(channel, offset)
            before = await env.read_ok(address)
            await env.write_ok(address, rng.getrandbits(32))
            assert await env.read_ok(address) == before, f"0x{address:04x} changed"
        assert await env.read_ok(channel_address(channel, COMMIT)) == 0
    # A COMMIT write without bit 0, or without lane 0, commits nothing
    await env.write_ok(channel_address(3, COMMIT), 0xFFFFFFFE)
    await env.write_ok(channel_address(3, COMMIT), 0xFFFFFFFF, 0xE)
    await ClockCycles(dut.clk, 80)
    assert not env.ingress.commits
    assert not (await env.read_ok(channel_address(3, STATUS))) & STATUS_CHECKING

    # Credit loads act on lane 0 only
    for channel in range(NUM_CHANNELS):
        value = rng.getrandbits(32)
        loads_before = len(env.pulses.credit_loads)
        await env.write_ok(channel_address(channel, CREDIT), value)
        await env.write_ok(channel_address(channel, CREDIT), value, 0xE)
        await ClockCycles(dut.clk, 2)
        assert env.pulses.credit_loads[loads_before:] == [(channel, value & 0xFF)]

    # CREDIT_ADD takes nine bits, and a lane not written counts as zero
    expected_adds = []
    adds_before = len(env.pulses.credit_adds)
    for channel in range(NUM_CHANNELS):
        for strobe in (0xF, 0x1, 0x2, 0x3, 0xC):
            value = rng.getrandbits(32)
            await env.write_ok(channel_address(channel, CREDIT_ADD), value, strobe)
            if strobe & 0x3:
                expected_adds.append((channel, value & lane_mask(strobe) & 0x1FF))
        assert await env.read_ok(channel_address(channel, CREDIT_ADD)) == 0
    await ClockCycles(dut.clk, 2)
    assert env.pulses.credit_adds[adds_before:] == expected_adds
    assert not env.pulses.credit_loads[loads_before + 1:], "CREDIT_ADD loaded the count"

    # Live state of the other units
    frequencies = [rng.getrandbits(32) for _ in range(NUM_CHANNELS)]
    credits = [rng.getrandbits(8) for _ in range(NUM_CHANNELS)]
    states = [rng.randrange(3) for _ in range(NUM_CHANNELS)]
    dut.channel_frequency.value = sum(f << (32 * c) for c, f in enumerate(frequencies))
    dut.credit_count.value = sum(v << (8 * c) for c, v in enumerate(credits))
    dut.channel_state.value = sum(v << (2 * c) for c, v in enumerate(states))
    env.ingress.draining = [rng.randrange(2) for _ in range(NUM_CHANNELS)]
    env.ingress.enabled = [rng.randrange(2) for _ in range(NUM_CHANNELS)]
    env.ingress.free = rng.randrange(TOTAL_GRANULES + 1)
    await ClockCycles(dut.clk, 2)
    assert await env.read_ok(FREE_GRANULES) == env.ingress.free
    for channel in range(NUM_CHANNELS):
        assert await env.read_ok(channel_address(channel, NCO_CURRENT)) == frequencies[channel]
        assert await env.read_ok(channel_address(channel, CREDIT)) == credits[channel]
        status = await env.read_ok(channel_address(channel, STATUS))
        expected = ((states[channel] << STATUS_STATE_SHIFT)
                    | (STATUS_DRAINING if env.ingress.draining[channel] else 0)
                    | (STATUS_ENABLED if env.ingress.enabled[channel] else 0))
        assert status == expected, f"STATUS 0x{status:x}, expected 0x{expected:x}"

    # Pilot tables with strobes
    tables = {}
    for channel in range(NUM_CHANNELS):
        for index in range(TABLE_ENTRIES):
            tables[(channel, index)] = 0
    for channel, index in rng.sample(sorted(tables), 300):
        value = rng.getrandbits(32)
        strobe = random_strobe(rng)
        await env.write_ok(table_address(channel, index), value, strobe)
        lanes = lane_mask(strobe)
        tables[(channel, index)] = ((tables[(channel, index)] & ~lanes) | (value & lanes)) & 0xFFF
    for (channel, index), value in sorted(tables.items()):
        got = await env.read_ok(table_address(channel, index))
        assert got == value, f"table {channel}/{index} reads 0x{got:x}, model 0x{value:x}"

    # RESULT 0 and 1 come from the acquisition port, RESULT 2 from the tracking
    # port, both in one cycle; 3 to 7 read 0
    results = {}
    for _ in range(80):
        channel, index, value = rng.randrange(NUM_CHANNELS), rng.randrange(2), rng.getrandbits(32)
        error_channel, error_value = rng.randrange(NUM_CHANNELS), rng.getrandbits(32)
        acquisition = rng.random() < 0.7
        error = rng.random() < 0.5
        await RisingEdge(dut.clk)
        dut.result_write_valid.value = int(acquisition)
        dut.result_write_channel.value = channel
        dut.result_write_index.value = index
        dut.result_write_value.value = value
        dut.error_write_valid.value = int(error)
        dut.error_write_channel.value = error_channel
        dut.error_write_value.value = error_value
        if acquisition:
            results[(channel, index)] = value
        if error:
            results[(error_channel, 2)] = error_value
    await RisingEdge(dut.clk)
    dut.result_write_valid.value = 0
    dut.error_write_valid.value = 0
    for channel in range(NUM_CHANNELS):
        for index in range(8):
            got = await env.read_ok(channel_address(channel, RESULT + 4 * index))
            assert got == results.get((channel, index), 0), \
                f"RESULT {index} of channel {channel} reads 0x{got:x}"


UNMAPPED_FIXED = [0x002C, 0x0030, 0x0FFC, 0x0100, 0x0800] + \
    [channel_address(c, o) for c in (0, 7, 15) for o in (0x54, 0x58, 0x5C, 0xC8, 0xFC)] + \
    [0x2000 + 0x100 * c + o for c in (0, 9, 15) for o in (0xC0, 0xC4, 0xFC)] + \
    [0x3000, 0x3028, 0x4000, 0x5128, 0x8000, 0xF02C, 0xFFFC]


def mapped(address):
    address &= 0xFFFC
    block, channel, offset = address >> 12, (address >> 8) & 0xF, address & 0xFF
    if block == 0:
        return channel == 0 and offset <= VERSION
    if block == 1:
        return channel < NUM_CHANNELS and (offset <= CREDIT_ADD or 0x60 <= offset <= 0xC4)
    if block == 2:
        return channel < NUM_CHANNELS and offset <= 0xBC
    return False


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_unmapped_slverr(dut):
    """Unmapped addresses answer SLVERR and change nothing."""
    rng = random.Random(5)
    env = Env(dut)
    await env.start()
    for channel in (0, 7, 15):
        await program(env, channel, valid_settings(rng))
        for index in range(TABLE_ENTRIES):
            await env.write_ok(table_address(channel, index), rng.getrandbits(12))
    await env.write_ok(IRQ_ENABLE, 0x55)
    await env.write_ok(RESERVE_TIMEOUT, 0x1234)

    async def snapshot():
        values = {}
        for address in list(range(0, VERSION + 4, 4)):
            values[address] = await env.read_ok(address)
        for channel in (0, 7, 15):
            for offset in list(range(0, 0x50, 4)) + list(range(0x80, 0xC8, 4)):
                address = channel_address(channel, offset)
                values[address] = await env.read_ok(address)
            for index in range(TABLE_ENTRIES):
                values[table_address(channel, index)] = await env.read_ok(
                    table_address(channel, index))
        return values

    before = await snapshot()
    addresses = list(UNMAPPED_FIXED)
    while len(addresses) < len(UNMAPPED_FIXED) + 150:
        address = rng.getrandbits(16) & 0xFFFC
        if not mapped(address):
            addresses.append(address)
    for address in addresses:
        assert not mapped(address)
        value, response = await env.read(address)
        assert response == AxiResp.SLVERR, f"read 0x{address:04x} answered {response}"
        assert value == 0
        response = await env.write(address, 0xFFFFFFFF)
        assert response == AxiResp.SLVERR, f"write 0x{address:04x} answered {response}"
    await ClockCycles(dut.clk, 100)
    after = await snapshot()
    # PERF counters do not move here because perf inputs stay low
    assert before == after
    assert not env.ingress.commits
    assert not env.pulses.frequency_writes and not env.pulses.credit_loads
    assert not env.pulses.credit_adds


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_counters(dut):
    """Counters count every id, saturate, and clear; PERF counters and their clear."""
    rng = random.Random(23)
    env = Env(dut)
    await env.start()
    model = [[0] * COUNTERS for _ in range(NUM_CHANNELS)]

    async def random_events(cycles, probability):
        for _ in range(cycles):
            events = []
            for event_id in range(COUNTERS):
                if rng.random() < probability:
                    channel = rng.randrange(NUM_CHANNELS)
                    events.append((event_id, channel))
                    model[channel][event_id] += 1
            await RisingEdge(dut.clk)
            dut.event_valid.value = sum(1 << e for e, _ in events)
            dut.event_channel.value = sum(c << (4 * e) for e, c in events)
        await RisingEdge(dut.clk)
        dut.event_valid.value = 0

    async def check_all():
        for channel in range(NUM_CHANNELS):
            for event_id in range(COUNTERS):
                got = await env.read_ok(channel_address(channel, COUNTER + 4 * event_id))
                expected = min(model[channel][event_id], 0xFFFF)
                assert got == expected, f"counter {channel}/{event_id}: {got}, model {expected}"

    # All ids at once, many in the same cycle
    await random_events(1500, 0.5)
    await ClockCycles(dut.clk, 3)
    await check_all()

    # Saturation
    await RisingEdge(dut.clk)
    dut.event_valid.value = (1 << 4) | (1 << 17)
    dut.event_channel.value = (9 << 16) | (9 << 68)
    # One timer to the middle of cycle 65,539 and one edge replace 65,540 edge wake-ups.
    # Only the input write below follows, and it takes effect whatever task runs first.
    held_from = get_sim_time("ns")
    await Timer(2 * 65539 + 1, unit="ns")
    await RisingEdge(dut.clk)
    assert get_sim_time("ns") - held_from == 2 * 65540
    dut.event_valid.value = 0
    model[9][4] += 65540
    model[9][17] += 65540
    await ClockCycles(dut.clk, 3)
    await check_all()

    # COUNTER_CLEAR clears every counter and nothing else
    await env.write_ok(IRQ_ENABLE, 0x21)
    await env.write_ok(CONTROL, 1)
    model = [[0] * COUNTERS for _ in range(NUM_CHANNELS)]
    await check_all()
    assert await env.read_ok(IRQ_ENABLE) == 0x21

    # Clear wins over an increment in the same cycle
    counters = dut.g_channel[6].u_channel.u_counters
    for trial in range(6):
        await env.write_ok(CONTROL, 1)
        samples = []
        stop = {"now": False}

        async def stream():
            while not stop["now"]:
                await RisingEdge(dut.clk)
                dut.event_valid.value = 1 << 2
                dut.event_channel.value = 6 << 8
            await RisingEdge(dut.clk)
            dut.event_valid.value = 0

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                samples.append((int(dut.counter_clear.value),
                                (int(counters.event_hit.value) >> 2) & 1))

        stream_task = cocotb.start_soon(stream())
        watch_task = cocotb.start_soon(watch())
        await ClockCycles(dut.clk, 20 + trial)
        await env.write_ok(CONTROL, 1)
        await ClockCycles(dut.clk, trial)
        stop["now"] = True
        await stream_task
        await ClockCycles(dut.clk, 4)
        watch_task.cancel()
        clears = [k for k, (clear, _) in enumerate(samples) if clear]
        assert len(clears) == 1
        assert samples[clears[0]][1] == 1, "no increment met the clear"
        expected = sum(hit for clear, hit in samples[clears[0] + 1:])
        got = await env.read_ok(channel_address(6, COUNTER + 8))
        assert got == expected, f"counter after clear {got}, expected {expected}"

    # Performance counters
    perf_ready = perf_busy = 0
    for _ in range(3000):
        ready = rng.randrange(2)
        busy = ready and rng.randrange(2)
        await RisingEdge(dut.clk)
        dut.perf_ready.value = ready
        dut.perf_busy.value = busy
        perf_ready += ready
        perf_busy += busy
    await RisingEdge(dut.clk)
    dut.perf_ready.value = 0
    dut.perf_busy.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read_ok(PERF_READY) == perf_ready
    assert await env.read_ok(PERF_BUSY) == perf_busy
    await env.write_ok(CONTROL, 1)
    assert await env.read_ok(PERF_READY) == perf_ready
    await env.write_ok(CONTROL, 2)
    assert await env.read_ok(PERF_READY) == 0
    assert await env.read_ok(PERF_BUSY) == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_events_and_irq(dut):
    """EVENT sources, write-one-to-clear, set over clear, IRQ_STATUS and irq."""
    rng = random.Random(31)
    env = Env(dut)
    await env.start()
    channel = 5

    async def event_bits(c=channel):
        return await env.read_ok(channel_address(c, EVENT))

    sources = [
        ([(COUNT_ACQ_SUCCESS, channel)], EVENT_ACQ_DONE),
        ([(COUNT_ACQ_NO_PILOT, channel)], EVENT_ACQ_FAILED | EVENT_ERROR),
        ([(COUNT_ACQ_SPLIT, channel)], EVENT_ACQ_FAILED | EVENT_ERROR),
        ([(COUNT_LOCK_LOSS, channel)], EVENT_LOCK_LOST | EVENT_ERROR),
        ([(7, channel), (8, channel)], 0),
        ([(4, channel + 1)], 0),
    ] + [([(event_id, channel)], EVENT_ERROR) for event_id in ERROR_COUNTERS
         if event_id not in (COUNT_ACQ_NO_PILOT, COUNT_ACQ_SPLIT, COUNT_LOCK_LOSS)]
    for events, bits in sources:
        await env.pulse_events(events)
        await ClockCycles(dut.clk, 2)
        got = await event_bits()
        assert got == bits, f"events {events} give EVENT 0x{got:x}, expected 0x{bits:x}"
        await env.write_ok(channel_address(channel, EVENT), 0x7F)
        assert await event_bits() == 0

    # LOCKED on entering state 3 only
    for state in (1, 2, 3):
        await RisingEdge(dut.clk)
        dut.channel_state.value = state << (2 * channel)
    await ClockCycles(dut.clk, 2)
    assert await event_bits() == EVENT_LOCKED
    await env.write_ok(channel_address(channel, EVENT), EVENT_LOCKED)
    await ClockCycles(dut.clk, 10)
    assert await event_bits() == 0, "staying locked sets nothing"
    dut.channel_state.value = 2 << (2 * channel)
    await ClockCycles(dut.clk, 2)
    dut.channel_state.value = 3 << (2 * channel)
    await ClockCycles(dut.clk, 2)
    assert await event_bits() == EVENT_LOCKED

    # Clear acts only on the ones written and only with lane 0
    await env.pulse_events([(COUNT_ACQ_SUCCESS, channel), (COUNT_LOCK_LOSS, channel)])
    await ClockCycles(dut.clk, 2)
    all_bits = EVENT_LOCKED | EVENT_ACQ_DONE | EVENT_LOCK_LOST | EVENT_ERROR
    assert await event_bits() == all_bits
    await env.write_ok(channel_address(channel, EVENT), 0xFFFFFFFF, 0xE)
    assert await event_bits() == all_bits
    await env.write_ok(channel_address(channel, EVENT), EVENT_ACQ_DONE | EVENT_ERROR)
    assert await event_bits() == EVENT_LOCKED | EVENT_LOCK_LOST

    # Interrupt
    assert await env.read_ok(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0
    await env.write_ok(IRQ_ENABLE, EVENT_LOCK_LOST)
    await ClockCycles(dut.clk, 2)
    assert await env.read_ok(IRQ_STATUS) == 1 << channel
    assert int(dut.irq.value) == 1
    await env.pulse_events([(COUNT_ACQ_SUCCESS, 12)])
    await ClockCycles(dut.clk, 2)
    assert await env.read_ok(IRQ_STATUS) == 1 << channel
    await env.write_ok(IRQ_ENABLE, EVENT_LOCK_LOST | EVENT_ACQ_DONE)
    await ClockCycles(dut.clk, 2)
    assert await env.read_ok(IRQ_STATUS) == (1 << channel) | (1 << 12)
    await env.write_ok(channel_address(channel, EVENT), 0x7F)
    await env.write_ok(channel_address(12, EVENT), 0x7F)
    await ClockCycles(dut.clk, 2)
    assert await env.read_ok(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0

    # A hardware set wins over a clear of the same bit in the same cycle
    module = dut.g_channel[channel].u_channel
    met = 0
    for offset in range(8):
        await env.pulse_events([(COUNT_ACQ_SUCCESS, channel)])
        await ClockCycles(dut.clk, 2)
        samples = []

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                samples.append((int(module.event_set.value) >> 2 & 1,
                                int(module.event_clear.value) >> 2 & 1))

        async def late_event(delay):
            await ClockCycles(dut.clk, delay)
            await env.pulse_events([(COUNT_ACQ_SUCCESS, channel)])

        watch_task = cocotb.start_soon(watch())
        event_task = cocotb.start_soon(late_event(offset))
        await env.write_ok(channel_address(channel, EVENT), EVENT_ACQ_DONE)
        await event_task
        await ClockCycles(dut.clk, 3)
        watch_task.cancel()
        bit = 1
        for set_bit, clear_bit in samples:
            if set_bit and clear_bit:
                met += 1
            bit = (bit & (1 - clear_bit)) | set_bit
        got = (await event_bits()) >> 2 & 1
        assert got == bit, f"offset {offset}: ACQ_DONE {got}, expected {bit}"
        await env.write_ok(channel_address(channel, EVENT), 0x7F)
    assert met >= 1, "no set met a clear"


class PortLog:
    """irq in every cycle and the first cycle of every B and R response, from the ports."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.irq = {}
        self.responses = []
        self.write_responses = []

    async def run(self):
        dut = self.dut
        r_busy = b_busy = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            self.irq[cycle] = int(dut.irq.value)
            rvalid, bvalid = int(dut.s_axil_rvalid.value), int(dut.s_axil_bvalid.value)
            if rvalid and not r_busy:
                self.responses.append((cycle, int(dut.s_axil_rdata.value)))
            if bvalid and not b_busy:
                self.write_responses.append(cycle)
            r_busy = rvalid and not int(dut.s_axil_rready.value)
            b_busy = bvalid and not int(dut.s_axil_bready.value)

    def rise_after(self, cycle):
        return next(c for c in sorted(self.irq) if c > cycle and self.irq[c] and not self.irq[c - 1])

    def samples(self, since):
        """Reads answered after a cycle, as (sample cycle, data): two cycles before RVALID."""
        return [(cycle - 2, data) for cycle, data in self.responses if cycle - 2 > since]


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_event_timing(dut):
    """EVENT timing from the ports: a bit is set in the cycle in which its counter counts or
    CHECKING falls, LOCKED two cycles after STATUS.STATE first reads 3, irq rises one cycle
    after the bit and falls one cycle after the BVALID of the clearing write."""
    env = Env(dut)
    await env.start()
    log = PortLog(dut, env)
    cocotb.start_soon(log.run())
    channel = 3
    event_address = channel_address(channel, EVENT)
    status_address = channel_address(channel, STATUS)
    margins = set()

    async def poll(address, cycles):
        end = env.cycle + cycles
        while env.cycle < end:
            await env.read_ok(address)

    async def cleared():
        """Clears every bit and checks that irq drops one cycle after the write's BVALID."""
        await env.write_ok(event_address, 0x7F)
        done = log.write_responses[-1]
        await ClockCycles(dut.clk, 3)
        assert log.irq[done] == 1 and log.irq[done + 1] == 0, \
            f"irq around the clear's BVALID in {done}: {[log.irq[c] for c in range(done - 1, done + 3)]}"

    # Counted bits, with the event moved over the read stream
    for event_id, bit in ((COUNT_ACQ_SUCCESS, EVENT_ACQ_DONE), (COUNT_ACQ_SPLIT, EVENT_ACQ_FAILED),
                          (COUNT_LOCK_LOSS, EVENT_LOCK_LOST), (4, EVENT_ERROR)):
        await env.write_ok(IRQ_ENABLE, bit)
        address = channel_address(channel, COUNTER + 4 * event_id)
        for delay in range(8):
            before = await env.read_ok(address)
            start = env.cycle
            reader = cocotb.start_soon(poll(address, 40))
            await ClockCycles(dut.clk, 8 + delay)
            await env.pulse_events([(event_id, channel)])
            await reader
            rise = log.rise_after(start)
            for sample, value in log.samples(start):
                expected = before + 1 if sample >= rise - 1 else before
                assert value == expected, \
                    f"counter {event_id} sampled {sample - rise:+d} from irq: {value}, expected {expected}"
                margins.add(sample - rise)
            await cleared()

    # COMMIT_ACCEPTED and COMMIT_REJECTED with the end of CHECKING
    checker = CommitChecker(env)
    await env.write_ok(IRQ_ENABLE, EVENT_COMMIT_ACCEPTED | EVENT_COMMIT_REJECTED)
    broken = valid_settings(random.Random(5), size=0)
    broken.words[DEPTH] = 0
    for settings, bit in ((Settings(), EVENT_COMMIT_ACCEPTED), (broken, EVENT_COMMIT_REJECTED)):
        await checker.program(channel, settings)
        for delay in range(4):
            start = env.cycle
            reader = cocotb.start_soon(poll(status_address, 120))
            await ClockCycles(dut.clk, 2 + delay)
            await env.write_ok(channel_address(channel, COMMIT), 1)
            written = log.write_responses[-1]
            await reader
            rise = log.rise_after(start)
            samples = log.samples(start)
            assert (await env.read_ok(event_address)) == bit
            for sample, value in samples:
                if sample < written:
                    continue
                checking = bool(value & STATUS_CHECKING)
                assert checking == (sample < rise - 1), \
                    f"CHECKING {int(checking)} sampled {sample - rise:+d} from irq"
                margins.add(sample - rise)
            await cleared()

    # LOCKED, two cycles after the state shows
    await env.write_ok(IRQ_ENABLE, EVENT_LOCKED)
    for delay in range(4):
        dut.channel_state.value = 2 << (2 * channel)
        await ClockCycles(dut.clk, 4)
        start = env.cycle
        reader = cocotb.start_soon(poll(status_address, 40))
        await ClockCycles(dut.clk, 8 + delay)
        await RisingEdge(dut.clk)
        dut.channel_state.value = 3 << (2 * channel)
        await ReadOnly()
        shown = env.cycle
        await reader
        assert log.rise_after(start) == shown + 3, f"LOCKED irq {log.rise_after(start) - shown} after the state"
        for sample, value in log.samples(start):
            state = (value >> STATUS_STATE_SHIFT) & 3
            assert (state == STATE_LOCKED) == (sample >= shown), f"STATE {state} sampled {sample - shown:+d}"
        await cleared()

    # The reads must have straddled the edge of the rule
    assert {-2, -1} <= margins, f"no sample just before and at the set cycle: {sorted(margins)}"


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_commit_reasons(dut):
    """Every rejection reason, acceptance, priority and the CHECKING rules."""
    rng = random.Random(41)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)

    # Enable on a disabled channel: immediate, new ring
    base = valid_settings(rng, size=1, mode=0)
    base.words[RATE] = 8192
    base.words[PREFIX] = 64
    table = valid_table(rng, 1)
    await checker.program(0, base, table)
    await checker.commit(0, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    granules = ring_granules(1, 64, 8192, base.depth)
    assert await env.read_ok(channel_address(0, RING)) == granules
    assert await env.read_ok(channel_address(0, ACTIVE_CONFIG)) == base.words[CONFIG]
    assert await env.read_ok(channel_address(0, ACTIVE_PREFIX)) == 64
    assert await env.read_ok(channel_address(0, ACTIVE_RATE)) == 8192
    assert await env.read_ok(FREE_GRANULES) == TOTAL_GRANULES - granules
    status = await env.read_ok(channel_address(0, STATUS))
    assert status & STATUS_ENABLED and not status & STATUS_PENDING

    # RANGE, one field at a time
    def broken(change):
        s = base.copy()
        change(s)
        return s

    def set_config(s, **fields):
        word = s.words[CONFIG]
        for name, (shift, width) in (("order", (4, 3)), ("size", (2, 2))):
            if name in fields:
                word = (word & ~(((1 << width) - 1) << shift)) | (fields[name] << shift)
        s.words[CONFIG] = word

    range_cases = [
        lambda s: set_config(s, order=5),
        lambda s: set_config(s, order=7),
        lambda s: s.words.__setitem__(PREFIX, 63),
        lambda s: s.words.__setitem__(PREFIX, 130),
        lambda s: s.words.__setitem__(RATE, 1023),
        lambda s: s.words.__setitem__(RATE, 16385),
        lambda s: s.words.__setitem__(RATE, 0),
        lambda s: s.words.__setitem__(DEPTH, 1),
        lambda s: s.words.__setitem__(DEPTH, 0),
        lambda s: s.words.__setitem__(DEPTH, 129),
        lambda s: s.words.__setitem__(DEPTH, 65535),
        lambda s: s.words.__setitem__(ACQ_CONFIG, 33),
        lambda s: s.words.__setitem__(ACQ_CONFIG, 63 | (31 << 8)),
        lambda s: s.words.__setitem__(TRACK_CONFIG, 17 | (1 << 8) | (1 << 12)),
        lambda s: s.words.__setitem__(TRACK_CONFIG, 4 | (0 << 8) | (1 << 12)),
        lambda s: s.words.__setitem__(TRACK_CONFIG, 4 | (1 << 8) | (0 << 12)),
    ]
    for case in range_cases:
        await checker.program(1, broken(case))
        await checker.commit(1, REASON_RANGE)

    # RANGE from the pilot positions, N = 512 here
    good = base.copy()
    good.words[ACQ_CONFIG] = 32 | (5 << 8)
    good.words[TRACK_CONFIG] = 16 | (3 << 8) | (4 << 12)
    positions = valid_table(rng, 1)
    await checker.program(1, good, positions)
    await checker.commit(1, REASON_NONE)
    await env.write_ok(channel_address(1, CONFIG), 0)
    checker.shadow[1].words[CONFIG] = 0
    await checker.commit(1, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    env.ingress.free = TOTAL_GRANULES - granules
    await checker.program(1, good)
    table_cases = [(31, 512), (0, 4095), (17, 600), (32, 512), (47, 512), (40, None),
                   (33, None)]
    for index, value in table_cases:
        saved = checker.tables[1][index]
        if value is None:
            value = checker.tables[1][index - 1]
        await env.write_ok(table_address(1, index), value)
        checker.tables[1][index] = value
        await checker.commit(1, REASON_RANGE)
        await env.write_ok(table_address(1, index), saved)
        checker.tables[1][index] = saved
    # Entries past P and the tracking count are not checked
    few = good.copy()
    few.words[ACQ_CONFIG] = 3
    few.words[TRACK_CONFIG] = 2 | (1 << 8) | (1 << 12)
    await checker.program(1, few)
    for index in (3, 31, 34, 47):
        await env.write_ok(table_address(1, index), 4095)
        checker.tables[1][index] = 4095
    await env.write_ok(table_address(1, 33), checker.tables[1][32] + 1)
    checker.tables[1][33] = checker.tables[1][32] + 1
    await checker.commit(1, REASON_NONE)

    # PENDING: a resize of an enabled channel waits for its start mark
    resized = base.copy()
    resized.words[CONFIG] = (base.words[CONFIG] & ~0xC) | (2 << 2)
    resized.words[PREFIX] = 128
    await checker.program(0, resized, valid_table(rng, 2))
    await checker.commit(0, REASON_NONE)
    status = await env.read_ok(channel_address(0, STATUS))
    assert status & STATUS_PENDING
    await checker.commit(0, REASON_PENDING)
    # RANGE has priority over PENDING
    await checker.program(0, broken(lambda s: s.words.__setitem__(DEPTH, 0)))
    await checker.commit(0, REASON_RANGE)
    await checker.program(0, resized)
    env.ingress.start_mark(0)
    await ClockCycles(dut.clk, 4)
    status = await env.read_ok(channel_address(0, STATUS))
    assert not status & STATUS_PENDING
    assert await env.read_ok(channel_address(0, RING)) == \
        ring_granules(2, 128, 8192, resized.depth)

    # RATE over all enabled channels, pending configurations included
    await checker.program(1, Settings())
    await checker.commit(1, REASON_NONE)
    for channel in (2, 3, 4):
        s = valid_settings(rng, size=0)
        s.words[RATE] = 16384
        await checker.program(channel, s, valid_table(rng, 0))
        await checker.commit(channel, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 8192 + 3 * 16384
    # Exactly one sample per cycle fits, one step more does not
    exact = valid_settings(rng, size=0)
    exact.words[RATE] = 8192
    await checker.program(5, exact, valid_table(rng, 0))
    await checker.commit(5, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536
    over = valid_settings(rng, size=0)
    over.words[RATE] = 1024
    await checker.program(7, over, valid_table(rng, 0))
    await checker.commit(7, REASON_RATE)
    # A re-commit of an enabled channel does not count its own old rate
    again = checker.shadow[5].copy()
    again.words[ACQ_THRESHOLD] ^= 1
    await checker.program(5, again)
    await checker.commit(5, REASON_NONE)
    env.ingress.start_mark(5)
    # A pending lower rate frees nothing before it applies
    lower = checker.shadow[2].copy()
    lower.words[RATE] = 15360
    await checker.program(2, lower)
    await checker.commit(2, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536
    await checker.commit(7, REASON_RATE)
    env.ingress.start_mark(2)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536 - 1024
    await checker.commit(7, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536

    # DRAINING and MEMORY only when a new ring is needed
    await ClockCycles(dut.clk, 4)
    env.ingress.draining[3] = 1
    same = checker.shadow[3].copy()
    same.words[ACQ_THRESHOLD] ^= 0xFFFF
    await checker.program(3, same)
    await checker.commit(3, REASON_NONE)
    env.ingress.start_mark(3)
    await ClockCycles(dut.clk, 4)
    bigger = same.copy()
    bigger.words[CONFIG] = (same.words[CONFIG] & ~0xC) | (3 << 2)
    await checker.program(3, bigger, valid_table(rng, 3))
    await checker.commit(3, REASON_DRAINING)
    assert (await env.read_ok(channel_address(3, STATUS))) & STATUS_DRAINING
    # DRAINING before MEMORY
    saved_free = env.ingress.free
    env.ingress.free = 0
    await checker.commit(3, REASON_DRAINING)
    env.ingress.draining[3] = 0
    need = ring_granules(bigger.size, bigger.prefix, bigger.rate, bigger.depth)
    env.ingress.free = need - 1
    await checker.commit(3, REASON_MEMORY)
    env.ingress.free = need
    await checker.commit(3, REASON_NONE)
    assert await env.read_ok(FREE_GRANULES) == 0
    env.ingress.free = saved_free

    # PENDING before RATE
    await checker.program(3, bigger)
    checker.shadow[3].words[RATE] = 16384
    await checker.commit(3, REASON_PENDING)
    env.ingress.start_mark(3)
    await ClockCycles(dut.clk, 4)

    # A disabling commit skips the checks and cancels a pending commit
    broken_off = broken(lambda s: s.words.__setitem__(DEPTH, 0))
    broken_off.words[CONFIG] &= ~1
    await checker.program(4, resized, valid_table(rng, 2))
    env.ingress.free = TOTAL_GRANULES
    await checker.commit(4, REASON_NONE)
    assert env.ingress.pending[4] is not None
    await checker.program(4, broken_off)
    await checker.commit(4, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert env.ingress.pending[4] is None
    assert env.ingress.commits[-1].immediate and not env.ingress.commits[-1].new_ring
    status = await env.read_ok(channel_address(4, STATUS))
    assert not status & (STATUS_PENDING | STATUS_ENABLED)
    assert await env.read_ok(channel_address(4, RING)) == 0

    # A commit while CHECKING is ignored, other channels queue in order
    env.ingress.hold_ready = True
    await checker.program(8, valid_settings(rng, size=0), valid_table(rng, 0))
    checker.shadow[8].words[RATE] = 1024
    await env.write_ok(channel_address(8, RATE), 1024)
    await env.write_ok(channel_address(8, COMMIT), 1)
    await ClockCycles(dut.clk, 80)
    assert (await env.read_ok(channel_address(8, STATUS))) & STATUS_CHECKING
    await env.write_ok(channel_address(8, COMMIT), 1)
    off = Settings()
    await checker.program(9, off)
    await checker.program(10, off)
    await env.write_ok(channel_address(10, COMMIT), 1)
    await env.write_ok(channel_address(9, COMMIT), 1)
    await ClockCycles(dut.clk, 200)
    assert not [c for c in env.ingress.commits if c.channel in (8, 9, 10)]
    env.ingress.hold_ready = False
    await ClockCycles(dut.clk, 300)
    order = [c.channel for c in env.ingress.commits if c.channel in (8, 9, 10)]
    assert order == [8, 10, 9], f"commit order {order}"
    for channel in (8, 9, 10):
        status = await env.read_ok(channel_address(channel, STATUS))
        assert not status & STATUS_CHECKING
        assert (await env.read_ok(channel_address(channel, EVENT))) & EVENT_COMMIT_ACCEPTED

    # The ingress may hold commit_ready low while it builds a ring
    env.ingress.build_stall = True
    for channel in (11, 12):
        await checker.program(channel, valid_settings(rng, size=0), valid_table(rng, 0))
        checker.shadow[channel].words[RATE] = 1024
        await env.write_ok(channel_address(channel, RATE), 1024)
        await checker.commit(channel)
    env.ingress.build_stall = False
    for reason in (REASON_NONE, REASON_RANGE, REASON_RATE, REASON_MEMORY, REASON_PENDING,
                   REASON_DRAINING):
        assert checker.reasons.get(reason, 0) > 0, f"reason {reason} never seen"


def with_gains(settings, kp, ki, mode=1, enable=1):
    s = settings.copy()
    s.words[TRACK_GAINS] = kp | (ki << 16)
    s.words[CONFIG] = (s.words[CONFIG] & ~3) | enable | (mode << 1)
    return s


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_commit_gains(dut):
    """GAINS on each side of its bounds, KI = 0 / 1 and 2 KP + KI = 131,071 / 131,072, not
    checked for MODE = 0 or a disable, and its place after RANGE and before PENDING and RATE."""
    rng = random.Random(43)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)
    channel = 6
    base = valid_settings(rng, size=0, mode=1)
    base.words[RATE] = 4096
    await checker.program(channel, base, valid_table(rng, 0))
    off = Settings()

    # KP, KI, MODE, ENABLE and the reason of the specification's rule
    cases = [
        (0, 0, 1, 1, REASON_GAINS),
        (0, 1, 1, 1, REASON_NONE),
        (65535, 0, 1, 1, REASON_GAINS),
        (65535, 1, 1, 1, REASON_NONE),
        (65535, 2, 1, 1, REASON_GAINS),
        (32768, 65535, 1, 1, REASON_NONE),
        (32769, 65534, 1, 1, REASON_GAINS),
        (32769, 65533, 1, 1, REASON_NONE),
        (40000, 51071, 1, 1, REASON_NONE),
        (40000, 51072, 1, 1, REASON_GAINS),
        (65535, 65535, 1, 1, REASON_GAINS),
        (0, 0, 0, 1, REASON_NONE),
        (65535, 65535, 0, 1, REASON_NONE),
        (0, 0, 1, 0, REASON_NONE),
    ]
    for kp, ki, mode, enable, reason in cases:
        settings = with_gains(base, kp, ki, mode, enable)
        await checker.program(channel, settings)
        got, _ = await checker.commit(channel, reason)
        if got == REASON_NONE and enable:
            status = await env.read_ok(channel_address(channel, STATUS))
            assert status & STATUS_ENABLED, f"KP {kp} KI {ki} MODE {mode}: not enabled"
            await checker.program(channel, off)
            await checker.commit(channel, REASON_NONE)
            await ClockCycles(dut.clk, 4)

    # RANGE comes first
    ranged = with_gains(base, 0, 0)
    ranged.words[DEPTH] = 0
    await checker.program(channel, ranged)
    await checker.commit(channel, REASON_RANGE)

    # GAINS before PENDING: a commit of an enabled channel waits for its start mark
    await checker.program(channel, with_gains(base, 0, 1, mode=0))
    await checker.commit(channel, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    await checker.program(channel, with_gains(base, 100, 200))
    await checker.commit(channel, REASON_NONE)
    assert env.ingress.pending[channel] is not None
    await checker.program(channel, with_gains(base, 65535, 2))
    await checker.commit(channel, REASON_GAINS)
    await checker.program(channel, with_gains(base, 100, 200))
    await checker.commit(channel, REASON_PENDING)
    env.ingress.start_mark(channel)
    await ClockCycles(dut.clk, 4)

    # GAINS before RATE, with the other channels at 61,440 and this one raised to 8,192
    others = [c for c in range(NUM_CHANNELS) if c != channel][:4]
    for other, rate in zip(others, (16384, 16384, 16384, 12288)):
        full = valid_settings(rng, size=0, mode=0)
        full.words[RATE] = rate
        await checker.program(other, full, valid_table(rng, 0))
        await checker.commit(other, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    faster = with_gains(base, 0, 0)
    faster.words[RATE] = 8192
    await checker.program(channel, faster)
    await checker.commit(channel, REASON_GAINS)
    await checker.program(channel, with_gains(faster, 0, 1))
    await checker.commit(channel, REASON_RATE)


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_commit_random(dut):
    """Random commits against the specification's rules, ring size included."""
    rng = random.Random(57)
    gains_rng = random.Random(58)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)
    for step in range(260):
        channel = rng.randrange(NUM_CHANNELS)
        choice = rng.random()
        if choice < 0.1:
            s = Settings()
        else:
            s = valid_settings(rng)
            if choice < 0.3:
                # Push one field near or past its limit
                field = rng.choice([PREFIX, RATE, DEPTH, ACQ_CONFIG, TRACK_CONFIG, CONFIG])
                if field == RATE:
                    s.words[RATE] = rng.choice([1023, 1024, 16384, 16385, rng.getrandbits(16)])
                elif field == PREFIX:
                    n = 256 << s.size
                    s.words[PREFIX] = rng.choice([n // 4, n // 4 + 2, n // 4 - 1, 1023])
                elif field == DEPTH:
                    s.words[DEPTH] = rng.choice([0, 1, 2, 128, 129, rng.getrandbits(16)])
                else:
                    s.words[field] = rng.getrandbits(16) & SHADOW_MASKS[field]
        table = valid_table(rng, s.size) if rng.random() < 0.7 else None
        if table is not None and rng.random() < 0.2:
            table[rng.randrange(TABLE_ENTRIES)] = rng.getrandbits(12)
        await checker.program(channel, s, table)
        env.ingress.draining[channel] = int(rng.random() < 0.1)
        if rng.random() < 0.15:
            env.ingress.free = rng.randrange(48)
        # An automatic-mode commit with gains outside the stable region goes first now and
        # then, from its own generator, so the commits above keep their sequence
        if s.enable and gains_rng.random() < 0.15:
            unstable = s.copy()
            unstable.words[CONFIG] |= 2
            if gains_rng.random() < 0.5:
                ki, kp = 0, gains_rng.getrandbits(16)
            else:
                ki = gains_rng.randint(3, 65535)
                kp = gains_rng.randint((131073 - ki) // 2, 65535)
            unstable.words[TRACK_GAINS] = kp | (ki << 16)
            await checker.program(channel, unstable)
            await checker.commit(channel)
            await checker.program(channel, s)
        await checker.commit(channel)
        for other in range(NUM_CHANNELS):
            if env.ingress.pending[other] is not None and rng.random() < 0.5:
                env.ingress.start_mark(other)
        if env.ingress.free < 48 and rng.random() < 0.3:
            env.ingress.free = TOTAL_GRANULES
        await ClockCycles(dut.clk, 3)
        if step % 40 == 0:
            total = sum(env.ingress.effective_rate(c) for c in range(NUM_CHANNELS))
            assert await env.read_ok(TOTAL_RATE) == total
    dut._log.info("reasons seen: %s", checker.reasons)
    for reason in (REASON_NONE, REASON_RANGE, REASON_GAINS, REASON_RATE, REASON_MEMORY,
                   REASON_PENDING, REASON_DRAINING):
        assert checker.reasons.get(reason, 0) > 0, f"reason {reason} never seen"


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_ring_size(dut):
    """G from the hardware against integer math over many configurations."""
    rng = random.Random(71)
    env = Env(dut)
    await env.start()
    cases = []
    for size in range(4):
        n = 256 << size
        for prefix in (0, n // 4):
            for rate in (1024, 16384):
                for depth in (2, 128):
                    cases.append((size, prefix, rate, depth))

    def terms(size, prefix, rate):
        n = 256 << size
        latency = 2 * (n + prefix) + ceil_div(rate * 2458, 65536)
        hold = ceil_div(rate * 36864, 65536)
        return n, latency, hold

    def random_case():
        size = rng.randrange(4)
        return (size, 2 * rng.randrange((256 << size) // 8 + 1), rng.randint(1024, 16384),
                rng.randint(2, 128))

    # Sizes that sit on a granule boundary, where every ceiling must be exact
    wanted = {"hold": 60, "latency": 60, "exact": 60}
    while any(wanted.values()):
        size, prefix, rate, depth = random_case()
        n, latency, hold = terms(size, prefix, rate)
        total = n + depth + min(latency, hold)
        if hold < latency and total % 256 == 1 and rate * 9 % 16 == 1 and wanted["hold"]:
            wanted["hold"] -= 1
        elif (latency <= hold and total % 256 == 1 and 0 < rate * 2458 % 65536 <= 2458
              and wanted["latency"]):
            wanted["latency"] -= 1
        elif total % 256 == 0 and wanted["exact"]:
            wanted["exact"] -= 1
        else:
            continue
        cases.append((size, prefix, rate, depth))
    while len(cases) < 320:
        cases.append(random_case())
    seen = set()
    for size, prefix, rate, depth in cases:
        await env.write_ok(channel_address(2, CONFIG), 1 | (size << 2))
        await env.write_ok(channel_address(2, PREFIX), prefix)
        await env.write_ok(channel_address(2, RATE), rate)
        await env.write_ok(channel_address(2, DEPTH), depth)
        await env.write_ok(channel_address(2, TRACK_CONFIG), (1 << 8) | (1 << 12))
        before = len(env.ingress.commits)
        await env.write_ok(channel_address(2, COMMIT), 1)
        status = await env.wait_check(2)
        assert (status >> STATUS_REASON_SHIFT) & 7 == REASON_NONE
        commit = env.ingress.commits[before]
        expected = ring_granules(size, prefix, rate, depth)
        assert commit.granules == expected, (
            f"N={256 << size} CP={prefix} RATE={rate} DEPTH={depth}: "
            f"G {commit.granules}, expected {expected}")
        seen.add(expected)
        await env.write_ok(channel_address(2, CONFIG), 0)
        await env.write_ok(channel_address(2, COMMIT), 1)
        await env.wait_check(2)
        env.ingress.free = TOTAL_GRANULES
    dut._log.info("%d configurations, %d distinct ring sizes", len(cases), len(seen))


async def read_active_table(env, channel):
    """Acquisition entries through the acquisition port, tracking ones through the
    tracking port."""
    dut = env.dut
    values = []
    for index in range(TABLE_ENTRIES):
        await RisingEdge(dut.clk)
        if index < ACQ_ENTRIES:
            dut.table_read_valid.value = 1
            dut.table_read_channel.value = channel
            dut.table_read_index.value = index
        else:
            dut.tracking_table_read_valid.value = 1
            dut.tracking_table_read_channel.value = channel
            dut.tracking_table_read_index.value = index - ACQ_ENTRIES
        await ReadOnly()
        if index < ACQ_ENTRIES:
            assert int(dut.table_read_ready.value) == 1
        await RisingEdge(dut.clk)
        dut.table_read_valid.value = 0
        dut.tracking_table_read_valid.value = 0
        await ReadOnly()
        data = dut.table_read_data if index < ACQ_ENTRIES else dut.tracking_table_read_data
        values.append(int(data.value))
    await RisingEdge(dut.clk)
    return values


def field(value, channel, width):
    return (value >> (channel * width)) & ((1 << width) - 1)


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_apply_and_copy(dut):
    """Apply updates the active copies, copies the table and raises the epoch."""
    rng = random.Random(83)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)

    # Enable four channels at once through immediate commits
    settings = {}
    for channel in (1, 4, 9, 14):
        s = valid_settings(rng, size=0, mode=1)
        s.words[RATE] = 4096
        settings[channel] = s
        await checker.program(channel, s, valid_table(rng, 0))
        await checker.commit(channel, REASON_NONE)
    await ClockCycles(dut.clk, 60)
    raises = [c for _, c in env.pulses.epoch_raises]
    assert raises == [1, 4, 9, 14], f"epoch raises {raises}"
    for channel, s in settings.items():
        assert await read_active_table(env, channel) == checker.tables[channel]
        assert field(int(dut.acquisition_config.value), channel, 43) == s.acquisition_word()
        assert field(int(dut.tracking_config.value), channel, 93) == s.tracking_word()

    # Pending commits: nothing moves before the start mark
    new_settings = {}
    for channel in (1, 4, 9, 14):
        s = valid_settings(rng, size=0, mode=1 if channel != 9 else 0)
        s.words[RATE] = 4096
        s.words[PREFIX] = settings[channel].words[PREFIX]
        new_settings[channel] = s
        await checker.program(channel, s, valid_table(rng, 0))
        await checker.commit(channel, REASON_NONE)
        assert not env.ingress.commits[-1].immediate
    await ClockCycles(dut.clk, 60)
    assert len(env.pulses.epoch_raises) == 4
    old_tables = {}
    for channel in (1, 4, 9, 14):
        old_tables[channel] = await read_active_table(env, channel)
        assert field(int(dut.acquisition_config.value), channel, 43) == \
            settings[channel].acquisition_word()

    # The shadow table of a pending commit is locked, so the applied table is the checked one
    edit = rng.randrange(32, TABLE_ENTRIES)
    value = (checker.tables[14][edit] + 1 + rng.randrange(255)) & 0xFFF
    assert await env.write(table_address(14, edit), value) == AxiResp.SLVERR
    assert await env.read_ok(table_address(14, edit)) == checker.tables[14][edit]
    for channel in (1, 4, 9, 14):
        env.ingress.start_mark(channel)
    # A host write just after the applies waits for the copies and stays out of them
    await ClockCycles(dut.clk, 2)
    late_value = 0xABC
    await env.write_ok(table_address(4, 3), late_value)
    await ClockCycles(dut.clk, 4 * 50 + 10)
    applies = [c for _, c, _ in env.ingress.applies[-4:]]
    assert applies == [1, 4, 9, 14]
    for channel in (1, 4, 9, 14):
        active = await read_active_table(env, channel)
        assert active == checker.tables[channel], f"channel {channel} table differs"
        assert field(int(dut.acquisition_config.value), channel, 43) == \
            new_settings[channel].acquisition_word()
        assert field(int(dut.tracking_config.value), channel, 93) == \
            new_settings[channel].tracking_word()
        status = await env.read_ok(channel_address(channel, STATUS))
        assert not status & STATUS_PENDING
    assert await env.read_ok(table_address(4, 3)) == late_value
    # Only channel 9 changed MODE
    raises = [c for _, c in env.pulses.epoch_raises[4:]]
    assert raises == [9], f"epoch raises {raises}"

    # Disabling raises the epoch only when MODE changes
    off = Settings()
    off.words[CONFIG] = 0
    await checker.program(1, off)
    await checker.commit(1, REASON_NONE)
    off_auto = Settings()
    off_auto.words[CONFIG] = 2
    await checker.program(4, off_auto)
    await checker.commit(4, REASON_NONE)
    await ClockCycles(dut.clk, 10)
    raises = [c for _, c in env.pulses.epoch_raises[5:]]
    assert raises == [1], f"epoch raises {raises}"
    assert await env.read_ok(channel_address(1, ACTIVE_CONFIG)) == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_table_read_ports(dut):
    """The tracking port is served every cycle, the acquisition port waits for it."""
    rng = random.Random(87)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)
    channels = (0, 6, 11, 15)
    for channel in channels:
        s = valid_settings(rng, size=2, mode=1)
        s.words[RATE] = 4096
        await checker.program(channel, s, valid_table(rng, 2))
        await checker.commit(channel, REASON_NONE)
    await ClockCycles(dut.clk, 4 * 50 + 10)

    acquisition = None
    tracking_expected = None
    acquisition_expected = None
    acquisition_waits = 0
    tracking_reads = 0
    acquisition_reads = 0
    for _ in range(3000):
        await RisingEdge(dut.clk)
        if acquisition is None and rng.random() < 0.6:
            acquisition = (rng.choice(channels), rng.randrange(ACQ_ENTRIES))
        tracking = None
        if rng.random() < 0.5:
            tracking = (rng.choice(channels), rng.randrange(TABLE_ENTRIES - ACQ_ENTRIES))
        dut.table_read_valid.value = int(acquisition is not None)
        if acquisition is not None:
            dut.table_read_channel.value = acquisition[0]
            dut.table_read_index.value = acquisition[1]
        dut.tracking_table_read_valid.value = int(tracking is not None)
        if tracking is not None:
            dut.tracking_table_read_channel.value = tracking[0]
            dut.tracking_table_read_index.value = tracking[1]
        await ReadOnly()

        # Data of the requests taken in the previous cycle
        if tracking_expected is not None:
            got = int(dut.tracking_table_read_data.value)
            assert got == tracking_expected, f"tracking read 0x{got:x}, table 0x{tracking_expected:x}"
            tracking_reads += 1
        if acquisition_expected is not None:
            got = int(dut.table_read_data.value)
            assert got == acquisition_expected, \
                f"acquisition read 0x{got:x}, table 0x{acquisition_expected:x}"
            acquisition_reads += 1

        ready = int(dut.table_read_ready.value)
        assert ready == int(tracking is None), "acquisition ready does not follow the tracking port"
        tracking_expected = None
        acquisition_expected = None
        if tracking is not None:
            tracking_expected = checker.tables[tracking[0]][ACQ_ENTRIES + tracking[1]]
        if acquisition is not None:
            if ready:
                acquisition_expected = checker.tables[acquisition[0]][acquisition[1]]
                acquisition = None
            else:
                acquisition_waits += 1
    await RisingEdge(dut.clk)
    dut.table_read_valid.value = 0
    dut.tracking_table_read_valid.value = 0
    assert tracking_reads > 1000 and acquisition_reads > 800 and acquisition_waits > 500


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_table_traffic(dut):
    """Host table reads and one-lane writes run beside commit checks and copies, which
    share the shadow table's read port with them."""
    rng = random.Random(77)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)
    committed = list(range(8))
    free_running = list(range(8, NUM_CHANNELS))
    shadow = {(c, i): 0 for c in free_running for i in range(TABLE_ENTRIES)}
    in_flight = {}
    applied = {}
    stop = {"now": False}
    counts = {"writes": 0, "reads": 0, "partial": 0}

    async def writer():
        while not stop["now"]:
            key = (rng.choice(free_running), rng.randrange(TABLE_ENTRIES))
            value = rng.getrandbits(32)
            strobe = rng.choice([0x1, 0x2, 0x3, 0xF, 0x1, 0x2])
            new = ((shadow[key] & ~lane_mask(strobe)) | (value & lane_mask(strobe))) & 0xFFF
            in_flight[key] = new
            await env.write_ok(table_address(*key), value, strobe)
            shadow[key] = new
            del in_flight[key]
            counts["writes"] += 1
            counts["partial"] += int(strobe in (0x1, 0x2))

    async def reader():
        while not stop["now"]:
            key = (rng.choice(free_running), rng.randrange(TABLE_ENTRIES))
            allowed = {shadow[key], in_flight.get(key, shadow[key])}
            got = await env.read_ok(table_address(*key))
            allowed.update({shadow[key], in_flight.get(key, shadow[key])})
            assert got in allowed, f"table {key} reads 0x{got:x}, expected one of {allowed}"
            counts["reads"] += 1

    writer_task = cocotb.start_soon(writer())
    reader_task = cocotb.start_soon(reader())
    for step in range(40):
        channel = rng.choice(committed)
        if env.ingress.pending[channel] is not None:
            env.ingress.start_mark(channel)
            await ClockCycles(dut.clk, 4)
            applied[channel] = checker.tables[channel][:]
            continue
        s = valid_settings(rng, size=1, mode=rng.randrange(2))
        s.words[PREFIX] = 16
        s.words[RATE] = 4096
        s.words[DEPTH] = 64
        await checker.program(channel, s, valid_table(rng, 1))
        env.ingress.free = TOTAL_GRANULES
        immediate = not env.ingress.enabled[channel]
        await checker.commit(channel, REASON_NONE)
        await ClockCycles(dut.clk, 4)
        if immediate:
            applied[channel] = checker.tables[channel][:]
    stop["now"] = True
    await writer_task
    await reader_task
    for channel in committed:
        if env.ingress.pending[channel] is not None:
            env.ingress.start_mark(channel)
            applied[channel] = checker.tables[channel][:]
    await ClockCycles(dut.clk, 8 * 50 + 20)
    for channel, table in applied.items():
        assert await read_active_table(env, channel) == table, f"active table {channel}"
    for channel in free_running:
        for index in range(TABLE_ENTRIES):
            assert await env.read_ok(table_address(channel, index)) == shadow[(channel, index)]
    dut._log.info("table traffic: %s, %d applies", counts, len(env.ingress.applies))
    assert counts["partial"] > 50 and counts["reads"] > 200


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_depth_limits(dut):
    """DEPTH 2 and 128 are accepted and size the ring, 129 is out of range."""
    rng = random.Random(89)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)

    # A configuration whose ring grows between the two limits
    s = valid_settings(rng, size=0, mode=0)
    s.words[PREFIX] = 0
    rate = next(r for r in range(1024, 16385)
                if ring_granules(0, 0, r, 2) != ring_granules(0, 0, r, 128))
    s.words[RATE] = rate
    s.words[DEPTH] = 2
    table = valid_table(rng, 0)
    await checker.program(0, s, table)
    await checker.commit(0, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    small = ring_granules(0, 0, rate, 2)
    assert await env.read_ok(channel_address(0, RING)) == small

    # DEPTH alone changes G, so the channel needs a new ring
    deep = s.copy()
    deep.words[DEPTH] = 128
    await checker.program(0, deep)
    await checker.commit(0, REASON_NONE)
    commit = env.ingress.commits[-1]
    large = ring_granules(0, 0, rate, 128)
    assert large == small + 1
    assert commit.new_ring and not commit.immediate and commit.granules == large
    assert commit.config >> 33 == 128
    env.ingress.start_mark(0)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(channel_address(0, RING)) == large

    # One past the limit, on an enabled and on a disabled channel
    for channel in (0, 6):
        over = deep.copy()
        over.words[DEPTH] = 129
        await checker.program(channel, over, table if channel == 6 else None)
        commits_before = len(env.ingress.commits)
        await checker.commit(channel, REASON_RANGE)
        assert len(env.ingress.commits) == commits_before
    assert await env.read_ok(channel_address(0, RING)) == large
    assert not (await env.read_ok(channel_address(6, STATUS))) & STATUS_ENABLED


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_table_lock(dut):
    """The shadow table of a pending commit answers SLVERR and keeps its content."""
    rng = random.Random(91)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)

    async def shadow_table(channel):
        return [await env.read_ok(table_address(channel, index))
                for index in range(TABLE_ENTRIES)]

    s = valid_settings(rng, size=1, mode=1)
    s.words[RATE] = 4096
    checked = valid_table(rng, 1)
    await checker.program(3, s, checked)
    await checker.commit(3, REASON_NONE)
    assert env.ingress.commits[-1].immediate

    # Accepted and pending: every entry is locked, other tables and registers are not
    again = s.copy()
    again.words[CONFIG] ^= 0x2
    again.words[TRACK_FLOOR] = 0x4321
    await checker.program(3, again)
    await checker.commit(3, REASON_NONE)
    assert not env.ingress.commits[-1].immediate
    assert (await env.read_ok(channel_address(3, STATUS))) & STATUS_PENDING
    for index in range(TABLE_ENTRIES):
        value = (checked[index] + 1 + rng.randrange(4000)) & 0xFFF
        response = await env.write(table_address(3, index), value, random_strobe(rng))
        assert response == AxiResp.SLVERR, f"entry {index} answered {response}"
    assert await shadow_table(3) == checked
    await env.write_ok(table_address(8, 5), 0x123)
    assert await env.read_ok(table_address(8, 5)) == 0x123
    await env.write_ok(channel_address(3, TRACK_FLOOR), 0x1234)
    assert await env.read_ok(channel_address(3, TRACK_FLOOR)) == 0x1234
    await env.write_ok(channel_address(3, TRACK_FLOOR), 0x4321)

    # After the apply the checked table is active and the lock is gone
    env.ingress.start_mark(3)
    await ClockCycles(dut.clk, 60)
    assert not (await env.read_ok(channel_address(3, STATUS))) & STATUS_PENDING
    assert await read_active_table(env, 3) == checked
    await env.write_ok(table_address(3, 40), 0x77)
    assert await env.read_ok(table_address(3, 40)) == 0x77
    await env.write_ok(table_address(3, 40), checked[40])

    # A table write right behind the COMMIT waits for the check, then meets the lock
    again.words[CONFIG] ^= 0x2
    await env.write_ok(channel_address(3, CONFIG), again.words[CONFIG])
    checker.shadow[3] = again.copy()
    assert checker.expect(3)[0] == REASON_NONE
    commit_write = env.axil.init_write(channel_address(3, COMMIT), (1).to_bytes(4, "little"))
    table_write = env.axil.init_write(table_address(3, 7),
                                      ((checked[7] + 9) & 0x1FF).to_bytes(4, "little"))
    await commit_write.wait()
    await table_write.wait()
    assert commit_write.data.resp == AxiResp.OKAY
    assert table_write.data.resp == AxiResp.SLVERR
    status = await env.wait_check(3)
    assert status & STATUS_PENDING and (status >> STATUS_REASON_SHIFT) & 7 == REASON_NONE
    assert await shadow_table(3) == checked
    env.ingress.start_mark(3)
    await ClockCycles(dut.clk, 60)
    assert await read_active_table(env, 3) == checked

    # Immediate commits are never pending for the host: the write waits for the copy
    for enable in (0, 1):
        step = again.copy()
        step.words[CONFIG] = (again.words[CONFIG] & ~1) | enable
        await env.write_ok(channel_address(3, CONFIG), step.words[CONFIG])
        checker.shadow[3] = step.copy()
        expected = checker.expect(3)
        assert expected[0] == REASON_NONE and expected[3] == 1
        expected_active = await shadow_table(3)
        value = (expected_active[7] + 17) & 0x1FF
        commit_write = env.axil.init_write(channel_address(3, COMMIT), (1).to_bytes(4, "little"))
        table_write = env.axil.init_write(table_address(3, 7), value.to_bytes(4, "little"))
        await commit_write.wait()
        await table_write.wait()
        assert commit_write.data.resp == AxiResp.OKAY
        assert table_write.data.resp == AxiResp.OKAY
        status = await env.wait_check(3)
        assert (status >> STATUS_REASON_SHIFT) & 7 == REASON_NONE
        await ClockCycles(dut.clk, 60)
        assert env.ingress.commits[-1].immediate
        # The apply copied the table as checked, without the write behind it
        assert await env.read_ok(table_address(3, 7)) == value
        assert await read_active_table(env, 3) == expected_active


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_rate_pending_decrease(dut):
    """A pending RATE decrease frees nothing until it applies, also when it applies
    while the channel's own next commit is being checked."""
    rng = random.Random(93)
    env = Env(dut)
    await env.start()
    checker = CommitChecker(env)

    async def commit_rate(channel, rate, reason):
        s = checker.shadow[channel].copy() if checker.shadow[channel].enable else \
            valid_settings(rng, size=0)
        s.words[RATE] = rate
        await checker.program(channel, s, None if checker.shadow[channel].enable
                              else valid_table(rng, 0))
        return await checker.commit(channel, reason)

    for channel, rate in ((0, 8192), (1, 16384), (2, 16384), (3, 16384), (4, 8192)):
        await commit_rate(channel, rate, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536

    # Channel 0 asks for less, which only counts once applied
    await commit_rate(0, 1024, REASON_NONE)
    assert (await env.read_ok(channel_address(0, STATUS))) & STATUS_PENDING
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536
    await commit_rate(5, 1024, REASON_RATE)

    # The decrease applies while channel 0's next commit is checked. The others still
    # carry 57,344, so 12,000 more must be refused although 1,024 left channel 0.
    check = dut.u_commit_check
    raised = {"cycle": None}

    async def apply_during_check():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(check.state_reg.value) == 1 and int(check.channel_reg.value) == 0:
                break
        await RisingEdge(dut.clk)
        raised["cycle"] = env.cycle
        env.ingress.start_mark(0)

    watcher = cocotb.start_soon(apply_during_check())
    s = checker.shadow[0].copy()
    s.words[RATE] = 12000
    await checker.program(0, s)
    commits_before = len(env.ingress.commits)
    await env.write_ok(channel_address(0, COMMIT), 1)
    status = await env.wait_check(0)
    await watcher
    assert raised["cycle"] is not None
    assert env.ingress.applies[-1][1] == 0
    reason = (status >> STATUS_REASON_SHIFT) & 7
    assert reason == REASON_RATE, f"REASON {reason}, expected RATE"
    assert len(env.ingress.commits) == commits_before
    checker.reasons[REASON_RATE] = checker.reasons.get(REASON_RATE, 0) + 1

    # Now applied, the freed rate goes to another channel
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536 - 7168
    await commit_rate(5, 1024, REASON_NONE)
    await commit_rate(0, 12000, REASON_RATE)
    # A pending increase counts at once
    await commit_rate(0, 7168, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536
    await commit_rate(5, 4096, REASON_RATE)
    env.ingress.start_mark(0)
    await commit_rate(4, 1024, REASON_NONE)
    await ClockCycles(dut.clk, 4)
    assert await env.read_ok(TOTAL_RATE) == 65536
    await commit_rate(5, 8192, REASON_RATE)


# Raw AXI4-Lite driving, for ordering, backpressure and reset cases

async def raw_cycle(dut):
    await RisingEdge(dut.clk)


async def raw_write(dut, address, data, strobe=0xF, aw_delay=0, w_delay=0, b_delay=0):
    """Drives AW and W with their own delays, returns bresp."""
    aw_done = w_done = False
    cycle = 0
    dut.s_axil_bready.value = 0
    while not (aw_done and w_done):
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = int(not aw_done and cycle >= aw_delay)
        dut.s_axil_awaddr.value = address
        dut.s_axil_wvalid.value = int(not w_done and cycle >= w_delay)
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobe
        await ReadOnly()
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            aw_done = True
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            w_done = True
        cycle += 1
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    waited = 0
    while True:
        await ReadOnly()
        if int(dut.s_axil_bvalid.value):
            if waited >= b_delay:
                response = int(dut.s_axil_bresp.value)
                await RisingEdge(dut.clk)
                dut.s_axil_bready.value = 1
                await RisingEdge(dut.clk)
                dut.s_axil_bready.value = 0
                return response
            waited += 1
        await RisingEdge(dut.clk)


async def raw_read(dut, address, r_delay=0):
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = address
    dut.s_axil_rready.value = 0
    while True:
        await ReadOnly()
        if int(dut.s_axil_arready.value):
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    waited = 0
    while True:
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            if waited >= r_delay:
                data = int(dut.s_axil_rdata.value)
                response = int(dut.s_axil_rresp.value)
                await RisingEdge(dut.clk)
                dut.s_axil_rready.value = 1
                await RisingEdge(dut.clk)
                dut.s_axil_rready.value = 0
                return data, response
            waited += 1
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_axi_ordering_and_reset(dut):
    """AW/W in any order, held responses, empty strobes, and resets in mid-traffic."""
    rng = random.Random(97)
    env = Env(dut)
    await env.start(with_master=False)
    address = channel_address(3, TRACK_GAINS)
    expected = 0
    for aw_delay, w_delay in ((0, 0), (0, 3), (3, 0), (1, 7), (6, 2)):
        value = rng.getrandbits(32)
        response = await raw_write(dut, address, value, 0xF, aw_delay, w_delay,
                                   b_delay=rng.randrange(5))
        assert response == 0
        expected = value
        data, response = await raw_read(dut, address, r_delay=rng.randrange(5))
        assert (data, response) == (expected, 0)
    # Address bits [1:0] are ignored
    assert (await raw_read(dut, address | 3)) == (expected, 0)
    assert (await raw_read(dut, 0x7002)) == (0, 2)
    # No lanes, no change
    assert await raw_write(dut, address, 0, 0x0) == 0
    assert (await raw_read(dut, address))[0] == expected
    assert await raw_write(dut, 0x7000, 0, 0xF, 2, 0) == 2
    assert (await raw_read(dut, 0x7000, r_delay=3)) == (0, 2)

    # Reset in the middle of a write and of a commit check
    await raw_write(dut, channel_address(0, CONFIG), 1)
    await raw_write(dut, channel_address(0, RATE), 2048)
    await raw_write(dut, channel_address(0, DEPTH), 8)
    await raw_write(dut, channel_address(0, TRACK_CONFIG), 0x1100)
    await raw_write(dut, channel_address(0, COMMIT), 1)
    await ClockCycles(dut.clk, 2)
    assert int(dut.u_commit_check.state_reg.value) != 0
    # The check is now running
    dut.s_axil_awvalid.value = 1
    dut.s_axil_awaddr.value = address
    dut.s_axil_wvalid.value = 1
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.rst_n.value = 1
    commits_before = len(env.ingress.commits)
    # An access in the first cycle after reset is taken in that cycle
    await ReadOnly()
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
        assert int(getattr(dut, name).value) == 1, f"{name} low in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 1
    first_response = None
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            first_response = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
            break
    assert first_response == (ID_VALUE, 0), f"first read after reset gave {first_response}"
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    data, response = await raw_read(dut, address)
    assert (data, response) == (0, 0)
    data, response = await raw_read(dut, channel_address(0, STATUS))
    assert (data, response) == (0, 0)
    await ClockCycles(dut.clk, 100)
    assert len(env.ingress.commits) == commits_before

    # Reset while a response waits for its ready
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_araddr.value = ID
    while True:
        await ReadOnly()
        if int(dut.s_axil_arready.value):
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await ClockCycles(dut.clk, 6)
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value) == 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    assert await raw_write(dut, address, 0x5A5A) == 0
    assert (await raw_read(dut, address)) == (0x5A5A, 0)


def pause_pattern(rng, probability):
    while True:
        yield rng.random() < probability


@cocotb.test(timeout_time=1, timeout_unit="ms")  # cycle watchdog
async def test_axi_backpressure(dut):
    """Back-to-back transfers with random valid gaps and response backpressure."""
    rng = random.Random(101)
    env = Env(dut)
    await env.start()
    write_if, read_if = env.axil.write_if, env.axil.read_if
    write_if.aw_channel.set_pause_generator(pause_pattern(rng, 0.3))
    write_if.w_channel.set_pause_generator(pause_pattern(rng, 0.5))
    write_if.b_channel.set_pause_generator(pause_pattern(rng, 0.5))
    read_if.ar_channel.set_pause_generator(pause_pattern(rng, 0.3))
    read_if.r_channel.set_pause_generator(pause_pattern(rng, 0.5))
    model = {}
    for round_index in range(4):
        addresses = [channel_address(rng.randrange(NUM_CHANNELS), offset)
                     for offset in rng.choices([ACQ_THRESHOLD, TRACK_GAINS, TRACK_LIMITS], k=60)]
        addresses += [0x6000 + 4 * k for k in range(5)]
        rng.shuffle(addresses)
        writes = []
        for address in addresses:
            value = rng.getrandbits(32)
            writes.append((address, env.axil.init_write(address, value.to_bytes(4, "little"))))
            if address < 0x6000:
                model[address] = value
        for address, event in writes:
            await event.wait()
            expected = AxiResp.OKAY if address < 0x6000 else AxiResp.SLVERR
            assert event.data.resp == expected, f"write 0x{address:04x} answered {event.data.resp}"
        reads = [(address, env.axil.init_read(address, 4)) for address in sorted(model)]
        reads += [(0x6000, env.axil.init_read(0x6000, 4))]
        for address, event in reads:
            await event.wait()
            value = int.from_bytes(event.data.data, "little")
            if address in model:
                assert event.data.resp == AxiResp.OKAY
                assert value == model[address], f"0x{address:04x} reads 0x{value:x}"
            else:
                assert event.data.resp == AxiResp.SLVERR and value == 0
