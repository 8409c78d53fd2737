"""Python models of the tracking capture and the tracking loop, from the specification."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]

BIN_W = 24
PAIR_W = 2 * BIN_W
MASK32 = (1 << 32) - 1

STATE_HOST, STATE_ACQUIRE, STATE_TRACK, STATE_LOCKED = 0, 1, 2, 3
TYPE_DATA, TYPE_ACQUISITION, TYPE_TRACKING = 0, 1, 2
KIND_RECORD, KIND_ANALYSIS = 0, 1


def read_fields(prefix):
    """Bit ranges (low, width) of the `MCF_<prefix>_* fields in rtl/mcf_defs.vh."""
    fields = {}
    pattern = re.compile(rf"`define MCF_{prefix}_(\w+) (\d+)(?::(\d+))?\s*$")
    for line in (ROOT / "rtl" / "mcf_defs.vh").read_text().splitlines():
        match = pattern.match(line)
        if match and match.group(1) != "W":
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (low, high - low + 1)
    return fields


JOB_FIELDS = read_fields("JOB")
CONFIG_FIELDS = read_fields("TRK_CFG")
TAG_FIELDS = read_fields("TRK_TAG")
CONFIG_W = 93


def pack(fields, **values):
    word = 0
    for name, value in values.items():
        low, width = fields[name.upper()]
        word |= (value & ((1 << width) - 1)) << low
    return word


def unpack(fields, word, name):
    low, width = fields[name.upper()]
    return (word >> low) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_bin(in_phase, quadrature):
    """A windowed output bin as {Q, I}, 24 bits each."""
    return ((quadrature & 0xFFFFFF) << BIN_W) | (in_phase & 0xFFFFFF)


# Capture

class Record:
    """One output record: job fields and N windowed bins as {Q, I} words."""

    def __init__(self, channel, size, symbol_type, bins, kind=KIND_RECORD, order=1,
                 generation=0, epoch=0, frequency=0, symbol=0):
        self.channel = channel
        self.size = size
        self.points = 256 << size
        assert len(bins) == self.points
        self.symbol_type = symbol_type
        self.bins = list(bins)
        self.kind = kind
        self.order = order
        self.generation = generation
        self.epoch = epoch
        self.frequency = frequency
        self.symbol = symbol

    def job(self):
        return pack(JOB_FIELDS, kind=self.kind, channel=self.channel, type=self.symbol_type,
                    size=self.size, order=self.order, generation=self.generation,
                    epoch=self.epoch, frequency=self.frequency, symbol=self.symbol,
                    start_count=0x13572468, reorder_base=0x5A5)

    def beats(self):
        """Beat k carries bins 2k and 2k+1."""
        return [self.bins[2 * k] | (self.bins[2 * k + 1] << PAIR_W) for k in range(self.points // 2)]

    def tag(self):
        return pack(TAG_FIELDS, channel=self.channel, size=self.size, generation=self.generation,
                    epoch=self.epoch, frequency=self.frequency)


def expected_request(record, automatic, positions):
    """The triples the capture must send for one record, or None for no request.

    positions are the channel's active tracking positions p_0 .. p_(P-1).
    """
    if record.kind != KIND_RECORD or record.symbol_type != TYPE_TRACKING:
        return None
    if not automatic or not positions:
        return None
    # A position at or above N (a table of a later generation) has no defined triple
    n = record.points
    triples = [
        (record.bins[(p - 1) % n], record.bins[p], record.bins[(p + 1) % n]) if p < n else None
        for p in positions
    ]
    return {"triples": triples, "order": record.order, "tag": record.tag()}


def config_word(pilots=0, kp=0, ki=0, lock_count=0, loss_count=0, small=0, large=0, floor=0):
    return pack(CONFIG_FIELDS, pilots=pilots, kp=kp, ki=ki, lock_count=lock_count,
                loss_count=loss_count, small=small, large=large, floor=floor)


# Loop

class ChannelSettings:
    def __init__(self, pilots=4, kp=0x4000, ki=0x0800, lock_count=3, loss_count=2,
                 small=0x0800, large=0x4000, floor=0):
        self.pilots = pilots
        self.kp = kp
        self.ki = ki
        self.lock_count = lock_count
        self.loss_count = loss_count
        self.small = small
        self.large = large
        self.floor = floor

    def word(self):
        return config_word(self.pilots, self.kp, self.ki, self.lock_count, self.loss_count,
                           self.small, self.large, self.floor)


class LoopModel:
    """Channel states and the PI loop, one event at a time in arrival order."""

    def __init__(self, channels=16):
        self.channels = channels
        self.settings = [ChannelSettings() for _ in range(channels)]
        self.enable = [0] * channels
        self.mode = [0] * channels
        self.generation = [0] * channels
        self.epoch = [0] * channels
        self.reset()

    def reset(self):
        n = self.channels
        self.state = [STATE_HOST] * n
        self.integral = [0] * n
        self.output = [0] * n
        self.small_run = [0] * n
        self.large_run = [0] * n
        self.enable = [0] * n
        self.mode = [0] * n
        self.nco_writes = []
        self.result_writes = []
        self.stale_epoch = []
        self.stale_generation = []
        self.lock_loss = []
        self.locks = []
        self.saturated = 0

    def apply(self, channel, enable, mode):
        """A commit applied: MODE and ENABLE as they are after it."""
        self.enable[channel] = enable
        self.mode[channel] = mode
        if not (enable and mode):
            self.state[channel] = STATE_HOST
        elif self.state[channel] == STATE_HOST:
            self.state[channel] = STATE_ACQUIRE

    def write_back(self, channel, frequency):
        """Acquisition write-back of f_p + F."""
        if self.state[channel] == STATE_HOST:
            return
        frequency &= MASK32
        self.state[channel] = STATE_TRACK
        self.integral[channel] = frequency
        self.output[channel] = frequency
        self.small_run[channel] = 0
        self.large_run[channel] = 0
        self.nco_writes.append((channel, frequency, 1))
        self.epoch[channel] = (self.epoch[channel] + 1) & 0xF

    def estimate(self, channel, size, generation, epoch, frequency, delta, empty=0,
                 neighbor_above=0, peak_max=1 << 22):
        """A tracking estimate as it leaves the estimator."""
        if generation != self.generation[channel]:
            self.stale_generation.append(channel)
            return "stale_generation"
        if epoch != self.epoch[channel]:
            self.stale_epoch.append(channel)
            return "stale_epoch"
        if self.state[channel] not in (STATE_TRACK, STATE_LOCKED):
            return "dropped"
        settings = self.settings[channel]
        scale = 8 - size
        error = signed(frequency + delta * (1 << (7 - size)) - self.output[channel], 32)
        small = abs(error) < settings.small << scale
        large = abs(error) > settings.large << scale
        small_run = self.small_run[channel] + 1 if small else 0
        large_run = self.large_run[channel] + 1 if large else 0
        lock_limit = max(1, settings.lock_count)
        loss_limit = max(1, settings.loss_count)
        floor_low = peak_max < 16 * settings.floor
        if neighbor_above or floor_low or (not empty and large and large_run >= loss_limit):
            self.state[channel] = STATE_ACQUIRE
            self.small_run[channel] = 0
            self.large_run[channel] = 0
            self.lock_loss.append(channel)
            self.nco_writes.append((channel, self.output[channel], 1))
            self.epoch[channel] = (self.epoch[channel] + 1) & 0xF
            return "loss"
        if empty:
            # An estimate without pilot energy carries no error to act on
            return "empty"
        self.small_run[channel] = small_run
        self.large_run[channel] = large_run
        if self.state[channel] == STATE_TRACK and small and small_run >= lock_limit:
            self.state[channel] = STATE_LOCKED
            self.locks.append(channel)
        self.integral[channel] = (self.integral[channel] + (settings.ki * error) // 65536) & MASK32
        self.output[channel] = (self.integral[channel] + (settings.kp * error) // 65536) & MASK32
        self.nco_writes.append((channel, self.output[channel], 0))
        scaled = error * (1 << (4 + size))
        result = min(max(scaled, -(1 << 31)), (1 << 31) - 1)
        self.saturated += int(result != scaled)
        self.result_writes.append((channel, result & MASK32))
        return "update"
