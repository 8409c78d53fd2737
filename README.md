# Masherbrum-CFO

Masherbrum-CFO is a 16-channel OFDM frequency-synchronization and windowed-demodulation
engine in Verilog-2005. It polices and frames 16 channels from one input stream, derotates
each channel with its own NCO, runs every symbol through one shared block-floating-point
FFT and applies a Rife-Vincent class-I window in the frequency domain. One clock,
491.52 MHz.

```
 s_axis (64 bit, 2 samples) --> ingress --> input memory (granule rings, per channel)
                                  |                 |
                                  v descriptors     v x[n], x[n+N/2]
 s_axis_credit ---------------> scheduler (EDF) --> feeder --> derotator (16 NCOs)
                                  |                                 |
                                  +-- retention buffers <-- copy ---+
                                  |         ^                       v
                                  |         +--- analysis ---- shared FFT (R2^2 SDF)
                                  |                                 | records
                                  |                           reorder store
                                  |                                 |
 s_axil <--> registers            +----------------------> window combiner --> m_axis (96 bit)
```

## Features

- 16 channels of 256 to 2,048 points at 7.68 to 122.88 Msps each, up to one sample per
  cycle in total, on one 64-bit AXI4-Stream input with `tdest` as the channel.
- Per-channel token-bucket policing, cyclic-prefix removal and symbol framing. The input
  never pushes back, so an overdriving channel loses only its own symbols.
- Input memory in 128-word granules, chained into one ring per channel and sized at commit
  from rate, size and prefix. Resizing builds a new ring beside the old one.
- 16 NCO contexts with 32-bit phase and frequency, continuous across prefixes and gaps.
- Earliest-deadline-first scheduling over 16 record heads and 4 analysis jobs, with credit
  gating, reorder-space reservation and no gap between jobs.
- One shared FFT, radix-2² single-path delay feedback at two samples per cycle, 256 to
  2,048 points per job with no draining between sizes, 18-bit block floating point.
- Window orders 0 to 4 as a nine-tap cyclic combination, 24-bit output bins with a block
  exponent per record.
- Four retention buffers for acquisition pilots, with exclusive ownership and
  reservation for skipped channels.
- AXI4-Lite registers: shadowed per-channel configuration with an admission check,
  pilot tables, NCO frequency, credit load, counters and an interrupt. The C header is
  `sw/mcf_regs.h`.

The coarse search, fine estimator and tracking loop are not built yet. See
`doc/known_issues.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the RTL, one module per file, with `.f` file lists (`rtl/mcf_top.f` is the whole block) |
| `dv/checkers/` | bound SystemVerilog checkers with the concurrent assertions |
| `dv/model/` | the transaction-level NumPy model |
| `dv/tests/` | cocotb testbenches, per unit and at the top level |
| `dv/mutants/` | the mutant table |
| `formal/` | SymbiYosys proofs of the scheduler |
| `doc/` | specification (`interface.rst`), design description, design review, verification, known issues |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | register header |

## Running the checks

The test command is

```
make ci
```

which runs `make lint` (Verilator -Wall and slang on the full and the reduced build,
and on the units not yet wired into the top), `make elab` (Yosys elaboration: no latch,
loop, undriven or multiply driven net), `make test` (every unit and top-level
testbench, with assertions on and random initial state) and `make mutants` (the mutant
table of `dv/mutants`). It needs Verilator 5.052, slang, Yosys with read_slang, eqy,
Python 3.11 with cocotb 2.1, cocotbext-axi, cocotb-coverage, pytest, pytest-xdist and
NumPy. `.ci/run` installs the Python packages and runs `make ci`. `make formal` runs the
scheduler proofs (about 12 minutes) and `make synth` the synthesis and timing run
(about 27 minutes). Neither is part of `make ci`.

## Measured results

Every figure below names the target that measured it.

| result | target | measured | make target |
| --- | --- | --- | --- |
| Bins against `numpy.fft` of the derotated, windowed symbol, every size, order 0 to 4, full, sparse, tone and low-level records | at least 70 dB SQNR | worst record 88.1 dB | `make test` (`top/test_bins`) |
| Latency, three 256-point channels at 122.88 Msps without prefix beside 2,048-point channels, with an overdriving and a credit-withholding channel | 4,490 cycles (2T + 5 us) | 3,536 cycles | `make test` (`top/test_latency`) |
| Latency, 13 channels at 7.68 Msps with 3 at 122.88 Msps | 4,490 cycles | 3,466 cycles | `make test` (`top/test_latency`) |
| Latency, 16 aligned 2,048-point channels at 30.72 Msps | 72,022 cycles | 14,428 cycles | `make test` (`top/test_latency`) |
| Latency of a conforming 256-point channel when a stalled channel gets three credits back | 4,490 cycles | 3,300 cycles | `make test` (`top/test_isolation`) |
| FFT utilization while any job is ready, random sizes | at least 95 % | 97.8 % at full load, 99.9 % from a backlog | `make test` (`top/test_utilization`) |
| Hanning SNIR below rectangular at zero offset, 13 dB per carrier | 1.76 dB +- 0.2 dB | 1.767 dB | `make test` (`top/test_window_loss`) |
| FFT pipeline against `numpy.fft`, 256 to 2,048 points and doubled-size halves | at least 80 dB (unit budget) | 86.9 dB worst (low-level input), 94 dB typical | `make test` (`units/fft`) |
| Derotator error | at least 80 dB below the signal | 95.7 dB worst | `make test` (`units/derotator`) |
| Mutants, 30 deliberate one-line faults | every one killed, proved equivalent or waived (at most two) | 28 killed, 1 proved equivalent (eqy), 1 waived | `make mutants` |
| Scheduler proofs at 3 channels and 2 buffers | ownership, no loss or duplication, bounded wait | ownership and queue proved unbounded, whole scheduler bounded to depth 30 | `make formal` |
| Timing at 491.52 MHz, slow corner, before placement | no negative slack | +216 ps worst (ingress commit path), 575,000 cells, 75,800 um2 without RAM macros | `make synth` |

The estimation-accuracy target is not measured yet, because acquisition is not built. The
layout (`make pnr`) has not been run. See `doc/known_issues.rst`.
