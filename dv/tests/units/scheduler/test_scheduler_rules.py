"""Scheduler unit tests: credit backlog floor, CREDIT_ADD, reservation hand-over, aborts."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from scheduler_harness import (JOB, NUM_CHANNELS, NUM_RETENTION, TIME_MASK, TYPE_ACQUISITION,
                               Harness, edf_model, expiry, field, record_order, value)

CREDIT_LIMIT = 255


class CreditModel:
    """Python count of every channel's credits, compared with credit_count in every cycle."""

    def __init__(self, harness):
        self.harness = harness
        self.count = [0] * NUM_CHANNELS
        self.takes = [0] * NUM_CHANNELS
        self.overflows = []
        self.mismatches = []
        self.cycles = 0

    async def run(self):
        dut = self.harness.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen = value(dut.credit_count)
            for channel in range(NUM_CHANNELS):
                observed = (seen >> (8 * channel)) & 0xFF
                if observed != self.count[channel] and len(self.mismatches) < 20:
                    self.mismatches.append(
                        f"cycle {self.harness.cycle}: channel {channel} count {observed}, "
                        f"model {self.count[channel]}")
            self.cycles += 1
            if not value(dut.rst_n):
                self.count = [0] * NUM_CHANNELS
                continue

            # Requests of this cycle, applied at the next edge
            transfer = None
            if value(dut.s_axis_credit_tvalid) and value(dut.s_axis_credit_tready):
                transfer = (value(dut.s_axis_credit_tdest), value(dut.s_axis_credit_tdata))
            load = None
            if value(dut.credit_load_valid):
                load = (value(dut.credit_load_channel), value(dut.credit_load_value))
            add = None
            if value(dut.credit_add_valid):
                amount = value(dut.credit_add_value)
                if amount >= 256:
                    amount -= 512
                add = (value(dut.credit_add_channel), amount)
            take = None
            if value(dut.u_scheduler.commit_record):
                take = value(dut.u_scheduler.commit_channel)
                self.takes[take] += 1

            for channel in range(NUM_CHANNELS):
                returned = transfer[1] if transfer and transfer[0] == channel else 0
                if load and load[0] == channel:
                    total = load[1] + returned
                else:
                    total = self.count[channel] + returned
                    if add and add[0] == channel:
                        total += add[1]
                    if take == channel:
                        total -= 1
                if returned and total > CREDIT_LIMIT:
                    self.overflows.append(channel)
                self.count[channel] = min(max(total, 0), CREDIT_LIMIT)

    def check(self, harness):
        assert self.cycles > 0, "credit model never ran"
        assert not self.mismatches, "; ".join(self.mismatches)
        assert harness.overflows == self.overflows, (
            f"CREDIT_OVERFLOW events {harness.overflows}, model {self.overflows}")
        fed = [0] * NUM_CHANNELS
        for channel, _ in record_order(harness.jobs):
            fed[channel] += 1
        in_flight = [0] * NUM_CHANNELS
        if harness.current is not None and field(harness.current["job"], JOB, "kind") == 0:
            in_flight[field(harness.current["job"], JOB, "channel")] = 1
        started = [fed[channel] + in_flight[channel] for channel in range(NUM_CHANNELS)]
        assert self.takes == started, f"credits taken {self.takes}, records started {started}"


async def start_with_credit_model(dut):
    harness = Harness(dut)
    await harness.start()
    model = CreditModel(harness)
    cocotb.start_soon(model.run())
    await harness.cycles(2)
    return harness, model


async def calibrate(harness, channel):
    """Cycles from a descriptor to its dispatch decision with the FFT idle."""
    await harness.load_credit(channel, 1)
    await harness.cycles(2000)
    label = harness.cycle + 4
    await harness.post_at(label, channel, harness.now() + 3000)
    await harness.cycles(40)
    mine = [cycle for cycle, committed in harness.commits if committed == channel and cycle > label]
    assert len(mine) == 1, f"calibration record started {len(mine)} times"
    await harness.cycles(2000)
    return mine[0] - label


async def wait_record(harness, channel, symbol, limit=20000):
    for _ in range(limit):
        for job in harness.jobs:
            word = job["job"]
            if (field(word, JOB, "kind") == 0 and field(word, JOB, "channel") == channel
                    and field(word, JOB, "symbol") == symbol):
                return job
        await RisingEdge(harness.dut.clk)
    raise AssertionError(f"record {symbol} of channel {channel} never fed")


async def wait_analysis(harness, buffer, count, limit=20000):
    """The count-th analysis pass of a buffer, once fed."""
    for _ in range(limit):
        passes = [job for job in harness.jobs if field(job["job"], JOB, "kind") == 1
                  and field(job["job"], JOB, "buffer") == buffer]
        if len(passes) >= count:
            return passes[count - 1]
        await RisingEdge(harness.dut.clk)
    raise AssertionError(f"analysis pass {count} of buffer {buffer} never fed")


async def free_buffer(harness, copy, passes_before=0):
    """Runs a copied pilot's Q = 1 pass and releases its buffer; returns the release cycle."""
    buffer = field(copy["job"], JOB, "buffer")
    await harness.result(copy["job"])
    analysis = await wait_analysis(harness, buffer, passes_before + 1)
    await harness.result(analysis["job"])
    await harness.cycles(3)
    label = harness.cycle + 2
    await harness.drive_at(label, buffer_release_valid=1, buffer_release_buffer=buffer)
    await harness.cycles(3)
    assert buffer not in harness.owned(), f"buffer {buffer} still owned after its release"
    return label


def copy_of(job):
    word = job["job"]
    return field(word, JOB, "copy"), field(word, JOB, "buffer")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_floor_backlog_only(dut):
    """A conforming channel whose start marks come early keeps its own deadlines, while a channel
    whose credits come back after a stall has its backlog spaced from the floor."""
    harness = Harness(dut)
    await harness.start()
    early, steady, stalled, blocker = 1, 2, 3, 15
    for channel in (early, steady, blocker):
        await harness.load_credit(channel, 50)

    # A 2,048-point job holds the FFT while everything else queues
    await harness.post(blocker, harness.now() + 100, size=3)
    while harness.current is None:
        await RisingEdge(dut.clk)
    base = harness.now()
    queues = {}

    def queue(channel, deadline, period, symbol, backlog):
        queues.setdefault(channel, []).append((deadline & TIME_MASK, period, symbol, backlog))

    # Backlog of the stalled channel, deadlines long past
    stalled_period = 600
    for index in range(3):
        deadline = base - 6000 + stalled_period * index
        symbol = await harness.post(stalled, deadline, period=stalled_period)
        queue(stalled, deadline, stalled_period, symbol, True)

    # Measured period 1,000 cycles, start marks 100 cycles early
    for index in range(4):
        deadline = base + 500 + 900 * index
        symbol = await harness.post(early, deadline, period=1000)
        queue(early, deadline, 1000, symbol, False)

    for offset in (1450, 2450, 3450, 4000, 4600):
        symbol = await harness.post(steady, base + offset, period=300)
        queue(steady, base + offset, 300, symbol, False)

    # Credits come back for the stall
    await harness.send_credit(stalled, 3)
    resumed = harness.now()
    floors = {stalled: (resumed + expiry(stalled_period)) & TIME_MASK}
    expected = [(blocker, 0)] + edf_model(queues, floors)

    await harness.wait_jobs(len(expected))
    await harness.cycles(20)
    seen = record_order(harness.jobs)
    dut._log.info("record order %s", seen)
    assert seen == expected, f"order {seen}, expected {expected}"
    assert harness.credit(stalled) == 0


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def test_credit_add_same_cycle(dut):
    """CREDIT_ADD, a credit transfer and the start of a record of one channel in one cycle all
    take effect, limited to 0..255, and only a transfer into a saturated sum counts overflow."""
    harness, model = await start_with_credit_model(dut)
    channel = 4
    latency = await calibrate(harness, channel)
    dut._log.info("dispatch decision %d cycles after the descriptor", latency)
    assert latency >= 3

    # Start count, amount added, credits returned, count after, overflow counted
    cases = [
        (5, 3, 2, 9, False),
        (250, -10, 10, 249, False),
        (200, 100, 10, 255, True),
        (1, -5, 0, 0, False),
        (3, -256, 255, 1, False),
    ]
    for start, amount, returned, expected, overflow in cases:
        await harness.load_credit(channel, start)
        await harness.cycles(5)
        before = len(harness.overflows)
        label = harness.cycle + 3
        await harness.post_at(label, channel, harness.now() + 3000)
        signals = {"credit_add_valid": 1, "credit_add_channel": channel,
                   "credit_add_value": amount & 0x1FF}
        if returned:
            signals.update(s_axis_credit_tvalid=1, s_axis_credit_tdest=channel,
                           s_axis_credit_tdata=returned)
        await harness.drive_at(label + latency, **signals)
        await harness.cycles(3)
        assert (label + latency, channel) in harness.commits, (
            f"case {start}{amount:+d}+{returned}: the record did not start in the add's cycle")
        assert harness.credit(channel) == expected, (
            f"case {start}{amount:+d}+{returned}-1: count {harness.credit(channel)}, "
            f"expected {expected}")
        assert (len(harness.overflows) > before) == overflow
        await harness.cycles(1500)

    # An add and a transfer without a start
    await harness.load_credit(channel, 7)
    await harness.pulse(credit_add_valid=1, credit_add_channel=channel, credit_add_value=0x1FD,
                        s_axis_credit_tvalid=1, s_axis_credit_tdest=channel,
                        s_axis_credit_tdata=4)
    await harness.cycles(2)
    assert harness.credit(channel) == 8

    # An add to another channel beside a transfer and a start of this one
    other = 6
    await harness.load_credit(other, 10)
    await harness.load_credit(channel, 5)
    await harness.cycles(5)
    label = harness.cycle + 3
    await harness.post_at(label, channel, harness.now() + 3000)
    await harness.drive_at(label + latency, credit_add_valid=1, credit_add_channel=other,
                           credit_add_value=7, s_axis_credit_tvalid=1,
                           s_axis_credit_tdest=channel, s_axis_credit_tdata=2)
    await harness.cycles(3)
    assert (label + latency, channel) in harness.commits
    assert harness.credit(channel) == 6 and harness.credit(other) == 17
    await harness.cycles(1500)
    model.check(harness)


class Equalizer:
    """Equalizer with a fixed number of record slots for one channel.

    A fed record takes a slot, which frees after a processing delay and sends its credit back.
    It reports its free slots and the credits it has returned since the block's last reset."""

    def __init__(self, harness, channel, slots, seed):
        self.harness = harness
        self.channel = channel
        self.slots = slots
        self.rng = random.Random(seed)
        self.occupied = []
        self.returned = 0
        self.seen = 0
        self.hold = False

    def free(self):
        return self.slots - len(self.occupied)

    def reset(self):
        self.returned = 0

    async def run(self):
        dut = self.harness.dut
        while True:
            await RisingEdge(dut.clk)
            records = [job for job in self.harness.jobs
                       if field(job["job"], JOB, "kind") == 0
                       and field(job["job"], JOB, "channel") == self.channel]
            for _ in records[self.seen:]:
                assert len(self.occupied) < self.slots, "record sent without a free slot"
                self.occupied.append(self.harness.cycle + self.rng.randrange(1500, 3000))
            self.seen = len(records)
            due = [slot for slot in self.occupied if slot <= self.harness.cycle]
            if due and not self.hold:
                self.occupied.remove(due[0])
                dut.s_axis_credit_tvalid.value = 1
                dut.s_axis_credit_tdest.value = self.channel
                dut.s_axis_credit_tdata.value = 1
                self.returned += 1
            else:
                dut.s_axis_credit_tvalid.value = 0


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_credit_add_between_read_and_write(dut):
    """After a reset of the block alone, the host reads the equalizer's free slots and returned
    credits, and writes their difference to CREDIT_ADD later. Credits returned in between count
    once, and the count matches the free slots from then on."""
    harness, model = await start_with_credit_model(dut)
    channel, slots = 5, 8
    equalizer = Equalizer(harness, channel, slots, seed=17)
    cocotb.start_soon(equalizer.run())
    await harness.load_credit(channel, slots)

    # Six records occupy slots, then the block alone is reset with nothing in flight. The
    # equalizer holds its returns over the reset, as tready is low then.
    for _ in range(6):
        await harness.post(channel, harness.now() + 2000)
        await harness.cycles(20)
    await harness.wait_jobs(6)
    while harness.release_backlog:
        await RisingEdge(dut.clk)
    await harness.cycles(10)
    harness.result_queue.clear()
    equalizer.hold = True
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await harness.cycles(3)
    dut.rst_n.value = 1
    equalizer.reset()
    harness.symbols = [0] * NUM_CHANNELS
    await RisingEdge(dut.clk)
    equalizer.hold = False

    # Read of the pair, then more credits come back before the write
    while equalizer.returned < 2:
        await RisingEdge(dut.clk)
    await harness.cycles(1)
    free_read, returned_read = equalizer.free(), equalizer.returned
    while equalizer.returned < returned_read + 2:
        await RisingEdge(dut.clk)
    await harness.cycles(1)
    assert equalizer.occupied, "every slot freed before the write, the race is not exercised"
    amount = free_read - returned_read
    dut._log.info("read free %d returned %d, write %+d after %d more returns", free_read,
                  returned_read, amount, equalizer.returned - returned_read)
    await harness.pulse(credit_add_valid=1, credit_add_channel=channel,
                        credit_add_value=amount & 0x1FF)
    await harness.cycles(2)
    assert harness.credit(channel) == equalizer.free(), (
        f"count {harness.credit(channel)} after CREDIT_ADD, equalizer has {equalizer.free()} "
        f"free slots")

    # Traffic afterwards never oversubscribes the equalizer and ends with every slot free
    fed_before = len(record_order(harness.jobs))
    symbols = []
    for _ in range(12):
        symbols.append(await harness.post(channel, harness.now() + 2000))
        await harness.cycles(150)
    for _ in range(40000):
        if len(record_order(harness.jobs)) >= fed_before + len(symbols) and not equalizer.occupied:
            break
        await RisingEdge(dut.clk)
    await harness.cycles(10)
    after = [symbol for fed_channel, symbol in record_order(harness.jobs)[fed_before:]
             if fed_channel == channel]
    assert after == symbols, f"records after the reset {after}, posted {symbols}"
    assert harness.credit(channel) == slots
    model.check(harness)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_zero_load_at_dispatch(dut):
    """A CREDIT load of zero in the cycle of a dispatch decision and one cycle before it: the
    record starts once or waits for a credit, and no record is lost or sent twice."""
    harness, model = await start_with_credit_model(dut)
    channel = 7
    latency = await calibrate(harness, channel)
    posted = [0]

    # Load of zero in the decision cycle: the start goes ahead and takes nothing from the load
    await harness.load_credit(channel, 3)
    await harness.cycles(5)
    label = harness.cycle + 3
    posted.append(await harness.post_at(label, channel, harness.now() + 3000))
    await harness.drive_at(label + latency, credit_load_valid=1, credit_load_channel=channel,
                           credit_load_value=0)
    await harness.cycles(3)
    assert (label + latency, channel) in harness.commits
    assert harness.credit(channel) == 0
    await harness.cycles(1500)

    # The same with a transfer in that cycle
    await harness.load_credit(channel, 3)
    await harness.cycles(5)
    label = harness.cycle + 3
    posted.append(await harness.post_at(label, channel, harness.now() + 3000))
    await harness.drive_at(label + latency, credit_load_valid=1, credit_load_channel=channel,
                           credit_load_value=0, s_axis_credit_tvalid=1,
                           s_axis_credit_tdest=channel, s_axis_credit_tdata=2)
    await harness.cycles(3)
    assert (label + latency, channel) in harness.commits
    assert harness.credit(channel) == 2
    await harness.cycles(1500)

    # Load of zero one cycle ahead: the decision finds no credit and the record waits
    await harness.load_credit(channel, 3)
    await harness.cycles(5)
    label = harness.cycle + 3
    posted.append(await harness.post_at(label, channel, harness.now() + 3000))
    await harness.drive_at(label + latency - 1, credit_load_valid=1,
                           credit_load_channel=channel, credit_load_value=0)
    await harness.cycles(600)
    assert not [cycle for cycle, committed in harness.commits
                if committed == channel and cycle >= label], "record started without a credit"
    assert harness.credit(channel) == 0
    await harness.send_credit(channel, 1)
    await harness.cycles(600)
    assert harness.credit(channel) == 0

    fed = [symbol for fed_channel, symbol in record_order(harness.jobs) if fed_channel == channel]
    assert fed == posted, f"records fed {fed}, posted {posted}"
    model.check(harness)


async def hold_four_buffers(harness, credits):
    """Channels 0 to 3 take the four buffers with pilots whose copies never complete."""
    dut = harness.dut
    harness.auto_results = False
    dut.estimator_busy.value = 0
    for channel, count in credits.items():
        await harness.load_credit(channel, count)
    now = harness.now()
    for channel in range(NUM_RETENTION):
        await harness.post(channel, now + 300 + 50 * channel, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(NUM_RETENTION)
    copies = {}
    for job in harness.jobs[:NUM_RETENTION]:
        copied, buffer = copy_of(job)
        assert copied
        copies[buffer] = job
    assert harness.owned() == {0: 0, 1: 1, 2: 2, 3: 3}
    return copies


async def skip_pilot(harness, channel, period):
    symbol = await harness.post(channel, harness.now() + 200, kind=TYPE_ACQUISITION,
                                period=period)
    job = await wait_record(harness, channel, symbol)
    await harness.cycles(3)
    assert copy_of(job)[0] == 0, f"pilot of channel {channel} got a buffer"
    assert harness.skipped[-1] == channel
    return symbol


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def test_reservation_handover(dut):
    """Channel A holds the reservation and withholds credits. Channel B gets the buffer at its
    next pilot, A is served once its credits return, and a commit applied to the holder also
    passes the reservation on."""
    harness = Harness(dut)
    await harness.start()
    holder, waiting, late = 4, 5, 6
    dut.channel_acquiring.value = 0x7F
    dut.reserve_timeout.value = 100
    copies = await hold_four_buffers(harness, {0: 5, 1: 5, 2: 5, 3: 5, holder: 1, waiting: 10,
                                               late: 10})

    # A, then B, find no buffer and queue by age
    await skip_pilot(harness, holder, 1000)
    pilot_period = 1500
    await skip_pilot(harness, waiting, pilot_period)
    assert harness.credit(holder) == 0

    # Buffer 0 comes free and is reserved for A, so B is still skipped
    await free_buffer(harness, copies[0])
    await skip_pilot(harness, waiting, pilot_period)

    # A's next pilot waits without a credit, and B gets the buffer at its next pilot
    handover = harness.cycle
    held = await harness.post(holder, harness.now() + 200, kind=TYPE_ACQUISITION, period=1000)
    granted = None
    for _ in range(2):
        await harness.cycles(300)
        symbol = await harness.post(waiting, harness.now() + 200, kind=TYPE_ACQUISITION,
                                    period=pilot_period)
        job = await wait_record(harness, waiting, symbol)
        if copy_of(job) == (1, 0):
            granted = job
            break
        await harness.cycles(pilot_period - 300)
    assert granted is not None, "B did not get the buffer within two of its pilot periods"
    dut._log.info("B took buffer 0 %d cycles after A's pilot began to wait",
                  granted["start"] - handover)
    assert harness.owned()[0] == waiting
    assert not [job for job in harness.jobs if field(job["job"], JOB, "channel") == holder
                and field(job["job"], JOB, "symbol") == held]

    # A's credits return, its pilot goes out and, with no buffer free, it queues again
    skips = len(harness.skipped)
    await harness.send_credit(holder, 2)
    job = await wait_record(harness, holder, held)
    await harness.cycles(3)
    assert copy_of(job)[0] == 0
    assert harness.skipped[skips:] == [holder]

    # C queues behind A, then buffer 1 is reserved for A, which has a commit applied
    await skip_pilot(harness, late, 1000)
    await free_buffer(harness, copies[1])
    await harness.pulse(apply_valid=1, apply_channel=holder)
    await harness.cycles(5)
    symbol = await harness.post(late, harness.now() + 200, kind=TYPE_ACQUISITION, period=1000)
    job = await wait_record(harness, late, symbol)
    assert copy_of(job) == (1, 1), "the reservation stayed with a channel that had a commit applied"
    await harness.cycles(3)
    assert harness.owned()[1] == late


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def test_reservation_timeout(dut):
    """A holder that never sends its pilot keeps the buffer for RESERVE_TIMEOUT of its own
    symbol periods. With RESERVE_TIMEOUT = 0 no reservation holds a buffer."""
    harness = Harness(dut)
    await harness.start()
    holder, waiting, fresh = 4, 5, 6
    holder_period, pilot_spacing, timeout = 1500, 200, 3
    dut.channel_acquiring.value = 0x7F
    dut.reserve_timeout.value = timeout
    copies = await hold_four_buffers(harness, {0: 5, 1: 5, 2: 5, 3: 5, holder: 10,
                                               waiting: 60, fresh: 10})
    await skip_pilot(harness, holder, holder_period)
    await skip_pilot(harness, waiting, pilot_spacing)

    # B sends a pilot every 200 cycles from the release on
    released = await free_buffer(harness, copies[0])
    symbols = []
    for index in range(32):
        symbols.append(await harness.post_at(released + 100 + pilot_spacing * index, waiting,
                                             harness.now() + 150, kind=TYPE_ACQUISITION,
                                             period=pilot_spacing))
    await wait_record(harness, waiting, symbols[-1])
    pilots = [job for job in harness.jobs if field(job["job"], JOB, "channel") == waiting
              and field(job["job"], JOB, "symbol") in symbols]
    granted = [job for job in pilots if copy_of(job)[0]]
    assert len(pilots) == len(symbols) and granted, "B never got the buffer"
    granted = granted[0]
    assert copy_of(granted) == (1, 0)
    elapsed = granted["start"] - released
    dut._log.info("reservation of buffer 0 ended, B fed %d cycles after the release", elapsed)
    assert timeout * holder_period <= elapsed <= timeout * holder_period + pilot_spacing + 60, (
        f"B got the buffer {elapsed} cycles after the release, expected after "
        f"{timeout} periods of {holder_period} cycles")

    # A is queued again, then RESERVE_TIMEOUT = 0 lets its reservation go at once
    await skip_pilot(harness, holder, holder_period)
    dut.reserve_timeout.value = 0
    await free_buffer(harness, copies[1])
    await harness.cycles(10)
    symbol = await harness.post(fresh, harness.now() + 200, kind=TYPE_ACQUISITION)
    job = await wait_record(harness, fresh, symbol)
    assert copy_of(job) == (1, 1)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_retention_aborted(dut):
    """retention_aborted is set in the cycle an owner's abort is detected, held while the buffer
    stays owned, and clear for every buffer that is free or owned by a live attempt."""
    harness = Harness(dut)
    await harness.start()
    harness.auto_results = False
    dut.channel_acquiring.value = 0x3
    dut.estimator_busy.value = 0
    trace = {}
    harness.trace = trace
    for channel in (0, 1):
        await harness.load_credit(channel, 5)
        await harness.post(channel, harness.now() + 300, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(2)
    copies = {copy_of(job)[1]: job for job in harness.jobs}
    assert harness.owned() == {0: 0, 1: 1}
    await harness.cycles(3)
    assert value(dut.retention_aborted) == 0

    # A commit applied to channel 0 while its copy is in flight and the estimator holds it
    dut.estimator_busy.value = 0b01
    applied = harness.cycle + 2
    await harness.drive_at(applied, apply_valid=1, apply_channel=0)
    await harness.result(copies[0]["job"])
    await harness.cycles(20)
    assert harness.owned().get(0) == 0
    dut.estimator_busy.value = 0
    await harness.cycles(3)
    assert 0 not in harness.owned()
    freed = min(label for label in trace if label > applied and not trace[label][1] & 1)

    # Channel 1 disabled for five cycles while its copy is in flight
    disabled = harness.cycle + 2
    await harness.until(disabled)
    dut.channel_enable.value = 0xFFFF & ~0b10
    await harness.cycles(5)
    dut.channel_enable.value = 0xFFFF
    await harness.cycles(5)
    assert harness.owned().get(1) == 1
    await harness.result(copies[1]["job"])
    await harness.cycles(5)
    assert 1 not in harness.owned()
    released = min(label for label in trace if label > disabled and not trace[label][1] & 2)

    # A new attempt on buffer 0 starts clean
    await harness.post(0, harness.now() + 300, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(3)
    await harness.cycles(3)
    assert harness.owned() == {0: 0}
    settled = harness.cycle

    checked = 0
    for label in sorted(trace):
        if label < applied - 50 or label > settled:
            continue
        aborted, owned = trace[label]
        expected = 0
        if applied <= label < freed:
            expected |= 0b01
        if disabled <= label < released:
            expected |= 0b10
        assert aborted == expected, (
            f"cycle {label}: retention_aborted {aborted:04b}, expected {expected:04b} "
            f"(owned {owned:04b})")
        checked += 1
    assert checked > 100
