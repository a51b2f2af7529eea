Carrier recovery
================

Carrier recovery removes each carrier's residual frequency before timing recovery. It is ``pyr_nco #(NumAnt)`` in ``rtl/nco``, with ``NumAnt`` 1 (MON1) or 4 (MON4). Each of the 35 carriers has a 32-bit phase accumulator and a second-order frequency loop. One cosine and sine lookup and one complex multiplier per antenna derotate every antenna of a word by the same phase, so the relative phase of the antennas is kept.

.. code-block:: text

   chan_nco_word -> S1 -> S2 phase read, phase += word -> S3..S5 octant table -> S6..S8 derotation -> nco_resamp_word
                                   ^ word in force
   sched_nco_strobe --+-> estimate hold -> loop update (A..D) --+
   est_nco_freq ------+                                         +-> nco_freq_now

A word enters, reads its carrier's phase and advances it by the word in force in the same cycle, and leaves 8 cycles later. The loop is updated only at the carrier's guard strobes, with at most one estimate each, so the frequency changes between words and the phase never jumps.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 18 44

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     -
     - clock, synchronized asynchronous reset
   * - ``regs_dp_clear``
     - in
     -
     - soft reset, clears the control state
   * - ``regs_nco_settings``
     - in
     - ``carrier_settings_t [35]``
     - active settings, the NCO uses ``nco_freq``, ``loop_kp_shift``, ``loop_ki_shift``, ``loop_acq_kp_shift`` and ``loop_acq_count``
   * - ``chan_nco_valid``, ``chan_nco_word``
     - in
     - ``carrier_word_t``
     - carrier words, at most one a cycle
   * - ``sched_nco_strobe_valid``, ``sched_nco_strobe``
     - in
     - ``guard_strobe_t``
     - guard strobe, ``frame`` and ``slot`` name the slot that starts after it
   * - ``est_nco_freq_valid``, ``est_nco_freq``
     - in
     - ``freq_estimate_t``
     - residual frequency of burst (frame, slot), NCO word units
   * - ``nco_resamp_valid``, ``nco_resamp_word``
     - out
     - ``carrier_word_t``
     - derotated words, 8 cycles after their input, ``clipped`` and ``frame_tag`` passed through
   * - ``nco_freq_now``
     - out
     - ``[35][32]``
     - word in force per carrier, for ``NCO_NOW`` and the job descriptor
   * - ``nco_regs_late``
     - out
     -
     - one pulse per dropped estimate

Phase and derotation
--------------------

The phase and the words are 32-bit, 2^32 per input sample (400 kHz). Word n of a carrier is derotated by the phase P_n, and then P_(n+1) = P_n + W_n mod 2^32, where W_n is the word in force when word n enters. The first word after a reset or clear sees phase 0.

The table uses the top 13 bits of the phase, p = P >> 19, and holds the values at the centre of each step, a = (p + 0.5) · 2π / 8192. Because of the half-step offset the eight octants fold onto one table of 1,024 entries by bit inversion, and no entry is ever zero or full scale. An entry holds round(32767 · cos a) and round(32767 · sin a) for a in the first octant, 15 bits each, and the octant bits swap and negate them into signed 16-bit values C and S. This gives exactly C = round(32767 · cos a) and S = round(32767 · sin a) for every p, which is how the model computes them. ``gen_sincos_rom.py`` writes the table.

For each antenna with input (i, q), in 12-bit two's complement:

- y_i = sat(floor((i · C + q · S + 2^14) / 2^15))
- y_q = sat(floor((q · C − i · S + 2^14) / 2^15))

where sat limits to −2048 … 2047. Only corner inputs near (±2048, ±2048) can saturate. Antennas the build does not have are zero.

The spurs of a derotated constant are set by the 13-bit phase, at most −6.02 · 13 + 3.9 = −74.3 dBc. Over 12 coherent frequency words at amplitude 1,800 the model measured a spurious-free range of 74.3 dB at worst, 78 dB typically, at the 12-bit output.

Frequency loop
--------------

Per carrier the loop keeps a frequency correction F, an integrator R and an acquisition count n. F and R are 32-bit two's complement and wrapping, and the word in force is W = B + F mod 2^32, where B is the base word. B, the tracking shifts kp and ki, the acquisition shift ka, the acquisition length Na, the bin and the enable bit are taken from ``regs_nco_settings`` at every strobe with ``boundary`` set and at a soft reset. After ``rst_n`` they are 0, and so are F, R and n.

A strobe is handled in this order:

1. At a boundary, the settings are taken.
2. If the bin or the enable bit changed, the carrier has been retuned, and F, R and n are set to 0. Otherwise, if B, kp, ki, ka or Na changed, n is set to 0 and F and R are kept.
3. If the strobe applies an estimate e (signed 32-bit), the loop uses the shifts (p, i) = (ka, 0) while n < Na, and (p, i) = (kp, ki) otherwise, with the n of step 2:

   - R ← R + round(e / 2^i), or R unchanged when i = 0
   - F ← F + round(e / 2^p) + R, with the new R, or F + R when p = 0
   - W ← B + F
   - n ← n + 1, held at 127

4. At a boundary without an estimate, W ← B + F.

round(x / 2^k) is floor(x / 2^k + 1/2), that is (x >> k) plus bit k − 1 of x. A shift of 0 turns its term off, because a gain of 1 oscillates with the loop's delay. Unless the carrier is retuned, F and R are kept across boundaries, so a commit of a new base word moves W by the change of B.

A retune starts the loop again from the new B, because the correction learnt on the old channel says nothing about the new one. Software therefore retunes a carrier by committing its new bin (or by disabling and enabling it) and need not touch ``SET_NCO``. A commit of new gains or of a new B restarts acquisition from the frequency in force, and a commit that changes none of these leaves the loop alone. Only applied estimates count, and an estimate that is dropped or never sent does not. An estimate applied at the retuning strobe was measured on the old channel. It is applied with the acquisition gain all the same, which moves W by a quarter of that estimate. With Na = 0 the loop always uses kp and ki. R is held, not cleared, during an acquisition that is not a retune, so the loop keeps the rate it had learnt.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The per-carrier registers reset to 0, which leaves the loop off. With a burst captured in every slot of the carrier we recommend ka = 2 for Na = 16 estimates, then kp = 6 and ki = 13. The acquisition gain of 1/4 pulls in from ±1 kHz to within 10 Hz in about ten estimates when the estimates are exact. With the estimate spreads of the study below, pull-in and settling take 12 frames (96 slots), after which the residual is within 1.3 times its final rms. The tracking gains give a damping of 0.71 (ki = 2 · kp + 1) and a noise bandwidth of about 0.006 of the estimate rate, which is 10 Hz with an estimate from every slot of a carrier (1,733 a second). The integrator follows a frequency ramp with no steady error.

The gains act per estimate, so a carrier that captures fewer slots needs larger tracking gains for the same bandwidth in hertz. We recommend one step of kp and two of ki less for each halving of the captured slots per frame: kp = 5 and ki = 11 with four slots, kp = 4 and ki = 9 with two, and kp = 3 and ki = 7 with one. The settled noise then grows as the square root of the estimate interval, so a carrier with one slot per frame settles about 2.8 times noisier than the figures below, and the figures below hold only with every slot captured. The loop is per carrier and assumes that every captured slot comes from the same transmitter, as on a downlink.

A single setting without the gear (Na = 0, kp = 2, ki = 5) pulls in within 23 estimates with exact estimates, but it passes a quarter of every estimate's noise into the word in force, about 140 Hz rms in the ``make ber-top`` scene.

Loop design study
~~~~~~~~~~~~~~~~~

The figures below were measured with ``make loop-study`` on the double-precision model, unless a figure names another run. The loop figures assume an estimate from every slot of the carrier. Bursts use the multipath profiles (single, two-path, urban 6-path, weak leading tap), 4 antennas, random TSC, direction within ±50° and timing within ±2 symbols.

*Spread of the per-burst estimate.* The estimate error of the channel estimator's method (training sequence only, three refinements) near the operating points of ``make ber-top``:

.. list-table::
   :header-rows: 1

   * - bursts
     - std (Hz)
     - 99 % of bursts within (Hz)
     - bursts steering the loop
   * - GMSK, Eb/N0 6.8 dB
     - 335
     - 909
     - 74 %
   * - GMSK, 6.8 dB, ±1 kHz
     - 313
     - 739
     - 65 %
   * - 8PSK, 10 dB
     - 159
     - 406
     - 98 %
   * - 8PSK, 10 dB, ±1 kHz
     - 146
     - 403
     - 98 %
   * - 8PSK, 14 dB
     - 125
     - 506
     - 100 %

The spread does not grow at ±1 kHz, so the estimate is as good in pull-in as after it. GMSK bursts below the loop quality (6 dB SNR) send no estimate. The 8PSK means were −29, −5 and −25 Hz in the three cells, each with a standard error of about 10 Hz. This hints at a bias of the method of the order of −20 Hz, which the loop would pass on whole, and has not been pursued.

*Cost of a residual frequency.* The model's 8PSK BER at 10 dB with a fixed residual and no loop:

.. list-table::
   :header-rows: 1

   * - residual (Hz)
     - 0
     - 25
     - 50
     - 100
   * - BER
     - 1.04e-2
     - 1.19e-2
     - 1.68e-2
     - 2.83e-2

25 Hz raises the BER by 14 % and 50 Hz by 62 %, which on a slope of 0.2 decades per dB is about 0.3 dB and 1 dB. We therefore aim for a settled residual of about 25 Hz rms.

*Gains.* The loop was simulated with the model's loop arithmetic, its two-slot estimate delay, and Gaussian estimate errors of the measured spreads: the ``make ber-top`` mix (GMSK at 6.8 dB and 8PSK at 10 dB alternating by slot, GMSK bursts dropped at the measured rate) and 8PSK alone. Each row gives the rms residual over 200 carriers from ±1 kHz at the given slot.

.. list-table::
   :header-rows: 1

   * - settings, estimates
     - slot 24
     - slot 48
     - slot 96
     - slot 192
     - slot 1000
   * - kp 2, ki 5, mix
     - 157.3
     - 136.1
     - 137.7
     - 146.0
     - 141.2
   * - kp 2, ki 5, 8PSK alone
     - 98.0
     - 90.9
     - 90.0
     - 90.7
     - 90.9
   * - kp 6, ki 13, mix
     - 716.5
     - 462.5
     - 104.0
     - 198.4
     - 28.0
   * - kp 6, ki 13, 8PSK alone
     - 672.8
     - 390.4
     - 26.3
     - 211.6
     - 16.2
   * - kp 2, ki 5, then kp 6, ki 13 after 16 estimates, mix
     - 257.7
     - 566.6
     - 884.6
     - 791.0
     - 26.6
   * - kp 2, ki 5, then kp 6, ki 13 after 16 estimates, 8PSK alone
     - 232.0
     - 484.5
     - 695.1
     - 509.8
     - 15.7
   * - ka 2 for 16 estimates, then kp 6, ki 13 (recommended), mix
     - 96.4
     - 69.4
     - 34.3
     - 32.6
     - 27.1
   * - ka 2 for 16 estimates, then kp 6, ki 13 (recommended), 8PSK alone
     - 58.5
     - 39.7
     - 17.0
     - 22.5
     - 17.7
   * - ka 2 for 16, then kp 7, ki 15, mix
     - 94.0
     - 80.0
     - 55.3
     - 22.8
     - 19.3
   * - ka 2 for 16, then kp 7, ki 15, 8PSK alone
     - 68.7
     - 56.2
     - 34.6
     - 12.9
     - 13.0
   * - ka 2 for 16, then kp 5, ki 11, mix
     - 98.7
     - 52.1
     - 42.5
     - 41.4
     - 41.7
   * - ka 2 for 16, then kp 5, ki 11, 8PSK alone
     - 57.9
     - 29.1
     - 27.9
     - 23.1
     - 24.3

With one gain the loop either pulls in fast and stays noisy, or is quiet and takes hundreds of slots to pull in. The settled noise falls by a factor of 1.4 to 1.5 for each step of kp. A gear shift that keeps the integrator learnt during a fast acquisition is worse than no shift: the integrator then holds a noisy rate that the slow tracking gains take hundreds of bursts to remove, and the residual grows to several hundred hertz after the shift. With the integrator held during acquisition the shift is clean.

*Tracking.* We design for a Doppler rate of 600 Hz/s. The steepest rate passing a mast is v²/(λd), 583 Hz/s for a train at 350 km/h passing a mast 50 m from the track at 925 MHz and 609 Hz/s at 160 km/h and 10 m. With the recommended gains and no noise the largest residual on a sustained ramp after settling is:

.. list-table::
   :header-rows: 1

   * - ramp (Hz/s)
     - 250
     - 500
     - 1000
     - 2000
   * - largest residual (Hz)
     - 6.0
     - 12.0
     - 24.0
     - 48.1

Passing a mast, where the Doppler swings from +f to −f, the largest residual was 6.0 Hz at 160 km/h and 10 m (609 Hz/s at the steepest), 6.0 Hz at 250 km/h and 20 m, 2.7 Hz at 350 km/h and 50 m, 15.4 Hz at 350 km/h and 20 m and 47.7 Hz at 350 km/h and 10 m. The ramp residual is proportional to the rate, so the design rate of 600 Hz/s leaves 14.4 Hz on a sustained ramp, and a real mast passage, whose steepest part is short, leaves less. With kp = 7 and ki = 15 the ramp figures double, and with kp = 5 and ki = 11 they halve.

A mast close to a fast line (350 km/h at 10 m, about 2,900 Hz/s) leaves about 50 Hz for a fifth of a second, which costs 8PSK bursts in that time. Faster tracking gains would halve it at the price of a noisier settled word on every other burst, and kp = 5 and ki = 11 is the setting to use where such masts are common.

*Decided symbols of the whole burst.* The same half-correlation over the whole burst, reconstructed with the LS taps from the transmitted symbols, has a spread of 19 Hz for GMSK at 6.8 dB and 8 Hz for 8PSK at 10 dB, about a twentieth of the training-sequence estimate. Decided symbols would come close to it wherever the BER is near 1e-2. It would allow far larger tracking gains for the same settled noise. The loop meets its target with the training-sequence estimate and the gear, so the estimator's method is unchanged. The decision-directed estimate is the first step if a quieter word or faster tracking is needed.

*Derotating each burst by its own estimate.* No. The burst's own estimate has a spread of 159 Hz for 8PSK at 10 dB, six to nine times the settled loop's residual, so derotating by it would add error rather than remove it. This would change with the whole-burst estimate, whose spread is below the loop's residual.

*Result in the model.* The model ran the scene of ``make ber-top`` (seed 9301) with 16 carriers for 16 frames, counting slots 96 and later, once with ``SET_NCO`` at each carrier's offset and the loop held (kp = ki = 0), and once from ``SET_NCO`` 0 with the recommended gear. Both runs see the same bursts and noise (``gen_ber_top.py sweep`` with and without ``--preset --hold``).

.. list-table:: Model 8PSK BER on the settled slots (256 bursts per point)
   :header-rows: 1

   * - 8PSK Eb/N0
     - 9 dB
     - 10 dB
     - 11 dB
     - 12 dB
     - 13 dB
   * - offset in the NCO, loop held
     - 3.27e-2
     - 2.20e-2
     - 1.52e-2
     - 1.43e-2
     - 1.34e-2
   * - from 0, gear
     - 4.11e-2
     - 2.62e-2
     - 1.82e-2
     - 1.60e-2
     - 1.51e-2

Read off the held curve, the loop costs 0.44 dB at 10 dB and 0.49 dB at 11 dB (0.6 dB at 9 dB by extrapolation). Above 11 dB both curves flatten near 1.4e-2, and neither reaches 1e-2 on this scene. The loop's excess there is 12 % more errors (154 and 143 bits of 85,608), about one burst's worth, but on so flat a curve it cannot be turned into decibels. The floor is not the loop's, because the held run has it too. It has not been traced, and the target's condition for 8PSK at 1e-2 can therefore not be evaluated at the top level. We judge the loop at 10 and 11 dB, where it meets the 0.5 dB we allow it, with no margin.

A run with kp = 7 and ki = 15 (32 frames, settled from slot 192), which the gains table predicts to be quieter by a third, was started and stopped unfinished for lack of time.

Estimate timing
---------------

The estimate of burst (f, s) is applied at the carrier's strobe that starts slot s + 2, whose ``{frame, slot}`` is ``{f, s} + 2`` as a 25-bit number, the estimate's target. The frame number wraps at 2^22, so slot indices are compared modulo 2^25, and a target is ahead of an index when it is 1 to 3 slots after it.

The estimate hold keeps up to two estimates per carrier, each with its target. Two are in flight when the window of slot s + 1 closes, and its estimate arrives, before the strobe that applies the estimate of s. This happens whenever consecutive slots are captured and the window closes before the next guard point, roughly whenever length − pre is below 150 symbols at ``GUARD`` 616. That strobe applies the estimate of s and keeps the one of s + 1 for the next strobe. A third cannot arise in normal operation, because the estimate of s + 2 either comes after the strobe that starts slot s + 2 or, from a window that closes before the slot's midamble, is never sent. A held target is therefore at most two slots ahead of the carrier's last strobe.

The hold takes one strobe and one estimate a cycle and handles them in the order they arrive, an estimate first when both are of one carrier and come in the same cycle. Each sees the effect of all that arrived before it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - estimate before its strobe, or in the same cycle
     - held, applied at its strobe
   * - estimate whose target is not ahead of the carrier's last strobe (its strobe has passed, or it is more than 3 slots ahead)
     - dropped, one late pulse
   * - estimate before the carrier's first strobe after a reset
     - held, and checked at the first strobe like any held estimate
   * - estimate while one of the carrier with another target is held
     - both held, each applied at its own strobe
   * - estimate with the same target as a held one
     - the new one is held, the old one dropped with a late pulse
   * - estimate while two of the carrier with other targets are held, also in the cycle of a strobe that would free one
     - the new one dropped with a late pulse
   * - strobe at a held target
     - that estimate applied
   * - strobe past a held target, or more than 3 slots before it, for example after the frame model jumps or a frame number is loaded
     - that estimate dropped with a late pulse, for each one held
   * - strobe 1 to 3 slots before a held target
     - estimate kept

A strobe applies at most one estimate, because the held targets of a carrier always differ. The late pulses are counted one a cycle, a few cycles after the event, and at most three arise in one cycle (an arriving estimate and two held ones that a strobe drops). ``LATE_COUNT`` adds both loops' pulses.

Cycle timing
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - quantity
     - cycles
   * - word in to word out
     - 8
   * - strobe to a new ``nco_freq_now``
     - 7 (strobe in cycle t, new value in t + 7)
   * - strobe to the first word that uses the new word
     - words entering in t + 6 or later
   * - strobes of one carrier, at least
     - 4 apart
   * - words of one carrier
     - may come in consecutive cycles

In the system the next word of a carrier arrives about 900 cycles after a strobe, so a strobe applies from the carrier's next word as the specification requires. The checker flags a word within 6 cycles of its carrier's strobe.

Resets
------

``rst_n`` and ``regs_dp_clear`` drop every word in flight, every held estimate and every late pulse not yet sent, and no word leaves in the cycle after a clear. After ``rst_n`` every phase, F, R, B and shift is 0. After a clear the phases, F and R are 0, and B, W and the shifts come from ``regs_nco_settings``. A word offered in the first cycle after either is taken.

Verification
------------

The testbench (``dv/unit/nco``) drives words, strobes, estimates, settings, clears and resets from a cycle-stamped file and compares every output word and its cycle with a Python model (``nco_model.py``) written from this page. ``gen_nco.py`` writes the stimulus and the expected words. The model computes the table from the formula above, not from the table file. The testbench also checks the word in force against the model at set points, and counts the late pulses. For carriers fed with a pure tone it checks that the phase step between consecutive outputs equals the tone less the word in force of the earlier word, within 3 · 10^-3 rad (input and output rounding and the 13-bit phase give at most 2.3 · 10^-3). This holds across every loop update, so a jump of the phase would fail it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it covers
   * - ``nco_tone``, ``nco_tone_ant1``
     - 52,800 words of all 35 carriers with special and random base words, full-scale random samples (saturation) and random clip flags, five tone carriers, and now and then two words of one carrier in consecutive cycles. Strobes every 12 frames, random settings changes taken at boundaries (a third of them keeping the base word), random gain shifts 0 to 15, acquisition lengths 0 to 127 and bin and enable changes in half of them, estimates early, in the strobe's cycle and late, with random errors up to the full 32-bit range. Bit-exact words, word in force, phase continuity, late count.
   * - ``nco_loop``
     - Pull-in with kp = 2, ki = 5 on 12 tone carriers, eight at exactly ±1 kHz and four at ±999 Hz from random base words. Each estimate is the exact residual of its slot. The residual ``tone − nco_freq_now`` must be within 10 Hz from slot 24 on, and everything matches the model.
   * - ``nco_gear``
     - Pull-in with the recommended gear (ka = 2 for 16 estimates, then kp = 6 and ki = 13) on 12 tone carriers, eight at exactly ±1 kHz and four at ±999 Hz, with each estimate the residual of its slot plus Gaussian noise of 2 Hz rms. At the first boundary after slot 60 a commit moves the base word by 500 Hz on a third of the carriers (acquisition restarts, F is kept), changes the bin on a third (retune, F and R cleared) and changes nothing on a third (no restart). The boundary strobe of the commit also applies an estimate, so the order of restart and update is checked. The residual must be within 10 Hz from slot 24 on and again from 32 slots after the commit, and every word in force matches the model.
   * - ``nco_late``
     - Directed: estimates early, one cycle before, in the same cycle as and one cycle after their strobe, an old estimate, two estimates of a carrier held at once, a second estimate of one burst, a third estimate while two wait, strobes skipped by jumps of the frame number with one and with two estimates waiting, estimates before the first strobe (one for its own strobe and one far ahead), targets 0 to 4 slots and up to 2^24 ahead of the last strobe, estimates across the frame number wrap, and an estimate meeting another carrier's strobe. Seven carriers take an estimate 2 cycles before to 4 cycles after their own strobe, with the hold empty, with one held and with two held. The word in force is checked 3 cycles before and 10 cycles after every strobe, so an update one strobe early or late fails.
   * - ``nco_short``
     - Pull-in of 16 tone carriers (eight with the recommended gear at +900 and −800 Hz, eight with kp = 2 and ki = 5 at +450 and −400 Hz) with every slot captured through a short window: each burst's exact residual arrives before the strobe that ends its own slot, so two estimates of a carrier wait at every strobe. The residual must be within 10 Hz from slot 24 on, no estimate may be late, and every word in force matches the model.
   * - ``nco_reset``, ``nco_reset_ant1``
     - Random traffic with three ``rst_n`` pulses of 1 to 5 cycles and three clears in mid-stream, words in flight at each, and a word in the first cycle after each release. Words before a reset may be lost only as the 8-cycle latency implies.

The bound checkers assert input ranges, the fixed latency and tags of every word, zero absent antennas, no word after a clear, quiet outputs in reset, that a carrier's word in force changes only 7 cycles after its strobe or after a clear, the strobe spacing and the gap between a strobe and its carrier's next word.

Until the prototype is written after power-up, the words of carriers out of use are unknown in a four-state run (channelizer document, Unknown state), and they pass through the NCO like any other. The checker therefore compares the clip flag with ``===``. It requires the output valid to be known in every cycle, the carrier number of every output word to be known, and the output word to be known whenever its input word was. A carrier in use has known input words, so an unknown that the NCO adds to it fails the run. The checker of the estimate hold asserts that after a carrier's first strobe every held target is 1 to 3 slots ahead of its last strobe, that the two targets of a carrier differ, that every strobe makes an apply three cycles later, that an arriving estimate is dropped for one reason at most, and the bound of the late pulse counter.

We have not tested strobes or estimates for carrier numbers 35 to 63 (the checker flags them) or a word within 6 cycles of its carrier's strobe (defined above, flagged by the checker).

Synthesis of the MON4 unit alone (``make synth`` with ``SYNTH_TOP`` set to ``pyr_nco`` and the common and NCO file lists) at the slow corner meets the 2,778 ps clock by its layout estimate with 8 ps to spare: 46,651 cells, 10,630 of them flops, 7,435 µm². Before the acquisition gear it had 125 ps to spare with 42,179 cells and 9,748 flops. The longest path now runs from the estimate hold's carrier number through the per-carrier read and the gear decision (the base compare and n < Na) to the selected proportional term, so the gear decision is the first thing to move a stage later if the margin is needed. The per-carrier state is held in flops (35 x 32 bits each for the phase, word in force, F and R, and 26 bits of loop settings and a 7-bit count). These figures are of the hold with one estimate per carrier. The second entry adds 58 flops per carrier (target, error and valid), about 2,000 in all. The hold alone with the two entries (``pyr_loop_hold``, 32-bit error) has 21,012 cells, 5,355 of them flops, and meets the clock by its layout estimate with 272 ps to spare. Its target range is compared against sums registered a stage earlier, because a 25-bit subtraction there left 4 ps. The unit has not been placed and routed.
