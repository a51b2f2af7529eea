Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported only faults they could show. A second review of the plan added the cases R2-1 to R2-6. Later changes of a unit's method or of what is seen at the ports were reviewed the same way before their RTL, by a reviewer given only the requirements and the changed section. Their cases carry the unit's name. The table keeps each failing case, its severity, the fix now in the design, and the test or run that covers it. Where the covering test is not yet written, the test plan lists it and the known-issues list says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Timing taken from a channel-wide energy window lands anywhere on the 4 to 5 symbol plateau of a single-path burst, so only about 1 burst in 5 to 11 is within half a sample at Eb/N0 3 dB.
     - high
     - The window metric picks only the rotation and TSC. Timing is the strongest single-lag energy of that pass, refined by a parabola through the log energies of the peak and its neighbours.
     - ``sync_rate_*`` and ``make sync-rates`` (unit), ``make top-rates`` (MON1). The target is met with four antennas on a single path and missed with one antenna, see the known issues.
   * - DR-2
     - A combiner trained on 20 midamble snapshots for 8 weights stays about 2 dB from the Wiener solution, and the decision-directed halves reach 0.5 dB only near their ends.
     - high
     - One recursion per burst (training, right half forward, left half backward), then the whole burst is recombined with the final weights.
     - Combiner testbench on the two-wave case at SNR 10 and 20 dB.
   * - DR-3
     - Loop updates applied when the back end finishes give a loop delay that depends on the carrier's place in the queue, so the loops oscillate and the model cannot follow them.
     - high
     - The estimates of burst s are applied at the guard strobe that ends slot s + 1. A late estimate is dropped and counted.
     - ``nco_late``, ``resampler_late``, ``nco_loop``, ``resampler_loop``, ``top_aligned``, ``top_corner``.
   * - DR-4
     - AGC gain stepping on block boundaries lands inside bursts, and the record's single gain is then wrong.
     - high
     - Gain per (carrier, slot), switched only at the guard strobe, carried in the descriptor.
     - ``channelizer_gain*``, ``scheduler_agc``, ``top_agc``.
   * - DR-5
     - A no-burst job never frees its region, so every later slot of that parity on the carrier drops. No-burst and ambiguous jobs also steered the loops.
     - high
     - A release token in the descriptor, returned at sync for a no-burst job and at the loader otherwise. Loop estimates are sent only for good bursts.
     - ``scheduler_aligned``, ``scheduler_release_fault``, ``selector_main``, ``make formal`` (region rules proved on the window tracker).
   * - DR-6
     - A commit at the frame boundary meets two open windows, so a record gets the wrong settings or frame number, and a frame-offset change duplicates or truncates a window.
     - high
     - Each window latches its settings, bank and frame number when it opens and finishes on them. A realigning commit suppresses and counts windows on still-open regions and never captures a (frame, slot) twice.
     - ``scheduler_commit``.
   * - DR-7
     - A reset in mid-transfer leaves a DMA burst half written, a register write without response, a stream record without ``tlast``, or the antennas out of step.
     - high
     - ``rst_n`` is asserted with the interconnect and sources. The soft reset drains the ports before clearing the datapath. Each antenna has its own handshake and input FIFO, and samples are joined behind the FIFOs by index (rows JOIN-1 to JOIN-8).
     - ``channelizer_reset*``, ``channelizer_skew*``, ``regs_mon1``, ``stream_out_flow``, ``demapper_flow``, ``top_reset``, ``mon4_skew``.
   * - DR-8
     - A DMA error on one ring stalls the whole output or loses records uncounted, and a full ring with writes in flight puts the overrun count on the wrong record.
     - medium
     - A stopped ring never stalls the output. Its records are dropped and counted until software clears the error. The count is latched when a slot is allocated.
     - ``dma_error`` (other rings finish with memory frozen for the stopped ring), ``dma_full``, ``dma_random``, ``mon4_rings``, ``make formal`` (ring rules proved on two rings of two slots).
   * - DR-9
     - A 175-symbol window misses the prefilter's span for a burst at the +8-symbol edge.
     - medium
     - Windows of up to 188 symbols. Every back-end stage takes at most 4,000 cycles per burst.
     - ``sync_corner_*``, ``sync_cycles_a4``, ``chanest_budget4``, ``selector_cycles``, ``prefilter_bursts``, ``equalizer_8psk``.
   * - DR-10
     - Reading all history banks for 256 of every 900 cycles leaves about 36 input samples per frame nowhere to go.
     - medium
     - A per-antenna input FIFO of one frame drained in idle cycles, and 13 history blocks.
     - ``channelizer_rate*``.
   * - R2-1
     - The combiner trains on one raw antenna's channel, which carries the interferer's projection onto the training columns, so trained C/I is about 9 dB and the SINR misses the target by nearly 3 dB.
     - high
     - The reference channel is taken from the antenna channels after whitening with the estimator's covariance (``pyr_comb_ref``: Cholesky with diagonal loading, two power iterations). Confirmed in the double-precision model first.
     - ``comb_ref_main`` against the model, ``combiner_two_wave`` (0.21 to 0.38 dB from Wiener), ``mon4_interferer``.
   * - R2-2
     - With the strobe at quarter symbol 600, a gain raised for an empty next slot lands on the last samples of a burst with 5 symbols of delay spread.
     - high
     - The default strobe point is quarter symbol 616. The descriptor carries the window positions of both strobes, and the loader zeroes samples outside them.
     - ``scheduler_frame``, ``scheduler_agc``, ``selector_main`` (zeroing), ``top_agc``.
   * - R2-3
     - A DMA error or soft reset between the writes of one record leaves a ring slot without a descriptor, and software waits on it.
     - high
     - The head advances and the overrun count clears only when the descriptor write returns OKAY. The unfinished slot is reused. Head and count survive the soft reset.
     - ``dma_error`` and ``dma_reset`` (an error on a body beat and on a descriptor, a soft reset between the bursts of one record), ``dma_smoke``, ``mon4_rings``, ``mon4_reset``.
   * - R2-4
     - The 33 correlation lags end at +8 symbols, so a late burst whose main tap comes 5 symbols after a weak leading tap is never correlated on its main path.
     - high
     - 46 lags, so every one of the 33 window starts has a full 14-lag window, and the strongest lag is searched over all of them.
     - ``sync_corner_a4``, ``sync_corner_a1``.
   * - R2-5
     - A commit written between the slot 0 window opening and the boundary strobe gives the new front-end settings to a window that latched the old set.
     - medium
     - The commit is decided once, when the slot 0 window opens. A later request waits for the next frame.
     - ``scheduler_commit``.
   * - R2-6
     - Power and clip count taken over the whole window include the neighbouring slots at their own gains, and the NCO word is sampled at the wrong time.
     - medium
     - Power and clips are measured between the slot's two guard strobes. The gain and NCO word in force there are latched into the descriptor.
     - ``scheduler_agc``, ``top_agc``.
   * - SCHED-1
     - At the default window geometry a carrier disabled at a frame boundary stops its words about 24 quarter symbols after the commit, but the last slot's window needs words up to quarter symbol 5047, so that burst is never captured although it was received.
     - high
     - The channelizer sends a word for every carrier in every bank frame, enabled or not, so the window finishes with its record. The frame phase of a disabled carrier advances with its words, and windows after an enable sit where they would have been without the disable.
     - ``scheduler_disable`` (one-frame and three-frame disables, positions checked against the word count)
   * - SCHED-2
     - The slot 0 window opens at the quarter symbol where the commit is decided, while the old settings still enable the carrier, so a disable would open and suppress one more window.
     - medium
     - Stated and built: the take word applies the new settings, so no slot 0 window opens in a disabled frame.
     - ``scheduler_disable``
   * - SCHED-3
     - Idle closes of up to 70 regions in one tick share the one-pulse suppression counter with commit suppressions, so a pulse could be lost with its bank hold.
     - medium
     - No longer applies: windows are never closed for want of words. Suppressions of commits still wait in the 255-deep counter.
     - ``scheduler_moves``
   * - SCHED-4
     - A region reopened before its pending bank release has left could release the new window's bank.
     - medium
     - No longer applies: there are no idle closes and no scheduler bank releases.
     - Removed with the idle closes.
   * - SCHED-5
     - A soft reset with idle closes pending leaves bank holds and queued releases undefined.
     - medium
     - No longer applies, as SCHED-4.
     - Removed with the idle closes.
   * - SCHED-6
     - "About 168 symbols" cannot be tested as the rule for which windows finish before a disable.
     - low
     - Every window opened before the disabling decision finishes, because the words never stop.
     - ``scheduler_disable``
   * - SCHED-7
     - The bank count for an acquire and two releases in one cycle, and a word arriving in the tick cycle, were unstated.
     - low
     - Stated: hold plus acquire less both releases. A word in the tick cycle keeps its carrier busy.
     - Not tested directly. Listed.
   * - SCHED-8
     - The decision zone started at D while every other zone starts with the word that covers its point (point − 1), so a carrier at odd positions would decide one word late, take its slot 0 opening late and count a suppression every frame.
     - high
     - The zone is ``D - 1 <= p <= 4998``. The model and the design also decide on the word that covers D.
     - ``scheduler_frame`` (offsets of both parities, at the defaults and with pre 7)
   * - SCHED-9
     - A disable that also changes ``bin`` switched the bin at the take, so the still open window of slot 7 took its tail, and its measured span, from the new bin.
     - medium
     - A disabled carrier's bin follows the setting only from the first boundary strobe after the disable, which lands at the guard point after slot 7.
     - ``channelizer_random`` (random enables and bin changes against the model), ``scheduler_disable`` (a disable that retunes)
   * - SCHED-10
     - An enable or disable combined with an early frame move left open whether the skipped windows are judged due by the old or the new settings.
     - medium
     - Stated: by the settings in force before the take, in the interface and the scheduler document.
     - ``scheduler_disable`` (enable with an early move counts nothing, disable with one counts the skipped windows)
   * - SCHED-11
     - The promise that a geometry change with ``ENABLE`` low for 2,048 cycles loses no window was wrong: a window whose opening point moves from ahead of its carrier to behind it is lost, uncounted.
     - medium
     - The interface states the loss, at most one window per carrier, and that nothing is counted for it.
     - ``scheduler_geometry`` (every window event follows the last by one slot, late openings counted only when due)
   * - SCHED-12
     - ``STATUS.STALLED`` after a soft reset during a stall was defined two ways.
     - medium
     - The soft reset clears it, and no stall is detected until a word has come.
     - ``scheduler_stall`` (the stalled level checked every cycle around a soft reset in a stall)
   * - SCHED-13
     - The stall flag was said to mark windows with no sample from before the stall, but the first words after a stall still carry 24 bank frames of filter memory.
     - low
     - The flag is defined on words, and the interface states the filter memory that it does not cover.
     - Document only.
   * - SCHED-14
     - The 2,200-cycle bound for a stall had no rate condition, and a backlog in the filter bank after fast input can hide a longer gap.
     - low
     - The bounds are stated for input at the nominal rate on both sides.
     - Document only.
   * - SCHED-15
     - The test's gap lengths and the detector's definition counted the gap differently.
     - low
     - Gaps are given as the distance between words: 2,049 cycles apart is 2,048 empty cycles and a stall.
     - ``scheduler_stall``
   * - SCHED-16
     - The last window before a disable closes 47 quarter symbols into the first disabled frame, not about 20 symbols.
     - low
     - Corrected.
     - Document only.
   * - SCHED-17
     - A shadow write between the take word and the register copy gave windows decided with one set and an active set of another.
     - low
     - The shadow set must not be written while ``COMMIT`` is pending. An undo waits until the commit has been taken.
     - Not tested (a software rule).
   * - EQ-1
     - A competitor clamped to the decision gives a soft value of 0, which the record reads as bit 0 even when the decision is 1 (flat 8PSK, 40 bursts at 5 dB: 146 sign errors against 123 for the decisions).
     - medium
     - The demapper signs every soft value with the decided bit and raises a magnitude of 0 to 1. The checker asserts that no soft value is 0.
     - ``demapper_gmsk``, ``demapper_8psk``, ``demapper_flow`` (job 10), ``make ber`` (no soft value of 0 in 662,360 bits)
   * - EQ-2
     - ``make ber`` had no pass rule, and its quoted error rate matched no stated condition.
     - medium
     - The test plan states the scenes, four antennas, Eb/N0 per antenna and the 0.3 dB rule. The bench also holds the measured budget against theory.
     - ``make ber``
   * - EQ-3
     - The output credit counted one read stage too few after the added output stage, so the 4-entry queue could reach 5 under a demapper stall.
     - low
     - Credit corrected. The queue carries bound and room assertions.
     - ``equalizer_flow``
   * - CHANEST-1
     - An interferer with the same, aligned midamble is fitted into the taps, so one-antenna C/I reads about 33 dB at a true C/I of 0 dB, and the claimed lower bound is false.
     - medium
     - Claim removed. The blind spot is stated and listed, and a test group covers it.
     - ``chanest_cir1``
   * - CHANEST-2
     - A 1.5 dB per-burst C/I bound fails by chance with a per-burst spread of 0.8 dB.
     - medium
     - 4 dB per burst and 0.75 dB on each group's mean.
     - ``chanest_cir1``
   * - CHANEST-3
     - L = 7, low SNR and the frequency range edges had no test or bound.
     - medium
     - Cells for L = 5 and 7 at ±1 and ±5 kHz with their own bound, and a 3 dB SNR row. The refinement count was raised from two to three after the model showed a residual bias at −5 kHz.
     - ``chanest_freq1``, ``chanest_freq4``
   * - CHANEST-4
     - It was unclear whether the derotated samples are written back over burst memory that later stages read.
     - medium
     - The estimator derotates its own copy. Two order assertions were added.
     - Every chanest test
   * - CHANEST-5
     - Several cycle counts and residual figures in the section did not follow from its own formulas.
     - low
     - Corrected in the unit document.
     - Document only
   * - CHANEST-6
     - The study of the covariance's form measured the output SINR against the interference covariance, not the combiner's loss against the Wiener solution, so even the exact covariance seemed to miss the 0.5 dB target at SNR 20 dB (0.55 dB). The chosen form's figures and those of an interferer 6 dB above the burst were missing, and the windows were neither rounded to 12 bits nor clipped.
     - medium
     - The study was run again with the combiner document's measure, on windows rounded and clipped to 12 bits, through the model's estimator and the estimator's own covariance form. From −50 to −3 dBFS the mean loss is 0.19 to 0.25 dB (GMSK) and 0.25 to 0.43 dB (8PSK), but for one cell (C/I −6 dB, −50 dBFS, SNR 20 dB) where one burst that both forms lose brings the mean to 0.70 dB. At −60 dBFS, where the rounding of the samples dominates, it is 0.27 and 0.46 dB. From −20 to −40 dBFS it equals the former form's, which clips from −12 dBFS up. The figures are in the channel estimator's document. The loading stays tr/32. The claim of more resolution than a block exponent on the averages is limited to the levels where that exponent would be 0.
     - The study in the channel estimator's document (Covariance range), ``combiner_two_wave`` (the estimator's form through the RTL at one level)
   * - CHANEST-7
     - A mantissa that saturates (a sum of 2\ :sup:`15+k` − 1) is almost one step from its sum, not at most half a step as the semidefinite argument said.
     - low
     - Stated as at most half a step, or less than one step for a part that saturated. The pivot bound holds with either.
     - ``chanest_range4``, ``chanest_range1`` (every mantissa exact against the model). No test builds a sum of exactly 2\ :sup:`15+k` − 1.
   * - CHANEST-8
     - A noiseless window leaves a residual of 0, so every entry is 0, and the section said only an impossible covariance reaches the reference unit's pivot floor.
     - low
     - No design change. The reference unit loads a zero trace with 1/2, so A = I/2 and the whitening is the identity, as its document states. The sentence is corrected, and the channel estimator's special cases name the zero residual.
     - ``comb_ref_main`` (zero covariance), ``chanest_mon4`` and ``chanest_mon1`` (zero windows)
   * - CHANEST-9
     - It was not stated whether a job found empty keeps its mantissas or only loses its exponent.
     - low
     - A no-burst job of either kind leaves with all entries and ``cov_exp`` at 0, forced at the output after the rounding.
     - Every ``chanest_*`` test (floor result of jobs found empty compared exactly), ``pyr_chanest_chk.a_no_burst_result``
   * - CHANEST-10
     - It was not stated when the OR of the magnitudes is cleared, so a job cut off by a reset could leave its bits in the next job's exponent.
     - low
     - The OR, ``cov_exp`` and the store are cleared when a job is taken, and ``cov_exp`` is registered only after the job's last entry.
     - ``chanest_reset4``, ``chanest_reset1`` (resets in mid-job, the next job exact against the model)
   * - CHANEST-11
     - "The same result as on the mantissas" holds only for a double-precision model, and a bit-exact model of the reference unit would round the scaled input differently.
     - low
     - No design change. The reference unit's model is the double-precision ``reference_channel``, and the unit is held to it within 0.4 % of \|h\ :sub:`ref`\| plus 1 LSB per tap, as its document states.
     - ``comb_ref_range`` (``cov_exp`` 0 to 19), ``comb_ref_main`` (any ``cov_exp``)
   * - CHANEST-12
     - The sync unit takes L = 7 and finds l* = 20, so it sends ``starts`` = 13. An estimator that took L = 1 for the same job would fetch 66 samples and read sample RAM rows up to 32 against a depth of 27.
     - medium
     - No design change. Both units take L from the job's table bank, which refuses writes from the window's opening until its record is done, so they cannot see different values. As a guard, the bound checkers of both units assert ``starts`` ≤ 2L − 1 on every job.
     - ``pyr_chanest_chk.a_starts_range`` and ``pyr_sync_chk.a_out_starts`` in every ``chanest_*`` and ``sync_*`` test, ``regs_mon1``, ``regs_mon4`` (writes to a bank in use refused)
   * - CHANEST-13
     - For even C the fetch of 2N + 2⌊C/2⌋ samples reads one sample that only Q(C + 1) uses. At L = 7 and l* = 34 (C = 12) it is the 52nd sample, past the lag region of the last start.
     - low
     - Kept, so that every RAM row a pass reads is written by the job's own fetch. The sample lies inside the 512-sample window, which holds the whole capture window. Q(C + 1) is formed and discarded.
     - ``chanest_search4``, ``chanest_search1`` (every L and candidate count, fetches across the end of the window buffer)
   * - CHANEST-14
     - The derotation of a search sample was not given. Had it depended on the stream's T/2 phase or on ``mid_start`` + c*, R(c*) would differ from the job's own residual by a rounding, and a bit-exact model could not follow near ties.
     - low
     - Stated: every fetched sample is derotated with its window address as the derotator's index. The search and the job read the same RAM contents, so R(c*) is the job's residual energy bit for bit.
     - ``chanest_search4``, ``chanest_search1`` (the chosen ``mid_start`` and the taps exact against the model, exact ties of R(c))
   * - CHANEST-15
     - c* was not defined where no search runs. A design that kept c* = 13 from one job would place a following job with C = 1 (l* = 45) 13 lags past its only start.
     - low
     - Stated: with C = 1 and for a no-burst job c* is 0 and the output ``mid_start`` is the input's. c* and the running minimum are set on every job, the minimum loaded with R(0).
     - ``chanest_search4``, ``chanest_search1``, ``chanest_searchreset4``, ``chanest_searchreset1`` (jobs with C = 1, and no-burst jobs with candidates)
   * - CHANEST-16
     - A reset or soft reset in the middle of a search was not covered, neither what is cleared nor whether the job yields a result.
     - low
     - As for every other phase of a job: the job is discarded with no output and no loop estimate, and every search register returns to idle. ``sync_est_job_starts`` is a job payload under the same rules as the descriptor and the sync result.
     - ``chanest_searchreset4``, ``chanest_searchreset1`` (resets and soft resets inside the search passes)
   * - CHANEST-17
     - No width was given for the residual sums. With e saturated to 16 bits, ρ needs 36 bits, Q 38 and R 39 in MON4 (R 37 in MON1).
     - low
     - Stated: exact unsigned sums of those widths and an unsigned compare. Only a strictly smaller R(c) replaces the minimum, so ties keep the earlier start.
     - ``chanest_search4``, ``chanest_search1`` (saturated residuals)
   * - CHANEST-18
     - The search reads the pseudo-inverse in up to 8 runs over about 1,400 cycles before the job's own passes. A table rewrite between them could choose c* with one table and fit the taps with another.
     - low
     - None needed: the bank is held for the job's life and refuses writes, so the search and the job read the same pseudo-inverse and midamble.
     - ``regs_mon1``, ``regs_mon4``
   * - CHANEST-19
     - It was not said whether a search pass waits for the whole fetch, and the stated cost of the search (1,430 cycles) leaves out the 14 extra reads, about 56 cycles with the memory ready 25 % of cycles.
     - low
     - A pass may start once the rows it reads are written, and the design may wait for the whole fetch. The cycle counts are taken from the job's transfer to its first output cycle and include the fetch.
     - ``chanest_searchbudget4`` (L = 7, 14 candidates, memory ready 25 % of cycles, latency 8: 2,685 cycles at most)
   * - CHANEST-20
     - The sync result now carries the ``mid_start`` of the first candidate, and only the selector, combiner and demapper were named as taking the chosen one. A prefilter or equalizer that took sync's would read the burst from the wrong start.
     - low
     - Stated: every unit after the channel estimator takes ``mid_start`` from the estimator's output sync result. No record field reports a window position, and the record's timing stays the sync unit's, from l*.
     - ``sync_late5_*`` and ``sync_urban6_*`` (the estimator's ``mid_start`` against the channel), ``top_late5``, ``top_urban6``, ``mon4_late5``, ``mon4_urban6``
   * - CHANEST-21
     - For even C the last search pass also yields R(C), whose start s_lo + C is no candidate and can lie past 46 − D.
     - low
     - The choice runs over 0 ≤ c < C only. The tests must reach even C with s_hi = 46 − D, odd c*, c* = 0, c* = C − 1, C = 1 and C = 2L.
     - ``chanest_search4``, ``chanest_search1`` (the first, last, an odd and an even start chosen, every L and candidate count)
   * - SYNC-1
     - On multipath, bursts flagged no-burst were counted as having the right modulation and TSC.
     - high
     - The multipath target also requires the burst not to be flagged no-burst. The no-burst record content is stated. No no-burst statistic tried closes MON1, listed.
     - ``sync_rate_multi_a4``, ``sync_rate_multi_a1``
   * - SYNC-2
     - With one antenna the timing fit's spread on GMSK (50/256 sample) alone puts about 1 % of bursts beyond half a sample, so the 99.5 % target cannot be reached by thresholds.
     - high
     - None found in the method. Estimators were compared in the model and the miss is listed.
     - ``sync_rate_single_a1``
   * - SYNC-3
     - The timing-loop gating rule was missing, so one ungated job with a same-midamble interferer could move a carrier's timing by 8 symbols.
     - medium
     - The timing estimate now travels with the frequency estimate and passes the same quality, no-burst and ambiguity gate.
     - ``top_directed``, ``mon4_directed``. No test alternates good and low-quality bursts. Listed.
   * - SYNC-4
     - A same-midamble interferer closer than 7 symbols is never flagged ambiguous.
     - medium
     - Stated as a limit of the rule. Such a burst shows in training errors and EVM.
     - No top-level case. Listed.
   * - SYNC-5
     - With 5 taps the window is 10 lags, so a clean path 5 symbols late at −3 dB fell in the far region and flagged a clean burst ambiguous.
     - medium
     - The far distance is 14 lags whatever L.
     - ``sync_exact_a4``, ``sync_exact_a1`` (random L)
   * - SYNC-6
     - The sample sizes could not show a false-alarm rate of at most 1 % or a flag rate of 99.5 %.
     - medium
     - 4,000 empty windows in CI, 20,000 in ``make sync-rates`` and the model, 800 co-channel pairs.
     - ``sync_rate_single_*``, ``sync_cochannel_*``
   * - SYNC-7
     - The noise floor might be formed before the region energy is complete.
     - medium
     - None needed: the search starts only on a full bank. Stated.
     - ``sync_exact_*``
   * - SYNC-8
     - A TSC table rewritten between passes of one job could mix sequences.
     - medium
     - None needed: a held bank refuses writes. Stated.
     - ``regs_mon1``, ``regs_mon4``
   * - SYNC-9
     - The floor gain's β was stated as 4.1 where G = 69 gives 3.98.
     - low
     - Corrected.
     - Document only
   * - SYNC-10
     - Two equal-power bursts with the same midamble 10 symbols apart, MON1, Eb/N0 10 dB: the second burst goes into the fit's residual and into the region energy, and a region test at 2\ :sup:`5` is stricter than the sync unit's former 2\ :sup:`6`, so pairs that sync used to keep (and flag ambiguous) are found empty (20.5 % against 18.6 %).
     - medium
     - A job that sync flagged ambiguous gets the former shift in the region test. ``sync_cochannel_a1`` now finds 16.9 % of 800 pairs empty, against about 17 % flagged no-burst when the sync unit decided alone, with no change in false alarms, because empty windows that pass the pre-screen are not flagged ambiguous.
     - ``sync_cochannel_a1`` (listed as failing), ``chanest_mon1`` and ``chanest_release1`` (ambiguous jobs at the region threshold), ``make sync-timing-study``
   * - SYNC-11
     - The single-path target with one antenna: the kept timing fit lands 1.0 to 1.2 % of GMSK bursts beyond half a sample, so with the presence decision's misses MON1 stays under 99.5 %, and the timing from the LS taps that the change set out to add is not in the design.
     - medium
     - None found. Every estimator from the LS taps was worse than the sync unit's fit. ``sync_rate_single_a1`` stays in the suite against 99.5 % and in the known-issues list with its figures.
     - ``sync_rate_single_a1``, ``make sync-rates``, ``make top-rates``
   * - SYNC-12
     - The multipath rate was moved beside the target while the same notes report 14.4 % of MON1 urban6 bursts lost, and the test plan kept the 99.5 % limit, so a verifier had two pass criteria for one run.
     - medium
     - The target's condition is the project's decision and stays. The multipath and co-channel tests keep their 99.5 % limits as their only pass criteria, the notes say so once, and every case that misses them is in the known-issues list.
     - ``sync_rate_multi_a1``, ``sync_rate_multi_a4``, ``sync_cochannel_*``
   * - SYNC-13
     - ``noburst_ratio`` written while a job is between sync and the estimator: the two units may judge the job with different ratios, which the model cannot follow.
     - low
     - None in the logic. The register takes effect as written, like ``loop_quality``, which the estimator also reads at the end of a job. The channel estimator's note says so, and the tests write the global settings only with no job in flight.
     - Document only
   * - SYNC-14
     - A top-level record not in step with the model: a residual noise 0.8 dB off, within the record tolerance, flips the fit test although the check accepts the other side only within a factor of 1.1.
     - low
     - The top-level checks accept the other side of the fit test within a factor of 1.41 (1.5 dB). The region tests keep 1.1.
     - ``top_*`` and ``mon4_*`` tests, ``make top-rates``, ``make top-rates-mon4``
   * - SYNC-15
     - A set loaded from outside the project whose sequences have far aperiodic sidelobes of 12 to 14 at 8 symbols: a noise-free burst already puts 0.28 to 0.34 of E* on a far lag, above the far floor's 3/16, so clean bursts are flagged far above 0.5 %.
     - medium
     - None in the rule. A floor that follows each loaded sequence would need a new register or a per-TSC response computed when the table is written, and a floor high enough for such a set would lose most co-channel pairs. The sync document states the set property that the limit relies on, and the known-issues list names sets outside it.
     - No test, because the tests load only the project's own and randomly drawn sets. Listed.
   * - SYNC-16
     - The set property was stated on the aperiodic autocorrelation (at most 10 from 7 symbols), but the pulse and the half-symbol lags add the neighbouring sidelobes in phase, so a sequence inside that class puts 0.20 of E* on a far lag, above 3/16, before any data.
     - medium
     - The property is stated on the shaped response: a noise-free burst of the midamble alone, through the pulse and the receive filter, at every timing offset over one sample, puts at most 0.20 of E* on any lag 7 symbols or more from the peak. The project's set reaches 0.188. The claim rests on the measurements of sets within it, which the sync document gives.
     - ``sync_target_a4``, ``sync_target_a1`` (the random set is drawn within the property), ``make sync-ambiguity-study``
   * - SYNC-17
     - The figures did not show the limit met: 14 flags in 4,000 bursts has a one-sided 95 % upper bound of 0.55 %, and GMSK alone was flagged on 0.61 % with one antenna.
     - medium
     - 20,000 bursts per build on the project's set in the model, with the upper bounds, and the GMSK figure given apart. The limit applies to the target's bursts of both modulations together, and the known-issues list gives the GMSK-only figure.
     - ``make sync-ambiguity-study``, ``sync_target_a4``, ``sync_target_a1``
   * - SYNC-18
     - ``ambiguity_ratio`` keeps its bits but now compares against 1/512 of M* above a raised floor, and the register table and header still said Q0.8.
     - low
     - The interface document and the header give the comparison, the range 0 to 255/512 and the step.
     - ``sync_exact_a4``, ``sync_exact_a1`` (random ratios, same-midamble pairs)
   * - SYNC-19
     - At ``ambiguity_ratio`` 0, or with M* = 0, the rule reads 0 ≥ 0, and the section did not say whether such a job is ambiguous.
     - low
     - Stated: at 0 every job that is not no-burst is ambiguous, and M* = 0 always makes a job no-burst, so it is never ambiguous.
     - ``sync_ratio_zero_a4``, ``sync_ratio_full_a1``
   * - SYNC-20
     - The section gave no widths for T, A and the products, so a saturated slot could be built to saturate in one design and not in another.
     - low
     - The fixed-point table gives them: T below 2\ :sup:`29`, T_F 34 bits, A at most 38 bits in 40, both products exact in 49 bits.
     - ``sync_exact_a4``, ``sync_exact_a1`` (saturated windows)
   * - SYNC-21
     - Equal-power same-midamble pairs with four antennas, with the far floor that follows the chosen midamble's sidelobes. The unit case flags 797 of 800 pairs against a limit of 796, and the project's set 97.9% in the larger model run, so the case could not show the 99.5% target met and the text claimed it did.
     - medium
     - No design change. The section states the set, the delay draw and L of the pair figures, says the unit case does not show the target met, and the known-issues list keeps the miss with both sets' figures.
     - ``sync_cochannel_a4``, ``sync_cochannel_target_a4``
   * - SYNC-22
     - Multipath bursts at 3 dB with the project's set and four antennas are flagged ambiguous on up to 1.1% of a profile (2.0% with a random set), against 0.65% with the flat floor, because a weaker path's sidelobes sit where the floor follows only the peak's.
     - medium
     - No change in this design. The limits of the rule and the known-issues list give the figures. A floor that follows every strong path of the window was proposed and has not been studied.
     - ``make sync-ambiguity-study``
   * - SYNC-23
     - A bank with NUM_TAPS 1 compares the same far excess with a window sum over 2 lags instead of 14, so it flags more bursts at the same ratio, and no figure said which L it held for.
     - medium
     - No design change. Every figure of the ambiguity section is stated for L = 7, and the limits say a shorter window flags more and was not measured.
     - Document only
   * - SYNC-24
     - A same-midamble burst 6.5 symbols from the peak puts its main lobe on the first far lag and is flagged, where the text said a burst closer than 7 symbols is never flagged.
     - low
     - Wording: not flagged below about 6.5 symbols, rising from there.
     - Document only
   * - SYNC-25
     - The Implementation text compared the far excess with the ambiguity product shifted left by 9, which read literally is never true except at ratio 0.
     - low
     - Wording: 512·A is compared with ambiguity_ratio·M* in 49 bits.
     - ``sync_exact_a4``, ``sync_exact_a1``
   * - SYNC-26
     - The chosen TSC is known only after the last pass, so a read of its midamble word for the sidelobes after the passes could meet a table rewrite and take a word the correlator never used.
     - low
     - The word is latched with the kept energies whenever a better pass is taken, so nothing reads the table after the passes. The register block also refuses a rewrite of a bank a job holds.
     - ``sync_exact_a4``, ``sync_exact_a1`` (both banks, different midambles)
   * - SYNC-27
     - A single path whose own correlation sidelobes reach the placement floor more than D − 1 lags from its first lag at the floor falls back to the plain window, which can leave out a lag at the floor, where the text said every such lag is kept.
     - low
     - No longer applies. The sync unit has no placement floor, and the channel estimator places the LS window at the start of least residual among every start that holds l*.
     - ``make sync-late5-study``
   * - SYNC-28
     - On an all-zero window every M(r, t) is 0, and a strictly-greater compare against a best register that starts at 0 would keep no pass, so the result could carry the previous job's TSC and timing.
     - low
     - The first pass of a job always loads the best, and the first lag of a pass always loads the pass's largest lag energy and its lag.
     - ``sync_exact_a4``, ``sync_exact_a1`` (all-zero windows)
   * - SYNC-29
     - The placement study ran 8PSK at Es/N0 30 dB only, at one L, with no carrier offset and no interferer, and gave the empty-window rate at one noise level. Taking the least of up to 14 residuals also biases the residual noise, and so SNR, C/I and the presence decision.
     - low
     - No design change. The study ran at L = 7. The estimator testbench covers L = 1 to 7, and the top-level cases run with the loops closed. With the search one antenna reports 0.57 % of 20,000 empty windows as bursts in ``make sync-rates`` (limit 1 %).
     - ``make sync-late5-study``, ``make sync-rates``, ``sync_rate_single_a1`` (empty windows), ``sync_cochannel_*``, ``combiner_two_wave``, ``mon4_two_wave_agc``, ``mon4_two_wave_fixed``
   * - SYNC-30
     - Detection at Eb/N0 3 dB on the fading multipath profiles with one antenna stays far below 99.5 % (two_path 83.5 %, urban6 83.0 % in the placement study).
     - low
     - Outside this change. The target is judged on the static single path, and the multipath figures stand in the known-issues list.
     - ``sync_rate_multi_a1``, ``make sync-rates``
   * - COMB-1
     - A recursion load of 2P scales with the interferer's power, so a strong interferer swamps the nulling (model: 11 dB from Wiener with the interferer 20 dB above the desired signal at SNR 20 dB).
     - high
     - The proposed load was withdrawn and δ stays 2⁻⁷. The reason is in the combiner document.
     - ``combiner_two_wave``. A strong-interferer cell is not tested. Listed.
   * - COMB-2
     - The SINR measure counted every tap of the desired signal as signal, which the Wiener weights do not maximize, so losses could go negative and a heavier load looked better.
     - medium
     - The loss is measured against the reference, a ratio the Wiener weights maximize, and the 95th percentile is given. Model figures use a seed other than the test's. The old measure is still printed.
     - ``combiner_two_wave``
   * - COMB-3
     - Zero input, the lower limit of λ, the register code of λ = 1 and a dead element were undefined.
     - medium
     - Stated in the combiner document.
     - ``comb_rls_random`` (dead element at three λ, a burst with no input)
   * - COMB-4
     - "142 updates" holds only for L = 7.
     - low
     - Given as 149 − L.
     - Document only
   * - LOOP-R1
     - A carrier settled at +1 kHz is retuned by a commit of a new bin that keeps ``SET_NCO``. With restarts tied to the base word only, the loop kept F and the tracking gains, and from a 2 kHz residual it stayed outside 10 Hz for 714 slots.
     - high
     - A change of the bin or the enable bit at a boundary clears F, R and the acquisition count, so the loop pulls in again from the new base word with the acquisition gain.
     - ``nco_gear`` (bin change on a third of the carriers), ``nco_tone`` and ``nco_reset`` (random bin and enable changes)
   * - LOOP-R2
     - A carrier run with the loop held for 127 estimates, then committed with the gear and the same ``SET_NCO``, skipped acquisition because its count had saturated, and took 463 slots to come within 10 Hz.
     - medium
     - A change of any loop field (kp, ki, ka, Na) at a boundary restarts the acquisition count.
     - ``nco_tone``, ``nco_reset`` (random loop fields, some commits keeping the base word)
   * - LOOP-R3
     - With one slot per frame captured, the recommended gains leave 95 Hz on a 500 Hz/s ramp and settle 8 times slower, because the gains act per estimate.
     - medium
     - The note gives the shifts per captured slots per frame (one step of kp and two of ki per halving) and states that the figures assume every slot captured.
     - Document only
   * - LOOP-R4
     - A boundary strobe that changes the base word and applies an estimate had no defined order of restart, gain choice and count increment, and the readings differ by about 94 Hz.
     - medium
     - The order is stated: settings, restart, estimate with the gain chosen from the restarted count, then the increment.
     - ``nco_gear`` (the commit's strobe applies an estimate, bit-exact against the model)
   * - LOOP-R5
     - With 10 Hz of estimate noise the 10 Hz pull-in bound of ``nco_gear`` was exceeded on 12 % of seeds, so a change of the stimulus could break a correct design.
     - low
     - The test's estimate noise is 2 Hz rms, which leaves the bound about 12 standard deviations of the acquisition residual.
     - ``nco_gear``
   * - LOOP-R6
     - The design rate of 500 Hz/s was below the 583 and 609 Hz/s of the two masts that the note used to justify it.
     - low
     - The design rate is 600 Hz/s, with 14.4 Hz on a sustained ramp.
     - ``make loop-study`` (ramps and masts)
   * - LOOP-R7
     - The synthesis paragraph described the unit before the gear, which adds per-carrier state and logic in the loop's first stage.
     - low
     - Synthesis of the unit was rerun: 46,651 cells, 10,630 flops, the clock met by the layout estimate with 8 ps to spare (125 ps before), the longest path through the gear decision.
     - ``make synth`` of the unit
   * - FRONT-R1
     - The hold kept any target after the last strobe, up to 2^24 slots ahead. Two estimates left from before a frame number load (or with a far target before the first strobe) would fill both entries of a carrier and make it drop every new estimate for hours.
     - high
     - A target is held only 1 to 3 slots ahead of the carrier's last strobe, and every strobe drops a held estimate that is not within 3 slots of it, also at the first strobe after a reset. The soft reset clears the back end with the hold, so no estimate from before it arrives.
     - ``nco_late``, ``resampler_late`` (targets 0 to 4 slots, 2^20, 2^24 − 1 and 2^24 ahead, and a far target before the first strobe)
   * - FRONT-R2
     - An estimate that arrives while its carrier's strobe is still in the hold's pipeline had no defined outcome, and a read-modify-write of the entries could lose it without a late pulse.
     - medium
     - Stated and built: the hold takes strobes and estimates in the order they arrive, an estimate first in a shared cycle, and both read and write the entries in one stage, so every event sees all earlier ones.
     - ``nco_late``, ``resampler_late`` (estimates 2 cycles before to 4 cycles after their strobe with 0, 1 and 2 held)
   * - FRONT-R3
     - A window that closes before the next strobe point could send the estimate of slot s + 2 while s and s + 1 are held, and a third estimate in the cycle of a strobe that frees an entry could be read as kept or as dropped.
     - low
     - No design change for the first: a window that closes before its slot's midamble finds no burst, and sync sends estimates only for bursts that steer the loops. The surplus estimate is dropped and counted, also in the cycle of a strobe, because the estimate is handled first.
     - ``nco_late``, ``resampler_late`` (third estimate, and one in its strobe's cycle with two held)
   * - FRONT-R4
     - The late pulses of both loops can meet in one cycle, and the section did not say whether ``LATE_COUNT`` then adds one or two.
     - low
     - No design change: the register block already adds two, and ``LATE_COUNT`` counts estimates. The carrier recovery note states it.
     - Document only
   * - FRONT-R5
     - A wrap of the frame number at another modulus, or a difference of exactly 2^24, had no outcome.
     - low
     - The frame number wraps at 2^22 only, and with the 3-slot range of FRONT-R1 a difference of 2^24 is simply not ahead and is dropped.
     - ``nco_late``, ``resampler_late`` (frame number wrap, 2^24 ahead)
   * - FRONT-R6
     - The held-target assertion had no last index before the first strobe, and the bound of three drops a cycle assumed one strobe a cycle.
     - low
     - The assertion is gated by the carrier's first strobe. The hold has one strobe port, so one strobe a cycle is structural, and the checker asserts that an arriving estimate is dropped for one reason at most, so the drops of a cycle are three at most, and an owed count of at most 74.
     - Checker in every NCO and resampler test
   * - FRONT-R7
     - After a soft reset a word with a tag from before it would give a negative frame and a timestamp near 2^64.
     - medium
     - No design change: the soft reset clears the NCO pipeline, the resampler queue and the scheduler's windows in the cycle in which it clears the frame count. The dispatch checker asserts that the lag never exceeds the count.
     - ``scheduler_reset``, ``top_reset``, ``mon4_reset``
   * - FRONT-R8
     - The tolerances conflicted: records at −32 and +32 of the model fail a ±32 step, the model's phase was taken to differ from the block's, and a timing estimate dropped on one side only can move the first sample by two bank frames.
     - medium
     - The model's integer mode places outputs as the resampler does, so in step the timestamp and its step must equal the model's. Otherwise the earlier ±96 and ±40 stand, and the specification gives the reason.
     - ``top_directed``, ``top_random``, ``mon4_directed``
   * - FRONT-R9
     - "m from the position of the first sample" could be read as floor(P) or as the newest tap, 64 samples apart, and μ = 0 was not covered.
     - low
     - The record format gives m = floor(t) + 2 for an output at time t in bank frames, the newest of its four taps, with an example. At μ = 0 the output of word k stands at k − 2, so m = k.
     - ``scheduler_chain`` (every window checked against the formula)
   * - JOIN-1
     - All four sources hold ``tvalid`` high without a break. The rule "a sample is joined in every cycle in which every FIFO holds one" would feed the front end at up to 360 M samples/s, far above what it takes, and the text said nothing of backpressure.
     - high
     - A set is joined only when every FIFO holds a sample and the front end takes one. The front end takes at most one joined sample every 11.9 cycles in MON4 and 4.0 in MON1, and input above that fills the FIFOs and drops ``tready``. Nothing is lost.
     - ``channelizer_burst4``, ``channelizer_burst1`` (every ``tvalid`` high for 150 frames, a FIFO full for 52,570 and 14,391 cycles)
   * - JOIN-2
     - ``rst_n`` alone in mid-traffic while antenna 0 leads antenna 1 by 3 samples empties both FIFOs, so after the release the antennas run 3 samples apart for good.
     - high
     - No design change. The interface already requires the sources to be reset with ``rst_n``, and the section now says that alignment after ``rst_n`` rests on that and that ``rst_n`` alone in mid-traffic does not keep it.
     - ``channelizer_reset*`` (FIFOs ahead emptied by ``rst_n``)
   * - JOIN-3
     - Antenna 0 loses 64 samples upstream while the others run on, and joining then pairs samples that are 64 sample periods apart.
     - high
     - No design change. Samples are joined by index, and a source that loses samples breaks alignment under any handshake without the block being able to see it. The section states that a source must not drop samples and that recovery is ``rst_n`` with the sources.
     - Document only
   * - JOIN-4
     - A sample accepted in the cycle in which the ``CTRL`` write that sets ``SOFT_RESET`` takes effect could be joined and cleared or kept, so the first sample after the soft reset was not defined. Keeping whatever the front end had not yet taken, the first fix, left that choice to the front end's progress, which the ports cannot see (found by the designer).
     - medium
     - The inputs are held from the cycle after the write takes effect until ``SOFT_RESET`` reads 0. Joining goes on during the drain, and the clear waits until some FIFO is empty, so every complete set is discarded with the datapath and only the samples by which the leading antennas were ahead are kept.
     - ``channelizer_reset*``, ``channelizer_skew*``, ``make formal`` (``chan_join``), ``top_reset``, ``mon4_reset``
   * - JOIN-5
     - Antenna 0 stops for 1,000 cycles and then runs at the nominal rate. The other FIFOs stay full and their ``tready`` is high only after each join, so "``tready`` stays high at the nominal rate" was false.
     - medium
     - Wording: ``tready`` stays high at the nominal rate while no FIFO is full, and an antenna k samples behind keeps the others' FIFOs k fuller until it catches up by delivering faster than nominal.
     - ``channelizer_skew*``
   * - JOIN-6
     - The stall text said a stopped antenna stops the joined input once the others' FIFOs are full, about 900 cycles after it in fact stops, so a test written from it would accept a missed stall.
     - medium
     - Wording: the joined input stops at once, the others are held once their FIFOs are full, and the joined gap equals the stopped antenna's own gap.
     - ``mon4_stall``
   * - JOIN-7
     - An antenna that never starts after a reset, or that stops before a soft reset, is never flagged, because stall detection waits for a first carrier word, and no register says which antenna is missing.
     - medium
     - ``STATUS.ANT_FULL`` gives one registered bit per antenna, set while its input FIFO is full, so software sees which antennas wait for a stopped one. The stall rule is not changed, and the case is listed among the known weaknesses.
     - ``regs_mon4``, ``regs_mon1``, ``channelizer_skew*`` (checked every cycle)
   * - JOIN-8
     - "``tready`` is high exactly while that FIFO has room" contradicted the next sentence (low in reset and during the drain), and ``tready`` rises one join after the limit, not when the slowest has caught up.
     - low
     - Wording fixed.
     - Document only
