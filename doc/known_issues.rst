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
     - One antenna on a single path, after the channel estimator's presence decision, reaches 99.0 % of 1,000 bursts (95 % lower bound 98.3 %, target 99.5 %) at Eb/N0 3 dB, with 0.40 % of 4,000 empty windows reported as bursts. One burst was lost to no-burst, and the rest of the misses are GMSK bursts whose timing lands beyond half a sample. The sync unit's timing fit has a spread of 48.5/256 sample at one antenna (1.2 % of GMSK bursts beyond half a sample), and no estimator from the channel estimator's LS taps did better (``make sync-timing-study``).
   * - ``sync_rate_multi_a4``
     - Four antennas on the multipath profiles reach 99.75 to 100 %, but urban6 reaches 98.78 %, from wrong modulation or TSC and 0.6 % no-burst.
   * - ``sync_rate_multi_a1``
     - One antenna on the multipath profiles reaches 80.6 % (urban6) to 99.6 % (late5) of 300 bursts each after the channel estimator's presence decision (two_path 92.0 %, weak_lead 91.6 %, the ±8-symbol edges 99.3 %), mostly bursts found empty (57 of the 300 urban6 bursts, where the sync unit alone lost 29 % in the model).
   * - ``sync_cochannel_a4``
     - An equal-power interferer with the same midamble 8 to 16 symbols away is flagged ambiguous in 98.8 % of 800 pairs (target 99.5 %), measured after the channel estimator's presence decision.
   * - ``sync_cochannel_a1``
     - The same case with one antenna is flagged in 67.0 % of 800 pairs, because the two bursts' cross term hides the weaker peak, and 16.9 % of the pairs are found empty by the channel estimator.
   * - ``mon4_stall``
     - The case holds one antenna's ``tvalid`` low, then two. The block keeps ``tready`` high on all four inputs, as the interface's shared handshake states, and takes no sample while any ``tvalid`` is low. The other antennas' sources see ``tvalid`` and ``tready`` high, which AXI4-Stream counts as a transfer, so the bench's source model stops on unequal accepted counts (antenna 2 one behind antenna 0, at cycle 2,118,354). Either the interface asks the sources to hold their ``tvalid`` together, or ``tready`` must follow every ``tvalid``, which makes a path from input to output port. The records of the case were not reached.
   * - ``top_enable``
     - Records after a re-enable do not match the model. Run with a limit of 3,600 s outside CI, it failed 18 checks by cycle 5,500,000, the first on carrier 4, frame 1,610, slot 0, a record for which none of the model's 8 nearest window starts gives the same samples. Not yet narrowed down to the block or the model. The case runs 3.45 frames after a set-up of about 58,000 samples, some 6 million cycles, with its own limit of 2,700 s.
   * - ``top_geometry``
     - Passes on this tree (64 records, 399 to 420 s of processor time, 399 s of wall time on a quiet machine and 1,115 s on a loaded one, past the default limit of 900 s there), but has not yet passed in a CI run, where the model's enable path failed before a late merge fix. It leaves the list once it has passed in CI.

Missed targets and weaknesses
-----------------------------

- **MON1 detection at the top level.** Before the final no-burst decision moved to the channel estimator, 99.15 % of 2,106 bursts on carriers without a neighbour bin were right (95 % bounds 98.74 to 99.45 %), so the 99.5 % target was missed (``make top-rates``). The model had the same figure on the same bursts, and every miss was a GMSK burst at one antenna. Neither ``make top-rates`` nor ``make top-rates-mon4`` has been run to its end since the change. Beside an equal-power neighbour 92.73 % of 729 are right. A narrower prototype of the same length (120 kHz) raised that to 98.41 % in the model but raised the clear carriers' 8PSK BER at 10 dB from 1.23 % to 1.42 %, so the reference prototype was kept.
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
- **8PSK BER at ±1 kHz.** The frequency loop now has an acquisition gear (ka 2 for 16 estimates, then kp 6 and ki 13). In the model on the ``make ber-top`` scene it costs 0.44 dB at 10 dB and 0.49 dB at 11 dB against the offset in the NCO with the loop held, within the 0.5 dB allowed and with no margin. Above 11 dB the model's 8PSK BER flattens near 1.4e-2 with the loop held as well, so 8PSK does not reach 1e-2 on this scene, the target's condition cannot be evaluated there, and ``make ber-top`` fails its operating-point rule for 8PSK. The floor has not been traced. The per-burst estimate from the training sequence has a spread of 125 to 160 Hz for 8PSK and 310 to 335 Hz for GMSK at the operating points, and the 8PSK means of −5 to −29 Hz hint at a small bias that has not been pursued (carrier recovery document, section Loop design study).
- **``make ber-top`` runs.** The scene now has 16 frames with 96 slots of pull-in counted apart, because the gear needs 12 frames to settle in it. The target was started on the present design, and after 45 minutes it was still generating its two cases (the case generation alone runs the model four times over 16 frames of 32 carriers). It has not completed, so the 0.3 dB target is not measured with the gear. Of the top-level tests, ``mon4_directed`` passed with the gear, and ``top_directed`` reached its 900 s limit at cycle 500,000 with no error in 2,270 checks on a machine at a load of about 43, and has not been repeated. The last figures, from the first case of the 6-frame scene before the gear, had GMSK at +0.03 dB (−0.02 to +0.11) and 3 record mismatches, described in the top-level test note.
- **``test-mon4_ber`` reach.** The short run in ``make test`` detects a GMSK loss of about 0.6 dB and about 10 % more 8PSK errors, not 0.3 dB. It holds the frequency loop, so the loop's share of the BER is measured only by ``make ber-top``. It takes about 9 minutes on a loaded machine.
- **Interferer bursts at the MON4 top.** ``mon4_interferer`` makes 34 bit errors against the model's 28, within the limit of 61. With an earlier model the excess sat on one burst where the decision-directed combiner meets a zero-margin decision, and the model's combiner on the block's loaded burst made 12 errors there against the block's 10.
- **Top-level bit-error limit.** The benches apply F m + 3√(F m) with F from model runs at 0.3 dB less SINR (top-level test note). Cases without their own run use F = 1.5, the steepest measured.
- **Reference model, loops.** Sync and the channel estimator run in the units' integers at the top level, and the model's CORDIC follows the estimator's bit by bit, so both builds compare timing, SNR and ``freq_error`` exactly while a carrier is in step with the model. A record at another gain or with a clipped sample is compared by tolerance, and so is every later record of a carrier whose loops took a different estimate. The MON4 C/I is still held to the CORDIC's bound and the MON4 noise to one step.
- **AGC step without a clip in the model.** The model's gain step for a slot without a clip is computed in floating-point dB and rounded, not by the integer level and ``floor((err · 2041 + 2^15) / 2^16)`` of the scheduler document, so it can differ by one code in rare cases. No top-level test runs long enough to check a gain after a clipped slot (``top_agc`` runs 1.6 frames).
- **MON4 records against the integer model.** The ``mon4_ber`` record that failed when the integer back end was first tried at MON4 (carrier 29, frame 1,768,349, slot 1, ``freq_error`` −5,205,042 against −5,320,413) came from the model, whose CORDIC was then held only to its bound. The bit-exact model gives the block's value. On that record the derotation by the second pass's step (39,936 words) changes none of the 160 samples (within ±337, 3 fraction bits), because the 13-bit phase moves them by less than half an LSB, so passes 2 to 4 give the same step, in the block and in the model.
- **Reference model, back end.** The selector, combiner, prefilter, equalizer and demapper are double precision in the top-level model, so EVM, training errors and soft values keep their tolerances. The combiner model has a fixed-point recursion, which the top level does not use. The prefilter, equalizer and demapper benches have bit-accurate models that have not been chained at the top level.
- **Minimum phase of the shortened channel.** The 16-tap feedforward filter leaves a root of b outside the unit circle in 7 % of channels at 20 dB and 30 % at 30 dB, in double precision as in fixed point. Energy in the first two taps still rises from 0.39 to 0.75 or more.
- **Frequency estimate range.** The estimate is refined three times and is unbiased within ±5 kHz. Beyond that the first estimate is too far off (at 12 kHz its sign was right on only 22 to 38 % of bursts). At 3 dB SNR the refinements raise its spread 1.15 to 1.5 times.
- **C/I and same-midamble interferers.** An interferer with the same midamble within the tap span is fitted into the taps and is not seen by C/I in either build (MON1 reads 27.7 dB at SNR 30 dB and a true C/I of 0 dB). MON4 C/I reads about 7 dB above SNR with no interferer. MON1 C/I is C/(I+N) and equals the SNR.
- **Filter memory after an input stall.** The stall flag marks windows that hold words from both sides of a stall. The first words after a stall are still computed partly from samples before it, for about 33 words (24 bank frames), and a window that opens among them is not flagged.
- **Window lost to a geometry change.** A write to ``WINDOW`` or ``GUARD`` that moves a window's opening point from ahead of its carrier to behind it loses that window, at most one per carrier, and counts it only if it was due at the late opening. With ``ENABLE`` low around the change nothing is counted.
- **Set-up of the top-level tests.** A disabled carrier's commit is now taken at its next frame boundary once carrier words flow, about 58,000 input samples after the input starts. The top-level benches therefore feed zeros until their first commits are taken, about 235,000 extra cycles in MON1 and over 500,000 in MON4 for every top-level test. Committing before the first input sample (taken at once by the idle rule) would avoid it and has not been tried.
- **Bin change in a disabling commit.** A disabled carrier's bin follows its setting from the first boundary strobe after the disable, but the window of its last slot takes words up to quarter symbol 5047, 47 quarter symbols past the boundary. A commit that disables a carrier and changes its bin in one write therefore fills the last 47 quarter symbols of that window from the new bin. They lie past the end of a burst even at the latest timing (+8 symbols), but inside the prefilter's span. Found by reasoning, not tested.
- **Runs from unknown state.** ``make test-top_directed_xstart`` and ``make test-mon4_directed_xstart`` (outside ``make test``) pass their record checks (14 and 11 records) with every control output known, but now fail on checkers: every carrier's words are made in every frame, so the unknown bins computed before the prototype is written travel on disabled carriers through the NCO, the FIFO and the resampler, whose checkers compare clip flags and data with ``==`` and require known RAM write data (2,135 and 735 NCO and FIFO errors, 2,205 and 805 RAM errors). The reorder checker now checks data only for carriers in use, and the channelizer's own four-state runs pass. The downstream checkers have not been changed to follow.
- **Model self-test.** ``python3 -m pyrmodel.selftest`` fails on its MON1 urban6 GMSK case (116 of 696 bits wrong, a burst at 40 dB found empty), on this tree and on the tree before it. The self-test is not part of CI.
- **Test time limits on a loaded machine.** On a machine with a load of about 40 on eight cores the top-level tests (``mon4_directed``, ``mon4_rings``, ``mon4_reset``, ``mon4_interferer``, ``mon4_ber``, ``top_directed``) and two formal proofs passed their limits of 900 s and 600 s and needed 1,000 to 1,750 s. A loaded developer machine can therefore fail CI on time alone.
- **CI time on two cores.** ``.ci/run`` took 93 minutes 45 seconds on two cores (80 min 48 s in the test stage, running note) before the tests of this landing were added, against the 75 minutes that CI must stay within on such a machine and the half hour it aims at. Since then ``mon4_aligned`` (about 15 processor minutes), ``top_stall``, the three enable tests (which run into their limit of 900 s while they are known failures) and a longer set-up of every top-level test (below) have been added, so a two-core run now takes well over 120 minutes and would not finish in CI's time. The 13 top-level runs took 73 minutes of processor time and the 41 Verilator builds 41, and the lengths of the top-level cases are set in their generators. This landing's CI ran on eight cores.
- **Formal sizes and progress.** The DMA ring proof runs on two rings of two slots and the dispatch proof on two carriers. Larger rings, rings 2 and 3, and 35 carriers at dispatch rest on the unit tests. The proofs are safety properties, so that a queued job or record eventually leaves rests on simulation. The DMA cover run takes about 4 minutes and is outside the formal stage (``make formal-dma_rings-cover``).
- **Dispatch checker in simulation.** It has not been seen failing on a deliberate bug in simulation, because the scheduler's own checker fires first.
- **Timing margin.** MON1 meets 2,778 ps at the slow corner by the synthesis estimate of the layout with 14 ps to spare and MON4 with 78 ps (``make synth``). No latest path starts at ``rst_n`` any more. Synthesis draws its cells anew on any change of the text, and one MON4 run of the tree before the recursion's gain shift was moved missed by 195 ps on a register that the estimate launched 444 ps into its clock tree. Neither build has been placed and routed whole.

Not yet built or not yet measured
---------------------------------

- **Layout of the whole combiner.** The combiner is laid out by its seven submodule units. The logic of ``pyr_combiner`` outside them (job banks, arbiter, operand selection and the input buffer with 32 register files, about 30,000 cells) has no layout, because a run of the whole combiner (498,399 cells) did not get past detailed placement in a session on two cores. Its proof of the RTL against the synthesized netlist passed (1,850 s) on the RTL before the recursion change, and its second proof was not run.
- **Layout rows and settings.** Every laid-out unit passes every check (``make pnr-<unit>``), but the rows are of three settings of the second hold repair, and most units have not been laid out again with the present one (layout note). Neither build has been placed and routed whole.
- **Hold at the ports.** The port delays now count from a virtual clock with the fast corner's insertion delay (172 to 207 ps). One latency serves both corners, so slow-corner input hold is pessimistic by up to 130 ps and still takes hold buffers. The loader falls from 53,677 to 41,687 cells (``make pnr-loader``) but misses hold at BC by 0.3 ps on registered outputs (``load_buf_wr_addr``), a check the old constraints could not make. The selector, whose own tree is shallower than the stated insertion delay (89 to 113 ps at BC), takes 3,959 hold buffers and misses hold at BC by 1.7 ps on ``buf_load_job_ready`` (``make pnr-selector``). Both units pass every other check and both proofs. The scheduler met setup at WC by 10.8 ps and hold at BC by 6.1 ps with the old constraints and has not been laid out with the new ones.
- **Layout with the new port constraints.** Only the loader and the selector have been laid out with them. The results table of the layout note comes from the old constraints, and every unit is to be laid out again.
- **Netlists in simulation.** Neither build runs whole as a netlist. MON1 runs with its channelizer, prefilter, equalizer and demapper as netlists and MON4 with its combiner, prefilter, equalizer and demapper (``make gates``). The MON4 channelizer stays RTL, because with it the run did not finish in 6,000 s. Checkers bound inside a unit that runs as a netlist are not part of those runs.
