"""Top-level smoke of acquisition: one automatic channel, one pilot at a known offset.

Checks that the buffer holds the Q = 1 spectrum and the odd-pass bins of the derotated pilot on
one scale, that RESULT 0 lands within 1e-2 spacings of the true offset and that the NCO takes
the written frequency.
"""

import logging
import warnings

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import acquisition_model as am

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

PERIOD_PS = 2034
CHANNEL = 3
PILOTS = 17
REACH = 8
DETECT = 2 * 256
SPLIT = int(0.6 * 65536)
RATE = 16384
OFFSET_LIMIT = 1e-2
MODEL_LIMIT = 1e-3
# Three null carriers between pilots keep the leakage of neighbouring pilots through the
# window's main lobe below the offset limit
PILOT_GAP = 4
BUFFER_SQNR_DB = 60.0
TYPE_DATA = 0
TYPE_ACQUISITION = 1
EVENT_ACQ_DONE = 1 << 2
EVENT_ACQ_FAILED = 1 << 3

log = logging.getLogger("cocotb.test_top_smoke")


def channel_base(channel):
    return 0x1000 + 0x100 * channel


class TopSmoke:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.axil = None
        self.writes = {}
        self.marks = {}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_credit_tvalid.value = 0
        dut.m_axis_tready.value = 1
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        for interface in (self.axil.write_if, self.axil.read_if):
            interface.log.setLevel(logging.WARNING)
        await ClockCycles(dut.clk, 16)
        dut.rst_n.value = 1
        cocotb.start_soon(self.watch_buffer())
        # The pilot tables clear after reset, 768 cycles
        await ClockCycles(dut.clk, 800)

    async def write(self, address, value):
        await self.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))

    async def read(self, address):
        return int.from_bytes((await self.axil.read(address, 4)).data, "little")

    async def configure(self, positions):
        base = channel_base(CHANNEL)
        await self.write(base + 0x00, 1 | 1 << 1 | 0 << 2 | 1 << 4)
        await self.write(base + 0x04, 0)
        await self.write(base + 0x08, RATE)
        await self.write(base + 0x0C, 128)
        await self.write(base + 0x10, PILOTS | REACH << 8)
        await self.write(base + 0x14, DETECT | SPLIT << 16)
        await self.write(base + 0x18, 0 | 1 << 8 | 1 << 12)
        # Loop gains inside the stable region, or the commit is rejected with GAINS
        await self.write(base + 0x1C, 0x2000 | 0x0400 << 16)
        for index, position in enumerate(positions):
            await self.write(0x2000 + 0x100 * CHANNEL + 4 * index, position)
        await self.write(base + 0x28, 1)
        for _ in range(400):
            status = await self.read(base + 0x2C)
            if not status & 2:
                break
        assert status & 0x100 and (status >> 2) & 7 == 0, f"commit not applied, STATUS {status:#x}"
        assert (status >> 6) & 3 == 1, f"channel not acquiring, STATUS {status:#x}"
        await self.write(base + 0x38, 8)

    async def send(self, samples, symbol_type):
        """One symbol without prefix, a beat every 8 cycles, below the policed rate."""
        dut = self.dut
        values = [int(v.real) & 0xFFFF | (int(v.imag) & 0xFFFF) << 16 for v in samples]
        for beat in range(len(values) // 2):
            await FallingEdge(dut.clk)
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tdata.value = values[2 * beat] | values[2 * beat + 1] << 32
            dut.s_axis_tdest.value = CHANNEL
            dut.s_axis_tuser.value = (1 | symbol_type << 1) if beat == 0 else 0
            await FallingEdge(dut.clk)
            dut.s_axis_tvalid.value = 0
            await ClockCycles(dut.clk, 6)

    async def watch_buffer(self):
        """Analysis write-backs into the retention buffers, by pass and word."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = int(get_sim_time("ps")) // PERIOD_PS
            for name in ("analysis_done_valid", "odd_request_valid", "acquired_valid"):
                if getattr(dut, name).value:
                    self.marks.setdefault(name, []).append(cycle)
            if dut.result_valid.value:
                job = dut.result_job.value.to_unsigned()
                if job >> am.JOB_FIELDS["KIND"][0] & 1 == am.KIND_ANALYSIS:
                    odd = job >> am.JOB_FIELDS["PASS"][0] & 1
                    words = self.writes.setdefault(odd, {})
                    words[dut.result_index.value.to_unsigned()] = dut.result_data.value.to_unsigned()

    def buffer_spectrum(self, odd, points):
        words = self.writes.get(odd, {})
        assert len(words) == points // 2, f"pass {odd}: {len(words)} words written"
        spectrum = np.empty(points, dtype=complex)
        for index, word in words.items():
            for half in range(2):
                field = word >> (40 * half)
                real = am.signed(field, 18)
                imag = am.signed(field >> 18, 18)
                tag = field >> 36 & 0xF
                spectrum[2 * index + half] = complex(real, imag) * 2.0 ** tag
        return spectrum


def sqnr_db(expected, seen):
    return 10 * np.log10(np.sum(np.abs(expected) ** 2) / np.sum(np.abs(expected - seen) ** 2))


async def acquire_once(dut, seed, offset, expect_odd):
    smoke = TopSmoke(dut, seed)
    await smoke.start()
    points = 256
    positions = am.pilot_positions(smoke.rng, points, PILOTS, PILOT_GAP)
    await smoke.configure(positions)
    samples = am.pilot_symbol(smoke.rng, points, positions, offset, snr_db=30)
    await smoke.send(samples, TYPE_ACQUISITION)
    base = channel_base(CHANNEL)
    event = 0
    for _ in range(400):
        await ClockCycles(dut.clk, 50)
        event = await smoke.read(base + 0x3C)
        if event & (EVENT_ACQ_DONE | EVENT_ACQ_FAILED):
            break
    assert event & EVENT_ACQ_DONE, f"no ACQ_DONE, EVENT {event:#x}"

    # Buffer contents against NumPy, one scale for both halves
    even_expected, odd_expected = am.pass_spectra(samples)
    even_seen = smoke.buffer_spectrum(0, points)
    even_sqnr = sqnr_db(even_expected, even_seen)
    log.info("Q = 1 pass against NumPy: %.1f dB", even_sqnr)
    assert even_sqnr > BUFFER_SQNR_DB, f"Q = 1 buffer bins {even_sqnr:.1f} dB"
    assert (1 in smoke.writes) == expect_odd, "odd pass presence"
    if expect_odd:
        odd_seen = smoke.buffer_spectrum(1, points)
        odd_sqnr = sqnr_db(odd_expected, odd_seen)
        log.info("odd pass against NumPy: %.1f dB", odd_sqnr)
        assert odd_sqnr > BUFFER_SQNR_DB, f"odd-pass buffer bins {odd_sqnr:.1f} dB"

    # RESULT 0 against the true offset, and against NumPy on the buffer's own bins
    word = await smoke.read(base + 0x60)
    fields = await smoke.read(base + 0x64)
    measured = am.signed(word, 32) * points / 2 ** 32
    stored = [am.to_bins(spectrum) for spectrum in (even_seen, smoke.buffer_spectrum(1, points)
                                                    if expect_odd else even_seen)]
    kind, q, shift, delta = am.acquire(stored[0], stored[1], positions, 1, 0, REACH, DETECT, SPLIT)
    log.info("RESULT 0 %#010x = %.5f spacings, true %.5f, NumPy %s, RESULT 1 %#010x", word, measured,
             offset, (kind, q, shift, delta), fields)
    assert kind == "found", f"NumPy outcome {kind}"
    assert abs(measured - (shift + delta) / q) < MODEL_LIMIT, "offset away from NumPy"
    assert abs(measured - offset) < OFFSET_LIMIT, f"offset {measured:.5f} against {offset}"
    assert (fields >> 8 & 0xFF) == (2 if expect_odd else 1), f"Q in RESULT 1 {fields:#x}"
    marks = smoke.marks
    log.info("pass done at %s, odd request at %s, write-back at %s: %d cycles from the Q = 1 pass",
             marks.get("analysis_done_valid"), marks.get("odd_request_valid"), marks.get("acquired_valid"),
             marks["acquired_valid"][0] - marks["analysis_done_valid"][0])
    state = (await smoke.read(base + 0x2C)) >> 6 & 3
    assert state in (2, 3), f"channel state {state} after the write-back"

    # The next record takes the written frequency
    await smoke.send(np.zeros(points, dtype=complex), TYPE_DATA)
    for _ in range(100):
        await ClockCycles(dut.clk, 50)
        current = await smoke.read(base + 0x34)
        if current == word:
            break
    assert current == word, f"NCO_CURRENT {current:#x}, written {word:#x}"


@cocotb.test(timeout_time=400000 * PERIOD_PS, timeout_unit="ps")  # cycle watchdog
async def test_acquire_q1(dut):
    """A pilot at 3.3 spacings is found at Q = 1."""
    await acquire_once(dut, 41, 3.3, expect_odd=False)


@cocotb.test(timeout_time=400000 * PERIOD_PS, timeout_unit="ps")  # cycle watchdog
async def test_acquire_odd_pass(dut):
    """A pilot at -2.45 spacings splits at Q = 1 and is found after the odd pass."""
    await acquire_once(dut, 42, -2.45, expect_odd=True)
