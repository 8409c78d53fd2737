"""Input memory tests: reads and writes against a Python dictionary, in port order."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

DEFS = Path(__file__).resolve().parents[4] / "rtl" / "mcf_defs.vh"
LATENCY = int(re.search(r"`define MCF_INPUT_MEMORY_LATENCY (\d+)", DEFS.read_text()).group(1))
GROUP_WORDS = 2048
WIDTH = 64


class Bench:
    """Drives one write and one read per cycle and checks every read LATENCY cycles later."""

    def __init__(self, dut):
        self.dut = dut
        self.words = int(dut.INPUT_WORDS.value)
        self.memory = {}
        self.pending = {}
        self.cycle = 0
        self.checked = 0
        self.rng = random.Random(cocotb.RANDOM_SEED)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.idle()
        await self.reset(4)

    def idle(self):
        dut = self.dut
        dut.write_enable.value = 0
        dut.write_address.value = 0
        dut.write_data.value = 0
        dut.read_enable.value = 0
        dut.read_address.value = 0

    async def reset(self, cycles):
        """Reset drops every access in flight. The words written before stay unchecked."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        self.memory = {}
        self.pending = {}

    async def step(self, write=None, read=None):
        """One cycle. write is (address, data), read an address; returns the issue cycle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        expected = self.pending.pop(self.cycle, None)
        if expected is not None:
            address, word = expected
            data = int(dut.read_data.value)
            assert data == word, (
                f"read of {address:#x} issued in cycle {self.cycle - LATENCY} returned "
                f"{data:#x}, expected {word:#x}")
            self.checked += 1
        dut.write_enable.value = int(write is not None)
        dut.read_enable.value = int(read is not None)
        if write is not None:
            dut.write_address.value = write[0]
            dut.write_data.value = write[1]
        if read is not None:
            dut.read_address.value = read
            if read in self.memory:
                self.pending[self.cycle + LATENCY] = (read, self.memory[read])
        if write is not None:
            self.memory[write[0]] = write[1]
        return self.cycle

    async def drain(self):
        while self.pending:
            await self.step()

    def word(self):
        return self.rng.getrandbits(WIDTH)

    def spread(self):
        """Addresses at both ends of every group and a few inside it."""
        addresses = set()
        for base in range(0, self.words, GROUP_WORDS):
            end = min(base + GROUP_WORDS, self.words) - 1
            addresses |= {base, base + 1, end, self.rng.randrange(base, end + 1)}
        return sorted(addresses)


@cocotb.test()
async def read_after_write(dut):
    """A read in the cycle after a write of its word returns the new word."""
    bench = Bench(dut)
    await bench.start()
    addresses = bench.spread()
    for address in addresses:
        await bench.step(write=(address, bench.word()))
    for address in addresses:
        await bench.step(write=(address, bench.word()))
        await bench.step(read=address)
    # The same while other words are read and written around it
    for address in addresses:
        other = bench.rng.choice(addresses)
        await bench.step(write=(address, bench.word()), read=other)
        await bench.step(write=(other, bench.word()), read=address)
    await bench.drain()
    assert bench.checked == 3 * len(addresses)


@cocotb.test()
async def write_after_read(dut):
    """A write in the cycle of a read, or in the cycle after, leaves the read the old word."""
    bench = Bench(dut)
    await bench.start()
    addresses = bench.spread()
    for address in addresses:
        await bench.step(write=(address, bench.word()))
    for address in addresses:
        await bench.step(read=address)
        await bench.step(write=(address, bench.word()))
    for address in addresses:
        await bench.step(write=(address, bench.word()), read=address)
    # A granule freed by its last read and written again at once
    for address in addresses:
        await bench.step(read=address)
        await bench.step(write=(address, bench.word()), read=address)
        await bench.step(write=(address, bench.word()))
    await bench.drain()
    assert bench.checked == 4 * len(addresses)


@cocotb.test()
async def full_rate(dut):
    """A read and a write every cycle, as the feeder and the ingress use it."""
    bench = Bench(dut)
    await bench.start()
    addresses = bench.spread()
    for address in addresses:
        await bench.step(write=(address, bench.word()))
    hot = addresses[:8]
    cycles = 4000
    close = 0
    previous_write = None
    for _ in range(cycles):
        choice = bench.rng.random()
        if previous_write is not None and choice < 0.2:
            read = previous_write
            close += 1
        elif choice < 0.6:
            read = bench.rng.choice(hot)
        else:
            read = bench.rng.choice(addresses)
        write_address = bench.rng.choice(hot if bench.rng.random() < 0.5 else addresses)
        await bench.step(write=(write_address, bench.word()), read=read)
        previous_write = write_address
    await bench.drain()
    dut._log.info(f"{bench.checked} reads checked, {close} in the cycle after their write")
    assert bench.checked == cycles
    assert close > cycles // 10


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic, then a write and a read in the first cycles after it."""
    bench = Bench(dut)
    await bench.start()
    addresses = bench.spread()
    for address in addresses:
        await bench.step(write=(address, bench.word()), read=bench.rng.choice(addresses))
    await bench.reset(3)
    before = bench.checked
    first = addresses[-1]
    await bench.step(write=(first, bench.word()), read=addresses[0])
    await bench.step(read=first)
    for address in addresses:
        await bench.step(write=(address, bench.word()))
    for address in addresses:
        await bench.step(read=address)
    await bench.drain()
    assert bench.checked - before == 1 + len(addresses)
