Carrier recovery
================

Carrier recovery removes each carrier's residual frequency before timing recovery. It is ``pyr_nco #(NumAnt)`` in ``rtl/nco``, with ``NumAnt`` 1 (MON1) or 4 (MON4). Each of the 35 carriers has a 32-bit phase accumulator and a second-order frequency loop. One cosine and sine lookup and one complex multiplier per antenna derotate every antenna of a word by the same phase, so the relative phase of the antennas is kept.

.. code-block:: text

   chan_nco_word -> S1 -> S2 phase read, phase += word -> S3..S5 octant table -> S6..S8 derotation -> nco_resamp_word
                                   ^ word in force
   sched_nco_strobe --+-> estimate hold -> loop update (A..D) --+
   est_nco_freq ------+                                         +-> nco_freq_now

A word enters, reads its carrier's phase and advances it by the word in force in the same cycle, and leaves 8 cycles later. The loop is updated only at the carrier's guard strobes, from at most one held estimate, so the frequency changes between words and the phase never jumps.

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
     - active settings, the NCO uses ``nco_freq``, ``loop_kp_shift`` and ``loop_ki_shift``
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
     - derotated words, 8 cycles after their input, ``clipped`` passed through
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

Per carrier the loop keeps a frequency correction F and an integrator R, both 32-bit two's complement and wrapping, and the word in force is W = B + F mod 2^32, where B is the base word. B and the two gain shifts kp and ki are taken from ``regs_nco_settings`` at every strobe with ``boundary`` set and at a soft reset. After ``rst_n`` they are 0.

At a strobe that applies an estimate e (signed 32-bit):

- R ← R + round(e / 2^ki), or R unchanged when ki = 0
- F ← F + round(e / 2^kp) + R, with the new R, or F + R when kp = 0
- W ← B + F

round(x / 2^k) is floor(x / 2^k + 1/2), that is (x >> k) plus bit k − 1 of x. A shift of 0 turns its term off, because a gain of 1 oscillates with the loop's one-burst delay. A boundary strobe takes B, kp and ki first and applies the estimate with them. F and R are kept across boundaries, so a commit of a new base word moves W by the change of B. The integrator makes the loop follow a frequency ramp, such as changing Doppler, with no steady error.

Default gains
~~~~~~~~~~~~~

The per-carrier registers reset to 0, which leaves the loop off. We recommend kp = 2 and ki = 5. Counting the slot that starts at the carrier's first strobe as slot 0, with an estimate from every burst, the word in force of slot s holds the estimates of bursts 0 to s − 2. From ±1 kHz the residual is within 10 Hz (1%) in slot 24 and every later slot, after 23 estimates. With ki = 0 (proportional only) the same holds from slot 11, but a frequency ramp then leaves a steady error.

Estimate timing
---------------

The estimate of burst (f, s) is applied at the carrier's strobe that starts slot s + 2, whose ``{frame, slot}`` is ``{f, s} + 2`` as a 25-bit number. The estimate hold keeps one estimate per carrier with its target.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - estimate before its strobe, or in the same cycle
     - held, applied at the strobe
   * - estimate after its strobe (the target is not after the last strobe of the carrier)
     - dropped, one late pulse
   * - estimate before the carrier's first strobe after a reset
     - held
   * - a second estimate while one is held
     - the new one is held, the old one dropped with a late pulse
   * - a strobe past the held target, for example after the frame model jumps
     - held estimate dropped, one late pulse
   * - a strobe before the held target
     - estimate kept

Comparisons of slot indices are modulo 2^25, a being after b when (a − b) mod 2^25 is between 1 and 2^24 − 1, so the frame number wraps freely. The late pulses are counted one a cycle, a few cycles after the event, and at most two arise in one cycle.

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
     - 52,800 words of all 35 carriers with special and random base words, full-scale random samples (saturation) and random clip flags, five tone carriers, and now and then two words of one carrier in consecutive cycles. Strobes every 12 frames, random settings changes taken at boundaries, random gain shifts 0 to 15, estimates early, in the strobe's cycle and late, with random errors up to the full 32-bit range. Bit-exact words, word in force, phase continuity, late count.
   * - ``nco_loop``
     - Pull-in with kp = 2, ki = 5 on 12 tone carriers, eight at exactly ±1 kHz and four at ±999 Hz from random base words. Each estimate is the exact residual of its slot. The residual ``tone − nco_freq_now`` must be within 10 Hz from slot 24 on, and everything matches the model.
   * - ``nco_late``
     - Directed: estimates early, one cycle before, in the same cycle as and one cycle after their strobe, an old estimate, a replaced estimate, a strobe skipped by a jump of the frame number, an estimate before the first strobe, one held for ten slots, estimates across the frame number wrap, and an estimate meeting another carrier's strobe. The word in force is checked 3 cycles before and 10 cycles after every strobe, so an update one strobe early or late fails.
   * - ``nco_reset``, ``nco_reset_ant1``
     - Random traffic with three ``rst_n`` pulses of 1 to 5 cycles and three clears in mid-stream, words in flight at each, and a word in the first cycle after each release. Words before a reset may be lost only as the 8-cycle latency implies.

The bound checkers assert input ranges, the fixed latency and tags of every word, zero absent antennas, no word after a clear, quiet outputs in reset, that a carrier's word in force changes only 7 cycles after its strobe or after a clear, the strobe spacing and the gap between a strobe and its carrier's next word. The checker of the estimate hold asserts that a held estimate always waits for a strobe still to come, that every strobe makes an apply three cycles later, and the bounds of the late pulse counter.

We have not tested strobes or estimates for carrier numbers 35 to 63 (the checker flags them) or a word within 6 cycles of its carrier's strobe (defined above, flagged by the checker).

Synthesis of the MON4 unit alone at the slow corner meets the 2,778 ps clock by its layout estimate with 125 ps to spare: 42,179 cells, 9,748 of them flops, 6,708 µm². The per-carrier state is held in flops (35 x 32 bits each for the phase, word in force, F and R). The longest paths are the 12 x 16 derotation products. The unit has not been placed and routed.
