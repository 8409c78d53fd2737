"""Scheduler unit tests: EDF order, credits, reorder space, look-ahead, feeder, retention."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from scheduler_harness import (HOLD_BOUND, INPUT_MEMORY_LATENCY, JOB, LATENCY_EXTRA,
                               NUM_CHANNELS, TIME_MASK, TYPE_ACQUISITION, TYPE_DATA, Harness,
                               assert_back_to_back,
                               edf_model, field, record_order, value)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_edf_order(dut):
    """Queued records of channels with credits leave in deadline order, back to back."""
    harness = Harness(dut)
    await harness.start()
    rng = random.Random(11)
    for channel in range(NUM_CHANNELS):
        await harness.load_credit(channel, 50)

    # A long job occupies the FFT while the others queue
    await harness.post(15, harness.now() + 100, size=3)
    await harness.wait_jobs(0)
    while harness.current is None:
        await RisingEdge(dut.clk)
    base = harness.now()
    queues = {}
    for _ in range(3):
        for channel in range(8):
            deadline = base + rng.choice([2000, 3000, 3000, 5000]) + rng.randrange(0, 4000)
            period = rng.choice([300, 1200, 2500])
            size = rng.randrange(0, 2)
            symbol = await harness.post(channel, deadline, size=size, period=period)
            queues.setdefault(channel, []).append((deadline & TIME_MASK, period, symbol, False))
    expected = [(15, 0)] + edf_model(queues, {})
    await harness.wait_jobs(len(expected))
    await harness.cycles(20)
    assert record_order(harness.jobs) == expected
    assert_back_to_back(harness.jobs)
    dut._log.info("EDF order of %d records matches the model", len(expected))


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_credit_gating(dut):
    """Records wait for credits, a starved channel's head is floored, counts saturate."""
    harness = Harness(dut)
    await harness.start()
    now = harness.now()
    await harness.load_credit(1, 1)
    await harness.post(0, now + 500)
    await harness.post(1, now + 1000)
    await harness.post(1, now + 1100)
    await harness.cycles(600)
    assert record_order(harness.jobs) == [(1, 0)]
    assert harness.credit(1) == 0 and harness.credit(0) == 0

    await harness.send_credit(0, 2)
    await harness.cycles(300)
    assert record_order(harness.jobs) == [(1, 0), (0, 0)]
    assert harness.credit(0) == 1
    await harness.load_credit(1, 1)
    await harness.cycles(300)
    assert record_order(harness.jobs) == [(1, 0), (0, 0), (1, 1)]

    # A starved channel's expired head is placed at now + E once credit returns
    await harness.load_credit(2, 5)
    await harness.post(2, harness.now() + 100, size=3)
    while harness.current is None:
        await RisingEdge(dut.clk)
    now = harness.now()
    await harness.post(3, now - 2000, period=1000)
    await harness.send_credit(3, 1)
    await harness.post(2, now + 3000)
    await harness.wait_jobs(6)
    assert record_order(harness.jobs)[3:] == [(2, 0), (2, 1), (3, 0)]

    # Saturation and a host load meeting a transfer
    await harness.send_credit(4, 200)
    await harness.send_credit(4, 100)
    await harness.cycles(3)
    assert harness.credit(4) == 255
    assert harness.overflows == [4]
    await harness.pulse(credit_load_valid=1, credit_load_channel=5, credit_load_value=10,
                        s_axis_credit_tvalid=1, s_axis_credit_tdest=5, s_axis_credit_tdata=5)
    await harness.cycles(2)
    assert harness.credit(5) == 15


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_reorder_reservation(dut):
    """Dispatch stops once 4096 reorder words are reserved and resumes as words are read."""
    harness = Harness(dut)
    await harness.start()
    harness.auto_release = False
    for channel in range(4):
        await harness.load_credit(channel, 255)
    now = harness.now()
    for index in range(4):
        for channel in range(4):
            await harness.post(channel, now + 1000 + 10 * index, size=3)
    await harness.cycles(8000)
    assert len(harness.jobs) == 4
    bases = [field(job["job"], JOB, "reorder_base") for job in harness.jobs]
    assert bases == [0, 1024, 2048, 3072]
    harness.release_backlog = 1023
    await harness.cycles(3000)
    assert len(harness.jobs) == 4
    harness.release_backlog = 1
    await harness.cycles(1500)
    assert len(harness.jobs) == 5
    assert field(harness.jobs[4]["job"], JOB, "reorder_base") == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_lookahead(dut):
    """Back-to-back jobs of mixed sizes leave no gap, and an idle dispatch is quick."""
    harness = Harness(dut)
    await harness.start()
    rng = random.Random(5)
    for channel in range(NUM_CHANNELS):
        await harness.load_credit(channel, 255)
    await harness.cycles(5)
    posted_at = harness.cycle
    now = harness.now()
    await harness.post(0, now + 50)
    await harness.wait_jobs(1)
    latency = harness.jobs[0]["start"] - posted_at
    dut._log.info("idle dispatch latency: %d cycles from descriptor to first feed word", latency)
    # The feed follows the feeder's first read by the input memory's latency
    assert latency <= 11 + INPUT_MEMORY_LATENCY

    now = harness.now()
    count = 1
    for index in range(24):
        await harness.post(rng.randrange(NUM_CHANNELS), now + 200 + 10 * index,
                           size=rng.choice([0, 0, 1, 3]))
        count += 1
    await harness.wait_jobs(count, limit=60000)
    assert_back_to_back(harness.jobs[1:])
    busy = sum(job["end"] - job["start"] + 1 for job in harness.jobs[1:])
    span = harness.jobs[-1]["end"] - harness.jobs[1]["start"] + 1
    assert busy == span


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_wait_per_record(dut):
    """Two 256-point records of one channel with the earliest deadlines, the first posted just
    after a 2,048-point job started. Each waits for one job, and the bound holds for each."""
    harness = Harness(dut)
    await harness.start()
    waiting, later, latest, blocker = 0, 1, 2, 3
    for channel, count in ((waiting, 2), (later, 2), (latest, 1), (blocker, 2)):
        await harness.load_credit(channel, count)
    await harness.cycles(5)

    async def commit_of(channel, after):
        for _ in range(3000):
            mine = [cycle for cycle, committed in harness.commits
                    if committed == channel and cycle > after]
            if mine:
                return mine[0]
            await RisingEdge(dut.clk)
        raise AssertionError(f"no record of channel {channel} started after cycle {after}")

    # Commit of the record behind a 2,048-point job, counted from that job's commit
    posted = harness.cycle
    await harness.post(blocker, harness.now() + 100, size=3)
    blocker_commit = await commit_of(blocker, posted)
    await harness.post_at(blocker_commit + 2, later, harness.now() + 3000)
    spacing = await commit_of(later, blocker_commit) - blocker_commit
    await harness.wait_jobs(2)
    await harness.cycles(300)
    dut._log.info("next record starts %d cycles after a 2,048-point job from idle", spacing)

    # The second record arrives in the cycle the first starts, which keeps the channel's head
    # valid without the queue's refill gap, as when a symbol completes one period later
    count = len(harness.jobs)
    posted = harness.cycle
    now = harness.now()
    await harness.post(blocker, now + 100, size=3)
    await harness.post(later, now + 8000, size=1)
    await harness.post(latest, now + 9000, size=2)
    blocker_commit = await commit_of(blocker, posted)
    first_label = blocker_commit + 2
    deadline = harness.now() + 4000
    await harness.post_at(first_label, waiting, deadline)
    second_label = blocker_commit + spacing
    await harness.post_at(second_label, waiting, deadline + 1026)
    await harness.wait_jobs(count + 5)
    await harness.cycles(20)

    fed = harness.jobs[count:]
    assert record_order(fed) == [(blocker, 1), (waiting, 0), (waiting, 1), (later, 1),
                                 (latest, 0)]
    first_commit = await commit_of(waiting, posted)
    assert first_commit == second_label, (
        f"first record started in cycle {first_commit}, the second was posted in "
        f"{second_label}")
    assert first_commit - first_label >= 1000, (
        f"first record waited only {first_commit - first_label} cycles")
    second_commit = await commit_of(waiting, first_commit)
    assert second_commit - first_commit == 128
    assert_back_to_back(fed)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_feeder_granules(dut):
    """The feeder follows the granule chain for both halves and releases the ring."""
    harness = Harness(dut)
    await harness.start()
    ring = [5, 2, 9, 7]
    for position, granule in enumerate(ring):
        await harness.pulse(chain_write_valid=1, chain_write_granule=granule,
                            chain_write_next=ring[(position + 1) % len(ring)])
    contents = {}
    for granule in ring:
        for offset in range(128):
            address = granule * 128 + offset
            contents[address] = (address * 0x9E3779B97F4A7C15) & ((1 << 64) - 1)
            await harness.pulse(memory_write_valid=1, memory_write_address=address,
                                memory_write_data=contents[address])

    def walk(start, count):
        addresses = []
        address = start
        for _ in range(count):
            addresses.append(address)
            if address % 128 == 127:
                address = ring[(ring.index(address // 128) + 1) % len(ring)] * 128
            else:
                address += 1
        return addresses

    await harness.load_credit(3, 4)
    cases = [(5 * 128 + 100, 1), (9 * 128 + 127, 0), (7 * 128 + 0, 2)]
    for first, size in cases:
        half = 128 << size
        symbol_words = walk(first, half)
        middle = symbol_words[half // 2]
        harness.memory_reads.clear()
        await harness.post(3, harness.now() + 100, size=size, first=first, middle=middle,
                           slot=1)
        await harness.wait_jobs(len(harness.releases) + 1)
        await harness.cycles(4)
        job = harness.jobs[-1]
        expected_order = []
        for step in range(half):
            expected_order.append(step // 2 if step % 2 == 0 else step // 2 + half // 2)
        assert job["index"] == expected_order
        expected_reads = [symbol_words[index] for index in expected_order]
        assert harness.memory_reads == expected_reads
        assert job["data"] == [contents[address] for address in expected_reads]
        assert harness.releases[-1] == (3, 1, ((first % 128) + half) // 128)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_retention(dut):
    """Grant, skip, analysis feed, reservation by age, abort and release of buffers."""
    harness = Harness(dut)
    await harness.start()
    harness.auto_results = False
    dut.channel_acquiring.value = 0x3F
    dut.estimator_busy.value = 0
    for channel in range(7):
        await harness.load_credit(channel, 20)

    # Five acquisition pilots: four grants in dispatch order, one skip
    now = harness.now()
    for channel in range(5):
        await harness.post(channel, now + 200 + 100 * channel, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(5)
    await harness.cycles(5)
    copies = [(field(job["job"], JOB, "channel"), field(job["job"], JOB, "copy"),
               field(job["job"], JOB, "buffer")) for job in harness.jobs]
    assert copies[:4] == [(0, 1, 0), (1, 1, 1), (2, 1, 2), (3, 1, 3)]
    assert copies[4][:2] == (4, 0)
    assert harness.skipped == [4]
    assert harness.owned() == {0: 0, 1: 1, 2: 2, 3: 3}

    # Retention contents for the analysis feed of buffer 1
    samples = {}
    for address in range(128):
        word = (address * 0x123456789ABCDEF + 99) & ((1 << 72) - 1)
        samples[address] = word
        await harness.pulse(retention_write_valid=1, retention_write_address=2048 + address,
                            retention_write_data=word)

    # Copy of buffer 1 completes: an even analysis pass follows
    harness.retention_reads.clear()
    await harness.result(harness.jobs[1]["job"])
    await harness.wait_jobs(6)
    job = harness.jobs[5]
    assert field(job["job"], JOB, "kind") == 1
    assert field(job["job"], JOB, "buffer") == 1 and field(job["job"], JOB, "pass") == 0
    assert field(job["job"], JOB, "channel") == 1
    assert field(job["job"], JOB, "symbol") == field(harness.jobs[1]["job"], JOB, "symbol")
    order = [step // 2 if step % 2 == 0 else step // 2 + 64 for step in range(128)]
    assert harness.retention_reads == [(1, address) for address in order]
    expected = [samples[address] & ((1 << 72) - 1) for address in order]
    assert job["data"] == expected

    # Analysis end reports done, odd pass request runs a second pass
    await harness.result(job["job"])
    await harness.cycles(3)
    assert harness.done_events == [(1, 0, 1)]
    await harness.pulse(odd_request_valid=1, odd_request_buffer=1)
    await harness.wait_jobs(7)
    assert field(harness.jobs[6]["job"], JOB, "pass") == 1
    await harness.result(harness.jobs[6]["job"])
    await harness.cycles(3)
    assert harness.done_events[-1] == (1, 1, 1)

    # Release of buffer 1 reserves it for skipped channel 4, so channel 5 is skipped
    await harness.pulse(buffer_release_valid=1, buffer_release_buffer=1)
    await harness.cycles(3)
    assert 1 not in harness.owned()
    await harness.post(5, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(8)
    assert field(harness.jobs[7]["job"], JOB, "copy") == 0
    assert harness.skipped == [4, 5]
    await harness.post(4, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(9)
    assert field(harness.jobs[8]["job"], JOB, "copy") == 1
    assert field(harness.jobs[8]["job"], JOB, "buffer") == 1
    assert harness.owned()[1] == 4

    # Abort of channel 0 while the estimator still reads buffer 0
    await harness.result(harness.jobs[0]["job"])
    await harness.wait_jobs(10)
    analysis = harness.jobs[9]["job"]
    assert field(analysis, JOB, "buffer") == 0
    dut.estimator_busy.value = 1
    await harness.pulse(apply_valid=1, apply_channel=0)
    await harness.cycles(3)
    assert harness.aborted == [0]
    await harness.result(analysis)
    await harness.cycles(20)
    assert harness.owned().get(0) == 0, "aborted buffer freed while the estimator reads it"
    assert len(harness.done_events) == 2
    dut.estimator_busy.value = 0
    await harness.cycles(3)
    assert 0 not in harness.owned()

    # Buffer 0 went to queued channel 5, whose reservation ends when it leaves acquisition
    dut.channel_acquiring.value = 0x1F
    await harness.cycles(3)
    await harness.post(0, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(11)
    granted = harness.jobs[10]["job"]
    assert field(granted, JOB, "copy") == 1 and field(granted, JOB, "buffer") == 0
    assert harness.owned() == {0: 0, 1: 4, 2: 2, 3: 3}

    # A reservation for queued channel 6 times out and the buffer is free again
    dut.channel_acquiring.value = 0x5F
    await harness.post(6, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(12)
    assert harness.skipped == [4, 5, 6]
    await harness.result(harness.jobs[2]["job"])
    await harness.wait_jobs(13)
    await harness.result(harness.jobs[12]["job"])
    await harness.cycles(3)
    await harness.pulse(buffer_release_valid=1, buffer_release_buffer=2)
    dut.channel_acquiring.value = 0x7F
    await harness.cycles(3)
    await harness.post(5, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(14)
    assert field(harness.jobs[13]["job"], JOB, "copy") == 0, "reserved buffer given away"
    assert harness.skipped == [4, 5, 6, 5]
    dut.reserve_timeout.value = 1
    await harness.cycles(2100)
    await harness.post(5, harness.now() + 100, kind=TYPE_ACQUISITION)
    await harness.wait_jobs(15)
    granted = harness.jobs[14]["job"]
    assert field(granted, JOB, "copy") == 1 and field(granted, JOB, "buffer") == 2


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_random_traffic(dut):
    """Random records, credits, acquisitions and readout stalls: every record fed once, in order."""
    harness = Harness(dut)
    await harness.start()
    rng = random.Random(2024)
    harness.result_latency = 150
    dut.channel_acquiring.value = 0x0F0F
    posted = {channel: [] for channel in range(NUM_CHANNELS)}
    handled_done = 0

    async def estimator():
        nonlocal handled_done
        while True:
            await RisingEdge(dut.clk)
            if handled_done < len(harness.done_events):
                buffer, pass_kind, _ = harness.done_events[handled_done]
                handled_done += 1
                await harness.cycles(rng.randrange(5, 60))
                if pass_kind == 0 and rng.random() < 0.3:
                    await harness.pulse(odd_request_valid=1, odd_request_buffer=buffer)
                else:
                    await harness.pulse(buffer_release_valid=1, buffer_release_buffer=buffer)

    cocotb.start_soon(estimator())
    for channel in range(NUM_CHANNELS):
        await harness.load_credit(channel, rng.randrange(0, 4))

    for _ in range(300):
        await harness.cycles(rng.randrange(30, 500))
        action = rng.random()
        if action < 0.75:
            channel = rng.randrange(NUM_CHANNELS)
            if (value(dut.queue_full) >> channel) & 1:
                continue
            kind = TYPE_ACQUISITION if rng.random() < 0.2 else TYPE_DATA
            size = rng.choice([0, 0, 0, 0, 1, 1, 3])
            period = rng.randrange(128, 3000)
            deadline = harness.now() + min(2 * period + LATENCY_EXTRA, HOLD_BOUND)
            symbol = await harness.post(channel, deadline, size=size, period=period, kind=kind)
            posted[channel].append(symbol)
        elif action < 0.95:
            await harness.send_credit(rng.randrange(NUM_CHANNELS), rng.randrange(1, 8))
        else:
            await harness.load_credit(rng.randrange(NUM_CHANNELS), rng.randrange(0, 3))

    for channel in range(NUM_CHANNELS):
        await harness.load_credit(channel, 255)
    total = sum(len(symbols) for symbols in posted.values())
    for _ in range(200000):
        if harness.records_fed >= total:
            break
        await RisingEdge(dut.clk)
    await harness.cycles(2000)
    fed = {channel: [] for channel in range(NUM_CHANNELS)}
    for channel, symbol in record_order(harness.jobs):
        fed[channel].append(symbol)
    assert fed == posted
    utilization = harness.busy_cycles / max(harness.ready_cycles, 1)
    analyses = sum(field(job["job"], JOB, "kind") for job in harness.jobs)
    copies = sum(field(job["job"], JOB, "copy") for job in harness.jobs)
    dut._log.info("%d records, %d copies, %d analysis passes, %d skips, busy/ready %.4f", total,
                  copies, analyses, len(harness.skipped), utilization)
    assert analyses > 0
    assert utilization >= 0.95


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_reset_midtraffic(dut):
    """A reset in the middle of a job stops the feed and leaves no state behind."""
    harness = Harness(dut)
    await harness.start()
    for channel in range(4):
        await harness.load_credit(channel, 5)
    now = harness.now()
    for channel in range(4):
        await harness.post(channel, now + 1000, size=3)
    await harness.cycles(300)
    assert harness.current is not None
    dut.rst_n.value = 0
    await harness.cycles(1)
    assert value(dut.s_axis_credit_tready) == 0
    await harness.cycles(2)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert value(dut.feed_valid) == 0
    assert value(dut.credit_count) == 0
    assert value(dut.queue_full) == 0
    assert value(dut.retention_owned) == 0
    assert value(dut.s_axis_credit_tready) == 1
    await RisingEdge(dut.clk)

    # Nothing queued before the reset comes out, new traffic flows from the first cycle
    harness.current = None
    jobs_before = len(harness.jobs)
    await harness.send_credit(2, 1)
    harness.symbols = [0] * NUM_CHANNELS
    await harness.post(2, harness.now() + 500)
    await harness.cycles(400)
    fresh = harness.jobs[jobs_before:]
    assert [(field(job["job"], JOB, "channel"), field(job["job"], JOB, "symbol"))
            for job in fresh] == [(2, 0)]
    assert harness.credit(2) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_size_pairs(dut):
    """Every ordered pair of job sizes, and 256-point records around an odd 2,048-point pass."""
    harness = Harness(dut)
    await harness.start()
    dut.channel_acquiring.value = 1 << 1
    for channel in range(3):
        await harness.load_credit(channel, 40)

    # A de Bruijn sequence of the four size codes holds every ordered pair once
    sequence = [0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3, 0]
    posted = []
    for size in sequence:
        while (value(dut.queue_full) >> 0) & 1:
            await RisingEdge(dut.clk)
        posted.append(await harness.post(0, harness.now() + 40000, size=size, period=3000))
    await harness.wait_jobs(len(sequence))
    assert record_order(harness.jobs) == [(0, symbol) for symbol in posted]
    assert [field(job["job"], JOB, "size") for job in harness.jobs] == sequence
    for job in harness.jobs:
        assert len(job["index"]) == 128 << field(job["job"], JOB, "size")

    # Acquisition pilot of 2,048 points: copy, then its even analysis pass
    await harness.post(1, harness.now() + 3000, size=3, kind=TYPE_ACQUISITION, period=3000)
    await harness.wait_jobs(len(sequence) + 2)
    copy, even = harness.jobs[-2:]
    assert field(copy["job"], JOB, "copy") == 1 and field(copy["job"], JOB, "kind") == 0
    assert field(even["job"], JOB, "kind") == 1 and field(even["job"], JOB, "pass") == 0
    buffer = field(even["job"], JOB, "buffer")
    for _ in range(2000):
        if harness.done_events:
            break
        await RisingEdge(dut.clk)
    assert harness.done_events == [(buffer, 0, 1)]

    # The odd pass is requested while a 256-point record is fed, so it follows that record
    count = len(harness.jobs)
    await harness.post(2, harness.now() + 3000, size=0, period=3000)
    while harness.current is None:
        await RisingEdge(dut.clk)
    await harness.cycles(8)
    await harness.pulse(odd_request_valid=1, odd_request_buffer=buffer)

    # A 256-point record posted while the odd pass is fed follows it
    while len(harness.jobs) < count + 1 or harness.current is None:
        await RisingEdge(dut.clk)
    await harness.cycles(8)
    await harness.post(2, harness.now() + 3000, size=0, period=3000)
    await harness.wait_jobs(count + 3)
    small, odd, following = harness.jobs[count:count + 3]
    assert field(small["job"], JOB, "kind") == 0 and field(small["job"], JOB, "channel") == 2
    assert field(odd["job"], JOB, "kind") == 1 and field(odd["job"], JOB, "pass") == 1
    assert field(odd["job"], JOB, "size") == 3 and field(odd["job"], JOB, "buffer") == buffer
    assert field(following["job"], JOB, "kind") == 0 and field(following["job"], JOB, "size") == 0
    assert_back_to_back([small, odd, following])
    for _ in range(2000):
        if len(harness.done_events) == 2:
            break
        await RisingEdge(dut.clk)
    assert harness.done_events[1] == (buffer, 1, 1)
    await harness.pulse(buffer_release_valid=1, buffer_release_buffer=buffer)
    await harness.cycles(3)
    assert buffer not in harness.owned()
