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

- **MON1 detection at the top level.** 99.15 % of 2,106 bursts on carriers without a neighbour bin are right (95 % bounds 98.74 to 99.45 %), so the 99.5 % target is missed (``make top-rates``). The model has the same figure on the same bursts, and every miss is a GMSK burst at one antenna, so this is the sync unit's one-antenna limit. Beside an equal-power neighbour 92.73 % of 729 are right. A narrower prototype of the same length (120 kHz) raised that to 98.41 % in the model but raised the clear carriers' 8PSK BER at 10 dB from 1.23 % to 1.42 %, so the reference prototype was kept.
- **Record checks of the rates runs.** ``make top-rates-mon4`` fails one check of 61,213: carrier 27, frame 31, slot 0, an 8PSK burst at 6.5 dB SNR with 10 training errors and EVM −5.9 dB where the model has 0 and −9.75 dB. The loaded samples have not been compared. ``make top-rates`` failed one check of 81,100 (carrier 16, frame 22, slot 7, gain 20 where the model had 25) and ``make ber-top`` two gains of the same kind. The model counted clips over the bank frames at the slot's own gain instead of over the measured samples, so a clip in a slot's tail stepped the next slot down. The block followed the scheduler document. The model is fixed, and neither run has been repeated since.
- **Same-midamble interferer closer than 7 symbols.** It is never flagged ambiguous. It shows only in the training errors and the EVM.
- **Combiner area.** The combiner alone is 443,841 cells at 360 MHz (``make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f``), 1.48 times the 300,000 cells aimed at. Narrowing the recursion's words to the error budget took it from 498,767. The next step is the reference unit's work store, behind 108-to-1 read multiplexers, to which synthesis attributes about half of the combiner's word-level gates. The breakdown and the steps left are in the synthesis notes.
- **Combiner solver and job banks.** The combiner keeps its own DFE solver and both banks of the channel result in flops. The two solves overlap by about 1,000 cycles in every stage period, and a RAM for the banks would delay the reference of a first job, which has 16 of its 4,500 cycles to spare (combiner document, Solver and job banks).
- **MON4 timing in the combiner's reference unit.** ``make synth SYNTH_TOP=pyr_mon4_top SYNTH_FLIST=rtl/mon4.f SYNTH_DIR=build/synth_mon4`` missed the clock by 221 ps from a lane address of the reference unit through its 108-to-1 work store read and the normalizing shift. The sequencer now registers each address decoded to a one-hot select, and the same run meets the clock with 78 ps to spare, with no path of the reference unit among the 20 it lists. The cycle counts did not change (393 for the reference, at most 3,892 per job in a stream and 4,419 to 4,484 for a first job into an empty stage, ``make test-comb_ref_cycles`` and ``make test-comb_stage``). The margin rests on one run, and MON4 has not been placed and routed.
- **Combiner recursion near λ's lower limit.** At λ = 0x4100 the combiner loses 13 to 28 dB against the Wiener solution in double precision, and the fixed-point recursion moves that by −7.7 to +2.3 dB a cell, because unexcited directions saturate the factor within a few updates. The budget holds at λ = 1, 0xFD71 and 0xE000.
- **Combiner with a strong interferer.** No combiner test has a co-channel interferer 10 dB or more above the desired signal, because sync locks onto the stronger burst in the generator.
- **Combiner at low SNR.** The two-wave SINR loss rises to 1.1 to 1.5 dB for 8PSK at 0 to 5 dB SNR, from decision errors in the decision-directed halves. The target applies at 10 and 20 dB.
- **Equalizer cycles on lopsided layouts.** A layout whose longer half has 97 to 122 data symbols takes up to 3,504 cycles (``equalizer_lopsided``), above the 3,000-cycle target. The target is met for a longer half of at most 96 symbols, which includes the normal burst.
- **BER against AWGN theory.** On the back-end chain (``make ber``) 8PSK on a flat channel reaches 1e-2 at 4.90 dB, 3.63 dB above single-antenna AWGN theory with the 6.02 dB array gain (the model is 3.62 dB above). The measured ladder (``make ber-ladder``) puts 0.83 dB on the pulse, 0.40 dB on the DDFSE front end, 1.34 dB on the LS channel estimate and 0.96 dB net on the combiner. Tap thresholding and a decision-directed re-estimate of the channel each gained about 0.4 to 1 dB in single model runs and are not in the units.
- **8PSK BER at ±1 kHz.** With the frequency loop at kp 2 and ki 5 the model's settled 8PSK BER stays near 4e-2 (5.1e-2 at 12 dB, 3.9e-2 at 14 dB), because the loop takes a quarter of each noisy per-burst estimate and its NCO word wanders 200 to 300 Hz. The 8PSK part of the BER target at 1e-2 therefore cannot be evaluated, and ``make ber-top`` fails its operating-point rule for 8PSK. At 14 dB the block is −0.15 dB from the model (−0.39 to +0.02). Loop gains for 8PSK have not been studied.
- **``make ber-top`` runs.** Only its first case (seed 9101) was run, step by step with the target's commands, not through the make target as a whole. Its record checks failed on 3 of 1,496 records: two gains after clipped slots, the model's fault described under the rates runs, and one 8PSK EVM 4.8 dB better than the model's, which has not been narrowed down.
- **``test-mon4_ber`` reach.** The short run in ``make test`` detects a GMSK loss of about 0.6 dB and about 10 % more 8PSK errors, not 0.3 dB. It holds the frequency loop, so the loop's share of the BER is measured only by ``make ber-top``. It takes about 9 minutes on a loaded machine.
- **Interferer bursts at the MON4 top.** ``mon4_interferer`` makes 34 bit errors against the model's 28, within the limit of 61. With an earlier model the excess sat on one burst where the decision-directed combiner meets a zero-margin decision, and the model's combiner on the block's loaded burst made 12 errors there against the block's 10.
- **Top-level bit-error limit.** The benches apply F m + 3√(F m) with F from model runs at 0.3 dB less SINR (top-level test note). Cases without their own run use F = 1.5, the steepest measured.
- **Reference model, loops.** Sync and the channel estimator run in the units' integers at the top level, but the CORDIC is specified only by its error bound. The model's frequency estimate can therefore differ within it, and a carrier is compared field by field only until that happens (52 of 271 records in ``top_random``). A bit-level CORDIC specification would let the model follow the loops.
- **AGC step without a clip in the model.** The model's gain step for a slot without a clip is computed in floating-point dB and rounded, not by the integer level and ``floor((err · 2041 + 2^15) / 2^16)`` of the scheduler document, so it can differ by one code in rare cases. No top-level test runs long enough to check a gain after a clipped slot (``top_agc`` runs 1.6 frames).
- **MON4 records against the integer model.** The MON4 generator still runs sync and the channel estimator in double precision, so MON4 records are checked by tolerance only. With the integer back end switched on in a copy of the tree, ``mon4_directed``, ``mon4_rings``, ``mon4_reset`` and ``mon4_interferer`` passed, but ``mon4_ber`` failed on one record whose carrier was still in step: ``freq_error`` −5,205,042 against the model's −5,320,413, a difference of 115,371 words against the CORDIC bound of 93,336. Whether the bound of one CORDIC holds for the refined estimate, or the block departs, has not been found, so the switch was not made.
- **Reference model, back end.** The selector, combiner, prefilter, equalizer and demapper are double precision in the top-level model, so EVM, training errors and soft values keep their tolerances. The combiner model has a fixed-point recursion, which the top level does not use. The prefilter, equalizer and demapper benches have bit-accurate models that have not been chained at the top level.
- **Minimum phase of the shortened channel.** The 16-tap feedforward filter leaves a root of b outside the unit circle in 7 % of channels at 20 dB and 30 % at 30 dB, in double precision as in fixed point. Energy in the first two taps still rises from 0.39 to 0.75 or more.
- **Frequency estimate range.** The estimate is refined three times and is unbiased within ±5 kHz. Beyond that the first estimate is too far off (at 12 kHz its sign was right on only 22 to 38 % of bursts). At 3 dB SNR the refinements raise its spread 1.15 to 1.5 times.
- **C/I and same-midamble interferers.** An interferer with the same midamble within the tap span is fitted into the taps and is not seen by C/I in either build (MON1 reads 27.7 dB at SNR 30 dB and a true C/I of 0 dB). MON4 C/I reads about 7 dB above SNR with no interferer. MON1 C/I is C/(I+N) and equals the SNR.
- **Disabling a carrier loses its last burst.** At the default window geometry the window of the last slot before a disable is closed without a record at the idle tick and counted in ``SUPPRESS_COUNT``. The channelizer stops the carrier's words about 24 quarter symbols after the commit, but the window needs them up to quarter symbol 5047. Keeping the burst needs the channelizer to hold a disabled carrier's words until its slot 2 strobe.
- **Carrier without words while enabled.** An enabled carrier whose words stop for more than 2,048 cycles keeps its windows open across the gap. Only windows of disabled carriers are closed at the idle tick.
- **Short disable with a geometry change.** Changing ``WINDOW`` or ``GUARD`` with ``ENABLE`` low for less than a frame can make a second commit decision in one frame and count up to 7 suppressions that did not happen, because the rule asks for ``ENABLE`` low but not for how long.
- **Frame phase after re-enable.** A re-enabled carrier resumes its frame phase from its word count, so its frame timing is behind the air by the time it was disabled.
- **Formal sizes and progress.** The DMA ring proof runs on two rings of two slots and the dispatch proof on two carriers. Larger rings, rings 2 and 3, and 35 carriers at dispatch rest on the unit tests. The proofs are safety properties, so that a queued job or record eventually leaves rests on simulation. The DMA cover run takes about 4 minutes and is outside the formal stage (``make formal-dma_rings-cover``).
- **Dispatch checker in simulation.** It has not been seen failing on a deliberate bug in simulation, because the scheduler's own checker fires first.
- **Timing margin.** MON1 meets 2,778 ps at the slow corner by the synthesis estimate of the layout with 14 ps to spare and MON4 with 78 ps (``make synth``). No latest path starts at ``rst_n`` any more. Synthesis draws its cells anew on any change of the text, and one MON4 run of the tree before the recursion's gain shift was moved missed by 195 ps on a register that the estimate launched 444 ps into its clock tree. Neither build has been placed and routed whole.

Not yet built or not yet measured
---------------------------------

- **Layout of the whole combiner.** The combiner is laid out by its seven submodule units. The logic of ``pyr_combiner`` outside them (job banks, arbiter, operand selection and the input buffer with 32 register files, about 30,000 cells) has no layout, because a run of the whole combiner (498,399 cells) did not get past detailed placement in a session on two cores. Its proof of the RTL against the synthesized netlist passed (1,850 s) on the RTL before the recursion change, and its second proof was not run.
- **Layout rows and settings.** Every laid-out unit passes every check (``make pnr-<unit>``), but the rows are of three settings of the second hold repair, and most units have not been laid out again with the present one (layout note). Neither build has been placed and routed whole.
- **Hold at input ports.** The selector, loader and scheduler meet input hold only behind long chains of hold buffers (the loader grows from 19,026 to 53,677 cells). The scheduler meets setup at WC by 10.8 ps and hold at BC by 6.1 ps. The SDC launches inputs from a clock with no latency, and whether the port budgets should include the tree's latency is a designer decision, because it would loosen the check as it stands.
- **Netlists in simulation.** Neither build runs whole as a netlist. MON1 runs with its channelizer, prefilter, equalizer and demapper as netlists and MON4 with its combiner, prefilter, equalizer and demapper (``make gates``). The MON4 channelizer stays RTL, because with it the run did not finish in 6,000 s. Checkers bound inside a unit that runs as a netlist are not part of those runs.
- **Prototype undefined after power-up.** The prototype coefficients have no reset, and the benches feed samples before loading them, so for the first eight frames after power-up the filter bank computes unknown bins. The RAM checker of the reorder buffer refuses those writes (512 per antenna) wherever the channelizer is RTL in a run from x, and ``make test-top_directed_xstart`` and ``make test-mon4_directed_xstart`` fail on it. No carrier is enabled before the prototype is loaded, so none of these bins reaches a carrier word. Clearing the prototype at reset would change the interface.
