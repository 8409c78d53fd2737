"""Drivers, monitors, equalizer model and scoreboard for the mcf_top testbench."""

import logging
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field, replace
from pathlib import Path

import warnings

import numpy as np

import cocotb
import cocotb.simulator
from cocotb.clock import Clock
from cocotb.handle import LogicObject, _GPISetAction, _schedule_write
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotb.utils import get_sim_steps
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import mcf_model as mm  # noqa: E402
from model.mcf_model import (  # noqa: E402
    EVENT_ACQ_DONE,
    EVENT_ACQ_FAILED,
    EVENT_COMMIT_ACCEPTED,
    EVENT_COMMIT_REJECTED,
    EVENT_ERROR,
    EVENT_LOCK_LOST,
    EVENT_LOCKED,
)

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

PERIOD_PS = 2034
SQNR_LIMIT_DB = 70.0

# Check modes whose records the model predicts one for one
PREDICTED_MODES = ("exact", "auto", "bound")

# Global registers
REG_ID = 0x0000
REG_PARAMS = 0x0004
REG_CONTROL = 0x0008
REG_IRQ_ENABLE = 0x000C
REG_IRQ_STATUS = 0x0010
REG_FREE_GRANULES = 0x0014
REG_TOTAL_RATE = 0x0018
REG_RESERVE_TIMEOUT = 0x001C
REG_PERF_READY = 0x0020
REG_PERF_BUSY = 0x0024

# Channel registers, offsets from channel_base(c)
CH_CONFIG = 0x00
CH_PREFIX = 0x04
CH_RATE = 0x08
CH_DEPTH = 0x0C
CH_ACQ_CONFIG = 0x10
CH_ACQ_THRESHOLD = 0x14
CH_TRACK_CONFIG = 0x18
CH_TRACK_GAINS = 0x1C
CH_TRACK_LIMITS = 0x20
CH_TRACK_FLOOR = 0x24
CH_COMMIT = 0x28
CH_STATUS = 0x2C
CH_NCO_FREQUENCY = 0x30
CH_NCO_CURRENT = 0x34
CH_CREDIT = 0x38
CH_EVENT = 0x3C
CH_ACTIVE_CONFIG = 0x40
CH_ACTIVE_PREFIX = 0x44
CH_ACTIVE_RATE = 0x48
CH_RING = 0x4C
CH_RESULT = 0x60
CH_COUNTER = 0x80

STATUS_PENDING = 1 << 0
STATUS_CHECKING = 1 << 1
STATUS_DRAINING = 1 << 5
STATUS_ENABLED = 1 << 8
STATUS_STATE_SHIFT = 6


def watchdog(cycles):
    """cocotb.test arguments that fail a test once it has run for cycles clock periods."""
    return {"timeout_time": cycles * PERIOD_PS, "timeout_unit": "ps"}


def channel_base(channel):
    return 0x1000 + 0x100 * channel


def table_base(channel):
    return 0x2000 + 0x100 * channel


def status_reason(status):
    return (status >> 2) & 7


_steps_per_cycle = None


def cycle_now():
    """Cycle number of the current simulation time (one cycle per PERIOD_PS)."""
    global _steps_per_cycle
    if _steps_per_cycle is None:
        _steps_per_cycle = get_sim_steps(PERIOD_PS, "ps")
    high, low = cocotb.simulator.get_sim_time()
    return ((high << 32) | low) // _steps_per_cycle


def signed(value, width):
    return value - ((value >> (width - 1)) & 1) * (1 << width)


def error_bound(points, exponent, shift):
    """Largest RMS error per bin, in input LSBs, that the specification allows a record of N
    points with block exponent e from a symbol with normalization shift s."""
    return 128 * 2.0**exponent + 2 * np.sqrt(points) * 2.0**-shift


def decode_beats(words):
    """Bins of a record from its 96-bit output words: {Q(2k+1), I(2k+1), Q(2k), I(2k)}."""
    mask = (1 << 24) - 1
    bins = np.empty(2 * len(words), dtype=complex)
    for k, word in enumerate(words):
        fields = [signed((word >> (24 * i)) & mask, 24) for i in range(4)]
        bins[2 * k] = complex(fields[0], fields[1])
        bins[2 * k + 1] = complex(fields[2], fields[3])
    return bins


def encode_bins(bins):
    """Inverse of decode_beats, for self-checks of the testbench."""
    mask = (1 << 24) - 1
    values = [int(v) & mask for b in bins for v in (b.real, b.imag)]
    return [sum(values[4 * k + i] << (24 * i) for i in range(4)) for k in range(len(bins) // 2)]


class Port:
    """One top-level signal, read and written through its simulator handle.

    cocotb's value property builds a Logic or LogicArray on every read and checks every write,
    which cost more than the rest of the per-cycle drivers and monitors. Writes still go through
    cocotb's write scheduling, so they land where a value assignment would. Verilator is
    two-state, so a read never meets X or Z. This relies on cocotb 2.1 internals (the version
    that .ci/run installs).
    """

    __slots__ = ("handle", "sim", "width", "setter", "binary")

    def __init__(self, handle):
        self.handle = handle
        self.sim = handle._handle
        self.width = len(handle)
        self.binary = isinstance(handle, LogicObject) or self.width > 32
        self.setter = self.sim.set_signal_val_binstr if self.binary else self.sim.set_signal_val_int

    def read(self):
        return int(self.sim.get_signal_val_binstr(), 2)

    def write(self, value):
        if value < 0 or value >> self.width:
            raise ValueError(f"{value} does not fit the {self.width} bits of {self.handle._path}")
        if self.binary:
            value = format(value, f"0{self.width}b")
        _schedule_write(self.handle, self.setter, _GPISetAction.DEPOSIT, value)


@dataclass
class Beat:
    data: int
    user: int
    symbol: object = None
    last: bool = False
    gate: object = None


class BeatGate:
    """Holds one queued beat back until the test opens it. reached is set once the beat is next
    on its channel, so every beat before it has gone out."""

    def __init__(self):
        self.reached = Event()
        self.opened = False


@dataclass
class StreamSymbol:
    """A symbol queued on one channel of the sample stream; cycles are filled in as it is driven."""

    channel: int
    type: int
    samples: np.ndarray
    prefix: int
    start_cycle: int = None
    last_cycle: int = None
    sent: object = None


class ChannelStream:
    """Pacing state of one channel on the shared input stream."""

    def __init__(self, channel, interval, overdrive=False):
        self.channel = channel
        self.interval = interval
        self.overdrive = overdrive
        self.queue = deque()
        self.next_due = 0.0


class SampleSource:
    """Drives s_axis with per-channel paced beats.

    Each channel has its own pacing interval in cycles per beat (2 / samples per cycle). At most
    one beat goes out per cycle: among channels whose next beat is due, the earliest due wins and
    ties go to the lower channel. An overdriving channel sends whenever no conforming beat is due.
    Every transferred beat is passed to the listeners as (cycle, channel, data, user).
    """

    def __init__(self, dut):
        self.dut = dut
        self.streams = {}
        self.listeners = []
        self.paused = False
        self.beats_sent = 0
        self.dropping = False
        self.wake = Event()
        self.idle = Event()
        self.idle.set()
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tdest.value = 0
        dut.s_axis_tuser.value = 0

    def set_rate(self, channel, samples_per_cycle, overdrive=False):
        """Pace channel at samples_per_cycle; overdrive=True sends a beat in every free cycle."""
        interval = 1.0 if overdrive else 2.0 / samples_per_cycle
        stream = self.streams.get(channel)
        if stream is None:
            self.streams[channel] = ChannelStream(channel, interval, overdrive)
        else:
            stream.interval = interval
            stream.overdrive = overdrive

    def send_symbol(self, channel, samples, symbol_type=mm.TYPE_DATA, prefix=0, last_gate=None):
        """Queue one symbol: samples are the N useful complex integer samples; the prefix is
        taken from their end (prefix samples, even). last_gate, a BeatGate, holds the last beat
        back until it is opened. Returns the StreamSymbol."""
        samples = np.asarray(samples)
        full = np.concatenate([samples[len(samples) - prefix:], samples]) if prefix else samples
        symbol = StreamSymbol(channel, symbol_type, full, prefix)
        words = mm.pack_samples(full)
        beats = [Beat(w, 0, symbol) for w in words]
        beats[0].user = 1 | (symbol_type << 1)
        beats[-1].last = True
        beats[-1].gate = last_gate
        self._enqueue(channel, beats)
        return symbol

    def open(self, gate):
        gate.opened = True
        self.wake.set()

    def send_beats(self, channel, words, user=0):
        """Queue raw 64-bit words with a fixed tuser (idle beats, broken symbols)."""
        self._enqueue(channel, [Beat(int(w), user) for w in words])

    def _enqueue(self, channel, beats):
        stream = self.streams[channel]
        if not stream.queue:
            stream.next_due = max(stream.next_due, float(cycle_now()))
        stream.queue.extend(beats)
        self.idle.clear()
        self.wake.set()

    def flush(self):
        """Drop every queued beat and the beat on the bus (used with reset)."""
        for stream in self.streams.values():
            stream.queue.clear()
        self.dropping = True
        self.idle.set()

    def pending(self, channel=None):
        if channel is None:
            return sum(len(s.queue) for s in self.streams.values())
        return len(self.streams[channel].queue)

    def _held(self, stream):
        gate = stream.queue[0].gate
        if gate is None or gate.opened:
            return False
        gate.reached.set()
        return True

    def _pick(self, now):
        best = None
        spare = None
        for stream in self.streams.values():
            queue = stream.queue
            if not queue:
                continue
            gate = queue[0].gate
            if gate is not None and not gate.opened:
                gate.reached.set()
                continue
            if stream.overdrive:
                if spare is None:
                    spare = stream
                continue
            due = stream.next_due
            if due <= now and (best is None or due < best.next_due):
                best = stream
        return best if best is not None else spare

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        valid = Port(dut.s_axis_tvalid)
        ready = Port(dut.s_axis_tready)
        data = Port(dut.s_axis_tdata)
        dest = Port(dut.s_axis_tdest)
        user = Port(dut.s_axis_tuser)
        current = None
        while True:
            await edge
            now = cycle_now()
            if self.dropping:
                current = None
                self.dropping = False
            if current is not None and valid.read() and ready.read():
                stream, beat = current
                if beat.symbol is not None:
                    if beat.user & 1:
                        beat.symbol.start_cycle = now
                    if beat.last:
                        beat.symbol.last_cycle = now
                self.beats_sent += 1
                for listener in self.listeners:
                    listener(now, stream.channel, beat.data, beat.user)
                current = None
            if current is None and not self.paused:
                stream = self._pick(now + 1)
                if stream is not None:
                    beat = stream.queue.popleft()
                    stream.next_due += stream.interval
                    current = (stream, beat)
                    data.write(beat.data)
                    dest.write(stream.channel)
                    user.write(beat.user)
                    valid.write(1)
            if current is None:
                valid.write(0)
                waiting = [s for s in self.streams.values() if s.queue and not self._held(s)]
                if not waiting:
                    if self.pending() == 0:
                        self.idle.set()
                    self.wake.clear()
                    await self.wake.wait()
                    continue
                due = min(s.next_due for s in waiting)
                if due > now + 2:
                    for _ in range(int(due - now) - 2):
                        await edge


class CreditSource:
    """Drives s_axis_credit with queued (channel, count) transfers, one per accepted cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.listeners = []
        self.wake = Event()
        self.dropping = False
        self.presenting = False
        dut.s_axis_credit_tvalid.value = 0
        dut.s_axis_credit_tdata.value = 0
        dut.s_axis_credit_tdest.value = 0

    def send(self, channel, count=1):
        self.queue.append((channel, count))
        self.wake.set()

    def flush(self):
        """Drop every queued transfer and the one on the bus (used with a reset of the whole system)."""
        self.queue.clear()
        self.dropping = True
        self.wake.set()

    def busy(self):
        """True while a transfer is queued or waits on the bus."""
        return bool(self.queue) or self.presenting

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        valid = Port(dut.s_axis_credit_tvalid)
        ready = Port(dut.s_axis_credit_tready)
        data = Port(dut.s_axis_credit_tdata)
        dest = Port(dut.s_axis_credit_tdest)
        current = None
        while True:
            await edge
            if self.dropping:
                current = None
                self.dropping = False
            if current is not None and valid.read() and ready.read():
                for listener in self.listeners:
                    listener(cycle_now(), *current)
                current = None
            self.presenting = current is not None or bool(self.queue)
            if current is None and self.queue:
                current = self.queue.popleft()
                dest.write(current[0])
                data.write(current[1])
                valid.write(1)
            elif current is None:
                valid.write(0)
                self.wake.clear()
                await self.wake.wait()


@dataclass
class Record:
    """One output record as seen on m_axis; bins are the raw 24-bit values, value = bins * 2^exponent."""

    channel: int
    symbol: int
    type: int
    exponent: int
    bins: np.ndarray
    first_cycle: int
    last_cycle: int
    errors: list = field(default_factory=list)

    @property
    def points(self):
        return len(self.bins)

    @property
    def value(self):
        return self.bins * (2.0**self.exponent)


class RecordMonitor:
    """Samples m_axis every cycle, drives m_axis_tready and assembles records at tlast.

    ready_probability sets the chance of tready being high in a cycle (1.0 = no backpressure).
    Listeners get each finished Record. Protocol faults inside a record (tdest or tuser changing,
    tvalid dropped before the handshake) are put in protocol_errors.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_probability = 1.0
        self.listeners = []
        self.records = []
        self.protocol_errors = []
        self.beats = []
        self.first_cycle = None
        self.header = None
        self.last_data = None
        dut.m_axis_tready.value = 1

    def discard_partial(self):
        self.beats = []
        self.header = None
        self.last_data = None

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        valid_edge = RisingEdge(dut.m_axis_tvalid)
        reset = Port(dut.rst_n)
        tvalid = Port(dut.m_axis_tvalid)
        tready = Port(dut.m_axis_tready)
        tdata = Port(dut.m_axis_tdata)
        tdest = Port(dut.m_axis_tdest)
        tuser = Port(dut.m_axis_tuser)
        tlast = Port(dut.m_axis_tlast)
        waiting = None
        while True:
            await edge
            now = cycle_now()
            if not reset.read():
                waiting = None
                self.discard_partial()
                continue
            valid = tvalid.read()
            ready = tready.read()
            if valid:
                data = tdata.read()
                dest = tdest.read()
                user = tuser.read()
                last = tlast.read()
                word = (data, dest, user, last)
                if waiting is not None and waiting != word:
                    self.protocol_errors.append(f"cycle {now}: m_axis payload changed while tvalid waited")
                waiting = None if ready else word
                if ready:
                    self._take(now, data, dest, user, last)
            elif waiting is not None:
                self.protocol_errors.append(f"cycle {now}: m_axis tvalid dropped before tready")
                waiting = None
            probability = self.ready_probability
            tready.write(1 if probability >= 1.0 or self.rng.random() < probability else 0)

            # Sleep while idle: with tvalid low after this edge no transfer can happen at the next one
            if waiting is None:
                await ReadOnly()
                if not tvalid.read():
                    await valid_edge

    def _take(self, now, data, dest, user, last):
        if not self.beats:
            self.first_cycle = now
            self.header = (dest, user)
        elif (dest, user) != self.header:
            self.protocol_errors.append(
                f"cycle {now}: tdest/tuser changed inside a record ({self.header} to {(dest, user)})"
            )
        self.beats.append(data)
        if not last:
            return
        bins = decode_beats(self.beats)
        dest, user = self.header
        record = Record(
            channel=dest,
            symbol=user & 0xFFFF,
            type=(user >> 16) & 3,
            exponent=signed((user >> 18) & 0xFF, 8),
            bins=bins,
            first_cycle=self.first_cycle,
            last_cycle=now,
        )
        self.beats = []
        self.header = None
        self.records.append(record)
        for listener in self.listeners:
            listener(record)


class Equalizer:
    """Downstream equalizer model: holds the credits it granted and returns one per record.

    grant(c, n) is bookkeeping for credits the host loaded through CREDIT. A record that arrives
    while the equalizer believes the block holds no credit of that channel is an error. A
    withheld channel keeps its returns until release(c).
    """

    def __init__(self, credit_source, seed=2, delay=(1, 40)):
        self.credit_source = credit_source
        self.rng = random.Random(seed)
        self.delay = delay
        self.held = [0] * mm.NUM_CHANNELS
        self.withheld = set()
        self.owed = [0] * mm.NUM_CHANNELS
        self.errors = []
        self.returns = deque()
        self.wake = Event()

    def reset(self):
        self.held = [0] * mm.NUM_CHANNELS
        self.owed = [0] * mm.NUM_CHANNELS
        self.returns.clear()

    def grant(self, channel, count):
        self.held[channel] = count

    def withhold(self, channel):
        self.withheld.add(channel)

    def release(self, channel):
        self.withheld.discard(channel)
        while self.owed[channel]:
            count = min(self.owed[channel], 8)
            self.owed[channel] -= count
            self.held[channel] += count
            self.credit_source.send(channel, count)

    def on_record(self, record):
        if self.held[record.channel] <= 0:
            self.errors.append(f"channel {record.channel} symbol {record.symbol}: record sent without a credit")
        self.held[record.channel] -= 1
        if record.channel in self.withheld:
            self.owed[record.channel] += 1
        else:
            self.returns.append((cycle_now() + self.rng.randint(*self.delay), record.channel))
            self.wake.set()

    async def run(self, clk):
        edge = RisingEdge(clk)
        while True:
            if not self.returns:
                self.wake.clear()
                await self.wake.wait()
            await edge
            now = cycle_now()
            while self.returns and self.returns[0][0] <= now:
                _, channel = self.returns.popleft()
                if channel in self.withheld:
                    self.owed[channel] += 1
                    continue
                self.held[channel] += 1
                self.credit_source.send(channel, 1)


class Scoreboard:
    """Checks every record against the model.

    Channel check modes: "exact" (records are the model's accepted symbols, one for one, in
    order, bins within SQNR_LIMIT_DB), "subsequence" (records match an in-order subsequence of
    the framed symbols, for channels whose acceptance depends on policing or overrun timing; the
    frequency must stay 0 there), "order" (symbol numbers and count only), "auto" (exact,
    except that the frequency of each record is found among the words that the test noted as
    pending, see AutoChannel), and "bound" (exact, and every record is also held to the
    specification's RMS error bound per bin, while a record whose symbol the test marked as
    sparse is held to that bound alone instead of SQNR_LIMIT_DB). latency_channels get the
    2T + 5 us check.
    """

    def __init__(self, model, log):
        self.model = model
        self.log = log
        self.mode = {}
        self.latency_channels = set()
        self.errors = []
        self.records = [[] for _ in range(model.num_channels)]
        self.next_symbol = [0] * model.num_channels
        self.candidates = [0] * model.num_channels
        self.sqnr = []
        self.latency = []
        self.worst_margin = None
        self.auto = {}
        self.sparse = {}
        self.bounds = []

    def set_mode(self, channel, mode, latency=False):
        """Check mode of a channel. Setting "bound" also forgets its sparse marks, so set it
        again whenever the channel's symbol numbers restart."""
        self.mode[channel] = mode
        self.model.channels[channel].police = mode != "subsequence"
        if mode not in PREDICTED_MODES:
            self.model.channels[channel].expected.clear()
        if mode == "bound":
            self.sparse[channel] = set()
        else:
            self.sparse.pop(channel, None)
        if mode == "auto":
            channel_model = self.model.channels[channel]
            state = AutoChannel(channel_model.frequency, channel_model.frequency_pending)
            if not channel_model.restart:
                state.phase_mark = channel_model.phase_mark
                state.count_mark = channel_model.count_mark
            self.auto[channel] = state
            channel_model.frequency_pending = None
        else:
            self.auto.pop(channel, None)
        if latency:
            self.latency_channels.add(channel)
        else:
            self.latency_channels.discard(channel)

    def reset(self):
        self.mode = {}
        self.auto = {}
        self.sparse = {}
        self.latency_channels = set()
        self.records = [[] for _ in range(self.model.num_channels)]
        self.next_symbol = [0] * self.model.num_channels
        self.candidates = [0] * self.model.num_channels

    def _error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def on_record(self, record):
        c = record.channel
        if c >= self.model.num_channels:
            self._error(f"record for channel {c} beyond NUM_CHANNELS")
            return
        mode = self.mode.get(c, "exact")
        self.records[c].append(record)
        tag = f"channel {c} record {record.symbol}"
        if record.symbol != self.next_symbol[c]:
            self._error(f"{tag}: symbol number {record.symbol}, expected {self.next_symbol[c]}")
        self.next_symbol[c] = (record.symbol + 1) & 0xFFFF
        channel_model = self.model.channels[c]
        if mode == "order":
            return
        if mode == "subsequence":
            self._match_subsequence(record, channel_model, tag)
            return
        if not channel_model.expected:
            self._error(f"{tag}: record with no accepted symbol left")
            return
        expected = channel_model.expected.popleft()
        if mode == "auto":
            self.auto[c].waiting.append((record, expected))
            self.resolve(c)
            return
        self.check(record, expected, tag)

    def mark_sparse(self, channel, symbol):
        """The record with this symbol number of a "bound" channel comes from a symbol whose
        power sits in a few samples, so it is held to the error bound alone."""
        self.sparse[channel].add(symbol & 0xFFFF)

    def note_frequency(self, channel, value):
        """A word became pending in the channel's NCO (host write or acquisition write-back)."""
        self.auto[channel].candidates.append(value % mm.PHASE_MODULUS)
        self.resolve(channel)

    def resolve(self, channel):
        """Check the waiting records of an auto channel in order, each against the frequency of
        the record before it and every word noted since. The best match within SQNR_LIMIT_DB is
        taken as the frequency the job used; a record that matches none waits for a later note."""
        state = self.auto[channel]
        while state.waiting:
            record, expected = state.waiting[0]
            sent = expected.sent
            useful = sent.samples[sent.prefix:]
            if expected.symbol == 0 or state.count_mark is None:
                phase = 0
            else:
                distance = (expected.start_count - state.count_mark) % mm.PHASE_MODULUS
                phase = (state.phase_mark + state.frequency * distance) % mm.PHASE_MODULUS
            choices = [state.frequency] + state.candidates
            best = None
            for index, frequency in enumerate(choices):
                bins, unwindowed = mm.record_spectrum(useful, frequency, phase, sent.prefix, expected.order)
                sqnr = mm.sqnr_db(bins, record.value)
                if best is None or sqnr > best[0]:
                    best = (sqnr, index, bins, unwindowed)
            sqnr, index, bins, unwindowed = best
            state.best_sqnr = sqnr
            if sqnr < SQNR_LIMIT_DB:
                return
            state.waiting.popleft()
            frequency = choices[index]
            if index:
                state.candidates = state.candidates[index:]
            state.frequency = frequency
            state.phase_mark = phase
            state.count_mark = expected.start_count
            exponent, unwindowed_peak = mm.expected_exponent(unwindowed)
            resolved = replace(expected, bins=bins, exponent=exponent, unwindowed_peak=unwindowed_peak, frequency=frequency)
            state.frequencies.append((record.symbol, frequency))
            self.check(record, resolved, f"channel {channel} record {record.symbol}")

    def frequency_of(self, channel, symbol):
        """The NCO word that the auto channel's record with this symbol number was found to use."""
        for number, frequency in self.auto[channel].frequencies:
            if number == symbol:
                return frequency
        return None

    def _match_subsequence(self, record, channel_model, tag):
        sent = channel_model.sent
        while self.candidates[record.channel] < len(sent):
            candidate = sent[self.candidates[record.channel]]
            self.candidates[record.channel] += 1
            if len(candidate.samples) - candidate.prefix != record.points:
                continue
            useful = candidate.samples[candidate.prefix:]
            bins, unwindowed = mm.record_spectrum(useful, 0, 0, candidate.prefix, channel_model.active.order)
            if mm.sqnr_db(bins, record.value) >= SQNR_LIMIT_DB:
                candidate.accepted = True
                return
        self._error(f"{tag}: matches no remaining framed symbol of its channel")

    def check(self, record, expected, tag):
        ok = True
        if record.points != expected.points:
            self._error(f"{tag}: {record.points} bins, expected {expected.points}")
            return False
        if record.type != expected.type:
            self._error(f"{tag}: type {record.type}, expected {expected.type}")
            ok = False
        if expected.symbol != record.symbol:
            self._error(f"{tag}: model numbers this symbol {expected.symbol}")
            ok = False
        if expected.exponent is None:
            zero_exponent = -expected.shift - mm.OUTPUT_PEAK_MSB
            if np.any(record.bins != 0) or record.exponent != zero_exponent:
                self._error(f"{tag}: all-zero symbol gave exponent {record.exponent}, nonzero bins")
                ok = False
        else:
            ratio = expected.unwindowed_peak / 2.0 ** (expected.exponent + mm.OUTPUT_PEAK_MSB)
            near_edge = ratio < 1.001 or ratio > 1.998
            if record.exponent != expected.exponent and not (near_edge and abs(record.exponent - expected.exponent) == 1):
                self._error(f"{tag}: exponent {record.exponent}, expected {expected.exponent}")
                ok = False
            sqnr = mm.sqnr_db(expected.bins, record.value)
            if record.symbol not in self.sparse.get(record.channel, ()):
                self.sqnr.append((record.channel, record.points, expected.order, sqnr))
                if sqnr < SQNR_LIMIT_DB:
                    self._error(f"{tag}: SQNR {sqnr:.1f} dB (N {record.points}, order {expected.order})")
                    ok = False
        if self.mode.get(record.channel) == "bound":
            ok = self.check_bound(record, expected, tag) and ok
        if record.channel in self.latency_channels:
            latency = record.last_cycle - expected.last_cycle
            bound = mm.latency_bound(expected.period)
            self.latency.append((record.channel, latency, bound))
            margin = bound - latency
            if self.worst_margin is None or margin < self.worst_margin[0]:
                self.worst_margin = (margin, record.channel, record.symbol, latency, bound)
            if latency > bound:
                self._error(f"{tag}: left {latency} cycles after its last sample, bound {bound}")
                ok = False
        return ok

    def check_bound(self, record, expected, tag):
        error = float(np.sqrt(np.mean(np.abs(record.value - expected.bins) ** 2)))
        bound = error_bound(record.points, record.exponent, expected.shift)
        sqnr = None if expected.exponent is None else mm.sqnr_db(expected.bins, record.value)
        self.bounds.append(BoundCheck(record.channel, record.symbol, record.points, expected.order, record.exponent,
                                      expected.shift, error, bound, sqnr,
                                      record.symbol in self.sparse.get(record.channel, ())))
        if error > bound:
            self._error(f"{tag}: RMS bin error {error:.4g} LSB, bound {bound:.4g} (N {record.points}, order "
                        f"{expected.order}, e {record.exponent}, s {expected.shift})")
            return False
        return True

    def missing(self, channel):
        if self.mode.get(channel, "exact") not in PREDICTED_MODES:
            return 0
        return len(self.model.channels[channel].expected)

    def unresolved(self, channel):
        state = self.auto.get(channel)
        return len(state.waiting) if state else 0


@dataclass
class BoundCheck:
    """One record of a "bound" channel: RMS error per bin and its bound in input LSBs."""

    channel: int
    symbol: int
    points: int
    order: int
    exponent: int
    shift: int
    error: float
    bound: float
    sqnr: float
    sparse: bool

    @property
    def ratio(self):
        return self.error / self.bound


@dataclass
class AutoChannel:
    """Derotation state of an automatic-mode channel as the scoreboard resolved it.

    The block takes a pending word at whichever record job starts next, and for a write-back
    that moment depends on the block's timing, so the scoreboard tries the words in order.
    """

    frequency: int = 0
    pending: int = None
    candidates: list = field(default_factory=list)
    phase_mark: int = 0
    count_mark: int = None
    waiting: deque = field(default_factory=deque)
    frequencies: list = field(default_factory=list)
    best_sqnr: float = None

    def __post_init__(self):
        if self.pending is not None:
            self.candidates.append(self.pending)


@dataclass
class ChannelSetup:
    """Host view of one channel for configure(): register fields plus stream pacing."""

    size: int = 0
    order: int = 0
    prefix: int = 0
    rate: int = 16384
    depth: int = 128
    mode: int = 0
    enable: bool = True
    acq_pilots: list = field(default_factory=list)
    acq_range: int = 0
    detect_threshold: int = 0x2000
    split_threshold: int = 0x8000
    track_pilots: list = field(default_factory=list)
    lock_count: int = 3
    loss_count: int = 3
    gains: int = 0x0400_2000
    limits: int = 0x4000_0800
    floor: int = 0

    def config(self):
        return mm.ChannelConfig(
            enable=self.enable,
            mode=self.mode,
            size=self.size,
            order=self.order,
            prefix=self.prefix,
            rate=self.rate,
            depth=self.depth,
            acq_pilots=list(self.acq_pilots),
            acq_range=self.acq_range,
            detect_threshold=self.detect_threshold,
            split_threshold=self.split_threshold,
            track_pilots=list(self.track_pilots),
            lock_count=self.lock_count,
            loss_count=self.loss_count,
            gains=self.gains,
        )


class TopEnv:
    """Testbench around mcf_top: clock, reset, host access, sample and credit streams, monitor,
    equalizer, model and scoreboard, all wired together.

    Typical use::

        env = TopEnv(dut, seed=5)
        await env.start()
        await env.configure(0, ChannelSetup(size=0, order=1))
        await env.load_credit(0, 8)
        env.source.send_symbol(0, samples)
        await env.drain()
        await env.finish()
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.log = dut._log
        self.rng = np.random.default_rng(seed)
        self.model = mm.Model()
        self.source = SampleSource(dut)
        self.credits = CreditSource(dut)
        self.monitor = RecordMonitor(dut, seed + 1000)
        self.equalizer = Equalizer(self.credits, seed + 2000)
        self.scoreboard = Scoreboard(self.model, self.log)
        self.source.listeners.append(self._model_beat)
        self.model.accept_hook = lambda sent: self.scoreboard.mode.get(sent.channel, "exact") in PREDICTED_MODES
        self.credits.listeners.append(lambda cycle, channel, count: self.model.credit_transfer(channel, count))
        self.monitor.listeners.append(self._on_record)
        self.setups = {}
        self.axil = None
        dut.rst_n.value = 0

    def _model_beat(self, cycle, channel, data, user):
        sent = self.model.beat(cycle, channel, data, user)
        if sent is not None and sent.accepted:
            self.model.channels[channel].expected[-1].sent = sent
        return sent

    def _on_record(self, record):
        self.equalizer.on_record(record)
        if record.channel < self.model.num_channels:
            self.model.record_sent(record.channel)
        self.scoreboard.on_record(record)

    async def start(self, reset_cycles=16):
        """Start the clock and every driver and monitor, then reset the block."""
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst_n, reset_active_level=False
        )
        if not os.environ.get("MCF_LOG_HOST"):
            for interface in (self.axil.write_if, self.axil.read_if):
                interface.log.setLevel(logging.WARNING)
        cocotb.start_soon(self.source.run())
        cocotb.start_soon(self.credits.run())
        cocotb.start_soon(self.monitor.run())
        cocotb.start_soon(self.equalizer.run(self.dut.clk))
        await self.reset(reset_cycles)

    async def reset(self, cycles=16, equalizer_too=True):
        """Synchronous reset; traffic, credits and model state are voided with it. With
        equalizer_too=False the equalizer and its credit stream keep their state, as when the
        block alone is reset: a transfer waiting on the bus then goes in after the reset."""
        self.dut.rst_n.value = 0
        self.source.flush()
        if equalizer_too:
            self.credits.flush()
        await ClockCycles(self.dut.clk, cycles)
        self.model.reset()
        self.scoreboard.reset()
        self.monitor.discard_partial()
        if equalizer_too:
            self.equalizer.reset()
        self.setups = {}
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Host access
    async def write(self, address, value):
        """32-bit AXI4-Lite write, all strobes; returns the response code (0 OKAY, 2 SLVERR)."""
        response = await self.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little")

    async def counter(self, channel, index):
        return (await self.read(channel_base(channel) + CH_COUNTER + 4 * index)) & 0xFFFF

    async def counters(self, channel):
        return [await self.counter(channel, k) for k in range(mm.COUNTERS)]

    async def configure(self, channel, setup, pace=True, expect_reason=mm.REASON_NONE, timeout=400, credits=None):
        """Write the shadow registers and pilot tables of channel, commit, wait for the check and
        (for an accepted enable of a disabled channel) for ENABLED. The model takes the same
        commit. pace=True also sets the stream pacing to the configured rate. credits, if given,
        is loaded through CREDIT before the commit. Returns STATUS."""
        base = channel_base(channel)
        if credits is not None:
            await self.load_credit(channel, credits)
        config_word = int(setup.enable) | (setup.mode << 1) | (setup.size << 2) | (setup.order << 4)
        await self.write(base + CH_CONFIG, config_word)
        await self.write(base + CH_PREFIX, setup.prefix)
        await self.write(base + CH_RATE, setup.rate)
        await self.write(base + CH_DEPTH, setup.depth)
        await self.write(base + CH_ACQ_CONFIG, len(setup.acq_pilots) | (setup.acq_range << 8))
        await self.write(base + CH_ACQ_THRESHOLD, setup.detect_threshold | (setup.split_threshold << 16))
        await self.write(
            base + CH_TRACK_CONFIG, len(setup.track_pilots) | (setup.lock_count << 8) | (setup.loss_count << 12)
        )
        await self.write(base + CH_TRACK_GAINS, setup.gains)
        await self.write(base + CH_TRACK_LIMITS, setup.limits)
        await self.write(base + CH_TRACK_FLOOR, setup.floor)
        for i, position in enumerate(setup.acq_pilots):
            await self.write(table_base(channel) + 4 * i, position)
        for i, position in enumerate(setup.track_pilots):
            await self.write(table_base(channel) + 0x80 + 4 * i, position)

        was_enabled = self.model.channels[channel].active.enable
        await self.write(base + CH_COMMIT, 1)
        status = STATUS_CHECKING
        for _ in range(timeout):
            status = await self.read(base + CH_STATUS)
            if not status & STATUS_CHECKING:
                break
        if status & STATUS_CHECKING:
            raise AssertionError(f"channel {channel}: commit check did not finish")
        reason = status_reason(status)
        model_reason = self.model.commit(channel, setup.config(), cycle_now())
        if reason != expect_reason or model_reason != expect_reason:
            raise AssertionError(
                f"channel {channel}: commit reason {reason}, model {model_reason}, expected {expect_reason}"
            )
        if reason == mm.REASON_NONE and setup.enable and not was_enabled and not status & STATUS_ENABLED:
            raise AssertionError(f"channel {channel}: accepted enable but STATUS.ENABLED is low ({status:#x})")
        if reason == mm.REASON_NONE and setup.enable and not was_enabled:
            self.scoreboard.next_symbol[channel] = 0
        self.setups[channel] = setup
        if pace and setup.enable:
            self.source.set_rate(channel, setup.rate / 65536)
        return status

    async def set_frequency(self, channel, value):
        """Host NCO write. The model takes it at the channel's next accepted symbol, so call it only
        while the channel has no symbol posted and not yet dispatched (for example after its last
        record arrived and before its next symbol's last beat)."""
        if self.scoreboard.mode.get(channel) == "auto":
            await self.write(channel_base(channel) + CH_NCO_FREQUENCY, value)
            self.scoreboard.note_frequency(channel, value)
            return
        if self.model.channels[channel].expected:
            raise AssertionError(f"channel {channel}: frequency write with records still outstanding")
        await self.write(channel_base(channel) + CH_NCO_FREQUENCY, value)
        self.model.channels[channel].host_frequency(value)

    async def commit_config(self, channel, setup, expect_reason=mm.REASON_NONE, timeout=400):
        """Commit a change of CONFIG alone: the other shadow registers and the shadow pilot table
        still hold what configure() wrote for the same setup. Returns STATUS."""
        base = channel_base(channel)
        config_word = int(setup.enable) | (setup.mode << 1) | (setup.size << 2) | (setup.order << 4)
        await self.write(base + CH_CONFIG, config_word)
        await self.write(base + CH_COMMIT, 1)
        for _ in range(timeout):
            status = await self.read(base + CH_STATUS)
            if not status & STATUS_CHECKING:
                break
        else:
            raise AssertionError(f"channel {channel}: commit check did not finish")
        reason = status_reason(status)
        model_reason = self.model.commit(channel, setup.config(), cycle_now())
        if reason != expect_reason or model_reason != expect_reason:
            raise AssertionError(
                f"channel {channel}: commit reason {reason}, model {model_reason}, expected {expect_reason}"
            )
        self.setups[channel] = setup
        return status

    async def channel_state(self, channel):
        return ((await self.read(channel_base(channel) + CH_STATUS)) >> STATUS_STATE_SHIFT) & 3

    async def results(self, channel):
        """RESULT 0 and RESULT 1 of the channel."""
        base = channel_base(channel) + CH_RESULT
        return await self.read(base), await self.read(base + 4)

    async def take_events(self, channel, mask):
        """Read EVENT once; clears the bits of mask that are set and returns them."""
        address = channel_base(channel) + CH_EVENT
        seen = (await self.read(address)) & mask
        if seen:
            await self.write(address, seen)
        return seen

    async def wait_event(self, channel, mask, timeout_cycles, step=32):
        """Poll EVENT until a bit of mask is set; clears those bits and returns them (0 on timeout)."""
        start = cycle_now()
        while cycle_now() - start < timeout_cycles:
            seen = await self.take_events(channel, mask)
            if seen:
                return seen
            await ClockCycles(self.dut.clk, step)
        return 0

    async def load_credit(self, channel, count):
        """Load the channel's credit count through CREDIT; the equalizer accounts for them."""
        await self.write(channel_base(channel) + CH_CREDIT, count)
        self.model.credit_load(channel, count)
        self.equalizer.grant(channel, count)

    async def drain(self, timeout_cycles=200000, channels=None):
        """Wait until the stream queues are empty and every exact channel's expected records
        arrived (or timeout_cycles passed); returns True when all arrived."""
        start = cycle_now()
        while cycle_now() - start < timeout_cycles:
            if self.source.pending() == 0:
                waiting = [c for c in (channels or range(self.model.num_channels)) if self.scoreboard.missing(c)]
                if not waiting:
                    return True
            await ClockCycles(self.dut.clk, 64)
        return False

    async def wait_records(self, channel, count, timeout_cycles=100000):
        """Wait until channel has delivered count records since reset; returns True if it did."""
        start = cycle_now()
        while len(self.scoreboard.records[channel]) < count:
            if cycle_now() - start > timeout_cycles:
                return False
            await ClockCycles(self.dut.clk, 16)
        return True

    async def disable(self, channel, wait_drained=True, timeout=20000):
        """Commit ENABLE = 0 (applied at once) once the channel's queued beats are out, and
        optionally wait until the old ring drained."""
        while channel in self.source.streams and self.source.pending(channel):
            await ClockCycles(self.dut.clk, 16)
        await self.configure(channel, ChannelSetup(enable=False), pace=False)
        start = cycle_now()
        while wait_drained:
            status = await self.read(channel_base(channel) + CH_STATUS)
            if not status & STATUS_DRAINING:
                break
            if cycle_now() - start > timeout:
                raise AssertionError(f"channel {channel}: ring still draining after disable")
            await ClockCycles(self.dut.clk, 32)

    async def record_count_faults(self, settle_rounds=8, settle_cycles=2048):
        """One record per accepted symbol, on every channel whatever its check mode.

        Each start mark of an enabled channel begins a symbol, which leaves exactly one record
        or is counted once as DISCARD_POLICED, DISCARD_SHORT, DISCARD_RESERVED or
        DISCARD_OVERRUN (the DROP counters count beats, not symbols). So per channel the
        records seen must equal the symbols begun minus those four counters, and SYMBOL_ACCEPTED
        and RECORD_SENT must equal the records seen. A lost or duplicated record of an
        overdriving or credit-withholding channel fails here, where the in-order subsequence
        match cannot see it. Records still on their way are waited for a bounded time.
        Returns the faults, after logging every channel's counts if there are any.
        """
        if self._model_beat not in self.source.listeners or self._on_record not in self.monitor.listeners:
            return ["record count check cannot run: the model no longer sees the stream or the records"]
        scoreboard = self.scoreboard
        channels = sorted(
            set(self.setups)
            | {c for c, m in enumerate(self.model.channels) if m.started}
            | {c for c in range(self.model.num_channels) if scoreboard.records[c]}
        )
        names = ("DISCARD_POLICED", "DISCARD_SHORT", "DISCARD_RESERVED", "DISCARD_OVERRUN")
        indices = (mm.DISCARD_POLICED, mm.DISCARD_SHORT, mm.DISCARD_RESERVED, mm.DISCARD_OVERRUN)
        for round_ in range(settle_rounds + 1):
            rows = []
            for c in channels:
                seen = {k: await self.counter(c, k) for k in indices + (mm.SYMBOL_ACCEPTED, mm.RECORD_SENT)}
                settled, unsure = self.model.channels[c].symbol_fates()
                rows.append((c, seen, settled, unsure, len(scoreboard.records[c])))
            if round_ == settle_rounds or all(records >= seen[mm.SYMBOL_ACCEPTED] for _, seen, _, _, records in rows):
                break
            await ClockCycles(self.dut.clk, settle_cycles)

        faults = []
        failing = set()
        for c, seen, settled, unsure, records in rows:
            discards = sum(seen[k] for k in indices)
            tag = f"channel {c} ({scoreboard.mode.get(c, 'exact')})"
            found = []
            saturated = [name for name, k in zip(names + ("SYMBOL_ACCEPTED",), indices + (mm.SYMBOL_ACCEPTED,))
                         if seen[k] == mm.COUNTER_MAX]
            if saturated:
                found.append(f"{tag}: record count check cannot run, {', '.join(saturated)} saturated")
            elif not settled <= records + discards <= settled + unsure:
                want = f"{settled - discards}" if not unsure else f"{settled - discards} to {settled + unsure - discards}"
                found.append(f"{tag}: {records} records, expected {want} ({settled} symbols begun, {discards} counted as discarded)")
            if seen[mm.SYMBOL_ACCEPTED] != records:
                found.append(f"{tag}: SYMBOL_ACCEPTED {seen[mm.SYMBOL_ACCEPTED]}, records seen {records}")
            if seen[mm.RECORD_SENT] != records:
                found.append(f"{tag}: RECORD_SENT {seen[mm.RECORD_SENT]}, records seen {records}")
            if found:
                failing.add(c)
                faults += found
        if faults:
            self.log.error("record count per channel: begun (unsure), records, SYMBOL_ACCEPTED, RECORD_SENT, " + ", ".join(names))
            for c, seen, settled, unsure, records in rows:
                flag = "  <-- fails" if c in failing else ""
                counts = " ".join(f"{seen[k]:5d}" for k in indices)
                self.log.error(
                    f"  channel {c:2d} {scoreboard.mode.get(c, 'exact'):11s} {settled:5d} ({unsure}) {records:5d} "
                    f"{seen[mm.SYMBOL_ACCEPTED]:5d} {seen[mm.RECORD_SENT]:5d} {counts}{flag}"
                )
        return faults

    async def finish(self, counter_channels=None, check_counters=True):
        """Final checks: no record missing, no protocol or credit fault, and for exact channels
        the block's event counters equal the model's. Raises AssertionError listing every fault."""
        dump = os.environ.get("MCF_DUMP")
        if dump:
            import pickle

            with open(dump, "wb") as handle:
                pickle.dump({"records": self.monitor.records, "sent": [m.sent for m in self.model.channels]}, handle)
        faults = list(self.scoreboard.errors) + list(self.monitor.protocol_errors) + list(self.equalizer.errors)
        for c in range(self.model.num_channels):
            missing = self.scoreboard.missing(c)
            if missing:
                first = self.model.channels[c].expected[0]
                faults.append(f"channel {c}: {missing} accepted symbols without a record (first {first.symbol})")
            waiting = self.scoreboard.unresolved(c)
            if waiting:
                record = self.scoreboard.auto[c].waiting[0][0]
                faults.append(
                    f"channel {c}: {waiting} records match no frequency the channel may use (first {record.symbol}, "
                    f"best SQNR {self.scoreboard.auto[c].best_sqnr:.1f} dB)"
                )
        faults += await self.record_count_faults()
        if check_counters:
            for c in counter_channels if counter_channels is not None else self.setups:
                seen = await self.counters(c)
                mode = self.scoreboard.mode.get(c, "exact")
                expected = self.model.channels[c].counters
                records = len(self.scoreboard.records[c])
                if mode in PREDICTED_MODES:
                    for k in range(mm.DISCARD_OVERRUN + 2):
                        if seen[k] != expected[k]:
                            faults.append(f"channel {c}: counter {k} is {seen[k]}, model {expected[k]}")
                framed = len(self.model.channels[c].sent)
                if mode == "order" and records != framed:
                    faults.append(f"channel {c}: {records} records for {framed} conforming symbols")
        if self.scoreboard.sqnr:
            values = [s[3] for s in self.scoreboard.sqnr]
            self.log.info(f"{len(values)} records checked, SQNR min {min(values):.1f} dB, median {np.median(values):.1f} dB")
        if self.scoreboard.worst_margin is not None:
            margin, channel, symbol, latency, bound = self.scoreboard.worst_margin
            self.log.info(f"tightest latency: channel {channel} record {symbol}, {latency} of {bound} cycles")
        for fault in faults[:40]:
            self.log.error(fault)
        assert not faults, f"{len(faults)} faults, first: {faults[0]}"


# Stimulus
def qpsk(rng, count):
    return (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) / np.sqrt(2)


def to_samples(signal, peak):
    """Scale a complex signal so max(|I|, |Q|) is peak LSBs and round to integers."""
    top = max(np.max(np.abs(signal.real)), np.max(np.abs(signal.imag)))
    scaled = signal * (peak / top) if top > 0 else signal
    return np.round(scaled.real) + 1j * np.round(scaled.imag)


def data_symbol(rng, points, peak=20000, carriers=None):
    """Random QPSK on every carrier (or on the listed carriers), time domain."""
    spectrum = np.zeros(points, dtype=complex)
    used = np.arange(points) if carriers is None else np.asarray(carriers)
    spectrum[used] = qpsk(rng, len(used))
    return to_samples(np.fft.ifft(spectrum), peak)


def pilot_symbol(rng, points, pilots, peak=20000):
    """Sparse pilot symbol: pilots unit-power QPSK at pseudorandom positions with nulls between."""
    positions = np.sort(rng.choice(np.arange(1, points, 2), size=pilots, replace=False))
    return data_symbol(rng, points, peak, positions), positions


def tone(points, bin_value, peak=20000):
    n = np.arange(points)
    return to_samples(np.exp(2j * np.pi * bin_value * n / points), peak)
