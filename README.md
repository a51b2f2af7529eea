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

- One AXI4-Stream handshake and a 32-sample FIFO per antenna, with samples joined by index behind the FIFOs, so sources up to 32 samples apart stay aligned sample for sample; `STATUS.ANT_FULL` shows which antennas wait.
- 64-bin 2x-oversampled polyphase filter bank with a loadable 768-tap prototype, radix-2^2 streaming FFT, 35 selectable bins and per-(carrier, slot) AGC switched at guard strobes.
- 35 NCO contexts with a second-order frequency loop and a per-carrier acquisition gear (a programmable number of estimates at a larger gain, restarted on a retune), and a cubic Farrow resampler at exactly 65/48 with a per-carrier timing loop applied as a bounded ramp in the guard period. Both loops hold up to two estimates per carrier, each until its own guard strobe, so windows that close early lose none.
- Quarter-symbol TDMA frame model per carrier, capture windows up to 188 symbols into double-buffered burst memory, frame-boundary commits of shadowed settings, drops counted when the back end falls behind. A disabled carrier keeps its frame phase and finishes its last window with a record. Input stalls of 2,048 cycles or more are counted, flagged in every record whose window spans one, and raise a status bit and an interrupt.
- Blind TSC and modulation detection by a sign-only sliding correlator over 46 lags, decided on lag energy above a noise floor, sub-sample timing from a parabola on log energy, and same-midamble ambiguity decisions against a far floor that follows the chosen midamble's own sidelobes. The sync unit screens out empty windows loosely, and the channel estimator decides presence on the strongest window energy against both the region energy and the residual of its LS fit.
- Least-squares channel estimate of up to 7 taps per T/2 stream from a loadable pseudo-inverse, on the LS window of least residual among every start that holds the strongest correlation lag, residual covariance under one block exponent per burst, SNR, C/I and a per-burst frequency estimate refined three times, unbiased within ±5 kHz.
- MON4 space-time combiner: inverse QR-RLS over 4 antennas x 2 T/2 taps with Givens rotations from prefix sums (17 cycles per update), trained on a reference built from the whitened antenna channels and continued decision-directed over both halves.
- MMSE-DFE prefilter per burst half, solved by Cholesky, and a DDFSE equalizer (8 states for 8PSK, 2 for GMSK) with max-log soft output relative to the decision, so no soft-bit sign contradicts it.
- Records with 6-bit soft bits, timing, frequency, SNR, C/I, EVM, training errors, power and a 64-bit timestamp naming the last input sample of the bank frame that made the window's first sample, sent as AXI4-Stream (MON1) or written by a 128-bit AXI4 master into four descriptor rings with overrun counts and error stop (MON4). Register map, record format, rings and resets are in `doc/interface.rst`.

## Measured results

Figures below were measured by the make target named with them, on this tree unless the row says otherwise. Rows marked RTL 8ed2795 were measured before the channel estimator chose the LS window. Their tests in `make test` pass on this tree in CI (commit a0cd277), and the figures were not taken again. Detection figures hold for the midamble set named with them (Sync and detection, Target). The full list of misses is in `doc/known_issues.rst`.

| figure | result | target | measured by |
|---|---|---|---|
| equalizer cycles per 8PSK burst | 2,168 at most (3,504 for a lone half of 97 to 122 data symbols, missed) | 3,000 | `make test-equalizer_8psk`, `make test-equalizer_lopsided` |
| sync cycles per burst, 4 antennas | 2,096 at most | 4,000 | `make test-sync_cycles_a4` |
| channel estimator cycles per job, with the placement search and the presence decision | 4 antennas 2,491 at most over every L and candidate count, 2,685 at L = 7 with 14 candidates and the memory ready 25 % of cycles (latency 8); 1 antenna 2,415 | 4,000 | `make test-chanest_search4`, `make test-chanest_searchbudget4`, `make test-chanest_search1` |
| prefilter cycles per burst | 1,770 | 4,000 | `make test-prefilter_bursts` |
| timing, modulation and TSC right at Eb/N0 3 dB, single path, after the channel estimator's presence decision, with the sync testbench's random midamble sets (autocorrelation sidelobes at most 4 up to 14 symbols, cross-correlations at most 9) | MON4 20,000 of 20,000 (95 % lower bound 99.985 %), MON1 19,868 of 20,000 (99.34 %, 95 % bounds 99.22 to 99.44 %, missed) | 99.5 % | `make sync-rates` |
| same, multipath profiles (measured beside the target, modulation and TSC) | MON4 98.78 % (urban6) to 100 %, MON1 84.35 % (urban6) to 99.30 % (late5) of 4,000 each | 99.5 % | `make sync-rates` |
| empty windows reported as bursts | MON4 0.24 %, MON1 0.57 % of 20,000 | 1 % at most | `make sync-rates` |
| MON4 top level, detection-target bursts flagged ambiguous | project's midambles 0 of 244 and 1 of 1,012; a random set 0 of 244 and 0 of 1,012; RTL 8ed2795 | 0.5 % at most | `make test-mon4_detect`, `make test-mon4_detect_random`, `make regress` (`mon4_detect_long`, `mon4_detect_random_long`) |
| same-midamble interferer 8 to 16 symbols away flagged ambiguous | MON4 797 of 800 (99.6 %, one pair above the test's limit, RTL 8ed2795), MON1 76.0 % of 800 (missed) | 99.5 % | `make test-sync_cochannel_a4`, `make test-sync_cochannel_a1` |
| bursts of the detection target flagged ambiguous, after the channel estimator's presence decision | project's midambles MON4 0.13 %, MON1 0.07 % of 3,000, a random set 0.03 % and 0.13 %; project's midambles beside the pairs 0.20 % and 0.17 % of 3,000 (model, project's set, 20,000 per build: 0.15 % and 0.22 %); RTL 8ed2795 | 0.5 % at most | `make test-sync_target_a4`, `make test-sync_target_a1`, `make test-sync_cochannel_target_a4`, `make test-sync_cochannel_target_a1`, `make sync-ambiguity-study` |
| all 35 carriers aligned, every slot captured | 0 drops over 3 frames (scheduler alone) | no drop | `make test-scheduler_aligned` |
| MON4 top level, all 35 carriers aligned, every slot busy for one frame, four rings | 280 records, 38 bit errors against the model's 40 (limit 83); RTL 8ed2795 | no drop | `make test-mon4_aligned_frame` (the two-frame `make test-mon4_aligned` is in `make regress`) |
| MON1 loops with consecutive slots through a 140-symbol window, full-rate input | 21 records equal to the model's, `LATE_COUNT` 0; RTL 8ed2795 | every estimate applied | `make test-top_shortwindow` |
| MON1 timestamps at full-rate input with four 6,000-cycle gaps | every one of 45 timestamps and steps equal to the model's bank frame; RTL 8ed2795 | exact in step | `make test-top_fastinput` |
| input stalls at the top level | MON1: gaps counted, in `STATUS`, `IRQ_STATUS` and `irq`, records flagged as the model flags them, a short gap not counted; MON4: one antenna's `tvalid` held low for 5,000 cycles, then two for 20,000, each seen in `STATUS` 2,495 cycles into the gap, 12 records as the model's; RTL 8ed2795 | as specified | `make test-top_stall`, `make test-mon4_stall` |
| MON4 with every antenna's `tvalid` staggered at random, within the FIFO bound and beyond it, and `rst_n` and soft resets under it | 14 and 24 records equal to the model's, `tready` low on an antenna 32 samples ahead, `STATUS.ANT_FULL` as the FIFO levels; RTL 8ed2795 | records as the model's | `make test-mon4_skew`, `make test-mon4_skew_reset` |
| MON4 top level, all 35 carriers at Eb/N0 3 dB: timing, modulation and TSC right, carriers without a neighbour bin | with the project's own eight midambles (aperiodic autocorrelation sidelobes up to 10 within 14 symbols, cross-correlations up to 17): 862 of 862 (95 % lower bound 99.65 %), 298 of 298 beside a neighbour, model the same; one record check of 206,990 fails (carrier 27, frame 31, slot 0, training errors) | 99.5 % | `make top-rates-mon4` (commit 2e34524) |
| MON1 top level, same | with the project's own eight midambles: 2,095 of 2,106, 99.48 % (95 % bounds 99.14 to 99.71 %, missed), model the same; every record check passes | 99.5 % | `make top-rates` (commit 2e34524) |
| MON1 raw bit errors against the model, both counted from the record's soft values | 1,268 against 1,248 (`top_random`, limit 1,470) and 4,395 against 4,393 (`top_aligned`, limit 4,807), every record compared field by field with the frequency error exact; RTL 8ed2795 | F m + 3 √(F m), the 0.3 dB target at these counts | `make test-top_random`, `make test-top_aligned` |
| MON4 interferer bursts, bit errors against the model | 35 against 28 (limit 61); RTL 8ed2795 | F m + 3 √(F m) | `make test-mon4_interferer` |
| MON4 top-level raw BER at ±1 kHz, multipath, GMSK | +0.03 dB from the model (95 % interval −0.02 to +0.11) on the earlier 6-frame scene without the loop's gear; the 16-frame scene with the gear has not finished | 0.3 dB | `make ber-top` |
| same, 8PSK | not measured at the top level. The model's floor was traced to a scene that put every 8PSK burst on two profiles and to TSC blind detection errors on weak_lead; on the corrected scene the model reaches 1e-2 on single, two_path and urban6, and weak_lead floors at 8.0e-3 to 1.1e-2; earlier tree | 0.3 dB at 1e-2 | `make ber-floor` |
| frequency loop with its gear (ka 2 for 16 estimates, then kp 6, ki 13), model | pull-in from ±1 kHz in 12 frames; 8PSK BER 0.44 dB (10 dB) and 0.49 dB (11 dB) worse than with the NCO at the exact offset; earlier tree | 0.5 dB | `make loop-study`, `dv/top/gen_ber_top.py sweep` |
| MON4 top-level bit errors against the model, loop held, GMSK 5 dB and 8PSK 12.5 dB, corrected scene | GMSK 97 against 88, 8PSK 195 against 204 (88 records field by field); RTL 8ed2795 | sign-flip chance above 0.001 | `make test-mon4_ber` (in `make regress`) |
| MON4 back-end BER at 1e-2 against the model | GMSK multipath +0.00 dB, 8PSK multipath −0.05 dB, 8PSK flat +0.01 dB; earlier tree | 0.3 dB | `make ber` |
| 8PSK flat BER above AWGN theory with the 6.02 dB array gain | block 3.63 dB, model 3.62 dB (the measured ladder's budget, not a target); earlier tree | none stated | `make ber`, `make ber-ladder` |
| combiner SINR against Wiener, two-wave case, λ = 1 (GMSK 10/20 dB, 8PSK 10/20 dB), narrowed words | 0.22 / 0.21 / 0.42 / 0.22 dB on 48 bursts | 0.5 dB | `make test-combiner_two_wave` |
| MON4 top level, two-wave case at Es/N0 20 dB, co-channel burst from −40° at C/I 0 and −6 dB, AGC at its target and off at a fixed gain near full scale | no bit error in the 3,016 and 8,236 bits of the bursts detected as sent (12 of 24 and 37 of 45; sync takes most C/I −6 dB bursts wrongly, as the model does); RTL 8ed2795 | essentially none | `make test-mon4_two_wave_agc`, `make test-mon4_two_wave_fixed` |
| 8PSK at Es/N0 30 dB on late5 (a −10 dB path 5 symbols before the main path) and on urban6, bursts detected as sent | late5: MON1 3 of 12,528 hard bits wrong, all in one burst (missed, the frequency loop is steered by the 7-tap fit's bias; known issues), MON4 none; urban6: 1 wrong bit in each build | at most 1 per burst | `make test-top_late5`, `make test-mon4_late5`, `make test-top_urban6`, `make test-mon4_urban6` |
| combiner at λ = 0xE000, the lower end of the register's range, two-wave case | every cell within 0.01 dB of the fixed-point model, invariants held | 0.1 dB of the model | `make test-combiner_lambda_low` |
| combiner cycles per job in a stream | 3,892 at most | 4,000 | `make test-comb_stage` |
| combiner cycles for the first job into an empty stage | 4,466 (4,484 for GMSK, L = 5) | 4,500 | `make test-combiner_flow`, `make test-comb_stage` |
| combiner area at 360 MHz | 443,841 cells, met by 73 ps (missed) | 300,000 cells | `make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f` |
| MON1 synthesis at the slow corner, 2,778 ps, slow port range | met by 106 ps on the layout estimate, 678,905 cells | met | `make synth` |
| MON4 synthesis at the slow corner, 2,778 ps, slow port range | met by 57 ps on the layout estimate, 1,175,899 cells; a path inside the kept reference lane is listed in the known issues | met | `make synth SYNTH_TOP=pyr_mon4_top SYNTH_FLIST=rtl/mon4.f SYNTH_DIR=build/synth_mon4` |
| DMA: 35 records of 416 bytes back to back | 48,513 cycles worst | 207,690 | `make test-dma_backpressure` |
| line and branch coverage of the RTL, `make test` set alone | 99.0 % and 98.2 % | 90 % | `make coverage` after `make test` |
| formal proofs (regions, index bound, dispatch order, equalizer banks, DMA rings, stream output, antenna join) | 12 of 12 tasks pass, all unbounded | all | `make formal` |
| layout, unit by unit (the combiner by its seven submodules), each corner with its own port range | 21 of 21 units routed with no DRC and no unrouted net, setup and hold met at WC and BC (lowest: scheduler setup at WC 19.5 ps, comb_recomb hold at BC 7.0 ps), at RTL 553a59a or 1e24dbd, the sync unit at 95bf5ff and the channel estimator at 77d2091 | all | `make pnr-<unit>` |
| layout of the sync unit | 59,031 cells (69,721 routed, 16 RF 64x64), no DRC and no unrouted net, setup 367.3 ps and hold 52.2 ps at WC, 780.6 and 12.8 ps at BC, both proofs passed | all | `make pnr-sync` (commit 95bf5ff) |
| layout of the channel estimator with its placement search | 133,333 cells (161,383 routed, no macro), no DRC and no unrouted net, setup 478.0 ps and hold 45.3 ps at WC, 782.6 and 9.7 ps at BC, both proofs passed | all | `make pnr-chanest` (commit 77d2091) |
| equivalence of routed units, RTL to synthesized and synthesized to routed | 21 of 21 units proved at the RTL they were laid out from | proved | `make pnr-<unit>` |
| MON1 with channelizer, prefilter, equalizer and demapper as netlists, from x | 2,577 checks and 14 records pass, every control output known on 1,414,481 edges; earlier tree | pass | `make test-top_directed_gates` |
| MON4 with combiner, prefilter, equalizer and demapper as netlists, from x | records passed; the rerun after the DMA's reset fix stopped at the script's 900 s limit; earlier tree | pass | `make test-mon4_directed_gates` |
| MON1 and MON4 RTL from x | records pass (8 and 11) and every control output is known; RTL 8ed2795 | pass | `make test-top_directed_xstart`, `make test-mon4_directed_xstart` |
| CI on two cores | 48 min 31 s (commit a0cd277); 22 min 20 s on six cores (commit 5f39e4b) | 75 min | `.ci/run` under `taskset -c 0,1` and `taskset -c 2-7` |

## Layout of the repository

- `rtl/` one module per file, prefix `pyr_`, a folder per unit with `rtl.f` and `chk.f` (bound checkers), `rtl/mon1.f` and `rtl/mon4.f` for the two builds.
- `dv/` unit testbenches (`dv/unit`), the MON1 and MON4 top-level testbenches (`dv/top`), bus-functional models (`dv/bfm`), the double-precision reference model (`dv/model`), the back-end BER bench (`dv/ber`), coverage (`dv/coverage`), formal proofs (`dv/formal`), mutants (`dv/mutants`).
- `doc/` specification, interface, design review, test plan, known issues, synthesis and layout notes.
- `syn/` timing constraints and the layout settings (`syn/pnr`). `tools/` everything specific to the team's synthesis, layout, simulation and equivalence tools, with their versions in `tools/README.rst`.
- `include/pyr_regs.h` the register header for software.

## Running

```
make ci          # lint, elab, test, coverage, formal and mutants, as CI runs them (.ci/run)
make test        # all tests of CI; make test-<name> runs one, make list names them
make regress     # the multi-frame top-level runs, outside CI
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

The test command for CI is `make ci`. `.ci/run` on a clean clone with an empty HOME took 48 minutes 31 seconds on two cores (`taskset -c 0,1`, commit a0cd277), with 325 passed, 0 failed and 8 known failures apart. Every top-level case except `top_directed` and `mon4_directed` runs in the four-state simulator (`tools/README.rst`). The multi-frame runs are in `make regress`. Its last whole run (commit f3db314) passed the five it then held (`top_agc`, `top_enable`, `top_geometry`, `mon4_aligned`, `mon4_ber`), and the two detection-target runs added since (`mon4_detect_long`, `mon4_detect_random_long`) passed at RTL 8ed2795 (1 and 0 flags of 1,012), run alone; the whole set was not run again. Measurement runs (`make sync-rates`, `make top-rates`, `make top-rates-mon4`, `make ber-top`, `make ber`, `make loop-study`) stay outside CI. It needs Verilator 5.052, slang, SymbiYosys with Yosys, Python 3 with NumPy, and the tools named in `tools/README.rst`.
