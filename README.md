# Pyrolusite-RX

Pyrolusite-RX is a SystemVerilog IP block for a GSM-R monitoring receiver. It takes 12.8 MS/s complex baseband from up to four phase-coherent antennas, splits it into 35 carriers, and turns every captured GMSK or 3π/8-rotated 8PSK normal burst on every timeslot into a record of soft bits and measurements. It runs on one 360 MHz clock and targets ASAP7.

```
 antenna AXIS --> channelizer --> NCO --> resampler --> scheduler / burst memory
  12.8 MS/s       64-bin PFB,     35       Farrow,        frame model, windows,
                  FFT, AGC        carriers 2 samples/sym  double buffers
                      ^             ^          ^                 |
                      +-------------+----------+-- guard strobes | jobs
                                                                  v
 record AXIS <-- stream out <-- demapper <-- equalizer <-- prefilter <-- selector <-- channel est. <-- sync
  (MON1)                        soft bits,   DDFSE 8/2     MMSE-DFE     stronger      LS taps,         midamble
                                record       states        16 taps      T/2 phase     covariance       correlator
 AXI4-Lite --> registers, shadow sets, table banks, irq
```

## Builds

| build | antennas | combining | output | state |
|---|---|---|---|---|
| MON1 | 1 | stronger T/2 phase | 64-bit AXI4-Stream records | built: `pyr_mon1_top`, `rtl/mon1.f` |
| MON4 | 4 | inverse QR-RLS, 4 x 2 taps | 128-bit AXI4 DMA to descriptor rings | not built yet (see `doc/known_issues.rst`) |

The units themselves take the antenna count as a parameter and are tested with one and four antennas.

## Features

- 64-bin 2x-oversampled polyphase filter bank with a loadable 768-tap prototype, radix-2^2 streaming FFT, 35 selectable bins and per-(carrier, slot) AGC switched at guard strobes.
- 35 NCO contexts with a second-order frequency loop, and a cubic Farrow resampler at exactly 65/48 with a per-carrier timing loop applied as a bounded ramp in the guard period.
- Quarter-symbol TDMA frame model per carrier, capture windows up to 188 symbols into double-buffered burst memory, frame-boundary commits of shadowed settings, drops counted when the back end falls behind.
- Blind TSC and modulation detection by a sign-only sliding correlator over 46 lags, with sub-sample timing, no-burst and ambiguity decisions.
- Least-squares channel estimate of up to 7 taps per T/2 stream from a loadable pseudo-inverse, residual covariance, SNR, C/I and a per-burst frequency estimate.
- MMSE-DFE prefilter per burst half, solved by Cholesky, and a DDFSE equalizer (8 states for 8PSK, 2 for GMSK) with max-log soft output.
- Records with 6-bit soft bits, timing, frequency, SNR, C/I, EVM, training errors, power and a 64-bit timestamp. Register map, record format and resets are in `doc/interface.rst`.

## Measured results

Figures below were measured by the make target named with them. The full list of misses is in `doc/known_issues.rst`.

| figure | result | target | measured by |
|---|---|---|---|
| equalizer cycles per 8PSK burst | 2,167 at most | 3,000 | `make test-equalizer_8psk` |
| sync cycles per burst, 4 antennas | 2,088 at most | 4,000 | `make test-sync_cycles_a4` |
| channel estimator cycles, 4 antennas, L = 7 | 411 (569 under memory contention) | 4,000 | `make test-chanest_budget4` |
| prefilter cycles per burst | 1,770 | 4,000 | `make test-prefilter_bursts` |
| timing and modulation right at Eb/N0 3 dB, 4 antennas, single path | 99.96 % | 99.5 % | `make sync-rates` |
| same, 1 antenna, single path | 98.6 % (missed) | 99.5 % | `make sync-rates` |
| same, multipath profiles | 70.7 to 98.6 % (missed) | 99.5 % | `make sync-rates` |
| all 35 carriers aligned, every slot captured | 0 drops over 3 frames (scheduler alone) | no drop | `make test-scheduler_aligned` |
| MON1 top level, 35 carriers aligned at Eb/N0 3 dB: timing and modulation right | 96.19 % (model 96.28 %, missed) | 99.5 % | `make top-rates` |
| MON1 top level, 280 slots a frame sustained | 4 frames, no dropped burst | no drop | `make top-rates` |
| MON1 raw bit errors against the double-precision model, random traffic | 1.30 times the model's count | within 0.3 dB | `make test-top_random` |
| MON1 synthesis at the slow corner, 2,778 ps | met by 16 ps on the layout estimate, 640,789 cells, 172 macros | met | `make synth` |

BER in dB against the model, combiner SINR and layout have not been measured yet.

## Layout of the repository

- `rtl/` one module per file, prefix `pyr_`, a folder per unit with `rtl.f` and `chk.f` (bound checkers), `rtl/mon1.f` for the MON1 build.
- `dv/` unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), bus-functional models (`dv/bfm`), the double-precision reference model (`dv/model`), mutants (`dv/mutants`).
- `doc/` specification, interface, design review, test plan, known issues, synthesis notes.
- `syn/` timing constraints. `tools/` everything specific to the team's synthesis, layout, simulation and equivalence tools, with their versions in `tools/README.rst`.
- `include/pyr_regs.h` the register header for software.

## Running

```
make ci          # lint, elab, test and mutants, as CI runs them (.ci/run)
make test        # all tests; make test-<name> runs one, make list names them
make lint        # Verilator -Wall and slang on each build and unit
make elab        # synthesis in lint mode: no latch, loop, undriven or multiply driven net
make synth       # MON1 at the slow corner and 360 MHz
make sync-rates  # long detection-rate run
```

The test command for CI is `make ci`. It needs Verilator 5.052, slang, Python 3 with NumPy, and the tools named in `tools/README.rst`.
