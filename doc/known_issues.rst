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
     - One antenna on a single path reaches 98.8 % of 20,000 bursts (target 99.5 %) at Eb/N0 3 dB (``make sync-rates``). The GMSK timing fit's spread at one antenna is 50/256 sample, so about 1.1 % of bursts land beyond half a sample whatever the thresholds, and 0.5 % are lost to no-burst at the threshold that keeps false alarms under 1 %.
   * - ``sync_rate_multi_a4``
     - Four antennas on the multipath profiles reach 99.75 to 100 %, but urban6 reaches 98.78 %, from wrong modulation or TSC and 0.6 % no-burst.
   * - ``sync_rate_multi_a1``
     - One antenna on the multipath profiles reaches 69.5 to 97.2 %, mostly bursts below the no-burst threshold. No statistic tried in the model does better at a false-alarm rate of 1 %.
   * - ``sync_cochannel_a4``
     - An equal-power interferer with the same midamble 8 to 16 symbols away is flagged ambiguous in 98.9 % of 800 pairs (target 99.5 %).
   * - ``sync_cochannel_a1``
     - The same case with one antenna is flagged in 64.6 %, because the two bursts' cross term hides the weaker peak.
   * - ``combiner_flow``
     - The first job through an empty combiner takes 4,466 cycles from transfer to output, against the 4,000-cycle stage budget. The reference (393 cycles) cannot start before the transfer that brings the channel result, and the recombination (about 260 cycles) needs the final weights. Jobs behind it take at most 3,892 (``comb_stage``). Starting the reference during the load would need an interface change and would still leave about 4,106 cycles.

Missed targets and weaknesses
-----------------------------

- **Detection at the top level.** ``make top-rates`` was not run after the sync rework. Before it, the MON1 top level measured 96.19 % against 96.28 % for the model. In the model, the whole gap to the burst-level figure came from the three carriers the case puts on even bins and their six neighbours, which lose about 1.3 dB of SNR to the neighbour's spectrum in the prototype's transition band. The case, not the receiver, is the cause, and the case has not been changed. MON1 GMSK at one antenna reaches only 95 to 97 % at the burst level in the model too.
- **Same-midamble interferer closer than 7 symbols.** It is never flagged ambiguous. It shows only in the training errors and the EVM.
- **Timing-loop gate.** The timing estimate now passes the frequency loop's gate, but no test alternates good and low-quality bursts on one carrier.
- **Combiner area.** The combiner alone is 492,857 cells at 360 MHz (``make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f``), 1.6 times the 300,000 cells aimed at. Multiplier sharing and narrower multiplier pieces took it from 584,387. The breakdown, the steps tried and the steps left are in the synthesis notes.
- **Combiner word widths.** The widths have not been derived from the model's error budget, and the combiner's DFE solver is not shared with the prefilter's.
- **Combiner with a strong interferer.** No combiner test has a co-channel interferer 10 dB or more above the desired signal, because sync locks onto the stronger burst in the generator.
- **Combiner at low SNR.** The two-wave SINR loss rises to 1.1 to 1.5 dB for 8PSK at 0 to 5 dB SNR, from decision errors in the decision-directed halves. The target applies at 10 and 20 dB.
- **Equalizer cycles on lopsided layouts.** A layout whose longer half has 97 to 122 data symbols takes up to 3,504 cycles (``equalizer_lopsided``), above the 3,000-cycle target. The target is met for a longer half of at most 96 symbols, which includes the normal burst.
- **BER against AWGN theory.** On the back-end chain (``make ber``) 8PSK on a flat channel reaches 1e-2 at 4.90 dB, 3.63 dB above single-antenna AWGN theory with the 6.02 dB array gain (the model is 3.62 dB above). The measured ladder (``make ber-ladder``) puts 0.83 dB on the pulse, 0.40 dB on the DDFSE front end, 1.34 dB on the LS channel estimate and 0.96 dB net on the combiner. Tap thresholding and a decision-directed re-estimate of the channel each gained about 0.4 to 1 dB in single model runs and are not in the units.
- **BER at ±1 kHz.** With ±1 kHz left at the back-end input both block and model are near a BER of 0.3, because nothing inside a burst corrects the offset. The offset condition of the BER target rests on the frequency loop, and the top-level BER with the loop running has not been measured at 1e-2.
- **Interferer bursts at the MON4 top.** ``mon4_interferer`` makes 53 bit errors against the model's 45, both counted from the record's soft values. The excess is one burst where the decision-directed combiner meets a zero-margin decision. The model's combiner on the block's loaded burst makes 12 errors there and the block 10, so no fault is shown.
- **Top-level bit-error limit.** The top-level benches still allow 1.4 times the model's errors plus 16. The limit of the 0.3 dB target at the benches' error counts, F m + 3√(F m) with F from a model run at 0.3 dB less SINR, is derived in the top-level test note (1.10 m, 1.08 m and 1.69 m for ``top_random``, ``top_aligned`` and ``mon4_interferer``) and not yet applied.
- **Reference model.** The channelizer, AGC, NCO and resampler have integer modes, and at the top level the model follows the unit documents. The sync unit, channel estimator and combiner have no integer mode in the top-level model, so several record fields keep wide tolerances (frequency ±40 Hz, SNR ±1 dB, EVM ±2 dB, timestamp ±96). The model rounds soft values half to even, and its loops run on its own estimates, so its NCO phase drifts an LSB or two from the block's once a loop has moved.
- **Minimum phase of the shortened channel.** The 16-tap feedforward filter leaves a root of b outside the unit circle in 7 % of channels at 20 dB and 30 % at 30 dB, in double precision as in fixed point. Energy in the first two taps still rises from 0.39 to 0.75 or more.
- **Frequency estimate range.** The estimate is refined three times and is unbiased within ±5 kHz. Beyond that the first estimate is too far off (at 12 kHz its sign was right on only 22 to 38 % of bursts). At 3 dB SNR the refinements raise its spread 1.15 to 1.5 times.
- **C/I and same-midamble interferers.** An interferer with the same midamble within the tap span is fitted into the taps and is not seen by C/I in either build (MON1 reads 27.7 dB at SNR 30 dB and a true C/I of 0 dB). MON4 C/I reads about 7 dB above SNR with no interferer. MON1 C/I is C/(I+N) and equals the SNR.
- **Disabling a carrier loses its last burst.** At the default window geometry the window of the last slot before a disable is closed without a record at the idle tick and counted in ``SUPPRESS_COUNT``. The channelizer stops the carrier's words about 24 quarter symbols after the commit, but the window needs them up to quarter symbol 5047. Keeping the burst needs the channelizer to hold a disabled carrier's words until its slot 2 strobe.
- **Carrier without words while enabled.** An enabled carrier whose words stop for more than 2,048 cycles keeps its windows open across the gap. Only windows of disabled carriers are closed at the idle tick.
- **Short disable with a geometry change.** Changing ``WINDOW`` or ``GUARD`` with ``ENABLE`` low for less than a frame can make a second commit decision in one frame and count up to 7 suppressions that did not happen, because the rule asks for ``ENABLE`` low but not for how long.
- **Frame phase after re-enable.** A re-enabled carrier resumes its frame phase from its word count, so its frame timing is behind the air by the time it was disabled.
- **Idle-close corner cases untested.** No test reopens a region while its idle-close bank release is pending, or applies the soft reset with idle closes pending.
- **Formal sizes and progress.** The DMA ring proof runs on two rings of two slots and the dispatch proof on two carriers. Larger rings, rings 2 and 3, and 35 carriers at dispatch rest on the unit tests. The proofs are safety properties, so that a queued job or record eventually leaves rests on simulation. The DMA cover run takes about 4 minutes and is outside the formal stage (``make formal-dma_rings-cover``).
- **Dispatch checker in simulation.** It has not been seen failing on a deliberate bug in simulation, because the scheduler's own checker fires first.
- **Thin timing margin.** MON1 meets 2,778 ps at the slow corner by the synthesis estimate of the layout with 1 ps to spare and MON4 with 0 ps (``make synth``). Both latest paths start at the ``rst_n`` port. The scheduler's accumulator path now has 62 ps. Neither build has been placed and routed whole.
- **Demapper clear fan-out.** The demapper's worst path runs from the ``regs_dp_clear`` port through a fan-out of about 219 pins. It meets the clock by 136 ps in synthesis of the unit alone, but the margin moves from run to run.

Not yet built or not yet measured
---------------------------------

- **Layout.** ``make pnr`` lays out units one at a time (``doc/layout.rst``). See the layout note for which units pass each check. Neither build has been placed and routed whole.
- **Netlists in simulation.** Neither build's synthesized netlist has been simulated.
- **MON4 BER target at the top level.** ``make ber-top`` is not built, so the raw BER target has been measured on the back-end chain only.
