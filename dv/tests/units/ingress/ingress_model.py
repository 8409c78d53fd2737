"""Cycle-level expectations for the ingress unit test.

Cycles are stream transfer cycles. A beat transferred in cycle t is policed
against the bucket as it stands in cycle t + 2, after two input registers. A
commit in cycle u (commit_valid at the port) passes one register, so an
immediate one governs beats from cycle u on and a pending one arms for start
marks from cycle u + 1 on.
"""

from collections import deque

GRANULE_WORDS = 128
HOLD_BOUND = 36864
LATENCY_EXTRA = 2458
TYPE_DATA, TYPE_ACQUISITION, TYPE_TRACKING, TYPE_RESERVED = range(4)

(
    DROP_DISABLED,
    DROP_IDLE,
    DROP_POLICED,
    DISCARD_POLICED,
    DISCARD_SHORT,
    DISCARD_RESERVED,
    DISCARD_OVERRUN,
    SYMBOL_ACCEPTED,
) = range(8)
EVENT_NAMES = [
    "DROP_DISABLED",
    "DROP_IDLE",
    "DROP_POLICED",
    "DISCARD_POLICED",
    "DISCARD_SHORT",
    "DISCARD_RESERVED",
    "DISCARD_OVERRUN",
    "SYMBOL_ACCEPTED",
]


def ceil_div(a, b):
    return -(-a // b)


def ring_granules(points, prefix, rate):
    extra = min(2 * (points + prefix) + ceil_div(rate * LATENCY_EXTRA, 65536), ceil_div(rate * HOLD_BOUND, 65536))
    return ceil_div(points + extra, 256)


def norm_shift(peak):
    if peak == 0:
        return 15
    return max(0, 15 - (peak.bit_length() - 1))


def to_signed16(value):
    return value - 65536 if value & 0x8000 else value


def beat_peak(data):
    return max(abs(to_signed16((data >> (16 * k)) & 0xFFFF)) for k in range(4))


class Config:
    def __init__(self, enable=True, mode=0, size=0, order=0, prefix=0, rate=16384, depth=4096):
        self.enable, self.mode, self.size, self.order = enable, mode, size, order
        self.prefix, self.rate, self.depth = prefix, rate, depth

    @property
    def points(self):
        return 256 << self.size

    @property
    def granules(self):
        return ring_granules(self.points, self.prefix, self.rate)

    def word(self):
        return (
            int(self.enable)
            | (self.mode << 1)
            | (self.size << 2)
            | (self.order << 4)
            | (self.prefix << 7)
            | (self.rate << 17)
            | (self.depth << 33)
        )


class Channel:
    def __init__(self, index):
        self.index = index
        self.config = Config(enable=False, rate=0, depth=0)
        self.pending = None
        self.pending_cycle = None
        self.generation = 0
        self.restart = True
        self.symbol = 0
        self.sample_count = 0
        self.tokens = 0
        self.token_cycle = 0
        self.state = "idle"
        self.frame = None
        self.active_slot = 0
        self.slots = [None, None]
        self.expected = deque()

    # Ring slots: dict with granules, held, outstanding, state
    def held(self):
        return self.slots[self.active_slot]["held"]


class IngressModel:
    def __init__(self, num_channels=16):
        self.channels = [Channel(c) for c in range(num_channels)]
        self.counts = [[0] * 8 for _ in range(num_channels)]
        self.writes = 0

    def count(self, channel, event):
        self.counts[channel][event] += 1

    # Commits, in the cycle of commit_valid
    def commit(self, c, config, cycle):
        ch = self.channels[c]
        active = ch.config
        new_ring = config.enable and (not active.enable or config.granules != active.granules)
        immediate = (not active.enable) or (not config.enable)
        if new_ring:
            spare = 1 - ch.active_slot
            assert ch.slots[spare] is None or ch.slots[spare]["state"] == "free"
            ch.slots[spare] = dict(granules=config.granules, held=0, outstanding=0, state="spare")
        if immediate:
            self._apply(ch, config, new_ring, cycle + 2)
        else:
            ch.pending = (config, new_ring)
            ch.pending_cycle = cycle
        return new_ring, immediate

    def _apply(self, ch, config, new_ring, stage_cycle):
        was = ch.config.enable
        ch.generation = (ch.generation + 1) & 3
        if not config.enable:
            ch.state = "idle"
            ch.frame = None
            for slot in ch.slots:
                if slot is not None and slot["state"] in ("active", "spare"):
                    slot["state"] = "draining"
                self._retire(slot)
            ch.pending = None
        else:
            if not was:
                ch.symbol = 0
                ch.restart = True
                ch.tokens = config.depth << 16
                ch.token_cycle = stage_cycle
                ch.state = "idle"
                ch.frame = None
            if new_ring:
                old = ch.slots[ch.active_slot]
                if old is not None and old["state"] == "active":
                    old["state"] = "draining"
                self._retire(old)
                ch.active_slot = 1 - ch.active_slot
                ch.slots[ch.active_slot]["state"] = "active"
        ch.config = config

    def release(self, c, slot):
        s = self.channels[c].slots[slot]
        points = s["points_queue"].popleft()
        s["held"] -= points // 256
        s["outstanding"] -= 1
        self._retire(s)

    @staticmethod
    def _retire(slot):
        if slot is not None and slot["state"] == "draining" and slot["held"] == 0 and slot["outstanding"] == 0:
            slot["state"] = "free"

    # Token bucket value in the framing stage cycle, in 1/65536 samples
    def _tokens_at(self, ch, stage):
        cfg = ch.config
        value = ch.tokens + cfg.rate * (stage - ch.token_cycle)
        return min(cfg.depth << 16, value)

    def beat(self, c, cycle, data, start, kind, queue_full):
        ch = self.channels[c]
        stage = cycle + 2
        if not ch.config.enable:
            self.count(c, DROP_DISABLED)
            return None
        start_count = ch.sample_count
        ch.sample_count = (ch.sample_count + 2) & 0xFFFFFFFF

        if start and ch.state in ("prefix", "useful"):
            self.count(c, DISCARD_SHORT)
            ch.state = "idle"
            ch.frame = None

        tokens = self._tokens_at(ch, stage)
        if (
            start
            and ch.pending is not None
            and ch.pending_cycle < cycle
            and kind in (TYPE_ACQUISITION, TYPE_TRACKING)
        ):
            config, new_ring = ch.pending
            ch.pending = None
            self._apply(ch, config, new_ring, stage)
            tokens = min(tokens, config.depth << 16)

        paid = tokens >= (2 << 16)
        ch.tokens = tokens - (2 << 16) if paid else tokens
        ch.token_cycle = stage
        cfg = ch.config

        if not paid:
            self.count(c, DROP_POLICED)
            if start:
                ch.state = "discard"
                self.count(c, DISCARD_RESERVED if kind == TYPE_RESERVED else DISCARD_POLICED)
            elif ch.state in ("prefix", "useful"):
                self.count(c, DISCARD_POLICED)
                ch.state = "discard"
            return None

        useful = False
        if start:
            if kind == TYPE_RESERVED:
                self.count(c, DISCARD_RESERVED)
                ch.state = "discard"
                return None
            ch.frame = dict(type=kind, start_cycle=cycle, start_count=start_count, words=[], peak=0)
            half = cfg.prefix // 2
            if half == 0:
                useful = True
            else:
                ch.state = "prefix"
                ch.frame["prefix_left"] = half - 1
                if half == 1:
                    ch.state = "useful"
        elif ch.state == "idle":
            self.count(c, DROP_IDLE)
        elif ch.state == "prefix":
            ch.frame["prefix_left"] -= 1
            if ch.frame["prefix_left"] == 0:
                ch.state = "useful"
        elif ch.state == "useful":
            useful = True

        if not useful:
            return None
        frame = ch.frame
        index = len(frame["words"])
        slot = ch.slots[ch.active_slot]
        if index % GRANULE_WORDS == 0:
            if slot["held"] + index // GRANULE_WORDS + 1 > slot["granules"]:
                self.count(c, DISCARD_OVERRUN)
                ch.state = "discard"
                return None
        frame["words"].append(data)
        self.writes += 1
        frame["peak"] = max(frame["peak"], beat_peak(data))
        ch.state = "useful"
        if len(frame["words"]) < cfg.points // 2:
            return None

        ch.state = "idle"
        if queue_full:
            self.count(c, DISCARD_OVERRUN)
            return None
        self.count(c, SYMBOL_ACCEPTED)
        period = min(cycle - frame["start_cycle"], (1 << 18) - 1)
        expected = dict(
            channel=c,
            type=frame["type"],
            size=cfg.size,
            order=cfg.order,
            generation=ch.generation,
            restart=int(ch.restart),
            slot=ch.active_slot,
            prefix=cfg.prefix,
            symbol=ch.symbol,
            start_count=frame["start_count"],
            period=period,
            deadline=(cycle + min(2 * period + LATENCY_EXTRA, HOLD_BOUND)) & 0xFFFFFF,
            shift=norm_shift(frame["peak"]),
            last_cycle=cycle,
            words=list(frame["words"]),
        )
        slot["held"] += cfg.points // 256
        slot["outstanding"] += 1
        slot.setdefault("points_queue", deque()).append(cfg.points)
        ch.symbol = (ch.symbol + 1) & 0xFFFF
        ch.restart = False
        ch.frame = None
        ch.expected.append(expected)
        return expected

    def drained(self, c, slot):
        s = self.channels[c].slots[slot]
        return s is not None and s["state"] == "draining" and s["held"] == 0 and s["outstanding"] == 0
