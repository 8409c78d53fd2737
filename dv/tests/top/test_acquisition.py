"""Acquisition at the top level against the NumPy acquisition model."""

from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import Event, First, RisingEdge, Timer

from env import (
    CH_COMMIT,
    CH_CONFIG,
    CH_EVENT,
    CH_NCO_CURRENT,
    CH_STATUS,
    EVENT_ACQ_DONE,
    EVENT_ACQ_FAILED,
    EVENT_COMMIT_ACCEPTED,
    EVENT_COMMIT_REJECTED,
    EVENT_LOCK_LOST,
    EVENT_LOCKED,
    PERIOD_PS,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PERF_BUSY,
    STATUS_CHECKING,
    STATUS_DRAINING,
    STATUS_ENABLED,
    STATUS_PENDING,
    BeatGate,
    ChannelSetup,
    TopEnv,
    channel_base,
    cycle_now,
    data_symbol,
    status_reason,
    to_samples,
    watchdog,
)
from model import mcf_acquisition_model as am
from model import mcf_model as mm

FULL_RATE = 16384
SNR_DB = 30.0
RANGE = 8
DETECT = 0x0200
NO_SPLIT = 0xFFFF
# 0.75 sends residuals beyond about 0.43 to the doubled grid
SPLIT = 0xC000
# The Hanning setting of doc/acquisition.rst, residuals beyond 0.375
HANNING_SPLIT = 0x999A

# A decision of the model closer than this (relative) to its threshold or to the runner-up may
# go either way in the block, because the FFT and the magnitudes carry rounding.
DECISION_TOLERANCE = 2e-3
SIDE_TOLERANCE = 2e-3
# Magnitudes within 2^-14 move t by at most K x 2^-14, which is 1.1e-3 at K = 18. The Q = 2
# tables have slopes near 2, and we leave as much again for the FFT.
DELTA_TOLERANCE = 4e-3
RMS_RATIO_LIMIT = 1.10
HIT_RATE_LIMIT = 0.99
# Attempts excused as near ties may be at most this share of the attempts behind a figure
NEAR_TIE_LIMIT = 0.01
NUM_RETENTION = 4

ACQ_COUNTERS = (mm.ACQ_SKIPPED, mm.ACQ_SUCCESS, mm.ACQ_NO_PILOT, mm.ACQ_SPLIT, mm.ACQ_ABORTED)
COUNTER_NAMES = {
    mm.ACQ_SKIPPED: "ACQ_SKIPPED",
    mm.ACQ_SUCCESS: "ACQ_SUCCESS",
    mm.ACQ_NO_PILOT: "ACQ_NO_PILOT",
    mm.ACQ_SPLIT: "ACQ_SPLIT",
    mm.ACQ_ABORTED: "ACQ_ABORTED",
}


# Stimulus
def pilot_positions(rng, points, count, spacing):
    """count pseudorandom positions with neighbors at least spacing bins apart, cyclically: the
    spare bins are spread at random over the gaps."""
    spare = points - count * spacing
    cuts = np.sort(rng.integers(0, spare + 1, count))
    start = int(rng.integers(0, points))
    return sorted(int(start + k * spacing + cut) % points for k, cut in enumerate(cuts))


def pilot_samples(rng, points, positions, offset, frequency, snr_db=SNR_DB, peak=20000, amplitudes=None):
    """Useful samples of an acquisition pilot: QPSK tones at p_i + offset spacings after the
    block derotates them at the word frequency, in AWGN at snr_db per pilot bin of unit amplitude."""
    n = np.arange(points)
    signal = np.zeros(points, dtype=complex)
    if amplitudes is None:
        amplitudes = np.ones(len(positions))
    for position, amplitude in zip(positions, amplitudes):
        phase = np.pi / 4 + np.pi / 2 * int(rng.integers(0, 4))
        signal += amplitude * np.exp(1j * (phase + 2 * np.pi * (position + offset) * n / points))
    if snr_db is not None:
        sigma = np.sqrt(points / 10 ** (snr_db / 10))
        signal += sigma / np.sqrt(2) * (rng.normal(size=points) + 1j * rng.normal(size=points))
    turn = (int(frequency) * n) % am.WORD_MODULUS
    return to_samples(signal * np.exp(2j * np.pi * turn / am.WORD_MODULUS), peak)


def spacing(points, order):
    """Smallest pilot gap: the windowed neighbors of one pilot stay off the next one's main lobe,
    and larger symbols spread their pilots over the band."""
    return max(2 * order + 5, points // 40)


def rate_code(msps):
    return int(round(msps / 491.52 * 65536))


def symbol_cycles(setup):
    return (mm.size_points(setup.size) + setup.prefix) * 65536 // setup.rate


# Waits
async def pause(dut, cycles):
    """Wait until the rising edge at which cycle_now() has grown by cycles."""
    # ClockCycles resumes its caller at every edge, so a long wait costs as much Python as a
    # driver. We let a timer cover all but the last two edges and count those against
    # cycle_now(), which ends on the same edge whether the timer runs before or after the clock.
    target = cycle_now() + cycles
    if cycles > 2:
        await Timer((cycles - 2) * PERIOD_PS, "ps")
    while cycle_now() < target:
        await RisingEdge(dut.clk)


async def wait_records(env, channel, count, timeout_cycles=100000):
    """env.wait_records on pause()."""
    start = cycle_now()
    while len(env.scoreboard.records[channel]) < count:
        if cycle_now() - start > timeout_cycles:
            return False
        await pause(env.dut, 16)
    return True


async def drain(env, timeout_cycles=200000, channels=None):
    """env.drain on pause()."""
    start = cycle_now()
    while cycle_now() - start < timeout_cycles:
        if env.source.pending() == 0:
            if not any(env.scoreboard.missing(c) for c in (channels or range(env.model.num_channels))):
                return True
        await pause(env.dut, 64)
    return False


async def wait_applied(env, channel, symbol):
    """Wait for the symbol's start mark and for STATUS.PENDING to clear after it."""
    while symbol.start_cycle is None:
        await pause(env.dut, 8)
    while (await env.read(channel_base(channel) + CH_STATUS)) & STATUS_PENDING:
        await pause(env.dut, 8)


async def wait_last_beat(env, symbol):
    while symbol.last_cycle is None:
        await pause(env.dut, 4)
    return symbol.last_cycle


async def serve_events(env):
    """An EventWatch for ACQ_DONE and ACQ_FAILED, which then serves env.wait_event."""
    watch = EventWatch(env)
    watch.start()
    await watch.enable(ACQ_EVENTS)
    return watch


@dataclass
class Trial:
    channel: int
    offset: float
    frequency: int
    model: am.AcquisitionResult
    points: int
    event: int = 0
    word: int = 0
    result: int = 0
    symbol: object = None
    records_before: int = 0
    excused: bool = False

    @property
    def success(self):
        return bool(self.event & EVENT_ACQ_DONE)

    @property
    def fields(self):
        return am.decode_result_one(self.result)

    @property
    def block_offset(self):
        return am.word_spacings(self.word, self.points)

    def block_error(self):
        return wrap_spacings(self.block_offset - self.offset, self.points)

    def model_error(self):
        return wrap_spacings(self.model.offset - self.offset, self.points)


def wrap_spacings(value, points):
    return (value + points / 2) % points - points / 2


class AcquisitionBench:
    """Runs acquisition attempts on host-tuned channels and checks each against the model.

    An attempt starts from a host-tuned channel with its NCO word pending: MODE = 1 is committed,
    the pilot's start mark applies it, and its record job takes the word. After the attempt a
    commit of MODE = 0 is applied at one more pilot, whose record shows the written-back word.
    """

    def __init__(self, env, seed):
        self.env = env
        self.seed = seed
        self.rngs = {}
        self.faults = []
        self.near_ties = []
        self.trials = []
        self.acquisition = {}
        self.setups = {}
        self.frequency = {}
        self.last_results = {}

    def fault(self, text):
        self.faults.append(text)
        self.env.log.error(text)

    def rng(self, channel):
        """Each channel draws from its own generator, so its stimulus does not depend on the
        order in which the channels' coroutines happen to run."""
        if channel not in self.rngs:
            self.rngs[channel] = np.random.default_rng([self.seed, channel])
        return self.rngs[channel]

    async def add_channel(self, channel, setup, credits=8, frequency=None, mode="exact"):
        setup.mode = 0
        await self.env.configure(channel, setup)
        self.env.scoreboard.set_mode(channel, mode)
        await self.env.load_credit(channel, credits)
        self.acquisition[channel] = am.AcquisitionChannel()
        self.acquisition[channel].apply(True, 0)
        self.setups[channel] = setup
        self.last_results[channel] = (0, 0)
        if frequency is None:
            frequency = int(self.rng(channel).integers(0, 2**32))
        await self.env.set_frequency(channel, frequency)
        self.frequency[channel] = frequency

    async def arm(self, channel):
        """Commit MODE = 1; the channel's next pilot start mark applies it."""
        setup = self.setups[channel]
        setup.mode = 1
        await self.env.commit_config(channel, setup)

    def pilot(self, channel, offset, snr_db=SNR_DB, amplitudes=None):
        setup = self.setups[channel]
        points = mm.size_points(setup.size)
        rng = self.rng(channel)
        return pilot_samples(rng, points, setup.acq_pilots, offset, self.frequency[channel], snr_db, amplitudes=amplitudes)

    def queue_pilot(self, channel, samples, offset, granted=True, last_gate=None):
        """Queue an acquisition pilot of an armed or acquiring channel. granted says whether the
        test expects a retention buffer for it. Returns the Trial, with the model's prediction
        when an attempt is expected."""
        env = self.env
        setup = self.setups[channel]
        frequency = self.frequency[channel]
        config = am.AcquisitionConfig.from_channel(setup.config())
        state = self.acquisition[channel]
        if state.state == am.STATE_HOST and setup.mode == 1:
            state.apply(True, 1)
        model = None
        if state.pilot_started(granted):
            model = am.acquire(samples, frequency, config)
        trial = Trial(channel, offset, frequency, model, mm.size_points(setup.size))
        trial.records_before = len(env.scoreboard.records[channel])
        trial.symbol = env.source.send_symbol(channel, samples, mm.TYPE_ACQUISITION, setup.prefix, last_gate)
        return trial

    async def collect(self, trial, timeout):
        """Wait for the attempt's end and the pilot's record, then read and check the results.
        A skipped pilot waits the whole timeout to see that no ACQ event comes."""
        env = self.env
        channel = trial.channel
        trial.event = await env.wait_event(channel, EVENT_ACQ_DONE | EVENT_ACQ_FAILED, timeout)
        if not await wait_records(env, channel, trial.records_before + 1, timeout):
            self.fault(f"channel {channel}: no record of the acquisition pilot")
        trial.word, trial.result = await env.results(channel)
        if trial.model is not None:
            self.acquisition[channel].finish(trial.model)
        seen = await env.channel_state(channel)
        expected = am.STATE_TRACKING if trial.success else am.STATE_ACQUIRING
        if seen != expected:
            self.fault(f"channel {channel}: STATUS.STATE {seen} after the attempt, expected {expected}")
        self.check(trial)
        self.trials.append(trial)
        if trial.success:
            self.last_results[channel] = (trial.word, trial.result)

    async def back_to_host(self, channel, next_frequency=None, timeout=80000):
        """Commit MODE = 0, apply it at a filler pilot, check the word the filler used, and leave
        next_frequency pending for the next attempt."""
        env = self.env
        setup = self.setups[channel]
        state = self.acquisition[channel]
        expected = self.frequency[channel]
        last = next((t for t in reversed(self.trials) if t.channel == channel), None)
        if last is not None and last.success:
            # The NCO takes the block's own word, right or wrong
            expected = (last.frequency + last.word) % am.WORD_MODULUS
            if env.scoreboard.mode.get(channel) == "auto":
                env.scoreboard.note_frequency(channel, expected)
            else:
                env.model.channels[channel].host_frequency(expected)
        setup.mode = 0
        await env.commit_config(channel, setup)
        points = mm.size_points(setup.size)
        before = len(env.scoreboard.records[channel])
        filler = data_symbol(self.rng(channel), points, peak=12000)
        env.source.send_symbol(channel, filler, mm.TYPE_ACQUISITION, setup.prefix)
        state.apply(True, 0)
        if not await wait_records(env, channel, before + 1, timeout):
            self.fault(f"channel {channel}: filler record missing")
            return
        current = await env.read(channel_base(channel) + CH_NCO_CURRENT)
        if current != expected:
            self.fault(f"channel {channel}: NCO_CURRENT {current:#010x} after the filler record, expected {expected:#010x}")
        seen = await env.channel_state(channel)
        if seen != am.STATE_HOST:
            self.fault(f"channel {channel}: STATUS.STATE {seen} after MODE = 0 was applied")
        if next_frequency is None:
            next_frequency = int(self.rng(channel).integers(0, 2**32))
        await env.set_frequency(channel, next_frequency)
        self.frequency[channel] = next_frequency

    async def set_next_frequency(self, channel):
        """A new host word, pending for the channel's next record job."""
        frequency = int(self.rng(channel).integers(0, 2**32))
        await self.env.set_frequency(channel, frequency)
        self.frequency[channel] = frequency

    async def run_attempt(self, channel, offset, samples=None, snr_db=SNR_DB, buffers=None):
        """One whole attempt from a host-tuned channel and back. With buffers, a BufferTokens
        shared by more channels than there are retention buffers, the pilot's last beat waits
        for a token, which is given back once the attempt has ended."""
        if samples is None:
            samples = self.pilot(channel, offset, snr_db)
        await self.arm(channel)
        gate = BeatGate() if buffers is not None else None
        trial = self.queue_pilot(channel, samples, offset, last_gate=gate)
        if buffers is not None:
            await gate.reached.wait()
            await buffers.take()
            self.env.source.open(gate)
        try:
            await self.collect(trial, symbol_cycles(self.setups[channel]) + 40000)
        finally:
            if buffers is not None:
                buffers.give()
        await self.back_to_host(channel)
        return trial

    def near_tie(self, trial, text, margin, tolerance):
        if margin < tolerance:
            trial.excused = True
            self.near_ties.append(text)
        else:
            self.fault(text)

    def check(self, trial):
        """Outcome, Q, d* and delta of the block against the model on the same samples."""
        model = trial.model
        tag = f"channel {trial.channel} offset {trial.offset:+.4f}"
        if model is None:
            if trial.event:
                self.fault(f"{tag}: ACQ event {trial.event:#x} for a pilot that should have been skipped")
            return
        if not trial.event:
            self.fault(f"{tag}: neither ACQ_DONE nor ACQ_FAILED (model: {model.outcome})")
            return
        margin = model.decision_margin()
        if trial.success != (model.outcome == am.SUCCESS):
            outcome = "failed"
            if trial.success:
                fields = trial.fields
                outcome = f"wrote back Q {fields.q} d* {fields.shift} delta {fields.delta:+.4f}"
            self.near_tie(trial, f"{tag}: block {outcome}, model {model.outcome} (margin {margin:.1e})", margin, DECISION_TOLERANCE)
            return
        if not trial.success:
            if (trial.word, trial.result) != self.last_results[trial.channel]:
                self.fault(f"{tag}: failed attempt changed RESULT 0/1 to {trial.word:#010x}/{trial.result:#010x}")
            return
        fields = trial.fields
        if fields.q not in (1, 2):
            self.fault(f"{tag}: RESULT 1 gives Q = {fields.q}")
            return
        size_code = (trial.points // 256).bit_length() - 1
        fixed = am.delta_from_word(trial.word, fields.shift, fields.q, size_code)
        if fixed >> 4 != round(fields.delta * 2**13):
            self.fault(f"{tag}: RESULT 0 {trial.word:#010x} and RESULT 1 {trial.result:#010x} disagree on delta")
        if (fields.q, fields.shift) != (model.q, model.shift):
            text = f"{tag}: block Q {fields.q} d* {fields.shift}, model Q {model.q} d* {model.shift} (margin {margin:.1e})"
            self.near_tie(trial, text, margin, DECISION_TOLERANCE)
            return
        difference = fixed / 2**am.FRACTION_BITS - model.delta
        if abs(difference) > DELTA_TOLERANCE:
            text = f"{tag}: delta {fixed / 2**am.FRACTION_BITS:+.5f}, model {model.delta:+.5f} (Q {model.q})"
            side = model.fine.side_margin if model.fine is not None else np.inf
            self.near_tie(trial, text, side, SIDE_TOLERANCE)

    async def check_counters(self, channels=None):
        for channel in channels if channels is not None else self.acquisition:
            expected = self.acquisition[channel].counters
            for index in ACQ_COUNTERS:
                seen = await self.env.counter(channel, index)
                if seen != expected[index]:
                    self.fault(f"channel {channel}: {COUNTER_NAMES[index]} {seen}, model {expected[index]}")

    def summary(self, label, trials=None):
        """Log the accuracy figures and return (block RMS, model RMS, block hits, count).

        The RMS residual error is taken over the attempts where both the block and the model are
        within half a spacing of the true offset, so both see the same samples."""
        trials = [t for t in (trials if trials is not None else self.trials) if t.model is not None]
        both = [
            t for t in trials
            if t.success and t.model.outcome == am.SUCCESS and abs(t.block_error()) < 0.5 and abs(t.model_error()) < 0.5
        ]
        if not both:
            self.fault(f"{label}: no attempt written back")
            return None
        block = np.array([t.block_error() for t in both])
        model = np.array([t.model_error() for t in both])
        block_rms = float(np.sqrt(np.mean(block**2)))
        model_rms = float(np.sqrt(np.mean(model**2)))
        difference = float(np.sqrt(np.mean((block - model) ** 2)))
        largest = float(np.max(np.abs(block - model)))
        block_hits = sum(1 for t in trials if t.success and abs(t.block_error()) < 0.5)
        model_hits = sum(1 for t in trials if t.model.outcome == am.SUCCESS and abs(t.model_error()) < 0.5)
        doubled = sum(1 for t in trials if t.success and t.fields.q == 2)
        model_doubled = sum(1 for t in trials if t.model.outcome == am.SUCCESS and t.model.q == 2)
        excused = sum(1 for t in trials if t.excused)
        self.env.log.info(
            f"{label}: {len(trials)} trials, block RMS {block_rms:.5f}, model RMS {model_rms:.5f} spacings "
            f"(ratio {block_rms / model_rms:.3f}, block to model RMS {difference:.1e} largest {largest:.1e}) "
            f"over {len(both)}, integer right {block_hits}/{len(trials)} (model {model_hits}), "
            f"Q = 2 in {doubled} (model {model_doubled}), near ties {excused}/{len(trials)}"
        )
        if excused > NEAR_TIE_LIMIT * len(trials):
            self.fault(f"{label}: {excused} of {len(trials)} attempts excused as near ties, over {NEAR_TIE_LIMIT:.0%}")
        return block_rms, model_rms, block_hits, len(trials)

    def require_accuracy(self, label, trials=None):
        figures = self.summary(label, trials)
        if figures is None:
            return
        block_rms, model_rms, block_hits, count = figures
        if block_rms > RMS_RATIO_LIMIT * model_rms:
            self.fault(f"{label}: block RMS {block_rms:.5f} over {RMS_RATIO_LIMIT} x model RMS {model_rms:.5f}")
        if block_hits < HIT_RATE_LIMIT * count:
            self.fault(f"{label}: integer offset right in {block_hits} of {count} trials")

    def require_close(self, trials, limit):
        """Each attempt's offset against the truth (noiseless or high-SNR cases)."""
        for trial in trials:
            if trial.success and abs(trial.block_error()) > limit:
                self.fault(
                    f"channel {trial.channel}: offset {trial.offset:+.4f} acquired as {trial.block_offset:+.5f} "
                    f"(model {trial.model.offset:+.5f})"
                )

    async def finish(self):
        await self.check_counters()
        for text in self.near_ties:
            self.env.log.warning(f"near tie, not counted: {text}")
        await self.env.finish()
        assert not self.faults, f"{len(self.faults)} faults, first: {self.faults[0]}"


# Events served from irq
ACQ_EVENTS = EVENT_ACQ_DONE | EVENT_ACQ_FAILED
# Margin for irq to follow a read or a clear
IRQ_SETTLE = 4
# An EVENT bit is set three cycles after its event and irq rises one cycle later. The watch
# sees irq rise in that cycle, but the sample source stamps a beat with the edge that takes it,
# one cycle after the beat's own cycle, so irq rises three stamps after a beat of the event.
IRQ_LAG = 3


@dataclass
class Sighting:
    """EVENT bits that one channel raised, and the first and last cycle of irq in which they can
    have been set."""

    bits: int
    first: int
    last: int
    taken: bool = False

    @property
    def exact(self):
        return self.first == self.last


class EventWatch:
    """Serves irq for the EVENT bits enabled in IRQ_ENABLE and takes over env.wait_event for them.

    When irq rises, it reads IRQ_STATUS and the EVENT register of each channel named there, clears
    the bits it read and keeps them as a sighting. The channel that alone raised irq gets the
    cycle of the rise, and every other sighting the span from that rise to its own read. The lag
    turns a cycle of irq into the cycle of the event on the sample stream's count.
    """

    def __init__(self, env, channels=16):
        self.env = env
        self.channels = channels
        self.mask = 0
        self.lag = IRQ_LAG
        self.rise = None
        self.rose = Event()
        self.sightings = {channel: [] for channel in range(channels)}
        self.arrived = {channel: Event() for channel in range(channels)}
        self.latest = {}

    def start(self):
        cocotb.start_soon(self.follow())
        cocotb.start_soon(self.serve())
        self.env.wait_event = self.wait_event

    async def enable(self, mask):
        self.mask = mask
        await self.env.write(REG_IRQ_ENABLE, mask)

    async def follow(self):
        while True:
            await RisingEdge(self.env.dut.irq)
            self.rise = cycle_now()
            self.rose.set()

    async def serve(self):
        env = self.env
        while True:
            await self.rose.wait()
            self.rose.clear()
            start = self.rise
            sole = True
            while True:
                status = await env.read(REG_IRQ_STATUS)
                named = [channel for channel in range(self.channels) if status >> channel & 1]
                for channel in named:
                    address = channel_base(channel) + CH_EVENT
                    bits = (await env.read(address)) & self.mask
                    last = start if sole and len(named) == 1 else cycle_now() + self.lag + IRQ_SETTLE
                    if bits:
                        await env.write(address, bits)
                        self.sightings[channel].append(Sighting(bits, start, last))
                        self.arrived[channel].set()
                sole = False
                await pause(env.dut, IRQ_SETTLE)
                if not int(env.dut.irq.value):
                    break

    def take(self, channel, mask, after=None):
        """The oldest sighting of channel not yet taken with a bit of mask (after a cycle of irq)."""
        for sighting in self.sightings[channel]:
            if sighting.taken or not sighting.bits & mask:
                continue
            if after is not None and sighting.first <= after:
                continue
            sighting.taken = True
            self.latest[channel] = sighting
            return sighting
        return None

    async def next(self, channel, mask, timeout_cycles, after=None):
        deadline = cycle_now() + timeout_cycles
        arrived = self.arrived[channel]
        while True:
            sighting = self.take(channel, mask, after)
            if sighting is not None or cycle_now() >= deadline:
                return sighting
            arrived.clear()
            await First(arrived.wait(), Timer((deadline - cycle_now()) * PERIOD_PS, "ps"))

    async def wait_event(self, channel, mask, timeout_cycles, step=None):
        sighting = await self.next(channel, mask, timeout_cycles)
        if sighting is not None:
            return sighting.bits & mask

        # EVENT read once more, so that a bit that irq never announced still counts
        return await self.env.take_events(channel, mask)

    def untaken(self, channel):
        return [s for s in self.sightings[channel] if not s.taken and s.bits & ACQ_EVENTS]

    def cycles(self, sighting):
        """First and last cycle of the event on the sample stream's count."""
        return sighting.first - self.lag, sighting.last - self.lag


# Accuracy
class BufferTokens:
    """One token per retention buffer. A buffer is granted when the pilot's job starts, which is
    after its last beat, and has been released by the time the attempt's ACQ_DONE or ACQ_FAILED
    can be read, so a channel that holds a token from its pilot's last beat until it has read
    that event always finds a free buffer. A skip would still fail the attempt's checks."""

    def __init__(self, count):
        self.free = count
        self.freed = Event()

    async def take(self):
        while not self.free:
            self.freed.clear()
            await self.freed.wait()
        self.free -= 1

    def give(self):
        self.free += 1
        self.freed.set()


async def accuracy_run(dut, seed, label, size, order, split, draw, trials, prefix=0, channels=16, spread=False):
    """Attempts on all channels at once, each with an equal share of the stream. Only the last
    beat of a pilot waits for a free retention buffer, so the FFT and the buffers stay busy while
    the slow pilots arrive. With spread, each pilot's amplitude is drawn from 0.25 to 1.5 for
    every attempt, which is where the A_i^2 weights matter."""
    env = TopEnv(dut, seed=seed)
    bench = AcquisitionBench(env, seed)
    await env.start()
    await serve_events(env)
    points = mm.size_points(size)
    rate = 65536 // channels
    for channel in range(channels):
        positions = pilot_positions(bench.rng(channel), points, 16, spacing(points, order))
        setup = ChannelSetup(
            size=size,
            order=order,
            prefix=prefix,
            rate=rate,
            depth=128,
            acq_pilots=positions,
            acq_range=RANGE,
            detect_threshold=DETECT,
            split_threshold=split,
        )
        await bench.add_channel(channel, setup)

    buffers = BufferTokens(NUM_RETENTION)

    async def run_channel(channel, count):
        rng = bench.rng(channel)
        for _ in range(count):
            offset = draw(rng)
            amplitudes = rng.uniform(0.25, 1.5, 16) if spread else None
            await bench.run_attempt(channel, offset, bench.pilot(channel, offset, SNR_DB, amplitudes), buffers=buffers)

    share = [trials // channels + (1 if c < trials % channels else 0) for c in range(channels)]
    tasks = [cocotb.start_soon(run_channel(c, share[c])) for c in range(channels)]
    for task in tasks:
        await task
    bench.require_accuracy(label)
    await bench.finish()


def whole_range(rng):
    return float(rng.uniform(-RANGE, RANGE))


def near_half(rng):
    """An integer offset plus a residual within 0.04 of +-0.5."""
    return float(int(rng.integers(-RANGE + 1, RANGE)) + rng.choice([-1, 1]) * rng.uniform(0.46, 0.5))


@cocotb.test(**watchdog(1_200_000))
async def accuracy_hanning_single(dut):
    """Hanning at 30 dB over the whole range, split test off: 500 attempts at Q = 1."""
    await accuracy_run(dut, 101, "Hanning, Q = 1, N = 256", 0, 1, NO_SPLIT, whole_range, 500)


@cocotb.test(**watchdog(1_600_000))
async def accuracy_hanning_split(dut):
    """The accuracy target as the block is used: Hanning at 30 dB over the whole range, split test
    at the Hanning setting, and the odd pass wherever the block's own split test asks for it."""
    await accuracy_run(dut, 105, "Hanning, split at 0.6, N = 256", 0, 1, HANNING_SPLIT, whole_range, 500)


@cocotb.test(**watchdog(400_000))
async def accuracy_hanning_doubled(dut):
    """Hanning at 30 dB with residuals near +-0.5 and SPLIT = 0.75, so the doubled grid is used."""
    await accuracy_run(dut, 102, "Hanning, Q = 2, N = 256", 0, 1, SPLIT, near_half, 100)


@cocotb.test(**watchdog(400_000))
async def accuracy_order_two_single(dut):
    """Order 2 at 30 dB over the whole range, split test off, pilot amplitudes spread."""
    await accuracy_run(dut, 103, "order 2, Q = 1, N = 256, spread", 0, 2, NO_SPLIT, whole_range, 100, spread=True)


@cocotb.test(**watchdog(600_000))
async def accuracy_order_three_doubled(dut):
    """Order 3 at 30 dB near +-0.5 at N = 512 with a prefix, through the Q = 2 inverse table,
    pilot amplitudes spread."""
    await accuracy_run(dut, 104, "order 3, Q = 2, N = 512, spread", 1, 3, SPLIT, near_half, 100, prefix=32, spread=True)


# Split peaks and range edges
def triple_pilot(rng, setup, offset, frequency):
    """Pilot tones repeated one spacing either side at 0.6 amplitude and opposite phase, which
    leaves both Q = 2 neighbors of the peak over 3/4 of it."""
    points = mm.size_points(setup.size)
    n = np.arange(points)
    signal = np.zeros(points, dtype=complex)
    for position in setup.acq_pilots:
        phase = rng.uniform(0, 2 * np.pi)
        for shift, amplitude, turn in ((0, 1.0, 0.0), (-1, 0.6, np.pi), (1, 0.6, np.pi)):
            signal += amplitude * np.exp(1j * (phase + turn + 2 * np.pi * (position + offset + shift) * n / points))
    turn = (int(frequency) * n) % am.WORD_MODULUS
    return to_samples(signal * np.exp(2j * np.pi * turn / am.WORD_MODULUS), 20000)


CLEAN_LIMIT = 2e-3
NOISY_LIMIT = 0.03


async def run_cases(bench, channel, cases):
    """cases: (offset, kind) with kind "clean", a SNR in dB, "triple" or "noise". Each written-back
    offset must be within CLEAN_LIMIT (noiseless) or NOISY_LIMIT (40 dB) spacings of the truth."""
    trials = []
    for offset, kind in cases:
        setup = bench.setups[channel]
        points = mm.size_points(setup.size)
        rng = bench.rng(channel)
        if kind == "triple":
            samples = triple_pilot(rng, setup, offset, bench.frequency[channel])
        elif kind == "noise":
            noise = rng.normal(size=points) + 1j * rng.normal(size=points)
            samples = to_samples(noise, 6000)
        else:
            samples = bench.pilot(channel, offset, None if kind == "clean" else kind)
        bench.env.log.info(f"channel {channel}: attempt at {offset:+.3f} ({kind}) from cycle {cycle_now()}")
        trial = await bench.run_attempt(channel, offset, samples)
        bench.require_close([trial], CLEAN_LIMIT if kind == "clean" else NOISY_LIMIT)
        trials.append(trial)
    return trials


@cocotb.test(**watchdog(600_000))
async def split_peaks(dut):
    """Residuals near +-0.5 take the doubled grid and come out right, at orders 1, 2 and 4 and two sizes.
    A pilot whose Q = 2 peak has both neighbors high fails as ACQ_SPLIT, and noise as ACQ_NO_PILOT."""
    env = TopEnv(dut, seed=111)
    bench = AcquisitionBench(env, 111)
    await env.start()
    await serve_events(env)
    plans = {
        0: (0, 1, 12, 0xB333, [(10.42, "clean"), (0.47, "clean"), (-0.48, 40.0), (3.5, "clean"), (-11.44, "clean")]),
        1: (1, 2, RANGE, SPLIT, [(-0.49, "clean"), (5.47, 40.0), (-2.5, "clean"), (7.455, "clean")]),
        2: (0, 4, RANGE, SPLIT, [(0.5, "clean"), (-0.5, 40.0), (-6.47, "clean")]),
        3: (0, 1, RANGE, 0x8000, [(2.0, "triple"), (0.0, "noise"), (-4.25, "clean"), (3.0, "triple")]),
    }
    for channel, (size, order, reach, split, _) in plans.items():
        points = mm.size_points(size)
        setup = ChannelSetup(
            size=size,
            order=order,
            rate=FULL_RATE,
            depth=128,
            acq_pilots=pilot_positions(bench.rng(channel), points, 16, spacing(points, order)),
            acq_range=reach,
            detect_threshold=DETECT,
            split_threshold=split,
        )
        await bench.add_channel(channel, setup)

    results = {}

    async def run_channel(channel):
        results[channel] = await run_cases(bench, channel, plans[channel][4])

    tasks = [cocotb.start_soon(run_channel(c)) for c in plans]
    for task in tasks:
        await task

    for channel in (0, 1, 2):
        for trial in results[channel]:
            if trial.model.q != 2:
                bench.fault(f"testbench: offset {trial.offset} of channel {channel} does not split in the model")
            if trial.success and trial.fields.q != 2:
                bench.fault(f"channel {channel} offset {trial.offset}: RESULT 1 gives Q = {trial.fields.q}")
    outcomes = [t.model.outcome for t in results[3]]
    if outcomes != [am.SPLIT, am.NO_PILOT, am.SUCCESS, am.SPLIT]:
        bench.fault(f"testbench: failure cases give {outcomes} in the model")
    bench.summary("split peaks")
    await bench.finish()


@cocotb.test(**watchdog(500_000))
async def range_edges(dut):
    """Integer offsets at +-D, with pilots next to bins 0 and N - 1 so the shifted positions wrap,
    and residuals at the edge whose split neighbor lies one shift beyond the range and which the
    Q = 2 search finds at +-(2D + 1)."""
    env = TopEnv(dut, seed=121)
    bench = AcquisitionBench(env, 121)
    rng = bench.rng(99)
    await env.start()
    await serve_events(env)

    # Positions 3 and 250 wrap for either sign of the shift
    small = [3, 250] + [p for p in pilot_positions(rng, 230, 14, 9) if 12 <= p <= 240]
    small = sorted(set(small))[:16]
    large = [5, 505] + [p for p in pilot_positions(rng, 460, 14, 13) if 40 <= p <= 470]
    large = sorted(set(large))[:16]
    plans = {
        0: (0, 1, RANGE, small, [(8.0, 40.0), (-8.0, 40.0), (7.75, 40.0), (-7.8, 40.0), (8.3, 40.0), (-8.25, 40.0),
                                 (8.47, 40.0), (-8.46, 40.0)]),
        1: (1, 2, 31, large, [(31.0, 40.0), (-31.0, 40.0), (30.6, 40.0), (-30.7, 40.0), (31.2, 40.0)]),
    }
    for channel, (size, order, reach, positions, _) in plans.items():
        setup = ChannelSetup(
            size=size,
            order=order,
            rate=FULL_RATE,
            depth=128,
            acq_pilots=positions,
            acq_range=reach,
            detect_threshold=DETECT,
            split_threshold=SPLIT,
        )
        await bench.add_channel(channel, setup)

    results = {}

    async def run_channel(channel):
        results[channel] = await run_cases(bench, channel, plans[channel][4])

    tasks = [cocotb.start_soon(run_channel(c)) for c in plans]
    for task in tasks:
        await task
    for channel in plans:
        for trial in results[channel]:
            if trial.model.outcome != am.SUCCESS:
                bench.fault(f"testbench: offset {trial.offset} of channel {channel} fails in the model")
            reach = plans[channel][2]
            beyond = abs(trial.offset) > reach + 0.4
            edge = int(np.sign(trial.offset)) * (2 * reach + 1)
            if beyond and trial.success and (trial.fields.q, trial.fields.shift) != (2, edge):
                bench.fault(f"channel {channel} offset {trial.offset}: Q {trial.fields.q} d* {trial.fields.shift} at the edge")
    bench.summary("range edges")
    await bench.finish()


# Retention buffers shared by acquiring channels
HOLDER_RATE = 12288
SKIP_WAIT = 6000


async def wait_cycle(dut, cycle):
    if cycle > cycle_now():
        await pause(dut, cycle - cycle_now())


def holder_setup(rng, reach=RANGE):
    return ChannelSetup(
        size=3,
        order=1,
        rate=HOLDER_RATE,
        depth=128,
        acq_pilots=pilot_positions(rng, 2048, 16, spacing(2048, 1)),
        acq_range=reach,
        detect_threshold=DETECT,
        split_threshold=SPLIT,
    )


def small_setup(rng, order=1, rate=FULL_RATE):
    return ChannelSetup(
        size=0,
        order=order,
        rate=rate,
        depth=128,
        acq_pilots=pilot_positions(rng, 256, 16, spacing(256, order)),
        acq_range=RANGE,
        detect_threshold=DETECT,
        split_threshold=SPLIT,
    )


async def occupy_buffers(bench, holders, late_channel, late_offset):
    """Queue a split pilot on each holder at once, so every buffer is granted and then held
    through a Q = 1 and an odd pass, and end the late channel's pilot 4,500 cycles after the
    holders' last beats. By then the four holder records have been dispatched one after the
    other (1,024 cycles each) and the first analysis pass runs. Returns the holders' trials,
    the late trial and the holders' last beat cycle."""
    dut = bench.env.dut
    for channel in holders + [late_channel]:
        await bench.arm(channel)
    trials = []
    for channel in holders:
        offset = near_half(bench.rng(channel))
        trials.append(bench.queue_pilot(channel, bench.pilot(channel, offset), offset))
    while any(t.symbol.last_cycle is None for t in trials):
        await pause(dut, 64)
    last = max(t.symbol.last_cycle for t in trials)
    setup = bench.setups[late_channel]
    beats = (mm.size_points(setup.size) + setup.prefix) // 2
    await wait_cycle(dut, last + 4500 - (beats - 1) * 2 * 65536 // setup.rate)
    late = bench.queue_pilot(late_channel, bench.pilot(late_channel, late_offset), late_offset, granted=False)
    return trials, late, last


@cocotb.test(**watchdog(400_000))
async def split_while_buffers_held(dut):
    """A residual near +-0.5 on a channel whose pilot comes while four 2,048-point channels hold
    every buffer through their doubled-size passes. The pilot is skipped and counted, its record
    is sent, the holders are undisturbed, and the next pilot acquires."""
    env = TopEnv(dut, seed=131)
    bench = AcquisitionBench(env, 131)
    await env.start()
    await serve_events(env)
    holders = [0, 1, 2, 3]
    late = 4
    for channel in holders:
        await bench.add_channel(channel, holder_setup(bench.rng(channel)))
    await bench.add_channel(late, small_setup(bench.rng(late)))

    trials, skipped, last = await occupy_buffers(bench, holders, late, 2.48)
    for trial in trials:
        await bench.collect(trial, 60000)
    await bench.collect(skipped, SKIP_WAIT)
    env.log.info(f"holders' last beats at cycle {last}, late pilot ends at {skipped.symbol.last_cycle}")
    if await env.counter(late, mm.ACQ_SKIPPED) != 1:
        bench.fault(f"channel {late}: ACQ_SKIPPED {await env.counter(late, mm.ACQ_SKIPPED)} after the held pilot")

    offset = -3.47
    retry = bench.queue_pilot(late, bench.pilot(late, offset), offset)
    await bench.collect(retry, 40000)
    for trial in trials + [retry]:
        if trial.success and trial.fields.q != 2:
            bench.fault(f"channel {trial.channel}: Q = {trial.fields.q} for offset {trial.offset:+.3f}")
    bench.require_close(trials + [retry], 0.1)
    for channel in holders + [late]:
        await bench.back_to_host(channel)
    await bench.finish()


@cocotb.test(**watchdog(400_000))
async def small_records_beside_doubled_analysis(dut):
    """256-point records of two channels run right before and right after the 1,024-cycle passes
    of a 2,048-point pilot that splits (a 4,096-point analysis). Every record and every
    acquisition result must match the model."""
    env = TopEnv(dut, seed=141)
    bench = AcquisitionBench(env, 141)
    rng = bench.rng(99)
    await env.start()
    await serve_events(env)
    large = 0
    small = {1: 1, 2: 3}
    setup = holder_setup(bench.rng(large))
    setup.rate = FULL_RATE
    await bench.add_channel(large, setup)
    for channel, order in small.items():
        await env.configure(channel, ChannelSetup(size=0, order=order, rate=FULL_RATE, depth=128), credits=8)
        await env.set_frequency(channel, int(rng.integers(0, 2**32)))
    running = True

    async def small_traffic():
        # Offset the two channels by half a symbol so their records fall on both sides of a pass
        await pause(dut, 512)
        while running:
            for channel in small:
                if env.source.pending(channel) < 256:
                    env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))
            await pause(dut, 256)

    traffic = cocotb.start_soon(small_traffic())
    trials = []
    for offset in (4.48, -2.47, 0.5, -7.46, 1.2):
        trials.append(await bench.run_attempt(large, offset))
    running = False
    await traffic
    if not await drain(env, timeout_cycles=40000):
        bench.fault("small channels miss records at the end")
    bench.require_close(trials, 0.1)
    doubled = [t for t in trials if t.success and t.fields.q == 2]
    if len(doubled) != 4:
        bench.fault(f"{len(doubled)} of the four split pilots acquired at Q = 2")
    for channel in small:
        env.log.info(f"channel {channel}: {len(env.scoreboard.records[channel])} records")
    bench.summary("beside small records")
    await bench.finish()


@cocotb.test(**watchdog(500_000))
async def abort_during_analysis(dut):
    """Four 2,048-point channels hold the buffers and a 256-point channel's pilot is skipped.
    During the analysis passes one holder is disabled and another is resized to 256 points at a
    tracking symbol. Both attempts count ACQ_ABORTED and write nothing back, the other holders
    and the queued channel acquire their own offsets, and the resized channel acquires later."""
    env = TopEnv(dut, seed=151)
    bench = AcquisitionBench(env, 151)
    rng = bench.rng(99)
    await env.start()
    await serve_events(env)
    holders = [0, 1, 2, 3]
    disabled, resized, queued = 0, 1, 4
    for channel in holders:
        await bench.add_channel(channel, holder_setup(bench.rng(channel)))
    await bench.add_channel(queued, small_setup(bench.rng(queued)))

    trials, skipped, last = await occupy_buffers(bench, holders, queued, -5.48)

    # The resize is accepted now and applied at the tracking symbol's start mark
    new_setup = small_setup(rng, order=2, rate=HOLDER_RATE)
    new_setup.mode = 1
    await env.configure(resized, new_setup)
    bench.setups[resized] = new_setup

    # The first Q = 1 pass starts about 4,100 cycles after the last beats, the second about 1,150 later
    await wait_cycle(dut, last + 4700)
    disable_cycle = cycle_now()
    busy_before = await env.read(REG_PERF_BUSY)
    await env.disable(disabled, wait_drained=False)
    busy_after = await env.read(REG_PERF_BUSY)
    bench.acquisition[disabled].apply(False, 1)
    await wait_cycle(dut, last + 5700)
    resize_symbol = env.source.send_symbol(resized, data_symbol(rng, 256, peak=15000), mm.TYPE_TRACKING)
    bench.acquisition[resized].apply(True, 1)
    while resize_symbol.start_cycle is None:
        await pause(dut, 8)
    busy_resized = await env.read(REG_PERF_BUSY)
    # Only analysis passes and the queued channel's record can feed the FFT here
    if busy_after == busy_before or busy_resized == busy_after:
        bench.fault(f"testbench: FFT idle around the disable or the resize (PERF_BUSY {busy_before}, {busy_after}, {busy_resized})")
    env.log.info(
        f"holders' last beats at {last}, disable at {disable_cycle}, resize applied at {resize_symbol.start_cycle}, "
        f"queued pilot ends at {skipped.symbol.last_cycle}"
    )

    # Aborted attempts show no event and leave RESULT at 0
    aborted = [t for t in trials if t.channel in (disabled, resized)]
    for trial in trials:
        if trial.channel not in (disabled, resized):
            await bench.collect(trial, 60000)
    for trial in aborted:
        event = await env.wait_event(trial.channel, EVENT_ACQ_DONE | EVENT_ACQ_FAILED, 2000)
        results = await env.results(trial.channel)
        if event or results != (0, 0):
            bench.fault(f"channel {trial.channel}: aborted attempt gave event {event:#x}, RESULT {results}")
    await bench.collect(skipped, SKIP_WAIT)

    retry = bench.queue_pilot(queued, bench.pilot(queued, 6.2), 6.2)
    await bench.collect(retry, 40000)
    offset = -1.3
    again = bench.queue_pilot(resized, bench.pilot(resized, offset), offset)
    await bench.collect(again, 60000)
    bench.require_close([t for t in trials if t not in aborted] + [retry, again], 0.1)

    current = await env.read(channel_base(disabled) + CH_NCO_CURRENT)
    if current != bench.frequency[disabled]:
        bench.fault(f"channel {disabled}: NCO_CURRENT {current:#010x}, its own word {bench.frequency[disabled]:#010x}")
    for channel in (2, 3, queued, resized):
        await bench.back_to_host(channel)
    await bench.finish()


# Aborts swept over the phases of an attempt
SWEEP_POINTS = 48
SWEEP_RATE = 12288
SWEEP_MARGIN = 64
CALIBRATIONS = 2
# A commit applied at a start mark may lose to a write-back up to 8 cycles after the mark
ORDER_FREE = 8
# Idle beats start this many cycles before a disable's COMMIT write
BURST_LEAD = 8
# Cycles to wait for an ACQ event that must not come after an abort
LATE_EVENT_WAIT = 3000
# Points whose order of end and abort the ports leave open, at most
UNRESOLVED_LIMIT = 0.03
# Aborts before the end of attempts that all end in the same cycle. In our runs with P = 16
# and N = 256 the gather took the cycles from 193 to 106 before the end, so five or six of
# these land in it.
TAIL_DISTANCES = list(range(226, 65, -16))


class AbortSweep:
    """One channel whose attempts are aborted in one way, at offsets swept after the pilot's
    last beat; each abort is followed by a whole attempt that must succeed."""

    def __init__(self, bench, channel, kind, positions, watch):
        self.bench = bench
        self.env = bench.env
        self.channel = channel
        self.kind = kind
        self.positions = positions
        self.watch = watch
        self.landed = []
        self.unresolved = []
        self.accept_delay = 2

    def base_setup(self):
        return ChannelSetup(
            size=0,
            order=1,
            rate=SWEEP_RATE,
            depth=128,
            acq_pilots=list(self.positions),
            acq_range=RANGE,
            detect_threshold=DETECT,
            split_threshold=HANNING_SPLIT,
        )

    async def disable_at(self, cycle):
        """Write COMMIT at cycle for the disable already in CONFIG, and find the cycle of its
        acceptance from idle beats of the channel sent in nearly every cycle around it: the block
        counts DROP_DISABLED for those from the acceptance on. Returns the commit's reason and the
        earliest and latest cycle of the acceptance."""
        env = self.env
        dut = env.dut
        source = env.source
        channel = self.channel
        counters = env.model.channels[channel].counters
        disabled_before = await env.counter(channel, mm.DROP_DISABLED)
        counted = list(counters)
        beats = []
        feeding = True

        # The model's counters show which count each beat took there
        def listen(now, beat_channel, data, user):
            if beat_channel == channel:
                index = next((k for k, value in enumerate(counters) if value != counted[k]), None)
                counted[:] = counters
                beats.append((now, index))

        async def feed():
            while feeding:
                if source.pending(channel) < 4:
                    source.send_beats(channel, [0] * 4)
                await pause(dut, 1)

        # The paced stream would hold the first idle beat until its next due cycle
        await wait_cycle(dut, cycle - BURST_LEAD)
        source.listeners.append(listen)
        source.set_rate(channel, 2.0)
        source.streams[channel].next_due = float(cycle_now())
        feeder = cocotb.start_soon(feed())
        await wait_cycle(dut, cycle)
        issued = cycle_now()
        await env.write(channel_base(channel) + CH_COMMIT, 1)
        reason = await self.commit_done(channel)
        feeding = False
        await feeder
        while source.pending(channel):
            await pause(dut, 1)
        await pause(dut, 16)
        source.listeners.remove(listen)
        source.set_rate(channel, SWEEP_RATE / 65536)
        disabled = await env.counter(channel, mm.DROP_DISABLED) - disabled_before

        # Beats from the acceptance on are the model's to count as DROP_DISABLED
        split = len(beats) - disabled
        for _, index in beats[max(split, 0):]:
            if index is not None:
                counters[index] -= 1
            counters[mm.DROP_DISABLED] = min(mm.COUNTER_MAX, counters[mm.DROP_DISABLED] + 1)
        if not 0 <= split <= len(beats):
            self.bench.fault(f"channel {channel}: {disabled} beats counted DROP_DISABLED of {len(beats)} sent")
            return reason, issued, cycle_now()
        earliest = beats[split - 1][0] + 1 if split > 0 else issued
        latest = beats[split][0] if split < len(beats) else cycle_now()
        return reason, earliest, latest

    async def measure_lag(self, channels):
        """Checks that irq rises IRQ_LAG cycles after a disable's acceptance for its
        COMMIT_ACCEPTED, the watch's lag for every EVENT bit. Runs before any other traffic."""
        env = self.env
        bench = self.bench
        channel = self.channel
        base = channel_base(channel)
        for other in channels:
            await env.write(channel_base(other) + CH_EVENT, EVENT_COMMIT_ACCEPTED)
        await self.watch.enable(EVENT_COMMIT_ACCEPTED)
        lags = []
        delays = []
        for _ in range(CALIBRATIONS):
            await env.write(base + CH_CONFIG, 0)
            start = cycle_now()
            reason, earliest, latest = await self.disable_at(start + 16)
            sighting = await self.watch.next(channel, EVENT_COMMIT_ACCEPTED, 400, after=start)
            env.model.commit(channel, ChannelSetup(enable=False).config(), cycle_now())
            bench.acquisition[channel].apply(False, 0)
            if reason or sighting is None or not sighting.exact or earliest != latest:
                bench.fault(f"testbench: disable for the irq lag gave reason {reason}, acceptance "
                            f"{earliest}..{latest}, sighting {sighting}")
            else:
                lags.append(sighting.first - latest)
                delays.append(latest - (start + 16))
            await self.reenable()
        await self.watch.enable(ACQ_EVENTS)
        if not lags or any(lag != IRQ_LAG for lag in lags):
            bench.fault(f"irq rises {lags} cycles after a disable's acceptance, expected {IRQ_LAG}")
        self.accept_delay = max(delays) if delays else 2
        env.log.info(f"irq rises {lags} cycles after a disable's acceptance, which comes "
                     f"{delays} cycles after the COMMIT write starts")

    async def calibrate(self):
        """Whole attempts on split pilots; returns each one's cycles from the pilot's last beat to
        the earliest cycle of its end."""
        bench = self.bench
        channel = self.channel
        spans = []
        for _ in range(CALIBRATIONS):
            offset = near_half(bench.rng(channel))
            await bench.arm(channel)
            trial = bench.queue_pilot(channel, bench.pilot(channel, offset), offset)
            last = await wait_last_beat(self.env, trial.symbol)
            await bench.collect(trial, 40000)
            sighting = self.watch.latest.get(channel)
            if trial.event and sighting is not None:
                spans.append(self.watch.cycles(sighting)[0] - last)
            await bench.back_to_host(channel)
        return spans

    async def run(self, offsets):
        for offset in offsets:
            await self.point(offset)

    async def point(self, offset):
        bench = self.bench
        env = self.env
        channel = self.channel
        rng = bench.rng(channel)
        base = channel_base(channel)
        dut = env.dut
        for sighting in self.watch.untaken(channel):
            bench.fault(f"channel {channel}: ACQ event {sighting.bits:#x} with no attempt running")
            sighting.taken = True

        residual = near_half(rng)
        await bench.arm(channel)
        trial = bench.queue_pilot(channel, bench.pilot(channel, residual), residual)
        await wait_applied(env, channel, trial.symbol)

        # Prepare the abort while the pilot arrives
        if self.kind == "disable":
            new_setup = ChannelSetup(enable=False)
            await env.write(base + CH_CONFIG, 0)
        elif self.kind == "mode":
            new_setup = bench.setups[channel]
            new_setup.mode = 0
            await env.commit_config(channel, new_setup)
        else:
            new_setup = self.base_setup()
            new_setup.size = 1
            new_setup.mode = 1
            await env.configure(channel, new_setup)

        # The abort takes effect in the cycle of a disable's acceptance, and a few cycles after
        # the start-mark beat of a commit applied at a mark, where a write-back up to ORDER_FREE
        # cycles after the beat may still win
        last = await wait_last_beat(env, trial.symbol)
        aborted_before = await env.counter(channel, mm.ACQ_ABORTED)
        if self.kind == "disable":
            reason, earliest, latest = await self.disable_at(last + offset - self.accept_delay)
            abort_cycle = latest
        else:
            await wait_cycle(dut, last + offset - 1)
            points = mm.size_points(new_setup.size)
            mark = env.source.send_symbol(channel, data_symbol(rng, points, peak=15000), mm.TYPE_TRACKING)
            while mark.start_cycle is None:
                await pause(dut, 1)
            abort_cycle = mark.start_cycle
            earliest = latest = abort_cycle + ORDER_FREE + 1
        landed = abort_cycle - last
        tag = f"channel {channel} {self.kind} {landed} cycles after the pilot"
        state = bench.acquisition[channel]

        # The attempt ends before the abort and raises its event, loses to it, or had not
        # started: the pilot's job may start after the abort as long as its record has not begun
        # to leave. A resized channel stays acquiring, so an attempt that starts after the abort
        # runs to its end.
        if not await wait_records(env, channel, trial.records_before + 1, 20000):
            bench.fault(f"{tag}: record of the pilot missing")
            return
        pilot_record = env.scoreboard.records[channel][trial.records_before]
        await wait_cycle(dut, abort_cycle + SWEEP_MARGIN)
        aborted = await env.counter(channel, mm.ACQ_ABORTED) - aborted_before
        sighting = None
        if aborted or abort_cycle >= pilot_record.first_cycle or self.kind != "resize":
            sighting = await self.watch.next(channel, ACQ_EVENTS, LATE_EVENT_WAIT, after=last + self.watch.lag)
        event = sighting.bits if sighting is not None else 0
        if sighting is not None:
            first, final = self.watch.cycles(sighting)
            outcome = "ended"
            ended = f"{tag}: attempt ended between cycles {first - last} and {final - last}"
            if first >= latest:
                bench.fault(f"{ended}, after the abort")
            elif final >= earliest:
                self.unresolved.append(ended)
            if aborted:
                bench.fault(f"{ended} and counted ACQ_ABORTED")
        elif aborted:
            outcome = "aborted"
        elif abort_cycle < pilot_record.first_cycle:
            outcome = "before"
        else:
            outcome = "aborted"
            bench.fault(f"{tag}: ACQ_ABORTED did not count, and the pilot's record left at {pilot_record.first_cycle - last}")
        end = self.watch.cycles(sighting)[0] - last if sighting is not None else None
        self.landed.append((landed, outcome, end))
        counts = [await env.counter(channel, index) for index in ACQ_COUNTERS]
        env.log.info(f"{tag}: {outcome}, pilot record at {pilot_record.first_cycle - last}, "
                     f"ACQ counters {dict(zip(COUNTER_NAMES.values(), counts))}")

        applied = False
        if outcome == "before" and self.kind == "resize":
            # The commit leaves an acquiring channel acquiring, so the attempt runs to its end
            sighting = await self.watch.next(channel, ACQ_EVENTS, 40000)
            event = sighting.bits if sighting is not None else 0
            state.attempt = False
            state.apply(True, new_setup.mode)
            state.attempt = True
            applied = True
            outcome = "ended"

        elif outcome == "before":
            state.attempt = False

        trial.event = event
        trial.word, trial.result = await env.results(channel)
        if outcome == "ended":
            await self.finish_attempt(trial)
        elif (trial.word, trial.result) != bench.last_results[channel]:
            bench.fault(f"{tag}: RESULT 0/1 changed to {trial.word:#010x}/{trial.result:#010x}")

        if self.kind == "disable":
            model_reason = env.model.commit(channel, new_setup.config(), cycle_now())
            if reason or model_reason:
                bench.fault(f"{tag}: disable rejected ({reason}, model {model_reason})")
            state.apply(False, 1)
            if outcome != "ended":
                current = await env.read(base + CH_NCO_CURRENT)
                if current != bench.frequency[channel]:
                    bench.fault(f"{tag}: NCO_CURRENT {current:#010x}, its own word {bench.frequency[channel]:#010x}")
            await self.expect_state(tag, am.STATE_HOST)
            await self.reenable()
            await bench.run_attempt(channel, whole_range(rng))
            return

        if not applied:
            state.apply(True, new_setup.mode)
        bench.setups[channel] = new_setup
        if not await wait_records(env, channel, trial.records_before + 2, 20000):
            bench.fault(f"{tag}: record of the mark missing")
        if self.kind == "mode":
            await self.expect_state(tag, am.STATE_HOST)
            await bench.set_next_frequency(channel)
            await bench.run_attempt(channel, whole_range(rng))
            return

        # Resized: an acquiring channel starts a new attempt at 512 points with its next pilot,
        # and MODE = 0 with the size back at 256 is applied at the filler pilot
        expected = am.STATE_TRACKING if outcome == "ended" and trial.success else am.STATE_ACQUIRING
        await self.expect_state(tag, expected)
        if expected == am.STATE_ACQUIRING:
            again = whole_range(rng)
            retry = bench.queue_pilot(channel, bench.pilot(channel, again), again)
            await bench.collect(retry, 40000)
            bench.require_close([retry], 0.1)
        bench.setups[channel] = self.base_setup()
        await bench.back_to_host(channel)

    async def finish_attempt(self, trial):
        """Check an attempt that ended on its own, as collect() does."""
        bench = self.bench
        channel = trial.channel
        bench.acquisition[channel].finish(trial.model)
        bench.check(trial)
        bench.trials.append(trial)
        if trial.success:
            bench.last_results[channel] = (trial.word, trial.result)
            self.env.scoreboard.note_frequency(channel, trial.frequency + trial.word)

    async def commit_done(self, channel):
        for _ in range(400):
            status = await self.env.read(channel_base(channel) + CH_STATUS)
            if not status & STATUS_CHECKING:
                return status_reason(status)
        return -1

    async def expect_state(self, tag, expected):
        seen = await self.env.channel_state(self.channel)
        if seen != expected:
            self.bench.fault(f"{tag}: STATUS.STATE {seen}, expected {expected}")

    async def reenable(self):
        """Enable the channel again once its pilot's record has left, host-tuned with a new word."""
        env = self.env
        channel = self.channel
        while (await env.read(channel_base(channel) + CH_STATUS)) & STATUS_DRAINING:
            await pause(env.dut, 32)
        setup = self.base_setup()
        await env.configure(channel, setup)
        self.bench.setups[channel] = setup
        self.bench.acquisition[channel].apply(True, 0)
        await self.bench.set_next_frequency(channel)


async def sweep_channels(bench, watch, kinds):
    sweeps = {}
    for channel, kind in kinds.items():
        # Positions below 256 serve both sizes of the resized channel
        positions = pilot_positions(bench.rng(channel), 256, 16, spacing(256, 1))
        sweep = AbortSweep(bench, channel, kind, positions, watch)
        await bench.add_channel(channel, sweep.base_setup(), mode="auto")
        sweeps[channel] = sweep
    return sweeps


def check_unresolved(bench, sweeps):
    """Points whose end and abort the ports cannot order are excused, up to UNRESOLVED_LIMIT."""
    unresolved = [text for sweep in sweeps.values() for text in sweep.unresolved]
    points = sum(len(sweep.landed) for sweep in sweeps.values())
    for text in unresolved:
        bench.env.log.warning(f"order open at the ports, not counted: {text}")
    if len(unresolved) > UNRESOLVED_LIMIT * points:
        bench.fault(f"testbench: {len(unresolved)} of {points} aborts could not be ordered against the end")


@cocotb.test(**watchdog(2_500_000))
async def abort_sweep(dut):
    """Disable, resize and MODE = 0 aborts of split attempts at offsets that sweep from the
    pilot's last beat to past the attempt's end, so every phase of an attempt is hit (the
    coverage build shows which). Each abort writes nothing back and counts ACQ_ABORTED, and the
    channel's next attempt succeeds. Another channel acquires and another sends records all
    along, and both must match the model. The ends of attempts come from irq and the
    acceptance of a disable from the channel's own beats, both to the cycle."""
    env = TopEnv(dut, seed=171)
    bench = AcquisitionBench(env, 171)
    rng = bench.rng(99)
    await env.start()
    watch = EventWatch(env)
    watch.start()
    steady, records = 3, 4
    sweeps = await sweep_channels(bench, watch, {0: "disable", 1: "resize", 2: "mode"})
    steady_setup = small_setup(bench.rng(steady), rate=SWEEP_RATE)
    steady_setup.split_threshold = HANNING_SPLIT
    await bench.add_channel(steady, steady_setup)
    await env.configure(records, ChannelSetup(size=0, order=2, rate=4096, depth=128), credits=8)
    await env.set_frequency(records, int(rng.integers(0, 2**32)))
    await sweeps[0].measure_lag(range(records + 1))

    running = True
    sent = []

    async def record_traffic():
        while running:
            if env.source.pending(records) < 128:
                sent.append(env.source.send_symbol(records, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000)))))
            await pause(dut, 512)

    async def steady_attempts():
        count = 0
        while running:
            offset = whole_range(bench.rng(steady))
            trial = await bench.run_attempt(steady, offset)
            bench.require_close([trial], 0.1)
            count += 1
        return count

    traffic = cocotb.start_soon(record_traffic())
    steady_task = cocotb.start_soon(steady_attempts())
    spans = [max(await sweep.calibrate(), default=0) for sweep in sweeps.values()]
    reach = max(spans) + SWEEP_MARGIN
    env.log.info(f"attempt ends {spans} cycles after the pilot's last beat at the latest; sweep to {reach}")
    tasks = []
    for index, sweep in enumerate(sweeps.values()):
        offsets = [int((point + index / len(sweeps)) * reach / SWEEP_POINTS) for point in range(SWEEP_POINTS)]
        tasks.append(cocotb.start_soon(sweep.run(offsets)))
    for task in tasks:
        await task
    running = False
    await traffic
    steady_count = await steady_task
    # The source's queue empties one beat before the last beat is taken
    await wait_last_beat(env, sent[-1])
    if not await drain(env, timeout_cycles=40000):
        bench.fault("records missing at the end")
    for channel, sweep in sweeps.items():
        env.log.info(f"channel {channel} {sweep.kind}: aborts (landed, outcome, end) {sorted(sweep.landed)} cycles after the pilot")
        if sum(1 for _, outcome, _ in sweep.landed if outcome == "aborted") < SWEEP_POINTS // 2:
            bench.fault(f"testbench: fewer than half of the {sweep.kind} aborts hit a running attempt")
    check_unresolved(bench, sweeps)
    env.log.info(f"channel {steady}: {steady_count} attempts beside the sweep, channel {records}: "
                 f"{len(env.scoreboard.records[records])} records")
    await bench.finish()


async def aborts_near_end(dut, seed, distances):
    """Aborts at the given distances (cycles) before the end of split attempts, one sweeping
    channel per kind in distances and one at a time, with no other traffic."""
    env = TopEnv(dut, seed=seed)
    bench = AcquisitionBench(env, seed)
    await env.start()
    watch = EventWatch(env)
    watch.start()
    channels = {0: "disable", 1: "resize", 2: "mode"}
    sweeps = await sweep_channels(bench, watch, {c: k for c, k in channels.items() if k in distances})
    await next(iter(sweeps.values())).measure_lag(sweeps)
    for channel, sweep in sweeps.items():
        spans = await sweep.calibrate()
        if not spans:
            bench.fault(f"channel {channel}: no calibration attempt ended")
            continue
        end = min(spans)
        env.log.info(f"channel {channel} {sweep.kind}: attempts end {spans} cycles after the pilot's last beat")
        await sweep.run([end - distance for distance in distances[sweep.kind]])
        before_end = sorted((end - landed, outcome) for landed, outcome, _ in sweep.landed)
        env.log.info(f"channel {channel} {sweep.kind}: aborts (cycles before the end, outcome) {before_end}")
    check_unresolved(bench, sweeps)
    return bench, sweeps


@cocotb.test(**watchdog(3_000_000))
async def abort_near_end(dut):
    """Disable, resize and MODE = 0 aborts from 226 to 66 cycles before the end of split
    attempts, 16 cycles apart, and for resize and MODE = 0 four more from 6 cycles before to 4
    after it. One channel sweeps at a time with no other traffic, so every attempt ends the
    same number of cycles after its pilot (within a few cycles), and the aborts step from the
    end of the search at Q = 2 through the gather and the estimate to the write-back. Each
    abort is checked as in abort_sweep."""
    at_mark = TAIL_DISTANCES + [6, 2, 0, -4]
    bench, sweeps = await aborts_near_end(dut, 181, {"disable": TAIL_DISTANCES, "resize": at_mark, "mode": at_mark})
    for sweep in sweeps.values():
        if sum(1 for _, outcome, _ in sweep.landed if outcome == "aborted") < len(TAIL_DISTANCES):
            bench.fault(f"testbench: an abort of {sweep.kind} before the estimate's end missed its attempt")
    await bench.finish()


# Disables from four cycles before to four cycles after the write-back
WRITE_BACK_DISTANCES = list(range(-4, 5))
# Pilots drawn for an attempt that writes back, and points allowed for the nine distances
TWIN_DRAWS = 3
WRITE_BACK_ATTEMPTS = 18
# Twin and replay each start from an enable, at phase 0, and queue their pilots on the same
# cycle modulo this. Started any other way, the replay's write-back came up to 3 cycles off the
# twin's in our runs, and its delta a few LSBs off.
PILOT_ALIGN = 256


async def restart_channel(sweep, frequency=None):
    """Disable the channel if needed and enable it host-tuned, with frequency pending if given.
    The next record is then the first after an enable, which starts at phase 0."""
    bench = sweep.bench
    env = sweep.env
    channel = sweep.channel
    if (await env.read(channel_base(channel) + CH_STATUS)) & STATUS_ENABLED:
        await env.disable(channel)
        bench.acquisition[channel].apply(False, 1)
    while (await env.read(channel_base(channel) + CH_STATUS)) & STATUS_DRAINING:
        await pause(env.dut, 32)
    setup = sweep.base_setup()
    await env.configure(channel, setup)
    bench.setups[channel] = setup
    bench.acquisition[channel].apply(True, 0)
    if frequency is not None:
        await env.set_frequency(channel, frequency)
        bench.frequency[channel] = frequency


async def aligned_pilot(sweep, samples, residual):
    """Arm the channel and queue the pilot on a cycle that is a multiple of PILOT_ALIGN."""
    bench = sweep.bench
    await bench.arm(sweep.channel)
    await wait_cycle(sweep.env.dut, -(-cycle_now() // PILOT_ALIGN) * PILOT_ALIGN)
    return bench.queue_pilot(sweep.channel, samples, residual)


async def written_back_attempt(sweep, frequency):
    """An undisturbed attempt on a fresh split pilot, derotated at frequency from phase 0.
    Returns the pilot's samples and residual, the trial, its last beat and the cycle of its
    write-back, or None if no draw wrote back."""
    bench = sweep.bench
    channel = sweep.channel
    for _ in range(TWIN_DRAWS):
        residual = near_half(bench.rng(channel))
        await restart_channel(sweep, frequency)
        samples = bench.pilot(channel, residual)
        trial = await aligned_pilot(sweep, samples, residual)
        last = await wait_last_beat(sweep.env, trial.symbol)
        await bench.collect(trial, 40000)
        sighting = sweep.watch.latest.get(channel)
        if trial.success and sighting is not None and sighting.exact:
            return samples, residual, trial, last, sweep.watch.cycles(sighting)[0]
    bench.fault(f"testbench: no attempt of channel {channel} wrote back in {TWIN_DRAWS} draws")
    return None


async def disable_near_write_back(sweep, distance):
    """Replay the pilot of a twin attempt and disable the channel so that the disable is
    accepted distance cycles after the cycle in which the twin wrote back. Returns the distance
    at which it was accepted, or None."""
    bench = sweep.bench
    env = sweep.env
    watch = sweep.watch
    channel = sweep.channel
    base = channel_base(channel)
    state = bench.acquisition[channel]
    frequency = int(bench.rng(channel).integers(0, 2**32))
    twin = await written_back_attempt(sweep, frequency)
    if twin is None:
        return None
    samples, residual, twin_trial, twin_last, twin_end = twin

    # Another pilot's write-back, so that RESULT before the replay differs from the twin's
    spacer = await written_back_attempt(sweep, frequency)
    if spacer is None:
        return None
    if (spacer[2].word, spacer[2].result) == (twin_trial.word, twin_trial.result):
        bench.fault(f"testbench: RESULT 0/1 {twin_trial.word:#010x}/{twin_trial.result:#010x} of the twin written again")

    # The same pilot at the same word and phase, started the same way, ends after the same span
    await restart_channel(sweep, frequency)
    trial = await aligned_pilot(sweep, samples, residual)
    await wait_applied(env, channel, trial.symbol)
    await env.write(base + CH_CONFIG, 0)
    await env.write(base + CH_EVENT, EVENT_COMMIT_ACCEPTED | EVENT_COMMIT_REJECTED)
    last = await wait_last_beat(env, trial.symbol)
    if (last - twin_last) % PILOT_ALIGN:
        bench.fault(f"testbench: last beats of twin and replay {last - twin_last} cycles apart")
    write_back = last + twin_end - twin_last
    counts = {index: await env.counter(channel, index) for index in ACQ_COUNTERS}
    results = await env.results(channel)
    reason, earliest, latest = await sweep.disable_at(write_back + distance - sweep.accept_delay)
    landed = latest - write_back
    tag = f"channel {channel} disable {landed} cycles after the write-back"
    if earliest != latest:
        bench.fault(f"testbench: acceptance of the disable between {earliest - write_back} and {landed} "
                    f"cycles after the write-back")
        landed = None

    # A disable accepted in or before the cycle of the write-back aborts the attempt
    written_back = landed is not None and landed > 0
    if not await wait_records(env, channel, trial.records_before + 1, 20000):
        bench.fault(f"{tag}: record of the pilot missing")
    await wait_cycle(env.dut, latest + SWEEP_MARGIN)
    sighting = await watch.next(channel, ACQ_EVENTS, LATE_EVENT_WAIT, after=last + watch.lag)
    trial.event = sighting.bits if sighting is not None else 0
    trial.word, trial.result = await env.results(channel)
    seen = {index: await env.counter(channel, index) - counts[index] for index in ACQ_COUNTERS}
    event = await env.read(base + CH_EVENT)
    env.log.info(f"{tag}: ACQ event {trial.event:#x}, EVENT {event:#x}, ACQ counters "
                 f"{ {COUNTER_NAMES[index]: value for index, value in seen.items()} }")

    wanted = {index: 0 for index in ACQ_COUNTERS}
    wanted[mm.ACQ_SUCCESS if written_back else mm.ACQ_ABORTED] = 1
    if seen != wanted:
        named = {COUNTER_NAMES[index]: value for index, value in seen.items() if value != wanted[index]}
        bench.fault(f"{tag}: ACQ counters moved by {named}, expected {COUNTER_NAMES[max(wanted, key=wanted.get)]} alone")
    if event & (EVENT_COMMIT_ACCEPTED | EVENT_COMMIT_REJECTED) != EVENT_COMMIT_ACCEPTED:
        bench.fault(f"{tag}: EVENT {event:#x} after the disable, expected COMMIT_ACCEPTED alone of the commit bits")
    if event & (EVENT_LOCKED | EVENT_LOCK_LOST):
        bench.fault(f"{tag}: EVENT {event:#x} has a lock bit")
    if trial.event & EVENT_ACQ_FAILED:
        bench.fault(f"{tag}: ACQ_FAILED for a pilot whose twin wrote back")
    if written_back:
        if sighting is None or not trial.success:
            bench.fault(f"{tag}: no ACQ_DONE")
        elif watch.cycles(sighting) != (write_back, write_back):
            first, final = watch.cycles(sighting)
            bench.fault(f"testbench: write-back {first - last} to {final - last} cycles after the last beat, "
                        f"the twin's {twin_end - twin_last}")
        if (trial.word, trial.result) != (twin_trial.word, twin_trial.result):
            bench.fault(f"{tag}: RESULT 0/1 {trial.word:#010x}/{trial.result:#010x}, the twin's "
                        f"{twin_trial.word:#010x}/{twin_trial.result:#010x}")
    else:
        if sighting is not None:
            first, final = watch.cycles(sighting)
            bench.fault(f"{tag}: written back {first - write_back} cycles after the twin's write-back, after the abort")
        if (trial.word, trial.result) != results:
            bench.fault(f"{tag}: RESULT 0/1 changed to {trial.word:#010x}/{trial.result:#010x}")

    # Follow what the block did, so that later points stand on their own
    if trial.success:
        await sweep.finish_attempt(trial)
    model_reason = env.model.commit(channel, ChannelSetup(enable=False).config(), cycle_now())
    if reason or model_reason:
        bench.fault(f"{tag}: disable rejected ({reason}, model {model_reason})")
    state.apply(False, 1)
    await sweep.expect_state(tag, am.STATE_HOST)
    current = await env.read(base + CH_NCO_CURRENT)
    if current != frequency:
        bench.fault(f"{tag}: NCO_CURRENT {current:#010x} after the disable, the pilot's word {frequency:#010x}")

    # The first record after the enable takes the word still pending, if any
    await restart_channel(sweep)
    before = len(env.scoreboard.records[channel])
    env.source.send_symbol(channel, data_symbol(bench.rng(channel), 256, peak=15000))
    if not await wait_records(env, channel, before + 1, 20000):
        bench.fault(f"{tag}: record after the enable missing")
    expected = (frequency + twin_trial.word) % am.WORD_MODULUS if written_back else frequency
    current = await env.read(base + CH_NCO_CURRENT)
    if current != expected:
        bench.fault(f"{tag}: NCO_CURRENT {current:#010x} after the enable, expected {expected:#010x}")
    return landed


@cocotb.test(**watchdog(1_500_000))
async def disable_at_write_back(dut):
    """Disables of a 256-point channel accepted from four cycles before to four cycles after
    the write-back of a split attempt, with nothing else running. Each point first runs an
    undisturbed twin attempt, whose write-back cycle comes from irq, and then replays its pilot
    from the same start, so the replay's write-back falls in the same cycle after its last beat.
    A disable accepted in or before that cycle must count ACQ_ABORTED alone and leave RESULT and
    the NCO word as they were, and one accepted later finds the attempt written back."""
    env = TopEnv(dut, seed=191)
    bench = AcquisitionBench(env, 191)
    await env.start()
    watch = EventWatch(env)
    watch.start()
    channel = 0
    sweep = (await sweep_channels(bench, watch, {channel: "disable"}))[channel]
    await sweep.measure_lag([channel])

    # Aim at the first distance not yet hit, because the acceptance can move by a cycle
    missing = list(WRITE_BACK_DISTANCES)
    landed = []
    for _ in range(WRITE_BACK_ATTEMPTS):
        if not missing:
            break
        distance = await disable_near_write_back(sweep, missing[0])
        landed.append(distance)
        if distance in missing:
            missing.remove(distance)
    env.log.info(f"disables accepted at {landed} cycles from the write-back")
    if missing:
        bench.fault(f"testbench: no disable accepted at {missing} cycles from the write-back")
    await bench.finish()


# Latency with every other channel acquiring
@cocotb.test(**watchdog(1_000_000))
async def latency_all_acquiring(dut):
    """Three 256-point channels at 122.88 Msps without prefix while the eleven other conforming
    channels all acquire at once (some through the odd pass), one channel overdrives and one
    withholds credits. Every record of the three leaves within 2T + 5 us and none is lost, and
    every acquisition matches the model on its own pilot."""
    env = TopEnv(dut, seed=161)
    bench = AcquisitionBench(env, 161)
    rng = bench.rng(99)
    await env.start()
    conforming = {0: 1, 1: 0, 2: 4}
    overdrive, withhold = 3, 4
    acquiring = {5: (3, rate_code(30.72), 2)}
    acquiring.update({channel: (0, rate_code(7.68), 3) for channel in range(6, 16)})

    for channel, order in conforming.items():
        await env.configure(channel, ChannelSetup(size=0, order=order, rate=FULL_RATE, depth=128), credits=6)
        env.scoreboard.set_mode(channel, "exact", latency=True)
        await env.set_frequency(channel, int(rng.integers(0, 2**32)))
    await env.configure(overdrive, ChannelSetup(size=0, order=1, rate=rate_code(7.68), depth=128), pace=False)
    env.source.set_rate(overdrive, rate_code(7.68) / 65536, overdrive=True)
    env.scoreboard.set_mode(overdrive, "subsequence")
    await env.load_credit(overdrive, 6)
    await env.set_frequency(overdrive, 0)
    await env.configure(withhold, ChannelSetup(size=0, order=2, rate=rate_code(7.68), depth=128))
    env.scoreboard.set_mode(withhold, "subsequence")
    env.equalizer.withhold(withhold)
    await env.load_credit(withhold, 0)
    await env.set_frequency(withhold, 0)
    for channel, (size, rate, _) in acquiring.items():
        own = bench.rng(channel)
        setup = small_setup(own, order=int(own.integers(0, 5)), rate=rate) if size == 0 else holder_setup(own)
        setup.rate = rate
        await bench.add_channel(channel, setup, credits=4, mode="auto")
        await bench.arm(channel)

    # Every symbol is queued at once, so the acquisition pilots start together
    pilots = {}
    for channel, (size, _, count) in acquiring.items():
        pilots[channel] = []
        own = bench.rng(channel)
        for _ in range(count):
            offset = near_half(own) if own.random() < 0.5 else whole_range(own)
            samples = bench.pilot(channel, offset)
            symbol = env.source.send_symbol(channel, samples, mm.TYPE_ACQUISITION)
            pilots[channel].append((offset, samples, symbol))
    for channel in conforming:
        for _ in range(64):
            env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))
    for channel in (overdrive, withhold):
        for _ in range(12):
            env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))

    if not await drain(env, timeout_cycles=300000, channels=list(conforming)):
        bench.fault("conforming channels miss records at the drain timeout")
    for channel, (_, _, count) in acquiring.items():
        if not await wait_records(env, channel, count, 100000):
            bench.fault(f"acquiring channel {channel}: records missing")
    env.equalizer.release(withhold)
    await env.load_credit(withhold, 4)
    await pause(dut, 20000)

    # Pilots before the first granted one were skipped, and a written-back channel tries no more
    for channel, entries in pilots.items():
        setup = bench.setups[channel]
        state = bench.acquisition[channel]
        state.apply(True, 1)
        skipped = await env.counter(channel, mm.ACQ_SKIPPED)
        for index, (offset, samples, _) in enumerate(entries):
            if state.state != am.STATE_ACQUIRING:
                break
            frequency = env.scoreboard.frequency_of(channel, index)
            if frequency is None:
                bench.fault(f"channel {channel}: pilot {index} has no resolved record")
                break
            model = None
            if state.pilot_started(index >= skipped):
                model = am.acquire(samples, frequency, am.AcquisitionConfig.from_channel(setup.config()))
                state.finish(model)
            if model is None:
                continue
            trial = Trial(channel, offset, frequency, model, mm.size_points(setup.size))
            trial.event = EVENT_ACQ_DONE if await env.counter(channel, mm.ACQ_SUCCESS) else EVENT_ACQ_FAILED
            trial.word, trial.result = await env.results(channel)
            bench.check(trial)
            bench.trials.append(trial)
            if trial.success:
                env.scoreboard.note_frequency(channel, frequency + trial.word)
        env.log.info(f"channel {channel}: {len(entries)} pilots, {skipped} skipped")
    bench.summary("acquiring beside the latency channels")
    await bench.finish()

