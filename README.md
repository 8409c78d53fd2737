# Masherbrum-CFO

Masherbrum-CFO is a 16-channel OFDM frequency-synchronization and windowed-demodulation
engine in Verilog-2005. It polices and frames 16 channels from one input stream, derotates
each channel with its own NCO, runs every symbol through one shared block-floating-point
FFT and applies a Rife-Vincent class-I window in the frequency domain. Each channel in
automatic mode acquires its carrier offset from one pilot symbol and tracks it with a PI
loop on the pilots among its data symbols. One clock, 491.52 MHz.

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
                                  |                                 |
                   retention buffers --> coarse search, gather      +--> tracking capture
                                                  |                           |
                                                  +--> fine estimator <-------+
                                                       (one shared divider)
                                                             |
                                                       tracking loop --> NCO frequency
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
- Four retention buffers for acquisition pilots, with exclusive ownership and a
  reservation for skipped channels that passes on when its holder can't use it.
- Acquisition from one pilot symbol: a coarse search correlates bin magnitudes with up to
  32 host-written pilot positions over up to 31 spacings, with a doubled-size DFT (an odd
  half-bin pass) when the peak splits, and a fine estimate from neighbor-to-peak ratios
  through the inverse window function (closed form for Hanning at double size, a 21-point
  table otherwise), combined over pilots with squared-magnitude weights.
- Tracking on up to 16 pilots per tracking symbol, picked from the output record as it
  leaves, with a per-channel PI loop, lock and loss of lock back to acquisition. Estimates
  refer to their own record's frequency, and an estimate whose record started before the
  channel's last commit or epoch change is dropped, however long the record waited.
- AXI4-Lite registers: shadowed per-channel configuration with an admission check,
  pilot tables, NCO frequency, credit load and signed credit add, acquisition and tracking
  results, counters, an interrupt and a VERSION register. The C header is `sw/mcf_regs.h`.

Open items are listed in `doc/known_issues.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the RTL, one module per file, with `.f` file lists (`rtl/mcf_top.f` is the whole block), and in `rtl/macros/` the simulation models of the platform's register file macros |
| `dv/checkers/` | bound SystemVerilog checkers with the concurrent assertions |
| `dv/model/` | the transaction-level NumPy model |
| `dv/tests/` | cocotb testbenches, per unit and at the top level |
| `dv/mutants/` | the mutant table |
| `formal/` | SymbiYosys proofs of the scheduler |
| `doc/` | specification (`interface.rst`), design description, design review, verification, known issues |
| `syn/` | elaboration, synthesis and layout scripts |
| `sw/` | register header |

## Running the checks

The test command is

```
make ci
```

which runs five targets side by side: `make lint` (Verilator -Wall and slang on the
full and the reduced build, and on the standalone divider, the inverse table and the
layout harnesses), `make elab` (Yosys elaboration: no latch, loop, undriven or multiply driven net), `make coverage`,
`make formal` (the scheduler proofs) and `make mutants` (the mutant table of
`dv/mutants`). `make coverage` is the only test run of `make ci`. It
runs every unit and top-level testbench once, with assertions on, random initial state
and line, branch and cover-point coverage, merges the coverage data of all runs with
`verilator_coverage` and checks it. It prints the line and branch figures of every RTL
file and unit, and fails under 90 % of lines or of branches over the whole suite, when a
run left no coverage data, and when a `cover property` of the checkers was never hit.
Lines left out of the figures are listed with their reasons in
`dv/coverage/exclusions.csv`. `make test` runs the same tests without coverage. Unit
testbenches run from three random initial states, and one top-level module too. Every
parallel step is sized from `nproc`: pytest runs `nproc` workers, each Verilator build
compiles with a quarter of them, and the mutants run on `nproc` workers beside the tests
and the proofs. The tests go to the workers one at a time, slowest first
(`dv/tests/conftest.py`), so that no long run starts last, and the top-level model makes
only the own level of `mcf_top` public to the testbench. The Verilator models compile
their evaluation code at -O1, their start-up code at -O0 and the Verilator runtime at
-O2. At -O2 the evaluation code of the top took over 30 more core-minutes to build and
ran no faster.

It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Python 3.11 with
cocotb 2.1, cocotbext-axi, cocotb-coverage, pytest, pytest-xdist and NumPy. `.ci/run`
installs the packages and runs `make ci`. Where ccache is installed (`.ci/run` installs
it), every Verilator build compiles through it, with the cache in `build/ccache`, so the
Verilator runtime is compiled once and a mutant rebuilds only the files its fault changes.

`make synth` runs the synthesis and timing of the full-size block, `make gatesim` simulates
its netlists in Icarus from X (`syn/README.rst`, Gate-level simulation), and
`make pnr PNR_UNIT=<run>` lays out one unit or piece with the OpenROAD flow on ASAP7,
and `make pnr` every run in turn. The full block maps to about 800,000 cells, so it is
laid out unit by unit from one configuration and one constraint file: small units whole
at full size, the others at the reduced size of 4 channels, 8,192 input words and 2
retention buffers (the registers at 2 channels and the acquisition at 1 buffer), the
largest children of four units as blocks of their own, and the FFT in pieces cut at its
lane buses (`syn/README.rst` lists the runs and their parameters). None of them is part of `make ci`.

## Measured results

Every figure below names the target that measured it. The latency, utilization,
acquisition, tracking and fairness figures and the error bound of the bins come from runs
of the current design. The worst SQNR of `bins_every_size_and_order` and the windowing
figure were measured before acquisition and tracking were added.
The same tests check every figure against its target on every run.

| result | target | measured | make target |
| --- | --- | --- | --- |
| Bins against `numpy.fft` of the derotated, windowed symbol, every size, order 0 to 4, full, sparse-pilot, tone and low-level records | at least 70 dB SQNR for symbols whose power is spread over the symbol, and in every record an RMS error per bin of at most 128 x 2^e + 2 sqrt(N) x 2^-s | worst record 88.1 dB in `bins_every_size_and_order`; in `error_bound_every_record` (335 records, lone and few full-scale samples and QPSK, every size and order) at most 0.215 of the bound, spread records 91.9 dB or more | `make test` (`top/test_bins`) |
| Latency, three 256-point channels at 122.88 Msps without prefix beside 2,048-point channels, with an overdriving and a credit-withholding channel | 4,506 cycles (2P + 5 us) | 3,542 cycles | `make test` (`top/test_latency`) |
| Latency, 13 channels at 7.68 Msps with 3 at 122.88 Msps | 4,506 cycles | 3,446 cycles | `make test` (`top/test_latency`) |
| Latency, 16 aligned 2,048-point channels at 30.72 Msps | 72,090 cycles (2P + 5 us, prefix 128) | 14,434 cycles | `make test` (`top/test_latency`) |
| Latency of a conforming 256-point channel while every other channel acquires, one overdrives and one withholds credits | 4,506 cycles | 3,542 cycles | `make test` (`top/test_acquisition`) |
| Latency of a conforming 256-point channel with early start marks, beside an overdriving, a withholding and a stalled channel | 4,506 cycles | 3,305 cycles | `make test` (`top/test_fairness`) |
| FFT utilization while any job is ready, random sizes | at least 95 % | 97.8 % at full load, 99.8 % from a backlog | `make test` (`top/test_utilization`) |
| Hanning SNIR below rectangular at zero offset, 13 dB per carrier | 1.76 dB +- 0.2 dB | 1.767 dB | `make test` (`top/test_window_loss`) |
| Acquisition accuracy, Hanning, Q = 1, 30 dB, N = 256, 500 attempts on 16 channels at once | RMS error at most 10 % above NumPy double precision, integer offset right in 99 % | RMS 0.00565 spacings against 0.00565 (ratio 1.000), 500 of 500 right | `make test` (`top/test_acquisition`) |
| Acquisition accuracy as deployed: Hanning, 30 dB, N = 256, offsets over the whole range, split test on at the derived setting, 500 attempts on 16 channels at once | as above | RMS 0.00555 against 0.00555 (ratio 1.000), 500 of 500 right, 122 attempts at Q = 2 (the model 122), 0 near ties | `make test` (`top/test_acquisition`) |
| Acquisition accuracy, Hanning, Q = 2, 100 attempts | as above | RMS 0.00451 against 0.00451, 100 of 100 | `make test` (`top/test_acquisition`) |
| Acquisition accuracy, order 2 at Q = 1 and order 3 at Q = 2 (N = 512), 100 attempts each | as above | RMS 0.00861 against 0.00861 and 0.00916 against 0.00917 (ratios 1.000 and 0.999), 100 of 100 each | `make test` (`top/test_acquisition`) |
| FFT pipeline against `numpy.fft`, 256 to 2,048 points and doubled-size halves | at least 80 dB (unit budget) | 86.9 dB worst (low-level input), 94 dB typical | `make test` (`units/fft`) |
| Derotator error | at least 80 dB below the signal | 95.7 dB worst | `make test` (`units/derotator`) |
| Fine estimator against NumPy on the same triples | within the tolerance derived from its widths (up to 1.2e-4 Q-grid bins) | 9.5e-6 Q-grid bins worst | `make test` (`units/estimator`) |
| Mutants, 44 deliberate one-line faults | every one killed, proved equivalent or waived (at most two) | 37 killed, 6 proved equivalent (eqy), 1 waived | `make mutants` |
| Line and branch coverage over every unit and top-level test, merged | at least 90 % each | 99.9 % of lines (1,492 of 1,494), 99.4 % of branches (1,270 of 1,278) | `make coverage` |
| Cover points of the test plan in the bound checkers | every one hit | 133 of 133 | `make coverage` |
| Scheduler proofs at 3 channels and 2 buffers | ownership, no loss or duplication, bounded wait | ownership, queue order, feed and a bounded wait of LEVELS + 8 + 2 (LEVELS + 1) = 19 cycles proved unbounded, the whole scheduler bounded to 30 cycles, and the wait of LEVELS + 8 = 11 cycles fails behind two aborted analysis passes (12 cycles, see the known issues) | `make formal` |
| Layout of the tracking capture at 4 channels, ASAP7, 491.52 MHz | all nets routed, no DRC violation, no negative setup or hold slack at WC and BC | 37,554 cells, WC setup +297.2 ps and hold +6.8 ps, BC setup +1,031.5 ps and hold +17.8 ps, 0 DRC, 0 unrouted | `make pnr PNR_UNIT=track_capture` |
| Layout of the tracking stale counts, full size, ASAP7, 491.52 MHz | as above | 4,484 cells, WC setup +981.5 ps and hold +96.1 ps, BC setup +1,329.3 ps and hold +39.1 ps, 0 DRC, 0 unrouted | `make pnr PNR_UNIT=track_stale` |
| Layout of the scheduler at reduced size, ASAP7, 491.52 MHz | as above | 22,713 cells, WC setup +508.2 ps and hold +44.1 ps, BC setup +1,078.8 ps and hold +26.9 ps, 0 DRC, 0 unrouted | `make pnr PNR_UNIT=scheduler` |
| Other layout runs of the list | as above | not laid out with the present configuration, or failing (input memory), see `syn/README.rst` (Layout) and the known issues | `make pnr` |
| Timing at 491.52 MHz, slow corner, before placement, full size | no negative slack | +270.9 ps worst (FFT twiddle multiply), and +615.2 ps on the paths from `rst_n` to its 28,311 endpoints with the reset net as an ideal wire, whose buffer tree is not timed; 832,960 cells, 111,188 um2 without the 545 RAM macros | `make synth` |
| Gate-level run of the full-size netlist in Icarus from X | every control output known after reset, one top-level test passes | control outputs known from the end of reset, and `three_channels_against_model` passes (3 records, 86.2 dB lowest SQNR against the model), on the netlists of `make synth` of the current RTL | `make gatesim` |

`make ci` (through `.ci/run`, from a fresh clone with an empty HOME) passed on the current
code in 31 minutes on two cores (`taskset -c 0,1`, the other six cores idle), with 389 test
items, and in 22 minutes on eight cores while two layout runs held six of them. An earlier
two-core run of older code, with the other six cores running layouts, took 77.3 minutes, so
the time depends on the load beside it. The layout (`make pnr`) does not pass: with the present configuration the
tracking capture, the stale counts and the scheduler sign off, the input memory
fails, and the other runs have not been laid out again. See `doc/known_issues.rst`.
