"""RAM wrapper tests: random writes and reads against a Python dictionary."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 6000


@cocotb.test()
async def random_access(dut):
    """Read-during-write returns the old word, and read data holds without a read."""
    width = len(dut.write_data)
    depth = int(dut.DEPTH.value)
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    # A few hot addresses, the ends and every row boundary of the tiling
    hot = {0, depth - 1} | {rng.randrange(depth) for _ in range(4)}
    hot |= {address for address in range(depth) if address % 32 in (0, 31)}
    hot = sorted(hot)

    def address(recent):
        choice = rng.random()
        if recent is not None and choice < 0.3:
            return recent
        if choice < 0.7:
            return rng.choice(hot)
        return rng.randrange(depth)

    dut.write_enable.value = 0
    dut.read_enable.value = 0
    dut.write_address.value = 0
    dut.read_address.value = 0
    dut.write_data.value = 0

    memory = {}
    expected = None
    last_write = None
    counts = {"checked": 0, "same_cycle": 0, "previous_cycle": 0, "held": 0}

    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.read_data.value) == expected, \
                f"read data {int(dut.read_data.value):#x}, expected {expected:#x}"
            counts["checked"] += 1

        write = rng.random() < 0.6
        read = rng.random() < 0.6
        write_address = address(last_write)
        read_address = write_address if (write and rng.random() < 0.2) else address(last_write)
        data = rng.getrandbits(width)

        dut.write_enable.value = int(write)
        dut.write_address.value = write_address
        dut.write_data.value = data
        dut.read_enable.value = int(read)
        dut.read_address.value = read_address

        # The coming edge: the read sees every earlier write, not this one
        if read:
            expected = memory.get(read_address)
            if expected is not None and write and write_address == read_address:
                counts["same_cycle"] += 1
            if expected is not None and last_write == read_address:
                counts["previous_cycle"] += 1
        elif expected is not None:
            counts["held"] += 1
        if write:
            memory[write_address] = data
        last_write = write_address if write else None

    dut._log.info(f"{counts}")
    for name, count in counts.items():
        assert count >= 100, f"only {count} {name} cases"
