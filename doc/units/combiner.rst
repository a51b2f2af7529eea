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

#. Init. The recursion is started with λ and the prepared power, and the first training reference is formed during its eight init cycles.
#. Training. For n from t + L − 1 to t + 25, d[n] = Σ h_ref[k] a[n − k] with the training points, and one update with x[n] and d[n]. Updates are offered back to back, so one is accepted every 19 cycles.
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

We measured the recursion side of an 8PSK burst with L = 7 (148 symbols, training from symbol 61) in ``comb_stage`` with the prefilter always free. Jobs that wait behind the previous one are offered one period apart, and that period is the stage time.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - phase
     - cycles
     - note
   * - init to first training update
     - 8
     - recursion init
   * - training, 20 updates
     - 392
     - 19 per update, 31 to the last done
   * - taps, residual, scaling
     - 61
     -
   * - solve
     - 1,120
     - fixed
   * - right half, 61 updates
     - 19 + 1,140
     - decision 0, then 19 per update
   * - left half, 61 updates
     - 69 + 1,140 + 31
     - restart on the final right weights, then 19 per update
   * - release and next init
     - 3
     -
   * - period, 8PSK and GMSK, L = 7
     - 3,986
     - budget 4,000

The recursion takes 142 updates at 19 cycles, so 2,698 of the period are the recursion and 1,120 the solve. The rest is the restart of the left half (50 cycles above one update), the taps and residual, and the done latency after training.

The training has 27 − L updates, so shorter channels take longer. A burst with L below 7 takes about 19 cycles more per tap removed and exceeds the budget. We measured 4,066 cycles for L = 3 on the 148-symbol layout, and expect about 4,100 for L = 1. A job that enters an empty stage is offered after its reference (393 cycles for L = 7), the recursion and the recombination, about 4,650 cycles.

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
     - 3,983 to 3,986 for L = 7, 4,066 for L = 3, fails
   * - latency from an empty stage
     - none
     - 4,652

The checker ``pyr_combiner_chk`` asserts the handshakes, writes only while ``comb_pre_free`` is high and never during the offer, the output buffer bound, the two sides on different banks, a hand-over only to an idle recombination side, a weight copy at most one update behind the recursion, room in the z ring, decisions only with the solver's result and one decision in the slicer at a time.

Not tested here: soft reset and reset in mid-burst, ``comb_pre_free`` held low, and NumAnt = 1 (linted only). The combiner's own testbench in ``dv/unit/combiner`` covers the resets, the free gate and backpressure.
