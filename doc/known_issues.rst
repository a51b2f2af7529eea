Known issues
============

This list holds every failing test, missed target, feature not yet built and weakness we know of, one line and a reason each. A test named in ``dv/known_failures.txt`` may fail without failing CI, and every such test is listed here.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - reason
   * - ``sync_rate_single_a1``
     - One antenna on a single path reaches 98.1 % (target 99.5 %) at Eb/N0 3 dB. Misses are wrong TSCs and fits just over half a sample. The double-precision model reaches 96 to 99.8 % on the same case, so the method itself falls short.
   * - ``sync_rate_multi_a4``
     - Four antennas on two-path, urban and weak-lead profiles reach 89.7 to 98.6 %. On the urban profile the broad correlation peak lets noise move the strongest lag along it.
   * - ``sync_rate_multi_a1``
     - One antenna on the multipath profiles reaches 70.7 to 88.6 %.
   * - ``sync_cochannel_a4``
     - An equal-power interferer with the same midamble is flagged ambiguous in 94 % of cases, not every case, at the reset ambiguity ratio.
   * - ``sync_cochannel_a1``
     - The same case with one antenna is flagged in 44 % of cases.
   * - ``combiner_flow``
     - The first job through an empty combiner takes 4,466 cycles from transfer to output, which the test holds to the 4,000-cycle budget. Jobs behind it take at most 3,892 (``comb_stage``, worst with L = 3), since the next job's reference and power and the last job's recombination overlap.
   * - ``combiner_two_wave``
     - On the two-wave case with λ = 1.0 two of the four cells (GMSK at SNR 20 dB, 8PSK at SNR 10 dB) are 0.52 dB from the Wiener SINR, against 0.5 dB. The block equals the double-precision model to 0.01 dB in every cell, so the method misses, not the fixed point.

Missed targets and weaknesses
-----------------------------

- **Detection at the top level.** ``make top-rates`` (35 carriers aligned, every slot over 4.3 frames, Eb/N0 3 dB) measures 96.19 % of bursts with the right modulation and timing within half a sample, against 96.28 % for the double-precision model and the 99.5 % target. All 280 slots a frame were sustained for four frames with no dropped burst. Three of its 1,155 records differ from the model on slot 7 (power by 0.5 to 0.6 dB, one low-quality flag), which points at a difference at the frame-boundary strobe that is not yet found.
- **Raw bit errors at the top level.** On random traffic the block makes 1.30 times the model's bit errors (``top_random``) and 1.35 times on aligned carriers (``top_aligned``), against a test limit of 1.4. The BER target of 0.3 dB from the double-precision model has not been measured.
- **Detection at Eb/N0 3 dB.** The 99.5 % target is met only with four antennas on a single path, a late burst and the ±8-symbol edges (``make sync-rates``). The blind TSC and modulation decision by a 14-lag window collects data correlation under wrong hypotheses. A shorter window measured better in the reference model and is the first thing to try.
- **No-burst decision with one antenna.** At the reset ratio 37.5 % of empty windows are reported as bursts in MON1. Four antennas gave no false alarm in 200 empty windows.
- **Frequency estimate bias.** The two half-midamble correlations read low because the LS fit absorbs part of the rotation: mean error 50 to 150 Hz at ±1 kHz and up to 1.2 kHz at ±5 kHz. It is good enough for the ±1 kHz pull-in and coarse above about 2 kHz.
- **Timing loop and quality.** Sync has no SNR, so the timing loop is updated by low-quality bursts, while the record's loops-updated flag follows the frequency loop's rule.
- **Equalizer cycles on lopsided layouts.** With the training sequence at one edge of the burst a lone half takes 27 cycles a step and the burst 3,503 cycles, above the 3,000 target. Normal-burst layouts take at most 2,167.
- **Minimum phase of the shortened channel.** The 16-tap feedforward filter leaves a root of b outside the unit circle in 7 % of channels at 20 dB and 30 % at 30 dB, in double precision as in fixed point. Energy in the first two taps still rises from 0.39 to 0.75 or more.
- **Channel estimator C/I in MON1.** The only pair of streams is the two T/2 phases of one antenna, whose noise is correlated, so C/I reads high without an interferer.
- **Reference model.** Only the channelizer has an integer mode, so the other units are compared at the top level with tolerances. The model differs from the unit documents in several places, and the top-level glue follows the unit documents: the resampler's start position, the timing loop's rounding, limit and gating, the frequency loop's rounding, MON1 noise and C/I, the no-burst threshold (the model's rule is 16 times the sync unit's), the soft-bit rounding and the EVM definition. The model's ``stream`` command also sets the noise 33 dB too low. These are to be brought into line with the specification.
- **Settings-changed flag after a soft reset.** The block reports 0 on the first record after a soft reset without a new commit, while the model reports 1. The specification does not decide it yet, and the top-level tests commit again after every soft reset.
- **Thin timing margin.** MON1 meets 2,778 ps at the slow corner by the synthesis estimate of the layout with 16 ps to spare (``make synth``). The latest path reads, adds and writes back one of the scheduler's 35 window power accumulators in one cycle. It has not been placed and routed.
- **Reads past 35-entry tables.** Elaboration warns that several per-carrier arrays of 35 entries are indexed by a 6-bit carrier number. Carrier numbers of 35 and above are filtered at the inputs, so the reads never happen, but synthesis is free to return any value for them.
- **Disabled carriers.** The channelizer sends no words for a disabled carrier, so the scheduler takes a pending commit for an idle carrier after 2,048 to 4,096 cycles without words. A window still open when its carrier is disabled completes across the gap when words return.
- **Large frame moves.** A commit that moves the frame offset by more than about ±550 quarter symbols repeats or skips the strobes of the last slot of the old frame.
- **No synchronous clear in the common FIFO.** Units that must flush on the soft reset carry their own queues.

Not yet built or not yet measured
---------------------------------

- **Layout.** ``make pnr`` lays out units one at a time (``doc/layout.rst``). Of seven units run, ``stream_out`` and ``dma`` pass every check. The equalizer, prefilter and register block end with router DRC violations at the pins of their 128x64 register-file macros, and the demapper and NCO route clean and meet timing at both corners but the equivalence check gives no answer within its budget. Six units have not been run, and neither build has been placed and routed whole.
- **BER against AWGN theory.** On the back-end chain (``make ber``) 8PSK on a flat channel reaches 1e-2 at 5.23 dB, 3.96 dB above single-antenna AWGN theory with the 6 dB array gain (the model is 3.62 dB above). The gap to the model's decisions on the flat channel is 0.34 dB, over the 0.3 dB target, while the gap to the model's own soft signs is 0.00 dB. The multipath curves meet the target (0.12 dB GMSK, 0.18 dB 8PSK).
- **BER at ±1 kHz.** With ±1 kHz left at the back-end input both block and model are near a BER of 0.3, because nothing inside a burst corrects the offset. The offset condition of the BER target therefore rests on the frequency loop, and the top-level BER with the loop running has not been measured at 1e-2.
- **Combiner area.** The combiner is 589,568 cells of MON4's 1,261,755 (``make synth``), more than the whole MON1 build. Its area has not been broken down or reduced.
- **Combiner forgetting factor.** In the reference model the two-wave case at SNR 20 dB misses the 0.5 dB SINR target by 0.04 dB with the reset forgetting factor (about 0.99) and meets it with 1.0. At 1.0 two cells miss by 0.02 dB (``combiner_two_wave``).
- **Interferer bursts at the MON4 top.** ``mon4_interferer`` makes 1.9 times the model's bit errors and passes through its allowance. The back-end chain is no worse than the model on the same loaded burst, so the difference lies upstream of the combiner (loaded burst or channel estimate) and has not been found.
- **Formal index bound.** The sample-index property of the region proof does not close and stays outside the formal stage (``make formal-index``).
