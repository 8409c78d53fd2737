"""Gate-level tests of the synthesized mcf_top in Icarus."""

import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from env import PERIOD_PS, ChannelSetup, TopEnv, cycle_now, data_symbol, watchdog
from model import mcf_model as mm

CONTROL_OUTPUTS = (
    "s_axis_tready",
    "s_axis_credit_tready",
    "m_axis_tvalid",
    "m_axis_tlast",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_bresp",
    "s_axil_arready",
    "s_axil_rvalid",
    "s_axil_rresp",
    "irq",
)

INPUTS = (
    "s_axis_tvalid",
    "s_axis_tdata",
    "s_axis_tdest",
    "s_axis_tuser",
    "s_axis_credit_tvalid",
    "s_axis_credit_tdata",
    "s_axis_credit_tdest",
    "m_axis_tready",
    "s_axil_awvalid",
    "s_axil_awaddr",
    "s_axil_awprot",
    "s_axil_wvalid",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_bready",
    "s_axil_arvalid",
    "s_axil_araddr",
    "s_axil_arprot",
    "s_axil_rready",
)

# Readies and valids stay low in reset, and IRQ_STATUS resets to 0
RESET_LOW = (
    "s_axis_tready",
    "s_axis_credit_tready",
    "m_axis_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq",
)

# Outputs whose idle value out of reset the specification fixes
IDLE_VALUES = {
    "s_axis_tready": 1,
    "s_axis_credit_tready": 1,
    "s_axil_awready": 1,
    "s_axil_wready": 1,
    "s_axil_arready": 1,
    "m_axis_tvalid": 0,
    "s_axil_bvalid": 0,
    "s_axil_rvalid": 0,
    "irq": 0,
}

RESET_CYCLES = 16
IDLE_CYCLES = 64


def unknown_outputs(dut):
    """Control outputs that are not all 0 or 1, with their values."""
    found = {}
    for name in CONTROL_OUTPUTS:
        text = str(getattr(dut, name).value)
        if any(bit not in "01" for bit in text):
            found[name] = text
    return found


async def watch_control(dut, faults):
    """Note every cycle, sampled mid-cycle, in which a control output is unknown."""
    while True:
        await FallingEdge(dut.clk)
        found = unknown_outputs(dut)
        if found:
            faults.append(f"{cycle_now()}: {found}")


async def report_progress(dut, started, step=500):
    """Log the simulated cycles and the cycle rate every step cycles."""
    first_cycle = cycle_now()
    while True:
        await ClockCycles(dut.clk, step)
        cycles = cycle_now() - first_cycle
        seconds = time.monotonic() - started
        dut._log.info(f"{cycles} cycles in {seconds:.0f} s, {cycles / seconds:.1f} cycles per second")


@cocotb.test(**watchdog(2000))
async def reset_from_unknown(dut):
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0

    # Nothing has been clocked yet, so registered outputs must still be unknown
    await Timer(1, "ps")
    before = unknown_outputs(dut)
    dut._log.info(f"unknown before the first edge: {sorted(before)}")
    assert before, "every control output is known before the first clock edge, so the run did not start from X"

    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    found = unknown_outputs(dut)
    assert not found, f"unknown at the end of reset: {found}"
    for name in RESET_LOW:
        assert int(getattr(dut, name).value) == 0, f"{name} is not low in reset"

    # Idle out of reset
    dut.rst_n.value = 1
    faults = []
    watcher = cocotb.start_soon(watch_control(dut, faults))
    await ClockCycles(dut.clk, IDLE_CYCLES)
    await FallingEdge(dut.clk)
    watcher.cancel()
    assert not faults, f"unknown control outputs after reset, first at cycle {faults[0]}"
    for name, expected in IDLE_VALUES.items():
        assert int(getattr(dut, name).value) == expected, f"{name} is {getattr(dut, name).value} when idle"


@cocotb.test(**watchdog(20000))
async def three_channels_against_model(dut):
    env = TopEnv(dut, seed=41)
    rng = np.random.default_rng(41)
    started = time.monotonic()
    first_cycle = cycle_now()
    await env.start()
    faults = []
    cocotb.start_soon(watch_control(dut, faults))
    cocotb.start_soon(report_progress(dut, started))

    for channel, (order, prefix) in enumerate(((0, 0), (2, 16), (4, 32))):
        await env.configure(channel, ChannelSetup(size=0, order=order, prefix=prefix, rate=16384, depth=128))
        await env.set_frequency(channel, int(rng.integers(0, 2**32)))
        await env.load_credit(channel, 2)
    for channel, peak in enumerate((30000, 2000, 20000)):
        env.source.send_symbol(channel, data_symbol(rng, 256, peak=peak), mm.TYPE_DATA, env.setups[channel].prefix)

    assert await env.drain(timeout_cycles=8000), "records missing"
    for channel in range(3):
        assert len(env.scoreboard.records[channel]) == 1, f"channel {channel}: {len(env.scoreboard.records[channel])} records"
    await env.finish()
    cycles = cycle_now() - first_cycle
    seconds = time.monotonic() - started
    dut._log.info(f"{cycles} cycles in {seconds:.0f} s, {cycles / seconds:.1f} cycles per second")
    assert not faults, f"unknown control outputs, first at cycle {faults[0]}"
