"""Retention buffer tests: pilot copies, analysis write-back regions and both read ports."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from derotator_model import KIND_ANALYSIS, KIND_RECORD, pack_job

BUFFERS = 4


class RetentionBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.memory = [dict() for _ in range(BUFFERS)]
        self.pending_reads = []
        self.checked_reads = 0

    async def start(self, owners):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.idle()
        self.set_owners(owners)
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def set_owners(self, owners):
        owned = 0
        owner_bits = 0
        for buffer, channel in owners.items():
            owned |= 1 << buffer
            owner_bits |= channel << (4 * buffer)
        self.dut.retention_owned.value = owned
        self.dut.retention_owner.value = owner_bits

    def idle(self):
        dut = self.dut
        dut.rotated_valid.value = 0
        dut.rotated_index.value = self.random.getrandbits(11)
        dut.rotated_data.value = self.random.getrandbits(72)
        dut.rotated_job.value = self.random.getrandbits(129)
        dut.result_valid.value = 0
        dut.result_index.value = self.random.getrandbits(10)
        dut.result_data.value = self.random.getrandbits(80)
        dut.result_job.value = self.random.getrandbits(129)
        dut.read_valid.value = 0
        dut.search_read_valid.value = 0
        dut.estimate_read_valid.value = 0

    async def cycle(self, copy=None, result=None, read=None, search=None):
        """One cycle: copy=(job, index, data), result=(job, index, data), reads=(buffer, address)."""
        await FallingEdge(self.dut.clk)
        dut = self.dut
        # Reads issued last cycle return now, before this cycle's writes land
        for port, buffer, address, expected in self.pending_reads:
            data = getattr(dut, port).value.to_unsigned()
            if expected is not None:
                assert data == expected, f"{port} buffer {buffer} word {address}: {data:#x}"
                self.checked_reads += 1
        self.pending_reads = []
        self.idle()
        if copy is not None:
            job, index, data = copy
            dut.rotated_valid.value = 1
            dut.rotated_index.value = index
            dut.rotated_data.value = data
            dut.rotated_job.value = pack_job(job)
        if result is not None:
            job, index, data = result
            dut.result_valid.value = 1
            dut.result_index.value = index
            dut.result_data.value = data
            dut.result_job.value = pack_job(job)
        if read is not None:
            dut.read_valid.value = 1
            dut.read_buffer.value, dut.read_address.value = read
            self.pending_reads.append(("read_data", *read, self.memory[read[0]].get(read[1])))
        if search is not None:
            dut.search_read_valid.value = 1
            dut.search_read_buffer.value, dut.search_read_address.value = search
            self.pending_reads.append(
                ("search_read_data", *search, self.memory[search[0]].get(search[1]))
            )
        # A read meeting a write on one word returns the old word
        if copy is not None:
            job, index, data = copy
            self.memory[job["buffer"]][index] = data
        if result is not None:
            job, index, data = result
            address = index if job["pass_odd"] else (128 << job["size"]) + index
            self.memory[job["buffer"]][address] = data


def record_job(channel, buffer, size):
    return {"kind": KIND_RECORD, "copy": 1, "buffer": buffer, "channel": channel, "size": size}


def analysis_job(channel, buffer, size, odd):
    return {"kind": KIND_ANALYSIS, "pass_odd": odd, "buffer": buffer, "channel": channel, "size": size}


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_copy_analysis_and_reads(dut):
    """Copies and write-backs land at the specified words, reads see them on both ports."""
    bench = RetentionBench(dut, 11)
    owners = {0: 3, 1: 5, 2: 9, 3: 12}
    await bench.start(owners)
    generator = bench.random
    sizes = {0: 0, 1: 1, 2: 3, 3: 0}
    # Pilot copies of all four buffers, interleaved with write-backs of another
    for buffer in range(BUFFERS):
        words = 128 << sizes[buffer]
        job = record_job(owners[buffer], buffer, sizes[buffer])
        other = (buffer + 1) % BUFFERS
        for index in range(words):
            result = None
            if buffer > 0 and index < (128 << sizes[other]) and index % 3 == 0:
                result_job = analysis_job(owners[other], other, sizes[other], odd=0)
                result = (result_job, index // 3, generator.getrandbits(80))
            read = (other, generator.randrange(2048))
            await bench.cycle(copy=(job, index, generator.getrandbits(72)), result=result, read=read)
    # Even and odd write-backs of buffer 0, then reads of every written word on both ports
    for odd in (0, 1):
        job = analysis_job(owners[0], 0, sizes[0], odd)
        for index in range(128):
            await bench.cycle(result=(job, index, generator.getrandbits(80)))
    for buffer in range(BUFFERS):
        addresses = sorted(bench.memory[buffer])
        for position, address in enumerate(addresses):
            search_buffer = (buffer + 2) % BUFFERS
            search_address = generator.choice(sorted(bench.memory[search_buffer]))
            await bench.cycle(read=(buffer, address), search=(search_buffer, search_address))
    await bench.cycle()
    await bench.cycle()
    # Buffer 0 holds its odd bins over the samples and its even bins above N/2
    assert sorted(bench.memory[0]) == list(range(256))
    total = sum(len(words) for words in bench.memory)
    assert bench.checked_reads >= 2 * total, bench.checked_reads


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_read_after_write(dut):
    """A read in the cycle after a write returns the new word; in the same cycle, the old one."""
    bench = RetentionBench(dut, 12)
    owners = {1: 4}
    await bench.start(owners)
    job = record_job(4, 1, 0)
    await bench.cycle(copy=(job, 7, 0x123456789))
    await bench.cycle(copy=(job, 7, 0xABCDEF), read=(1, 7))
    await FallingEdge(dut.clk)
    assert dut.read_data.value.to_unsigned() == 0x123456789
    bench.pending_reads = []
    await bench.cycle(read=(1, 7))
    await bench.cycle(search=(1, 7))
    await bench.cycle()
