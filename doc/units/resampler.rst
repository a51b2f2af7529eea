Timing recovery
===============

Timing recovery resamples every carrier from 400 kS/s to 2 samples per symbol (541.667 kS/s) with a cubic Lagrange Farrow interpolator, and applies the carrier's timing loop as a bounded ramp of its sampling phase. It is ``pyr_resampler #(NumAnt)`` in ``rtl/resampler``, with ``NumAnt`` 1 (MON1) or 4 (MON4). The antennas of a carrier share its phase and its weights. The estimate hold is the one of carrier recovery (``pyr_loop_hold`` in ``rtl/nco``), so ``rtl/nco/rtl.f`` must be compiled before ``rtl/resampler/rtl.f``.

.. code-block:: text

   nco_resamp_word -> queue (24) -> sequencer Q1..Q4 -> weights W1..W7 -> 4-tap filters F2..F5 -> resamp_sched_word
                                    position, ramp      mu -> w[-1..2]     one per antenna
                                          |                                     ^
                                          +--> history RAM (35 x 3 words) ------+
   sched_resamp_strobe --+-> estimate hold -> correction -> ramp state
   sync_resamp_timing ---+

The ratio is exactly 65/48. We count a carrier's sampling position in units of 1/1040 of an input sample, which is 1/768 of an output sample, so an output step is 768 units, an input sample 1040 units, and one timing unit (1/256 output sample) 3 units. The position is an integer part modulo 65 and a fraction of 16, and 48 input samples make exactly 65 outputs with no drift.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 18 42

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
     - soft reset, clears the control state and the queue
   * - ``regs_resamp_config``
     - in
     - ``global_config_t``
     - uses ``timing_gain_shift``, ``timing_ramp_max`` and ``guard_point``, as written
   * - ``nco_resamp_valid``, ``nco_resamp_word``
     - in
     - ``carrier_word_t``
     - derotated carrier words, at most one a cycle, never refused
   * - ``sched_resamp_strobe_valid``, ``sched_resamp_strobe``
     - in
     - ``guard_strobe_t``
     - guard strobe, ``frame`` and ``slot`` name the slot that starts after it
   * - ``sync_resamp_timing_valid``, ``sync_resamp_timing``
     - in
     - ``timing_estimate_t``
     - timing error of burst (frame, slot), 1/256 sample at 2 sps, positive is late
   * - ``resamp_sched_valid``, ``resamp_sched_word``
     - out
     - ``carrier_word_t``
     - 2 sps words, at most one a cycle, in input order, each with the ``frame_tag`` of the input word it is made on
   * - ``resamp_regs_late``
     - out
     -
     - one pulse per dropped estimate

Sequencer
---------

Each carrier keeps a position P (0 ≤ P < 1040) from the start of its current interpolation interval, a ramp R (signed 16-bit, 1/256 sample) and a count n of ramp steps left. For every input word of the carrier, in order:

1. While P < 1040, make an output at position P. After each output take a step r = clamp(R, ±L) if n > 0, else r = 0, with L = min(``timing_ramp_max``, 64). Then R ← R − r, n ← n − 1 if n > 0, and P ← P + 768 + 3r.
2. P ← P − 1040.

With L at most 64 a step is between 576 and 960 units, so every word makes one or two outputs. A correction that carries the position across an input sample makes one more or one fewer output, as it must. After n inputs without corrections a carrier has made exactly ceil(65 n / 48) outputs. Values of ``timing_ramp_max`` above 64 act as 64.

The words wait in a queue of 24, and the sequencer takes one every second cycle, one cycle for each possible output. Every output carries the ``frame_tag`` of the word it is made on, the newest of its four taps (interface document, Record format). A frame of 35 back-to-back words leaves at most 18 waiting, and the queue is empty again about 70 cycles after the frame. Outputs of one carrier keep their order, and words of different carriers leave in the order their inputs came.

Interpolation
-------------

The output at position P of the word x[k] uses taps x[k−3], x[k−2], x[k−1] and x[k], and stands at time k − 2 + P/1040 input samples, between x[k−2] and x[k−1]. Taps a carrier has not received since reset or clear are zero, and the clip flag of an output is the OR over its four taps.

The fractional interval μ comes from two tables, indexed by the integer part c = P >> 4 and the fraction f = P & 15 of the position:

- m = round(65536 · c / 65) + round(4096 · f / 65), with round as floor(x + 1/2), so μ = m / 2^16

The weights are in Q.17 (1.0 is 131072) and are computed from m in integers, where every >> is an arithmetic shift:

- p = ((m² + 2^15) >> 16) − m, which is μ² − μ
- g = (p · m + 2^15) >> 16, which is p μ
- w[−1] = ((2p − g) · 43691 + 2^16) >> 17
- w[0] = g − p + 131072 − 2m
- w[1] = 2m − g
- w[2] = ((g + p) · 43691 + 2^16) >> 17

These are the Lagrange weights −μ(μ−1)(μ−2)/6, (μ+1)(μ−1)(μ−2)/2, −(μ+1)μ(μ−2)/2 and (μ+1)μ(μ−1)/6, with 43691 for 2^17/3. They are within 2.1 · 2^-17 of the exact weights, and sum to one within 2 · 2^-17. For each antenna, I and Q apart:

- y = sat((w[−1] · x[k−3] + w[0] · x[k−2] + w[1] · x[k−1] + w[2] · x[k] + 2^16) >> 17)

with sat limiting to −2048 … 2047. Antennas the build does not have are zero.

Against ideal band-limited interpolation, the cubic Lagrange interpolator leaves an error, averaged over the band and over μ, of −53.8 dB for signals within ±50 kHz (0.125 of the input rate) and −38.0 dB within ±80 kHz. With 12-bit rounding at the input and the output we set the bounds at −50 dB and −35 dB, and the tests measured −53.5 dB and −37.7 dB.

History
-------

The last three words of each carrier are held in a ``pyr_ram_1r1w`` of 35 entries, one per carrier, each with three words of NumAnt x 24 bits and their clip flags (291 bits in MON4, five fakeregfile_64x64 macros, and 75 bits in flops in MON1). The read is issued so that the taps are ready when the weights of the word's first output are, and the shifted history is written back the cycle after. The RAM is not reset. A carrier's first word after a reset or clear reads its history as zeros and writes zeros behind itself, so the later words find zeros for the taps it has not yet received.

Timing loop
-----------

The estimate of burst (f, s) is applied at the carrier's strobe that starts slot s + 2. The hold, with up to two estimates per carrier, and its rules for early, late, replaced, surplus and skipped estimates are those of carrier recovery (see Carrier recovery, Estimate timing), with a 16-bit error. Every strobe then sets the carrier's ramp:

- R ← C if an estimate is applied, else 0, with C = e if ``timing_gain_shift`` is 0 and round(e / 2^g) otherwise
- n ← floor((625 − ``guard_point``) / 2), or 0 when ``guard_point`` is 625 or more

So the correction runs as steps of at most L/256 sample per output sample, over at most the n outputs that fit between the guard point and the end of the slot, and never as a jump. What the window cannot reach is dropped, and the next estimate sees it again. A positive error (burst late) moves the sampling instants later, so the burst comes earlier in the output. The ramp starts with the step after the first output of the carrier's next word.

Convergence
~~~~~~~~~~~

With the register defaults (gain shift 2, ramp limit 4, guard point 616) the window is 4 steps, so a strobe moves the phase by at most 16/256 sample. Counting the slot that starts at the first strobe as slot 0, with an estimate from every burst, a carrier late or early by up to 0.5 sample (±128/256) is within 1/256 sample from slot 13 on. With gain shift 1, ramp limit 16 and guard point 596 (14 steps, 224/256 per strobe) an offset of ±3.3 samples is within 1/256 from slot 20 on.

Cycle timing
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - quantity
     - cycles
   * - input to first output, queue empty
     - 14, the second output one cycle later
   * - words taken by the sequencer
     - one every 2 cycles
   * - strobe in cycle t to the ramp state
     - written at the end of t + 4
   * - strobe to the first word that uses it
     - words leaving the queue in t + 4 or later

A carrier's word must not leave the queue in cycles t to t + 3 of its own strobe, and two words of one carrier must leave it at least 4 cycles apart, because the state is read and written back four cycles apart. The checker flags both. In the system a carrier's words are 900 cycles apart, and its strobe follows the outputs of one word by far less than that.

Resets
------

``rst_n`` and ``regs_dp_clear`` drop the queue, every word and output in flight, every held estimate and every late pulse not yet sent, and no output leaves in the cycle after a clear. Positions, ramps and windows return to 0 and every carrier starts again with an empty history. A word offered in the first cycle after either is taken.

Verification
------------

The testbench (``dv/unit/resampler``) drives words, strobes, estimates, the configuration, clears and resets from a cycle-stamped file and compares every output, in order, with a Python model (``resamp_model.py``) written from this page. ``gen_resamp.py`` writes the stimulus and the expected words. Outputs are compared in order only, since their cycles depend on the queue. At a reset or clear the outputs seen before it must be a prefix of the old run, and all later ones must match a run from reset.

Beyond the bit-exact comparison, the testbench makes three checks of its own on the outputs:

- For band-limited carriers (24 random tones within the band, peak 1,700) it sums the error against the ideal signal at each output's time and compares it with the bound in dB.
- For tone carriers (1/16 of the input rate, amplitude 1,900) it turns each output's phase into its sampling instant. A step between consecutive outputs may differ from 48/65 input sample by at most L/256 in the ramp window after a strobe and not at all outside it, each within 3/256 for the measurement. Rounding and the interpolator leave at most 1.3/256 per instant, and the tests saw 0.7/256. At set points the total shift must be within 4/256 of the true offset.
- It counts each carrier's inputs and outputs. Without estimates the count must be exactly ceil(65 n / 48). With them it must follow the measured shift within 1.5 samples.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it covers
   * - ``resampler_farrow``, ``resampler_farrow_ant1``
     - 33,600 words of all 35 carriers in back-to-back frames, 45,500 outputs. Ten carriers within ±50 kHz, ten within ±80 kHz, different signals on every antenna, fifteen full-scale random (saturation, clip flags). Strobes without estimates. Bit-exact words, interpolation error against the bounds, exactly 65 outputs per 48 inputs.
   * - ``resampler_loop``
     - Register defaults, eight tone carriers late or early by 37/256 to 128/256 sample. Each estimate is the residual of its slot from a burst-level model of the loop. Ramp bound and window, and the shift within 4/256 of the offset from slot 13 on.
   * - ``resampler_ramp``
     - Gain shift 1, ramp limit 16, guard point 596, offsets of ±300/256 to ±845/256, so the phase crosses input samples and the output count changes by up to three. Same checks, converged from slot 20.
   * - ``resampler_late``
     - Directed estimate timing as for carrier recovery (early, same cycle, one cycle late, old, two held at once, a second estimate of one burst, a third while two wait, skipped strobes with one and two waiting, before the first strobe, targets 0 to 4 slots and far ahead, across the frame number wrap, and estimates 2 cycles before to 4 cycles after their strobe with 0, 1 and 2 held), with gain shift 0 and ramp limit 64, so each applied estimate shows in the tone's sampling instants and in the bit-exact words.
   * - ``resampler_short``
     - Register defaults, eight tone carriers late or early by 45/256 to 128/256 sample, with each burst's estimate arriving before the strobe that ends its own slot, as with a short window, so two estimates of a carrier wait at every strobe. Same checks as ``resampler_loop``, converged from slot 13, and no late estimate.
   * - ``resampler_reset``, ``resampler_reset_ant1``
     - All 35 carriers with random estimates, ramp limit 100 (acts as 64), three ``rst_n`` pulses and three clears in mid-frame with words in the queue, and a word in the first cycle after each release.

Across the suite every one of the 1040 positions is interpolated. The bound checkers assert input ranges, that the queue never overflows and is popped at most every second cycle, that a carrier never has two words in the sequencer and that a strobe's write never meets its carrier's word there, positions below 1040, windows of at most 312 steps, every ramp step within the limit and only inside the window, weights summing to one within 2 · 2^-17, zero absent antennas, no output after a clear and quiet outputs in reset.

Until the prototype is written after power-up, the words of carriers out of use are unknown in a four-state run (channelizer document, Unknown state). They pass through the queue and into the history of their carrier like any other word. The checker requires the queue's valid and count, the valids and carrier numbers of the word stages, the positions, windows and ramp limit, and the weights to be known in every cycle. For the data it predicts which taps of each window are known, from the words as they leave the queue and from what it predicted for the carrier's history, and it requires those taps and the history taps read for them to be known. When all four taps are known, the window register and the output must be known too. A carrier in use has known words, so its windows are checked in full, and an unknown that the resampler adds to one fails the run. The history RAM's own checker lets an unknown word be written only over a word that is still unknown from power-up (common blocks document, Checkers).

We have not tested a guard point of 625 or more (no ramp), a change of the configuration while a ramp runs, or words of one carrier closer than the checker allows.

Synthesis of the MON4 unit alone at the slow corner, with the history macros as black boxes, meets the 2,778 ps clock by its layout estimate with 185 ps to spare: 48,840 cells, 10,181 of them flops, 8,479 µm² of standard cells. The longest path is the p · μ product of the weights (18 x 17 bits), a little wider than the 16 x 16 guide, with registers at both ends. The unit has not been placed and routed.
