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

which runs `make lint` (Verilator -Wall and slang on the full and the reduced build),
`make elab` (Yosys elaboration: no latch, loop, undriven or multiply driven net) and
`make test` (every unit and top-level testbench, with assertions on and random initial
state). It needs Verilator 5.052, slang, Yosys with read_slang, Python 3.11 with cocotb
2.1, cocotbext-axi, cocotb-coverage, pytest and NumPy. `.ci/run` installs the Python
packages and runs the same command. `make mutants` runs the mutant table and
`make formal` the scheduler proofs.

## Measured results

Every figure below names the target that measured it.

| result | target | measured | make target |
| --- | --- | --- | --- |
