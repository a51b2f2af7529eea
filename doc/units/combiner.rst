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

``forget_lambda`` is Q0.16, and 0 means λ = 1. We recommend λ = 1 for static channels such as the two-wave case. The reset value 0xFD71 (0.990005) also meets the SINR target there (see below). The recursion accepts λ above 0.25, and the register holds every code below 0xE000 (0.875) but 0 at 0xE000 (see `Lower end of λ`_). A direction that the inputs never excite (a dead element) grows in the factor by λ\ :sup:`−1/2` per update, and from the start 16·y ≤ 16 it saturates at 32 after about 2 ln 2 / (−ln λ) updates, 138 at the reset value. Such a direction carries no gain, so the weights should not be affected, but the factor then departs from the model's. An input of zero power is taken as P = 1 by the recursion, and the weights stay zero. The recursion's test ``comb_rls_random`` drives both cases, a dead element at each of the three λ and a burst with no input, and the weights and errors follow the model.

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
     - 0.25
     - 0.23
     - 0.48
     - 0.22
   * - model, same 48 bursts, every tap counted as signal
     - 0.33
     - 0.45
     - 0.66
     - 0.40

The RTL, with the word lengths of `Fixed point against floating point`_, follows the double-precision model to 0.01 dB in every cell of the test. The test's windows are drawn at one level and drawn again at half the level only where a tap would saturate. Among them are windows whose residual the channel estimator's covariance could not hold before it had a block exponent, and those were drawn again then. On that former set of bursts the test's cells read 0.22, 0.23, 0.38 and 0.22 dB, the same with either form of the covariance, so the change in the 8PSK cell at 10 dB comes from the bursts. In exploratory runs of the model we also tried retraining toward the combined channel fitted to the training output, h_ref as the reference of the decision-directed halves, and error-free decisions. None lowered the loss beyond its interval, except that error-free decisions helped 8PSK at 10 dB, the one cell where decision errors matter.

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

The word lengths follow from the SINR target. Of the 0.5 dB allowed against the Wiener solution, estimation from the burst takes up to 0.38 dB in double precision (8PSK at 10 dB) and 0.24 dB at 20 dB. We give fixed point 0.1 dB at SNR 20 dB, which is 2.3 % more noise and interference at the output, and split it over the words of the stage:

.. list-table::
   :header-rows: 1
   :widths: 26 22 12 40

   * - word
     - format
     - share
     - reason for the width
   * - input vector x, reference d
     - ``ch_iq_t``
     - none
     - x is set by the loader (three fraction bits on the 12-bit samples), and the Wiener reference counts its rounding as noise. d is rounded like z.
   * - factor, lead vector
     - Q6.14
     - 0.8 %
     - recursion document, Error budget
   * - gain, H, root, c, s
     - Q6.14, Q18.16, Q0.17, Q2.16
     - 0.4 %
     - recursion document, Error budget
   * - error
     - Q6.12 of x / 2\ :sup:`E`
     - 0.2 %
     - recursion document, Error budget
   * - weights
     - Q4.18 inside, Q4.16 at the port
     - 0.4 %
     - recursion document, Error budget
   * - recombination z, taps c
     - ``ch_iq_t``
     - 0.5 %
     - z is rounded by 16 bits from the Q.16 product sums. The 1/6 LSB² of that rounding stays within the share for an output noise of 33 LSB² or more, and the AGC target puts the output noise about 30 dB above that at SNR 20 dB.

The words of the recursion, with the dynamic range of each at λ's lower limit, with a dead element and with a saturated input, are derived in the recursion's document. The reference channel's formats are in the reference unit's document. They are older than this budget, and its accuracy (0.056 % of \|h\ :sub:`ref`\ \| at worst) is far inside it.

We checked the budget with the model's fixed-point recursion, which applies the documented formats (recursion document, Error budget). ``dv/unit/comb_rls/fixed_figures.py 64 5301`` and ``fixed_figures.py 32 5302 0xFD71`` run each two-wave burst twice from the same generator state, once in double precision and once in fixed point, and pair the losses.

.. list-table:: Mean loss against the Wiener solution, double / fixed point, and the fixed-point excess, dB
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - λ
     - GMSK 10 dB
     - GMSK 20 dB
     - GMSK 30 dB
     - 8PSK 10 dB
     - 8PSK 20 dB
     - 8PSK 30 dB
   * - 1, 64 bursts
     - 0.236 / 0.236
     - 0.224 / 0.224
     - 0.186 / 0.186
     - 0.370 / 0.370
     - 0.220 / 0.220
     - 0.205 / 0.205
   * - excess, worst burst
     - 0.000, 0.001
     - 0.000, 0.002
     - 0.000, 0.005
     - 0.000, 0.019
     - 0.000, 0.002
     - 0.000, 0.005
   * - 0xFD71, 32 bursts
     - 0.273 / 0.273
     - 0.249 / 0.249
     - 0.241 / 0.241
     - 0.362 / 0.362
     - 0.284 / 0.284
     - 0.270 / 0.270
   * - excess, worst burst
     - 0.000, 0.001
     - 0.000, 0.002
     - 0.000, 0.005
     - 0.000, 0.002
     - 0.000, 0.002
     - 0.000, 0.005

The excess is below 0.001 dB in the mean of every cell, with 95 % intervals of at most 0.001 dB, and 0.019 dB on the worst burst. That is a fifth of the budget on the worst single burst and less than a hundredth of it on average, so the margin is left for the cases the two-wave bursts do not reach (saturated inputs, levels far from the AGC target, λ below the reset value).

The mean a priori error power of the recursion by window of updates, over the same 64 bursts a cell at λ = 1, shows the same convergence in both arithmetics:

.. list-table:: A priori error power, dB re 1 LSB², double / fixed point
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - cell
     - 1 to 4
     - 5 to 10
     - 11 to 20
     - 21 to 40
     - 41 to 80
     - 81 on
   * - GMSK 10 dB
     - 66.95 / 66.95
     - 58.08 / 58.08
     - 54.69 / 54.69
     - 55.41 / 55.41
     - 54.99 / 54.99
     - 54.84 / 54.84
   * - GMSK 20 dB
     - 66.45 / 66.45
     - 52.03 / 52.03
     - 45.96 / 45.96
     - 47.11 / 47.11
     - 46.35 / 46.35
     - 45.99 / 45.99
   * - GMSK 30 dB
     - 66.42 / 66.42
     - 49.07 / 49.07
     - 42.94 / 42.94
     - 43.10 / 43.10
     - 42.80 / 42.80
     - 42.31 / 42.31
   * - 8PSK 10 dB
     - 66.86 / 66.86
     - 58.23 / 58.23
     - 54.37 / 54.37
     - 56.17 / 56.10
     - 56.00 / 55.99
     - 55.22 / 55.23
   * - 8PSK 20 dB
     - 66.53 / 66.53
     - 50.46 / 50.46
     - 47.13 / 47.13
     - 47.50 / 47.50
     - 46.79 / 46.79
     - 46.75 / 46.75
   * - 8PSK 30 dB
     - 66.22 / 66.22
     - 50.31 / 50.31
     - 43.44 / 43.44
     - 44.41 / 44.41
     - 43.69 / 43.69
     - 43.70 / 43.70

The beam pattern of the final weights (mean over the 64 GMSK bursts at 20 dB, as under Beam pattern) differs by at most 0.01 dB at any angle, including the null at the interferer's −40°:

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - θ
     - −90°
     - −45°
     - −40°
     - −35°
     - 0°
     - 30°
     - 60°
   * - double, dB
     - −16.47
     - −25.31
     - −42.53
     - −20.98
     - 0.00
     - −17.70
     - −12.25
   * - fixed point, dB
     - −16.47
     - −25.31
     - −42.53
     - −20.98
     - 0.00
     - −17.69
     - −12.26

At λ = 0xE000 (0.875, 16 bursts, ``fixed_figures.py 16 5303 0xE000``) the excess stays at below 0.005 dB in the mean of every cell except 8PSK at 10 dB, where decision errors move single bursts either way (−0.12 ± 0.23 dB). Near λ's lower limit (0x4100, 16 bursts, seed 5304) the combiner loses 13 to 28 dB in double precision already, because it forgets the training within a few updates, and fixed point changes that by −7.7 to +2.3 dB a cell and by up to 24 dB on single bursts. Directions that such a λ leaves unexcited saturate the factor within a few updates. Such values are of no use for a burst of 142 updates, and the register no longer takes them.

The RTL's loss equals the double-precision model's to 0.01 dB in every cell of ``make test-combiner_two_wave`` (first table of this section), as the fixed-point model predicts.

``make test-comb_rls_twowave`` runs the recursion on the update sequences of the model's two-wave bursts and prints the a priori error power of RTL and double-precision model by window of updates. The difference column is the power of the RTL's error minus the model's. At 1,500 LSB rms it stays at the rounding of the 16-bit error output. At 11,000 LSB rms it rises to a few LSB², still 48 dB or more below the error itself.

.. list-table:: A priori error power, dB re 1 LSB², RTL / model / difference
   :header-rows: 1
   :widths: 16 28 28 28

   * - updates
     - SNR 10 dB, λ = 1, rms 1500 LSB
     - SNR 20 dB, λ = 0.99, rms 11000 LSB
     - SNR 10 dB, λ = 1, second burst
   * - 1 to 4
     - 59.15 / 59.15 / −9.1
     - 77.36 / 77.36 / 3.4
     - 57.20 / 57.20 / −7.8
   * - 5 to 10
     - 45.05 / 45.04 / −3.8
     - 59.72 / 59.71 / 6.1
     - 45.64 / 45.66 / −6.7
   * - 11 to 20
     - 47.14 / 47.14 / −6.2
     - 50.79 / 50.79 / 0.2
     - 44.12 / 44.12 / −5.6
   * - 21 to 40
     - 45.05 / 45.05 / −6.7
     - 56.75 / 56.75 / −1.5
     - 45.99 / 45.99 / −7.8
   * - 41 to 80
     - 46.06 / 46.06 / −7.0
     - 54.33 / 54.33 / −2.9
     - 46.95 / 46.96 / −5.1
   * - 81 on
     - 45.90 / 45.90 / −6.5
     - 54.62 / 54.62 / −1.9
     - 45.31 / 45.31 / −6.5

The error power stops falling once the training ends (update 21 for L = 7), because the decision-directed updates bring the noise of the data symbols, any decision errors and, at λ = 0.99, the forgetting. At 24 LSB rms (the smallest level the test drives) the error power is near 1 LSB² and the output rounding makes up most of it.

Lower end of λ
~~~~~~~~~~~~~~

The register holds a write of any code from 0x0001 to 0xDFFF at 0xE000 (λ = 0.875), and a read returns 0xE000. Code 0 (λ = 1) and the codes from 0xE000 up are stored as written. The words of the recursion were sized for λ down to 0.25 (recursion document, Error budget), but with a smaller λ the fixed-point recursion leaves double precision on single bursts at high SNR, because the directions the burst does not excite grow in the factor and saturate it sooner.

We placed the lower end with ``make comb-rls-lambda-range``, which runs ``fixed_figures.py`` on 32 two-wave bursts a cell (seed 5306) at each code. The budget gives fixed point 0.1 dB. We count it as held at a code when no burst at 20 or 30 dB loses more than that against double precision and no cell at 10 dB does so in the mean. At 10 dB decision errors move single bursts either way in both arithmetics, so the single bursts there are not a measure of the word lengths.

.. list-table:: Fixed-point excess against double precision on the two-wave case, dB
   :header-rows: 1
   :widths: 16 14 22 16 16 16

   * - code
     - λ
     - largest cell mean
     - worst burst, 10 dB
     - worst burst, 20 dB
     - worst burst, 30 dB
   * - 0xC800
     - 0.781
     - 0.867 (8PSK, 30 dB)
     - 0.006
     - 0.017
     - 19.533
   * - 0xD000
     - 0.813
     - 0.161 (8PSK, 30 dB)
     - 0.012
     - 0.012
     - 1.611
   * - 0xD800
     - 0.844
     - 0.010 (8PSK, 30 dB)
     - 0.098
     - 0.009
     - 0.917
   * - 0xDC00
     - 0.859
     - 0.001
     - 0.009
     - 0.012
     - 0.025
   * - 0xE000
     - 0.875
     - 0.001
     - 0.006
     - 0.008
     - 0.019

Every cell at 10 and 20 dB stays below 0.005 dB in the mean at every code, so the losses come from the 30 dB cells, where the noise no longer hides a saturated direction. 0xDC00 is the lowest code that held the budget. We chose 0xE000, the round value above it, which leaves one step of 0x400 and is the λ at which the recursion's own tests already drive a dead element (``comb_rls_random``) and the two-wave updates (``comb_rls_twowave``). At 0xE000 the excess is as small as at λ = 1 (0.019 dB on the worst burst in both). Note that double precision itself loses 1.6 to 4.9 dB against the Wiener solution there, so the SINR target is met only near λ = 1 and the reset value. The factor can still clip on a clean burst at 0xE000, and no bound keeps its diagonal off zero there (recursion document, Limits).

``make test-combiner_lambda_low`` runs the two-wave case at 0xE000 through the combiner, 24 bursts a cell (seed 5205), with the recursion's checker, which asserts the invariants (``rls_gamma_ok``, ``rls_diag_ok``) on every update. It holds z, c and σ² to the model as ``combiner_two_wave`` does, and the RTL's mean SINR in every cell to at most 0.1 dB below the model's.

.. list-table:: ``make test-combiner_lambda_low``, mean SINR of 24 bursts, dB
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - cell
     - RTL
     - model
     - Wiener
     - RTL loss
   * - GMSK, 10 dB
     - 14.71
     - 14.71
     - 16.47
     - 1.76
   * - GMSK, 20 dB
     - 22.92
     - 22.92
     - 24.98
     - 2.06
   * - 8PSK, 10 dB
     - 11.92
     - 11.91
     - 16.59
     - 4.67
   * - 8PSK, 20 dB
     - 22.86
     - 22.86
     - 24.92
     - 2.06

No assertion fired. Of the 96 bursts, 70 are away from decision boundaries and were held one by one (worst z deviation 0.003 of the tolerance), and 23 of the other 26 were within the same bounds, against the 75 % required.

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

A job that enters an empty stage is offered after its reference (393 cycles for L = 7), the recursion and the recombination of 180 entries (about 260 cycles), which is more than the 4,000 cycles of a job in a stream. The reference cannot start before the transfer, which brings the channel result, and the recombination needs the final weights.

The stage budget has two bounds. A job behind the previous one is offered at most 4,000 cycles after the previous job leaves, and the first job into an empty stage at most 4,500 cycles after its own transfer. The budget is there so that 35 carriers whose slots end together drain within a slot. With the first job at 4,466 cycles (``make test-combiner_flow``) and the others at 3,892 at most (``make test-comb_stage``) they take 4,466 + 34 × 3,892 = 136,794 cycles, and 140,500 at the bounds, of the 207,690 cycles of a slot. ``make test-combiner_flow`` holds both bounds on its bursts without backpressure.

Solver and job banks
--------------------

The stage keeps its own ``pyr_dfe_solver``. Sharing the prefilter's would need the two solves to fall into different cycles of every stage period, and in a stream they overlap:

- The prefilter takes job n − 1 when its recombination ends, about 260 cycles after job n starts its recursion, and starts its solve two cycles later. The solve takes 1,120 cycles, so it runs until about cycle 1,380 of the period.
- The combiner's own solve for job n starts after the init, the 27 − L training updates at 17 cycles and the taps and residual of the trained weights, about cycle 390 for L = 7 and 460 for L = 3, and runs until about 1,510 to 1,580.

One of the two would have to wait about 1,000 cycles a period. The combiner has 108 cycles to spare in a stream (3,892 of 4,000) and 16 on a first job (4,484 of 4,500), so it cannot wait. The prefilter could (1,770 cycles per burst plus the wait is still within 4,000), but only if it never starts a solve that the combiner's next solve would meet. Whether a job reaches the combiner within the next 1,120 cycles is not known when the prefilter starts, and a prefilter solve that is already running when a job arrives at an empty combiner would delay that job's solve by up to about 600 cycles, against the 16 it has to spare. A shared solver would therefore need a way to suspend a solve, which ``pyr_dfe_solver`` does not have.

Both banks of the job's channel result (3,269 bits each: taps, noise, covariance and its exponent, SNR, C/I and frequency) stay in flops. The reference unit loads the taps and the covariance into its work store in the cycle of its transfer, which for a first job into an empty stage is the cycle after the job arrives. The taps and the covariance fill 12 words of a 256-bit RAM. They arrive in one transfer cycle, so writing them takes 12 cycles behind a staging copy in flops or a transfer held that long, and reading them back into the work store takes 12 more. That is about 24 cycles before the reference could start, and a first job has 16 left of its 4,500. We leave the banks as they are until the reference unit can start from the loader's transfer directly and read later jobs from the RAM.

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
