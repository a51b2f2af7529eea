# Pyrolusite-RX

Pyrolusite-RX is a SystemVerilog IP block for a GSM-R monitoring receiver. It takes 12.8 MS/s complex baseband from up to four phase-coherent antennas, splits it into 35 carriers, and turns every captured GMSK or 3π/8-rotated 8PSK normal burst on every timeslot into a record of soft bits and measurements. It runs on one 360 MHz clock and targets ASAP7.

```
 antenna AXIS --> channelizer --> NCO --> resampler --> scheduler / burst memory
  1 or 4 x        64-bin PFB,     35       Farrow,        frame model, windows,
  12.8 MS/s       FFT, AGC        carriers 2 samples/sym  double buffers
                      ^             ^          ^                 |
                      +-------------+----------+-- guard strobes | jobs
                                                                  v
                                            sync --> channel est. --> loader --+--> selector (MON1)
                                            midamble  LS taps,                  +--> combiner (MON4)
                                            correlator covariance                    QR-RLS 4 x 2 taps
                                                                                      |
 record AXIS (MON1) <--+-- demapper <-- equalizer <-- prefilter <--------------------+
 record DMA  (MON4) <--+   soft bits,   DDFSE 8/2     MMSE-DFE
                           record       states        16 taps
 AXI4-Lite --> registers, shadow sets, table banks, DMA rings, irq
```

## Builds

| build | antennas | combining | output | state |
|---|---|---|---|---|
| MON1 | 1 | stronger T/2 phase | 64-bit AXI4-Stream records | `pyr_mon1_top`, `rtl/mon1.f` |
| MON4 | 4 | inverse QR-RLS, 4 x 2 taps | 128-bit AXI4 DMA to descriptor rings | `pyr_mon4_top`, `rtl/mon4.f` |

The units themselves take the antenna count as a parameter and are tested with one and four antennas.

## Features

- 64-bin 2x-oversampled polyphase filter bank with a loadable 768-tap prototype, radix-2^2 streaming FFT, 35 selectable bins and per-(carrier, slot) AGC switched at guard strobes.
- 35 NCO contexts with a second-order frequency loop and a per-carrier acquisition gear (a programmable number of estimates at a larger gain, restarted on a retune), and a cubic Farrow resampler at exactly 65/48 with a per-carrier timing loop applied as a bounded ramp in the guard period.
- Quarter-symbol TDMA frame model per carrier, capture windows up to 188 symbols into double-buffered burst memory, frame-boundary commits of shadowed settings, drops counted when the back end falls behind. A disabled carrier keeps its frame phase and finishes its last window with a record. Input stalls of 2,048 cycles or more are counted, flagged in every record whose window spans one, and raise a status bit and an interrupt.
- Blind TSC and modulation detection by a sign-only sliding correlator over 46 lags, decided on lag energy above a noise floor, with sub-sample timing from a parabola on log energy and same-midamble ambiguity decisions. The sync unit screens out empty windows loosely, and the channel estimator decides presence on the strongest window energy against both the region energy and the residual of its LS fit.
- Least-squares channel estimate of up to 7 taps per T/2 stream from a loadable pseudo-inverse, residual covariance, SNR, C/I and a per-burst frequency estimate refined three times, unbiased within ±5 kHz.
- MON4 space-time combiner: inverse QR-RLS over 4 antennas x 2 T/2 taps with Givens rotations from prefix sums (17 cycles per update), trained on a reference built from the whitened antenna channels and continued decision-directed over both halves.
- MMSE-DFE prefilter per burst half, solved by Cholesky, and a DDFSE equalizer (8 states for 8PSK, 2 for GMSK) with max-log soft output relative to the decision, so no soft-bit sign contradicts it.
- Records with 6-bit soft bits, timing, frequency, SNR, C/I, EVM, training errors, power and a 64-bit timestamp, sent as AXI4-Stream (MON1) or written by a 128-bit AXI4 master into four descriptor rings with overrun counts and error stop (MON4). Register map, record format, rings and resets are in `doc/interface.rst`.

## Measured results

Figures below were measured by the make target named with them. The full list of misses is in `doc/known_issues.rst`.

| figure | result | target | measured by |
|---|---|---|---|
| equalizer cycles per 8PSK burst | 2,168 at most (3,504 for a lone half of 97 to 122 data symbols, missed) | 3,000 | `make test-equalizer_8psk`, `make test-equalizer_lopsided` |
| sync cycles per burst, 4 antennas | 2,126 at most | 4,000 | `make test-sync_cycles_a4` |
| channel estimator cycles, 4 antennas, L = 7 | 1,096 (1,236 under memory contention) | 4,000 | `make test-chanest_budget4` |
| prefilter cycles per burst | 1,770 | 4,000 | `make test-prefilter_bursts` |
| timing, modulation and TSC right at Eb/N0 3 dB, single path | MON4 100.00 %, MON1 98.80 % (missed) | 99.5 % | `make sync-rates` |
| same, multipath profiles | MON4 98.78 to 100 %, MON1 69.5 to 97.2 % (missed) | 99.5 % | `make sync-rates` |
| empty windows reported as bursts | MON4 0.24 %, MON1 0.80 % | 1 % at most | `make sync-rates` |
| same-midamble interferer 8 to 16 symbols away flagged ambiguous | MON4 98.9 %, MON1 64.6 % (missed) | 99.5 % | `make test-sync_cochannel_a4`, `make test-sync_cochannel_a1` |
| all 35 carriers aligned, every slot captured | 0 drops over 3 frames (scheduler alone) | no drop | `make test-scheduler_aligned` |
| MON4 top level, all 35 carriers at Eb/N0 3 dB: timing, modulation and TSC right, carriers without a neighbour bin | 100.00 % of 862 (95 % lower bound 99.65 %), model the same | 99.5 % | `make top-rates-mon4` |
| same, MON4, carriers beside an equal-power neighbour | 100.00 % of 298 | none stated | `make top-rates-mon4` |
| MON1 top level, same, carriers without a neighbour bin | 99.15 % of 2,106 (95 % bounds 98.74 to 99.45 %, missed), model the same | 99.5 % | `make top-rates` |
| same, MON1, carriers beside an equal-power neighbour | 92.73 % of 729, model the same | none stated | `make top-rates` |
| MON1 raw bit errors against the model, both counted from the record's soft values | 4,214 against 4,192 (`top_random`, limit 4,768), 5,103 against 5,086 (`top_aligned`, limit 5,549) | F m + 3 √(F m), the 0.3 dB target at these counts | `make test-top_random`, `make test-top_aligned` |
| MON4 interferer bursts, bit errors against the model | 34 against 28 (limit 61) | F m + 3 √(F m) | `make test-mon4_interferer` |
| MON4 top-level raw BER at ±1 kHz, multipath, settled frames, GMSK at 6.8 dB | block 1.144e-2, model 1.127e-2, gap +0.03 dB (95 % interval −0.02 to +0.11) | 0.3 dB | `make ber-top` (first of its two cases) |
| same, 8PSK at 14 dB | block 4.135e-2, model 4.226e-2, gap −0.15 dB (−0.39 to +0.02); the model does not reach 1e-2 at ±1 kHz (missed) | 0.3 dB at 1e-2 | `make ber-top` (first of its two cases) |
| MON4 top-level bit errors against the model, loop held, GMSK 5 dB and 8PSK 12.5 dB | 132 against 133, 383 against 377 | sign-flip chance above 0.001 | `make test-mon4_ber` |
| MON4 back-end BER at 1e-2 against the model | GMSK multipath +0.00 dB, 8PSK multipath −0.05 dB, 8PSK flat +0.01 dB | 0.3 dB | `make ber` |
| 8PSK flat BER above AWGN theory with the 6.02 dB array gain | block 3.63 dB, model 3.62 dB (the measured ladder's budget, not a target) | none stated | `make ber`, `make ber-ladder` |
| combiner SINR against Wiener, two-wave case, λ = 1 (GMSK 10/20 dB, 8PSK 10/20 dB) | 0.21 / 0.23 / 0.38 / 0.21 dB | 0.5 dB | `make test-combiner_two_wave` |
| combiner cycles per burst, back to back | 3,892 at most | 4,000 | `make test-comb_stage` |
| combiner cycles from an empty stage (first job) | 4,466 (missed) | 4,000 | `make test-combiner_flow` |
| combiner area at 360 MHz | 492,857 cells, met by 16 ps (missed) | 300,000 cells | `make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f` |
| MON1 synthesis at the slow corner, 2,778 ps | met by 14 ps on the layout estimate, 646,123 cells | met | `make synth` |
| MON4 synthesis at the slow corner, 2,778 ps | met by 48 ps on the layout estimate, 1,203,493 cells | met | `make synth SYNTH_TOP=pyr_mon4_top SYNTH_FLIST=rtl/mon4.f SYNTH_DIR=build/synth_mon4` |
| DMA: 35 records of 416 bytes back to back | 48,513 cycles worst | 207,690 | `make test-dma_backpressure` |
| line and branch coverage of the RTL | 99.0 % and 97.9 % | 90 % | `make coverage` after `make test` |
| formal proofs (regions, index bound, dispatch order, equalizer banks, DMA rings, stream output) | 10 of 10 tasks pass, all unbounded | all | `make formal` |
| layout, unit by unit (the combiner by its seven submodules) | 21 of 21 units routed with no DRC, no unrouted net and positive setup and hold slack at both corners; the logic of the combiner outside its submodules not laid out | all | `make pnr-<unit>` |
| equivalence of routed units, RTL to synthesized and synthesized to routed | 21 of 21 units proved, each at the present RTL of the unit | proved | `make pnr-<unit>` |
| MON1 with channelizer, prefilter, equalizer and demapper as netlists, from x | 2,577 checks and 14 records pass, every control output known on 1,414,481 edges | pass | `make test-top_directed_gates` |
| MON4 with combiner, prefilter, equalizer and demapper as netlists, from x | records pass; `m_axi_wlast` unknown before the DMA fix; the rerun with the fix stopped at the test script's 900 s limit; the reorder RAM checker refuses the unknown bins of the unloaded prototype (fail) | pass | `make test-mon4_directed_gates` |

## Layout of the repository

- `rtl/` one module per file, prefix `pyr_`, a folder per unit with `rtl.f` and `chk.f` (bound checkers), `rtl/mon1.f` and `rtl/mon4.f` for the two builds.
- `dv/` unit testbenches (`dv/unit`), the MON1 and MON4 top-level testbenches (`dv/top`), bus-functional models (`dv/bfm`), the double-precision reference model (`dv/model`), the back-end BER bench (`dv/ber`), coverage (`dv/coverage`), formal proofs (`dv/formal`), mutants (`dv/mutants`).
- `doc/` specification, interface, design review, test plan, known issues, synthesis and layout notes.
- `syn/` timing constraints and the layout settings (`syn/pnr`). `tools/` everything specific to the team's synthesis, layout, simulation and equivalence tools, with their versions in `tools/README.rst`.
- `include/pyr_regs.h` the register header for software.

## Running

```
make ci          # lint, elab, test, coverage, formal and mutants, as CI runs them (.ci/run)
make test        # all tests; make test-<name> runs one, make list names them
make lint        # Verilator -Wall and slang on each build and unit
make elab        # synthesis in lint mode: no latch, loop, undriven or multiply driven net
make coverage    # line, branch and cover-point counts of the tests that ran
make formal      # SymbiYosys proofs
make synth       # MON1 at the slow corner and 360 MHz (SYNTH_TOP, SYNTH_FLIST for MON4)
make pnr         # layout of the units in syn/pnr/units.mk, outside CI
make gates       # MON1 and MON4 with their largest units as netlists, from x, outside CI
make ber         # back-end bit error rate against the model and the measured budget, outside CI
make ber-ladder  # loss ladder of the model against AWGN theory, outside CI
make sync-rates  # long detection-rate run of the sync unit
make top-rates   # detection at the MON1 top level (top-rates-mon4 for MON4), outside CI
make ber-top     # MON4 top-level BER at ±1 kHz against the model, outside CI
```

The test command for CI is `make ci`. It needs Verilator 5.052, slang, SymbiYosys with Yosys, Python 3 with NumPy, and the tools named in `tools/README.rst`.
