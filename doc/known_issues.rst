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
     - One antenna on a single path, after the channel estimator's presence decision, misses 99.5 % at Eb/N0 3 dB in this test (99.0 % of 1,000 bursts at RTL 8ed2795). With the sync testbench's random midamble sets (sidelobes at most 4 up to 14 symbols, cross-correlations at most 9) the long run of ``make sync-rates`` gives 19,868 of 20,000 (99.34 %, 95 % bounds 99.22 to 99.44 %, target 99.5 %), and 99.75 % near the ±8-symbol edges. The misses are GMSK bursts whose timing lands beyond half a sample. The sync unit's timing fit has a spread of 48.5/256 sample at one antenna, and no estimator from the channel estimator's LS taps did better (``make sync-timing-study``). Two reworks of the detection have not reached the target, so it is missed in this release.
   * - ``sync_rate_multi_a4``
     - Four antennas on the multipath profiles reach 99.75 to 100 % of 4,000 bursts each in ``make sync-rates`` (modulation and TSC, the same midamble sets), but urban6 reaches 98.78 % (95 % bounds 98.45 to 99.05 %).
   * - ``sync_rate_multi_a1``
     - One antenna on the multipath profiles reaches 93.0 % on two_path, 81.3 % on urban6 and 92.6 % on weak_lead in this test, mostly bursts found empty by the channel estimator. ``make sync-rates`` (4,000 bursts each, the same midamble sets) gives 95.05 %, 84.35 %, 95.43 % and 99.30 % on late5.
   * - ``sync_cochannel_a1``
     - The same-midamble case with one antenna is flagged in 76.0 % of 800 pairs (target 99.5 %), because the two bursts' cross term hides the weaker peak. The far floor that follows the chosen midamble's sidelobes raised it from 56.1 %, and ``sync_cochannel_target_a1`` holds it at 67.0 % or more.
   * - ``sync_late5_a4``, ``sync_late5_a1``
     - On late5 at Es/N0 30 dB (a −10 dB path 5 symbols before the 0 dB path) the test asks the LS window to hold one lag before the lead path's noiseless peak to one lag after the main path's. On 3 (four antennas) and 9 (one antenna) of 2,400 bursts the window that the channel estimator chooses holds the lead path's peak lag but gives the spare lag to the main path's far side. The estimator model makes the same choice, because the main path's skirt one symbol out (about −9.7 dB of the main path) leaves more residual than the lead path's skirt half a symbol before its peak (about −12.2 dB).
   * - ``top_late5``
     - MON1, 8PSK on late5 at Es/N0 30 dB with the main path from +3 to +8 symbols: one of the 36 bursts detected as sent has 3 of its 348 bits wrong (3 of 12,528 in the case), where the case allows 1. Every record equals the model's. The frequency loop has drifted 55 Hz when that burst arrives (MON1 frequency estimate on late5, below), and with the frequency loop's gains at 0 the case has no wrong bit.
   * - ``combiner_invariants``
     - Job 33, a clean GMSK single-path burst with L = 4 at λ = 0xC000 (0.75, below the register's floor of 0xE000), fires the recursion's diagonal check 35 times, from update 107 to its last. The RTL follows the recursion document (Combiner diagonal at the factor's ceiling, below).

Missed targets and weaknesses
-----------------------------

- **MON1 detection at the top level.** With the project's own eight midambles (aperiodic autocorrelation sidelobes up to 10 within 14 symbols, cross-correlations up to 17), ``make top-rates`` gets 2,095 of 2,106 bursts right on carriers without a neighbour bin (99.48 %, 95 % bounds 99.14 to 99.71 %), so the 99.5 % target is missed (earlier tree, before the per-antenna input FIFOs, which change nothing for one antenna in step). The model has the same figure on the same bursts. All 11 misses are GMSK bursts at one antenna (8 timing only, 2 found empty, 1 with modulation, TSC and timing wrong). Beside an equal-power neighbour 692 of 729 are right (94.92 %). A narrower prototype of the same length (120 kHz) raised that to 98.41 % in the model but raised the clear carriers' 8PSK BER at 10 dB from 1.23 % to 1.42 %, so the reference prototype was kept. ``make top-rates-mon4`` gets 862 of 862 on clear carriers (lower bound 99.65 %) and 298 of 298 beside a neighbour.
- **Record check of the MON4 rates run.** ``make top-rates-mon4`` fails one check of 206,990: carrier 27, frame 31, slot 0, an 8PSK burst (TSC 6) with 10 training errors where the model has 0 (tolerance 2), EVM −5.9 dB against −9.75 dB and 131 bit errors against the model's 81. SNR, C/I, noise, timing and frequency error match exactly. The loaded samples have not been compared, so the cause is not known and the release has an unexplained record mismatch. ``make top-rates`` now passes every check (143,248 over 2,835 records), the earlier gain mismatch included.
- **LS window on long channels.** The channel estimator places the LS window at the start of least LS residual among every start that holds the strongest lag l* (sync document, Why these rules). A path that shares no window of 2L lags with l* is cut whatever the start, and with the main path near the ±8-symbol edges a lead path before the correlator's first lag is outside the search region altogether. Taking the least of up to 2L residuals reads an empty window's residual noise low, so more empty windows pass the presence decision. One antenna reports 0.57 % of 20,000 empty windows as bursts in ``make sync-rates`` and 0.70 % of 4,000 in ``sync_rate_single_a1`` (limit 1 %), and the model 0.67 % of 10,000 against 0.40 % with one window (``make sync-late5-study``).
- **MON1 frequency estimate on late5.** With one antenna the 7-tap fit biases the per-burst frequency estimate on late5 (model, 80 dB, main path 3 to 8 symbols late: 62 Hz rms with the best LS window, 0.2 Hz with 9 or 11 taps). In ``top_late5`` the estimates reach 118 to 270 Hz on a carrier at 0 Hz. The receiver has no phase tracking within a burst, so an NCO some tens of hertz off costs bits at the ends of both halves.
- **Early 8PSK bursts.** In the model an 8PSK burst whose main path lies more than about 5 symbols before the slot's nominal start loses its first bits on any profile, single path with the loops off included (errors at −6, −7 and −8 symbols, none from −5). The cause has not been looked for. It limits 8PSK within the ±8-symbol search, and the urban6 cases start at −4 symbols because of it.
- **Record alternatives.** No record of the top-level late5 and urban6 cases needed an alternative measurement set, so the 5 % residual margin of the record checks was not exercised there.
- **Same-midamble interferer closer than 7 symbols.** Below about 6.5 symbols it is not flagged ambiguous and shows only in the training errors and the EVM. From 6.5 symbols its main lobe reaches the first far lag and it is flagged on part of the pairs, which no bit-exact run has measured.
- **Ambiguity limit and the loaded midambles.** The limit of 0.5 % of the detection target's bursts flagged ambiguous is met on sets whose far response is at most 0.20 of the peak (sync document, Ambiguity rule), which the project's own set meets at 0.188. Two sets of uniformly random sequences beyond it (0.258 and 0.273) stayed within the limit in the model, but no set outside the property is qualified and no test loads one. GMSK alone is flagged on 0.25 % (MON4) and 0.43 % (MON1) of the project set's target bursts in the model. Every figure holds for L = 7; a shorter window flags more at the same ratio and has not been measured.
- **Same-midamble pairs with four antennas.** ``sync_cochannel_a4`` flags 797 of 800 pairs (99.6 %) on the testbench's set, one pair above its limit, which cannot tell 99.5 % from 99.2 %. On the project's set the model flags 97.9 % of 8,000 pairs (``make sync-ambiguity-study``), because all eight of its sequences have a sidelobe of 10 at 16 symbols where the far floor rises to about 0.26 of the peak, so the 99.5 % target is missed there.
- **Multipath bursts flagged ambiguous.** With the far floor that follows the peak's own sidelobes, the model flags up to 1.1 % of a multipath profile's bursts at 3 dB with the project's set and four antennas, and up to 2.0 % with one of the uniformly random sets (0.65 % and 0.25 % with the former flat floor), because a weaker path's sidelobes sit where the floor follows only the peak's. A flagged burst updates no loop. A floor that follows every strong path of the window has not been studied.
- **Combiner area.** The combiner alone is 443,841 cells at 360 MHz (``make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f``), 1.48 times the 300,000 cells aimed at. Narrowing the recursion's words to the error budget took it from 498,767. The next step is the reference unit's work store, behind 108-to-1 read multiplexers, to which synthesis attributes about half of the combiner's word-level gates. The breakdown and the steps left are in the synthesis notes.
- **Combiner solver and job banks.** The combiner keeps its own DFE solver and both banks of the channel result in flops. The two solves overlap by about 1,000 cycles in every stage period, and a RAM for the banks would delay the reference of a first job, which has 16 of its 4,500 cycles to spare (combiner document, Solver and job banks).
- **MON4 timing in the combiner's reference unit.** ``make synth SYNTH_TOP=pyr_mon4_top SYNTH_FLIST=rtl/mon4.f SYNTH_DIR=build/synth_mon4`` missed the clock by 221 ps from a lane address of the reference unit through its 108-to-1 work store read and the normalizing shift. The sequencer now registers each address decoded to a one-hot select, and the same run meets the clock with 78 ps to spare, with no path of the reference unit among the 20 it lists. The cycle counts did not change (393 for the reference, at most 3,892 per job in a stream and 4,419 to 4,484 for a first job into an empty stage, ``make test-comb_ref_cycles`` and ``make test-comb_stage``). The margin rests on one run, and MON4 has not been placed and routed.
- **Combiner recursion near λ's lower limit.** The ``COMBINER`` register holds a write below 0xE000 (0.875) at 0xE000. Below about 0xDC00 unexcited directions saturate the factor and the fixed-point recursion departs from double precision (19.5 dB worst burst at 0xC800, 0.92 dB at 0xD800, ``make comb-rls-lambda-range``), and at 0xE000 it is within 0.02 dB (``combiner_lambda_low``).
- **Combiner diagonal at the factor's ceiling.** A weakly excited direction grows by λ\ :sup:`−1/2` per update and clips at the Q6.14 ceiling of the factor (31.99994). The clipped entries still feed the rotations, so the factor departs from the inverse correlation and can drive a diagonal entry to zero with no saturated input, and a zero diagonal stays zero for the rest of the burst. On job 33 of ``combiner_invariants`` at λ = 0xC000 the factor clips from update 8 and c·L\ :sub:`jj` rounds to 0 at update 107. The same burst clips at 0xE000 and 0xE666 too (from updates 19 and 24, smallest diagonal 4,687 LSB in the RTL and 846 LSB in the fixed-point model) without reaching zero, and no bound keeps the diagonal off zero there. Four more integer bits of the factor (Q10.14) in the RTL and the model would mend it and are not built. At 0xE000 ``combiner_lambda_low`` passes, with its 8PSK cell at 10 dB 5.87 dB from the Wiener solution and the RTL within 0.01 dB of the model.
- **Combiner with a strong interferer.** No combiner test has a co-channel interferer 10 dB or more above the desired signal, because sync locks onto the stronger burst in the generator.
- **Detection under a stronger co-channel burst.** With a burst of random symbols from −40° at C/I −6 dB, sync takes the wrong TSC or modulation on 11 of 16 bursts in ``mon4_two_wave_agc`` and 8 of 15 in ``mon4_two_wave_fixed``, in the block and in the model alike, so those bursts are lost before the combiner. At C/I 0 dB it errs on 1 of 38. The requirements set no figure for detection under a stronger interferer.
- **Interferer above the burst in the combiner model.** In the channel estimator's covariance study, with the interferer 6 dB above the burst, single bursts can lose up to 16 dB of SINR in the model's combiner whatever the form of the covariance (``dv/unit/combiner/cov_range_study.py``). The mean over a cell stays within the target but for the cell at −50 dBFS and SNR 20 dB (0.70 dB, one burst that both forms lose).
- **Saturated covariance mantissa.** No test builds a job whose largest residual sum rounds up to a saturated mantissa, so that corner of the rule in the channel estimator document rests on reasoning.
- **Combiner at low SNR.** The two-wave SINR loss rises to 1.1 to 1.5 dB for 8PSK at 0 to 5 dB SNR, from decision errors in the decision-directed halves. The target applies at 10 and 20 dB.
- **Equalizer cycles on lopsided layouts.** A layout whose longer half has 97 to 122 data symbols takes up to 3,504 cycles (``equalizer_lopsided``), above the 3,000-cycle target. The target is met for a longer half of at most 96 symbols, which includes the normal burst.
- **BER against AWGN theory.** On the back-end chain (``make ber``) 8PSK on a flat channel reaches 1e-2 at 4.90 dB, 3.63 dB above single-antenna AWGN theory with the 6.02 dB array gain (the model is 3.62 dB above). The measured ladder (``make ber-ladder``) puts 0.83 dB on the pulse, 0.40 dB on the DDFSE front end, 1.34 dB on the LS channel estimate and 0.96 dB net on the combiner. Tap thresholding and a decision-directed re-estimate of the channel each gained about 0.4 to 1 dB in single model runs and are not in the units.
- **8PSK BER at ±1 kHz.** The model's 8PSK floor on the ``make ber-top`` scene was traced (top-level test note, 8PSK floor in the model, ``make ber-floor``). The scene set profile and modulation from the same parity, so every 8PSK burst was on two_path or weak_lead. With that fixed the double-precision model reaches 1e-2 on the single, two_path and urban6 profiles. weak_lead floors at 8.0e-3 to 1.1e-2 from 3 or 4 of 187 bursts whose TSC blind detection takes wrongly (mostly TSC 7 taken as TSC 5) at every Eb/N0 from 3 to 40 dB. With true timing, modulation and TSC the BER falls to 1.1e-4 or less from 14 dB, and true taps, 11 taps, maximum-ratio combining and a full-state MLSE gain nothing more, so the floor lies in sync's detection over this midamble set and not in the 7-tap or 8-state structure. The detection change has not been studied. The loop's gear costs 0.44 to 0.49 dB against the NCO at the exact offset in the model, within the 0.5 dB allowed.
- **``make ber-top`` runs.** The operating points were placed again on the corrected scene (GMSK 5.0 dB, 8PSK 12.5 dB). The target has not been run to its end on this tree, so the 0.3 dB target is not measured at the top level with the gear and the corrected scene. Generating one of its cases takes about 28 processor minutes. On the model alone its first case gives settled 8PSK 1.39e-2, 1.14e-2 and 1.27e-2 at 12.0, 12.5 and 13.0 dB, so its 8PSK operating-point rule is expected to fail until the weak_lead detection errors are removed. The last block figures, from the first case of the 6-frame scene before the gear, had GMSK at +0.03 dB (−0.02 to +0.11).
- **``test-mon4_ber`` reach.** The run (now in ``make regress``) detects a GMSK loss of about 0.6 dB and about 10 % more 8PSK errors, not 0.3 dB. It holds the frequency loop, so the loop's share of the BER is measured only by ``make ber-top``. It takes about 11 minutes. On the corrected scene it passed with GMSK 97 block errors against the model's 88 and 8PSK 195 against 204.
- **Interferer bursts at the MON4 top.** ``mon4_interferer`` makes 30 bit errors against the model's 28, within the limit of 61. With an earlier model the excess sat on one burst where the decision-directed combiner meets a zero-margin decision, and the model's combiner on the block's loaded burst made 12 errors there against the block's 10.
- **Top-level bit-error limit.** The benches apply F m + 3√(F m) with F from model runs at 0.3 dB less SINR (top-level test note). Cases without their own run use F = 1.5, the steepest measured.
- **Reference model, loops.** Sync and the channel estimator run in the units' integers at the top level, and the model's CORDIC follows the estimator's bit by bit, so both builds compare timing, SNR and ``freq_error`` exactly while a carrier is in step with the model. A record at another gain or with a clipped sample is compared by tolerance, and so is every later record of a carrier whose loops took a different estimate. The MON4 C/I is still held to the CORDIC's bound and the MON4 noise to one step.
- **AGC step without a clip in the model.** The model's gain step for a slot without a clip is computed in floating-point dB and rounded, not by the integer level and ``floor((err · 2041 + 2^15) / 2^16)`` of the scheduler document, so it can differ by one code in rare cases. No top-level test runs long enough to check a gain after a clipped slot (``top_agc`` runs 1.6 frames).
- **MON4 records against the integer model.** The ``mon4_ber`` record that failed when the integer back end was first tried at MON4 (carrier 29, frame 1,768,349, slot 1, ``freq_error`` −5,205,042 against −5,320,413) came from the model, whose CORDIC was then held only to its bound. The bit-exact model gives the block's value. On that record the derotation by the second pass's step (39,936 words) changes none of the 160 samples (within ±337, 3 fraction bits), because the 13-bit phase moves them by less than half an LSB, so passes 2 to 4 give the same step, in the block and in the model.
- **Reference model, back end.** The selector, combiner, prefilter, equalizer and demapper are double precision in the top-level model, so EVM, training errors and soft values keep their tolerances. The combiner model has a fixed-point recursion, which the top level does not use. The prefilter, equalizer and demapper benches have bit-accurate models that have not been chained at the top level.
- **Minimum phase of the shortened channel.** The 16-tap feedforward filter leaves a root of b outside the unit circle in 7 % of channels at 20 dB and 30 % at 30 dB, in double precision as in fixed point. Energy in the first two taps still rises from 0.39 to 0.75 or more.
- **Frequency estimate range.** The estimate is refined three times and is unbiased within ±5 kHz. Beyond that the first estimate is too far off (at 12 kHz its sign was right on only 22 to 38 % of bursts). At 3 dB SNR the refinements raise its spread 1.15 to 1.5 times.
- **C/I and same-midamble interferers.** An interferer with the same midamble within the tap span is fitted into the taps and is not seen by C/I in either build (MON1 reads 27.7 dB at SNR 30 dB and a true C/I of 0 dB). MON4 C/I reads about 7 dB above SNR with no interferer. MON1 C/I is C/(I+N) and equals the SNR.
- **Filter memory after an input stall.** The stall flag marks windows that hold words from both sides of a stall. The first words after a stall are still computed partly from samples before it, for about 33 words (24 bank frames), and a window that opens among them is not flagged.
- **An antenna that never starts.** Stall detection waits for a first carrier word after each reset, so an antenna whose ``tvalid`` never rises after a reset, or that stops before a soft reset, holds the whole input without a stall being counted. ``STATUS.ANT_FULL`` shows which antennas wait for it, and software must watch it.
- **Shorter top-level cases in make test.** The cases of ``make test`` run about one frame after their set-up, so ``top_reset`` now requires 3, 1 and 3 records in its three segments, and gain steps between slots after a clipped slot are checked only in ``top_agc`` and the frame-long runs of ``make regress``.
- **Window lost to a geometry change.** A write to ``WINDOW`` or ``GUARD`` that moves a window's opening point from ahead of its carrier to behind it loses that window, at most one per carrier, and counts it only if it was due at the late opening. With ``ENABLE`` low around the change nothing is counted.
- **Loop restart in a disabling commit.** A commit that disables a carrier restarts its frequency loop at the guard strobe before the boundary, so the samples of its last window past that strobe (up to 127 quarter symbols, after the burst) are derotated by the restarted loop rather than the word the window opened with. The model follows the block. Found while fixing the bin of the last window, not tested on its own.
- **Unknown words on disabled carriers.** In runs from x, the bins that the filter bank computes before the prototype is written travel on disabled carriers. The NCO and resampler checkers require known words wherever a carrier in use can read them, the FIFO checker compares words with ``===``, and the 1R1W RAM checker accepts an unknown write to an address that has never held a known word. An unknown word that enters a FIFO, or a first unknown write to a RAM address, therefore no longer fails at that checker anywhere in the design, and must be caught by the checkers of the units around it or by the benches (channelizer document, Unknown words after the channelizer).
- **Model self-test.** ``model_selftest`` runs in ``make test``. Its MON1 urban6 burst at 40 dB is taken for TSC 3 instead of TSC 1 by the model, as by the unit's integer sync, because with one antenna the noise floor hides most of a spread channel's lag energy. The self-test then decodes that burst again with the right TSC and requires it exact, and a wrong detection on urban6 is counted without failing, which is weaker than the former rule. The model's expected values depend on the processor's vector instructions (NumPy uses fused multiply-add in array products), so another machine may differ in the last bits.
- **Test time limits on a loaded machine.** Every top-level case ends on its own cycle budget, and the wall-clock limits (1,800 s in ``make test``, 3,600 s in ``make regress``) only catch a simulator that hangs. The unit tests keep the 900 s limit, and two formal proofs needed more than their 600 s on a machine at a load of about 40.
- **Formal sizes and progress.** The DMA ring proof runs on two rings of two slots and the dispatch proof on two carriers. Larger rings, rings 2 and 3, and 35 carriers at dispatch rest on the unit tests. The proofs are safety properties, so that a queued job or record eventually leaves rests on simulation. The DMA cover run takes about 4 minutes and is outside the formal stage (``make formal-dma_rings-cover``).
- **Dispatch checker in simulation.** It has not been seen failing on a deliberate bug in simulation, because the scheduler's own checker fires first.
- **Timing margin.** MON1 meets 2,778 ps at the slow corner by the synthesis estimate of the layout with 106 ps to spare and MON4 with 57 ps, both with the slow corner's port range (``make synth`` on this tree). A MON4 run at RTL 95bf5ff (met by 64 ps) listed a path of −6.8 ps inside the kept module ``pyr_comb_ref_lane`` (``acc_init`` to ``acc_q``, a 39-bit carry chain from the port) while its verdict was met. The path was not traced, and the reference unit laid out alone meets setup at WC by 387.9 ps. Synthesis draws its cells anew on any change of the text. Neither build has been placed and routed whole.

Not yet built or not yet measured
---------------------------------

- **Layout of the whole combiner.** The combiner is laid out by its seven submodule units. The logic of ``pyr_combiner`` outside them (job banks, arbiter, operand selection and the input buffer with 32 register files, about 30,000 cells) has no layout, because a run of the whole combiner (498,399 cells) did not get past detailed placement in five hours on two cores. Its proof of the RTL against the synthesized netlist passed (1,850 s) on the RTL before the recursion change, and its second proof was not run.
- **Layout rows and settings.** Every unit of the layout note (21, the combiner by its seven submodules) was laid out again with each corner timed with its own port range and with the present settings, at RTL 553a59a or 1e24dbd, the sync unit at 95bf5ff and the channel estimator at 77d2091, and passes both corners, the router and both proofs (``make pnr-<unit>``). The scheduler keeps 19.5 ps of setup slack at WC on an input path and comb_recomb 54.6 ps. Neither build has been placed and routed whole.
- **Hold at the ports.** Hold binds at BC on registered outputs. A unit whose own clock tree is shallower than the neighbours' range pays hold buffers there (loader 17,289 for 19,045 cells of logic, selector 3,427 for 10,595). The repair reaches a clean extracted result only with a margin of 50 ps on registered outputs, because its wire estimate puts the unit's own tree up to 47 ps later than extraction finds it. Sign-off takes the margin off and times the constraints as written.
- **Netlists in simulation.** Neither build runs whole as a netlist. MON1 runs with its channelizer, prefilter, equalizer and demapper as netlists and MON4 with its combiner, prefilter, equalizer and demapper (``make gates``). The MON4 channelizer stays RTL, because with it the run did not finish in 6,000 s. Checkers bound inside a unit that runs as a netlist are not part of those runs.
