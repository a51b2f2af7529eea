Combiner stage (MON4)
=====================

The combiner takes the loader's place after the channel estimator in MON4. For every burst it trains an inverse QR-RLS recursion (``pyr_comb_rls``) over the eight streams x[n] = {y_a(2n), y_a(2n+1)} on the midamble, runs both burst halves decision-directed through an MMSE-DFE slicer, recombines the whole burst with the final weights into the prefilter's buffer and hands the job on with the combined channel c, its noise σ² and the reference stream. The stage is ``pyr_combiner`` in ``rtl/combiner``. It contains:

- ``pyr_comb_seq``, the recursion side: training, the prefilter solve and both decision-directed halves, with the slicer ``pyr_comb_slicer``,
- ``pyr_comb_recomb``, the recombination side: final taps, final residual, recombination, output buffer, ``noise_db`` and the offer,
- ``pyr_comb_power``, the mean input power of the next job,
- ``pyr_comb_resid``, the residual power over the training symbols divided by its degrees of freedom, one instance on each side,
- ``pyr_comb_dot``, one eight-lane complex dot product Σ conj(a) b, one operation per cycle, shared by all of the above,
- ``pyr_comb_scale``, the product of a sum and a reciprocal count,
- an own ``pyr_dfe_solver`` (from the prefilter), ``pyr_comb_ref`` and ``pyr_comb_rls``.

Ports are those of the selector with ``sel_`` replaced by ``comb_``, plus ``regs_comb_cfg`` (``forget_lambda`` and ``loop_quality`` are used), ``regs_comb_layout`` and ``regs_comb_midambles``.

Job flow
--------

The input buffer holds two banks in two ``pyr_ram_1r1w`` of 512 x 128 bits, one per T/2 phase, so that one read returns a whole input vector. A loader write {p, e} goes to the RAM of phase p at {fill bank, e}. A job transfer marks the fill bank full.

Jobs pass through three overlapping steps, in order:

#. Preparation. As soon as a bank is full, its reference channel (``pyr_comb_ref``) and the mean \|x\|² over its 27 − L training vectors (``pyr_comb_power``) are formed while the previous job is still in the recursion.
#. Recursion, on the front bank. Training, taps and residual of the trained weights, the solve and both halves. At the end the final weights are handed to the recombination side, and the recursion side moves to the other bank.
#. Recombination, on the back bank. Final taps, residual and recombination run while the recursion trains the next job, and the bank is freed when the prefilter takes the job.

The read port and the dot product engine take one operation per cycle. The recursion side has priority, then the power of the next job, then the recombination.

The recursion side runs these phases for a burst:

#. Init. The recursion is started with λ and the prepared power P (see Recursion start), and the first training reference is formed during its eight init cycles.
#. Training. For n from t + L − 1 to t + 25, d[n] = Σ h_ref[k] a[n − k] with the training points, and one update with x[n] and d[n]. Updates are offered back to back, so one is accepted every 17 cycles.
#. Taps and residual. c_train = w\ :sup:`H` h for k < L and σ²_train = Σ \|z[n] − Σ c[k] a[n − k]\|² / (27 − 2L) over the training symbols, with z and c rounded to ``ch_iq_t``. The taps are issued in the cycle of the last training update's done.
#. Solve. ``pyr_dfe_solver`` with c_train, L and σ²_train. Its result is held until both halves are done.
#. Right half forward, then left half backward, as described below. The z values of the right half that need no update of the half are formed during the solve.

The recombination side writes entries 0 to 179 in order. Each recombined value enters an eight-entry output buffer, and the buffer writes to the prefilter only in cycles where ``comb_pre_free`` is high, so ``comb_pre_wr_en`` follows ``comb_pre_free`` in the same cycle. Recombination reads are issued only while the buffer has room for every value in flight. The job is offered once all 180 entries are written.

A no-burst job takes no preparation and no recursion. It waits for the recombination side and for ``comb_pre_free`` and is offered with ``comb_result_t`` zero, as the selector does.

Decision-directed passes
------------------------

A pass of S steps (right: S = N − t − 26, left: S = t) forms z[m] = w\ :sup:`H` x[m] for m = 0 to S + 14 and decides symbol j from z[j] to z[j + 15]. The right half uses burst symbol t + 26 + m for z[m], the left half symbol t + L − 2 − m, so that the left half sees the reversed channel c_rev[k] = c[L − 1 − k]. The decision history starts with the training symbols next to the half (right: a[25], a[24], ..., left: a[0], a[1], ...).

For decision j, with f, s and b of the half from the solver:

- y = round(Σ\ :sub:`l<16` conj(f[l]) z[j + l], s), rounded half up, and fb = Σ\ :sub:`1≤k<L` b[k] P(a[j − k]) rounded from Q.16.
- e = sat16(y − fb) and u = e · conj(b0). GMSK decides point 0 for Re(u) ≥ 0 and point 4 otherwise. 8PSK folds u into the first quadrant and compares \|Im u\| · 2\ :sup:`16` with \|Re u\| · 27146 (tan(π/8) in Q.16), and the reverse, to choose the axis, the diagonal or the other axis.
- d = sat16(round(Σ\ :sub:`k<L` c_d[k] P(a[j − k]), 16)) with the points in Q.16 (cos(π/4) = 46341), and update j uses x[j] and d.

The update of decision j is applied D = 2 steps late (``UpdateLag``), so z[m] is formed with the weights after the first m − 17 updates of the pass (the weights at the pass start for m ≤ 17). The model mirrors this with ``comb_update_delay = 2``. D = 2 is the smallest delay at which the passes keep the recursion's 19-cycle rate. Decision j needs z[j + 15], which needs update j − 3 done, and the chain from that done to the offer of update j is 23 cycles, so three updates span 30 + 23 = 53 cycles against 3 x 19 = 57. With D = 1 the passes would run at about 27 cycles per update.

The stage keeps its own copy of the weights, which the z operations read one cycle after their issue. The copy takes the recursion's weights in the cycle of an update's done, unless a z that needs the held weights has still to be issued. In that case it waits, which is safe because the weights of one update stay on the recursion's output for at least 19 cycles. A z is issued only when the copy will hold exactly the updates it needs. Updates are counted over both halves, so the left half starts on the weights after the last update of the right half.

The four operations of a decision are issued in the order feedback, reference of older decisions, feedforward taps 0 to 7 and feedforward taps 8 to 15. The last is issued once z[j + 15] leaves the engine, and its result starts the slicer.

Recursion start
---------------

Every burst starts the recursion from w = 0 and the inverse factor L\ :sub:`0` = I / √(δ P), where P is the mean \|x\|² per element over the 27 − L training vectors and δ = 2\ :sup:`−7`. The weights after n updates therefore solve the exponentially weighted least-squares problem with the load λ\ :sup:`n` δ P added to the diagonal of Σ λ\ :sup:`n−i` x[i] x[i]\ :sup:`H`. On the 148-symbol layout a burst has 149 − L updates (142 for L = 7). At λ = 1 and SNR 20 dB the load is about 1 % of the noise eigenvalue after a burst, so the solution is close to plain least squares.

A larger load regularizes the weights of the short burst, and in exploratory runs of the model (not kept in the repository) δ = 2 lowered the loss of the two-wave case below by 0.05 to 0.14 dB a cell. We keep δ = 2\ :sup:`−7` because P contains the interferer. With an interferer 20 dB above the desired signal at SNR 20 dB the load 2P would be about 140 times the noise eigenvalue, and it would hide the interferer's weaker directions (its second T/2 phase, its own echoes) from the solve. A load tied to a noise estimate would avoid that, but the channel estimator's residual contains the interferer as well.

``forget_lambda`` is Q0.16, and 0 means λ = 1. We recommend λ = 1 for static channels such as the two-wave case. The reset value 0xFD71 (0.990005) also meets the SINR target there (see below). The recursion accepts λ above 0.25. A direction that the inputs never excite (a dead element) grows in the factor by λ\ :sup:`−1/2` per update, and from the start 16·y ≤ 16 it saturates at 32 after about 2 ln 2 / (−ln λ) updates, 138 at the reset value. Such a direction carries no gain, so the weights should not be affected, but the factor then departs from the model's. An input of zero power is taken as P = 1 by the recursion, and the weights stay zero. The recursion's test ``comb_rls_random`` drives both cases, a dead element at each of the three λ and a burst with no input, and the weights and errors follow the model.

Output SINR on the two-wave case
--------------------------------

The case is the reference documents' two-wave case: four λ/2 elements, the desired signal at 0°, an equal-power interferer at −40° with another training sequence and a timing offset within ±4 symbols, and white noise at SNR 10 or 20 dB per element. For each burst we form

- H\ :sub:`d` and H\ :sub:`i`, the response of the desired and of the interfering emitter on the eight streams for symbol taps −6 to L + 5, at the receiver's own timing and scale,
- R = H\ :sub:`d` H\ :sub:`d`\ :sup:`H` + H\ :sub:`i` H\ :sub:`i`\ :sup:`H` + σ² I, with σ² the white noise plus the rounding of the 12-bit samples and of the loader (1/6 LSB² each),
- p = H\ :sub:`d`\ [taps 0 to L − 1] conj(h_ref), the correlation of x with the reference d = Σ h_ref[k] a[n − k],
- SINR(w) = \|w\ :sup:`H` p\|² / (E\ :sub:`ref` w\ :sup:`H` R w − \|w\ :sup:`H` p\|²), with E\ :sub:`ref` = Σ \|h_ref[k]\|²,
- the Wiener weights w\ :sub:`opt` = R\ :sup:`−1` p.

SINR(w) is the power of the output's part along d over the power of the rest, and w\ :sub:`opt` maximizes it, so the loss of a burst, 10 log10 SINR(w\ :sub:`opt`) − 10 log10 SINR(w) for the final weights w, is never negative. A cell's figure is the mean loss over its bursts, with the 95 % confidence interval ±1.96 s / √N from the sample deviation s, and we also give the 95th percentile of the bursts' losses. The target is a mean loss of at most 0.5 dB in every cell. The testbench recovers the fixed-point weights from the recombined burst by least squares over the entries and applies the same formula.

An earlier version of this measurement counted every tap of the desired signal (−6 to L + 5) as signal, SINR(w) = w\ :sup:`H` H\ :sub:`d` H\ :sub:`d`\ :sup:`H` w / w\ :sup:`H` (R − H\ :sub:`d` H\ :sub:`d`\ :sup:`H`) w. The Wiener weights do not maximize that ratio, because they also suppress the desired signal's taps outside the reference, and a larger load, which pushes w toward a matched filter, lowers the loss without a better estimate. Its losses can be negative. The testbench still prints it for the model.

.. list-table:: Mean loss against the Wiener solution, λ = 1 unless given, dB
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - measurement
     - GMSK 10 dB
     - GMSK 20 dB
     - 8PSK 10 dB
     - 8PSK 20 dB
   * - model, 256 bursts, seed 5301
     - 0.24 ± 0.01
     - 0.23 ± 0.01
     - 0.38 ± 0.03
     - 0.24 ± 0.01
   * - model, 95th percentile
     - 0.41
     - 0.40
     - 0.89
     - 0.39
   * - model, λ = 0xFD71, 256 bursts, seed 5301
     - 0.27 ± 0.01
     - 0.26 ± 0.01
     - 0.43 ± 0.04
     - 0.28 ± 0.01
   * - RTL, 48 bursts (``make test-combiner_two_wave``, seed 5201)
     - 0.21
     - 0.23
     - 0.38
     - 0.21
   * - model, same 48 bursts, every tap counted as signal
     - 0.28
     - 0.52
     - 0.52
     - 0.45

The RTL follows the model to 0.01 dB in every cell of the test. In exploratory runs of the model we also tried retraining toward the combined channel fitted to the training output, h_ref as the reference of the decision-directed halves, and error-free decisions. None lowered the loss beyond its interval, except that error-free decisions helped 8PSK at 10 dB, the one cell where decision errors matter.

SNR sweep
~~~~~~~~~

``dv/unit/combiner/two_wave_figures.py 256`` runs the model over the same case at λ = 1 (seed 5301, 256 bursts a point, none missed by sync). A third argument sets the λ code (``two_wave_figures.py 256 5301 0xFD71`` gave the row at the reset value above).

.. list-table:: Model SINR against the Wiener solution, dB
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - SNR
     - GMSK SINR
     - GMSK Wiener
     - GMSK loss
     - 8PSK SINR
     - 8PSK Wiener
     - 8PSK loss
   * - 0
     - 5.91
     - 6.42
     - 0.51 ± 0.05
     - 4.97
     - 6.38
     - 1.40 ± 0.08
   * - 5
     - 11.37
     - 11.63
     - 0.26 ± 0.01
     - 10.50
     - 11.57
     - 1.06 ± 0.08
   * - 10
     - 16.31
     - 16.55
     - 0.24 ± 0.01
     - 16.21
     - 16.60
     - 0.38 ± 0.03
   * - 15
     - 20.87
     - 21.10
     - 0.23 ± 0.01
     - 20.95
     - 21.18
     - 0.23 ± 0.01
   * - 20
     - 24.58
     - 24.81
     - 0.23 ± 0.01
     - 24.72
     - 24.96
     - 0.24 ± 0.01
   * - 25
     - 27.81
     - 28.03
     - 0.22 ± 0.01
     - 28.03
     - 28.26
     - 0.22 ± 0.01
   * - 30
     - 30.37
     - 30.57
     - 0.20 ± 0.01
     - 30.53
     - 30.72
     - 0.20 ± 0.01

Above 10 dB the loss is the estimation loss of 149 − L samples for eight weights. Below it the decision-directed halves make errors, 8PSK more than GMSK. The Wiener SINR grows more slowly than the SNR above 20 dB, because the desired signal's taps outside the L-tap reference count against it.

Beam pattern
~~~~~~~~~~~~

The pattern is the output energy of the desired signal's own response arriving from angle θ instead of 0°, Σ\ :sub:`k` \|w\ :sup:`H` H\ :sub:`d`\ (θ)[k]\|², relative to θ = 0°, where H\ :sub:`d`\ (θ) turns antenna a of H\ :sub:`d` by exp(−jπ a sin θ). It is the mean over the 256 GMSK bursts at 20 dB of the sweep, in dB.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10

   * - θ
     - −90°
     - −60°
     - −50°
     - −45°
     - −40°
     - −35°
     - −30°
     - −20°
   * - dB
     - −15.1
     - −19.3
     - −21.5
     - −25.1
     - −41.7
     - −21.0
     - −13.3
     - −5.1

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10

   * - θ
     - −10°
     - 0°
     - 10°
     - 20°
     - 30°
     - 45°
     - 60°
     - 90°
   * - dB
     - −1.1
     - 0.0
     - −1.7
     - −6.7
     - −15.8
     - −11.3
     - −11.6
     - −15.1

The null sits at the interferer's −40°, 42 dB down.

Array gain
~~~~~~~~~~

The reference documents expect four elements that null the interferer to gain 6 dB over one element that sees the desired signal alone. We compare the combiner's SINR on the two-wave case, here with every tap of the desired signal counted as signal as an element's SNR is, with the best SNR of antenna 0 alone (its two T/2 streams, the desired signal only, the same noise), over the same bursts.

.. list-table:: Gain over one element, dB
   :header-rows: 1
   :widths: 25 25 25 25

   * - cell
     - combiner
     - Wiener weights
     - largest possible
   * - GMSK 10 dB
     - 5.31 ± 0.05
     - 5.62
     - 5.79
   * - GMSK 20 dB
     - 5.12 ± 0.09
     - 5.61
     - 5.78
   * - 8PSK 10 dB
     - 5.13 ± 0.07
     - 5.65
     - 5.79
   * - 8PSK 20 dB
     - 5.10 ± 0.10
     - 5.59
     - 5.78

No weights reach 10 log10 4 = 6.02 dB, because the null at −40° also takes part of the desired signal's energy on four elements. The largest possible gain is 5.8 dB, and the combiner reaches 5.1 to 5.3 dB.

Fixed point against floating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-comb_rls_twowave`` runs the recursion on the update sequences of the model's two-wave bursts and prints the a priori error power of RTL and model by window of updates. The difference column is the power of the RTL's error minus the model's, which is the rounding of the 16-bit error output.

.. list-table:: A priori error power, dB re 1 LSB², RTL / model / difference
   :header-rows: 1
   :widths: 16 28 28 28

   * - updates
     - SNR 10 dB, λ = 1, rms 1500 LSB
     - SNR 20 dB, λ = 0.99, rms 11000 LSB
     - SNR 10 dB, λ = 1, second burst
   * - 1 to 4
     - 59.15 / 59.15 / −9.1
     - 77.36 / 77.36 / −5.3
     - 57.20 / 57.20 / −7.8
   * - 5 to 10
     - 45.03 / 45.04 / −6.2
     - 59.71 / 59.71 / −6.5
     - 45.67 / 45.66 / −10.2
   * - 11 to 20
     - 47.14 / 47.14 / −9.4
     - 50.79 / 50.79 / −7.9
     - 44.12 / 44.12 / −6.4
   * - 21 to 40
     - 45.05 / 45.05 / −7.1
     - 56.75 / 56.75 / −7.8
     - 45.99 / 45.99 / −9.1
   * - 41 to 80
     - 46.06 / 46.06 / −8.2
     - 54.33 / 54.33 / −7.5
     - 46.96 / 46.96 / −8.0
   * - 81 on
     - 45.90 / 45.90 / −7.4
     - 54.62 / 54.62 / −7.3
     - 45.31 / 45.31 / −7.3

The fixed point follows the double-precision recursion to within the output's own rounding over the whole burst. The error power stops falling once the training ends (update 21 for L = 7), because the decision-directed updates bring the noise of the data symbols, any decision errors and, at λ = 0.99, the forgetting. At 24 LSB rms (the smallest level the test drives) the error power is near 1 LSB² and the output rounding makes up most of it.

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - quantity
     - format
     - rounding
   * - z (training, passes, recombination), c, d
     - ``ch_iq_t``
     - Q.16 product sums, round half up by 16, symmetric saturation to ±32767
   * - init power, σ²
     - 32 bits, ChW LSB²
     - sum times round(2\ :sup:`23` / count), shifted by 23 (plus log2 of the stream count for the power), round half up
   * - training residual
     - 17 bits per part
     - symmetric saturation before squaring
   * - ``noise_db``
     - 1/64 dB
     - mean of the streams' noise, then as the selector

Cycles
------

We measured the stage in ``make test-comb_stage`` with the prefilter always free. Jobs that wait behind the previous one are offered one period apart, and that period is the stage time.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - burst (148-symbol layout)
     - cycles
   * - 8PSK, L = 7, behind the previous job
     - 3,817
   * - GMSK, L = 7, behind the previous job
     - 3,750
   * - 8PSK, L = 6, behind the previous job
     - 3,819
   * - GMSK, L = 3, behind the previous job
     - 3,892
   * - GMSK, L = 5, into an empty stage
     - 4,484
   * - 8PSK, L = 4, into an empty stage
     - 4,419

With L = 7 the recursion takes 142 updates at 17 cycles, 2,414 cycles, and the solve 1,120. The rest of the period, about 280 cycles, is the restart of the left half, the taps and residual of the trained weights, and the done latency after the training and at the end. The training has 27 − L updates, so shorter channels take about 17 cycles more per tap removed.

A job that enters an empty stage is offered after its reference (393 cycles for L = 7), the recursion and the recombination of 180 entries (about 260 cycles), which is more than the budget of 4,000 cycles. The reference cannot start before the transfer, which brings the channel result, and the recombination needs the final weights.

The stage budget has two bounds. A job behind the previous one is offered at most 4,000 cycles after the previous job leaves, and the first job into an empty stage at most 4,500 cycles after its own transfer. The budget is there so that 35 carriers whose slots end together drain within a slot. With the first job at 4,466 cycles (``make test-combiner_flow``) and the others at 3,892 at most (``make test-comb_stage``) they take 4,466 + 34 × 3,892 = 136,794 cycles, and 140,500 at the bounds, of the 207,690 cycles of a slot. ``make test-combiner_flow`` holds both bounds on its bursts without backpressure.

Verification
------------

``make test-comb_stage`` generates six bursts (GMSK and 8PSK, L of 3 to 7, table banks 0 and 1, with and without a co-channel interferer) and one no-burst job from the reference model, runs them through the stage with the real parts and checks against the model's ``combine``. Bursts that wait behind the previous job are held to the budget, and the latency of a burst that finds the stage empty is printed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - quantity
     - bound
     - worst measured
   * - z, error power over 180 entries
     - 5 % of the model's σ²
     - 0.05 %
   * - c, error energy
     - 1 % of the channel energy
     - below 10\ :sup:`−5`
   * - σ²
     - 10 %
     - 0.7 %
   * - stream, descriptor, sync, SNR, C/I, frequency, low quality
     - exact
     - exact
   * - ``noise_db``
     - 3/64 dB
     - within
   * - cycles per burst, back to back
     - 4,000
     - 3,750 to 3,817 for L = 7, 3,892 for L = 3
   * - latency from an empty stage
     - none
     - 4,484

The checker ``pyr_combiner_chk`` asserts the handshakes, writes only while ``comb_pre_free`` is high and never during the offer, the output buffer bound, the two sides on different banks, a hand-over only to an idle recombination side, a weight copy at most one update behind the recursion, room in the z ring, decisions only with the solver's result and one decision in the slicer at a time.

Not tested here: soft reset and reset in mid-burst, ``comb_pre_free`` held low, and NumAnt = 1 (linted only). The combiner's own testbench in ``dv/unit/combiner`` covers the resets, the free gate and backpressure.
