Combiner recursion
==================

``pyr_comb_rls`` in ``rtl/combiner`` is the inverse QR-RLS engine that the MON4 combiner stage drives once per burst. It keeps the lower-triangular factor L of the inverse correlation matrix (P = L L\ :sup:`H`) and the eight weights, and performs one update per input vector x with reference d, exactly as the reference model's ``InverseQrRls.update``. The factor lives in flops (36 complex entries).

The unit contains:

- ``pyr_comb_rls``, the update pipeline, the init sequence and the weights,
- ``pyr_comb_rls_rsqrt``, a three-stage reciprocal square root (table seed and one Newton step),
- ``pyr_comb_rls_mul``, a two-stage signed sum of one or two products that splits wide operands into 16-bit pieces,
- ``pyr_comb_rls_chk``, the bound checker.

Method
------

We use the prefix-sum form of the Givens rotations. With b = x\ :sup:`H` L, the sums H\ :sub:`j` = λ + Σ\ :sub:`k≥j` \|b\ :sub:`k`\|² and T\ :sub:`j` = Σ\ :sub:`k≥j` conj(b\ :sub:`k`) L\ :sub:`k` (columns L\ :sub:`k`), and r\ :sub:`j` = H\ :sub:`j`\ :sup:`−1/2`, the model's rotations from the last column down telescope to

- c\ :sub:`j` = r\ :sub:`j` √(H\ :sub:`j+1`/λ), s\ :sub:`j` = r\ :sub:`j` b\ :sub:`j` / √λ, ℓ\ :sub:`j+1` = r\ :sub:`j+1` T\ :sub:`j+1` (ℓ\ :sub:`8` = 0, H\ :sub:`8` = λ),
- new column L'\ :sub:`j` = c\ :sub:`j` L\ :sub:`j` − s\ :sub:`j` ℓ\ :sub:`j+1`,
- gain k = ℓ\ :sub:`0` r\ :sub:`0` = P x / (λ + x\ :sup:`H` P x), conversion factor γ = λ / H\ :sub:`0`,
- a priori error e = d − w\ :sup:`H` x and w' = w + k conj(e).

This is the model's recursion rewritten, not an approximation. γ lies in (0, 1] because H\ :sub:`0` ≥ λ. The diagonal of L'\ :sub:`j` is c\ :sub:`j` L\ :sub:`jj`, real and positive, because ℓ\ :sub:`j+1` is zero in row j. There is one reciprocal square root per column and no divider or CORDIC.

Columns are processed one per cycle from column 7 down to 0 through a 21-stage pipeline, so the prefix sums are accumulators and column j only needs r\ :sub:`j+1`, ℓ\ :sub:`j+1` and √(H\ :sub:`j+1`/λ) of the column one cycle ahead.

The update interval is set by the loop through the factor. Column j of the next update reads column j in stage 0 and needs the value that the current update writes back in stage 17, so the interval is 17 cycles. The loop holds these stages:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - stage
     - work
   * - 0
     - column read, or the rotation's result when the same column is written in this cycle
   * - 1-2
     - x\ :sub:`i` L\ :sub:`ij` partial products, then the two products of each row summed
   * - 3-4
     - pairs of rows, then the column sum
   * - 5
     - b\ :sub:`j` rounded and shifted by E + 2
   * - 6-8
     - \|b\|² and conj(b) L, piece sums, rounding
   * - 9
     - prefix sums H\ :sub:`j`, T\ :sub:`j`
   * - 10-12
     - reciprocal square root (leading one, normalization and seed in one stage, Newton product, Newton step)
   * - 13-14
     - c and s, lead products y T, c rounded and shifted
   * - 15
     - lead vector ℓ\ :sub:`j` handed to the next column, rotation partial products
   * - 16-17
     - rotation sum, write back

Against the first version (19 cycles) we took two stages out of the loop. The write back is forwarded into the stage-0 read register, and the normalization and table seed of the reciprocal square root share one stage. We also moved the sum of each row's two products into the multiplier's second stage, so the pair stage adds two operands instead of four. The gain, the error and the weight step are off the loop and overlap the next update.

Interface
---------

.. list-table:: pyr_comb_rls
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock, asynchronous reset (active low)
   * - ``clear``
     - in
     - 1
     - synchronous clear of the control state (soft reset)
   * - ``init_valid`` / ``init_ready``
     - in / out
     - 1
     - starts a burst, accepted only when no update is in flight
   * - ``init_lambda``
     - in
     - ``LambdaW``
     - λ in Q0.16, 0 means 1.0, held for the burst
   * - ``init_power``
     - in
     - ``Sigma2W``
     - mean \|x\|² of the training inputs in ``ch_iq_t`` LSB², unsigned
   * - ``upd_valid`` / ``upd_ready``
     - in / out
     - 1
     - one update, ready only after an init
   * - ``upd_x``, ``upd_d``
     - in
     - ``comb_vec_t``, ``ch_iq_t``
     - input vector (element 2a + p) and reference, same scale
   * - ``upd_done``
     - out
     - 1
     - one-cycle pulse, the update's weights are in ``rls_weights``
   * - ``rls_weights``
     - out
     - ``weights_t``
     - weights, Q4.16, held between updates, zero after an init, rounded from the accumulator without an output register
   * - ``rls_error``
     - out
     - ``ch_iq_t``
     - a priori error of the last update, rounded and saturated, held
   * - ``rls_gamma_ok``, ``rls_diag_ok``
     - out
     - 1, 1
     - γ of the last update in (0, 1], and every diagonal entry of the factor real and positive

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - figure
     - cycles
   * - accept to next accept, upd_valid held (``UpdateCycles``)
     - 17
   * - accept to ``upd_done``
     - 28
   * - init accept to ``upd_ready`` (and ``init_ready``)
     - 7

An init that is waiting takes priority over updates and ends the burst. ``upd_ready`` is low during the init and for 16 cycles after each accepted update. ``init_ready`` is low while any update is in flight, so a new burst can start in the cycle after the last ``upd_done``. ``clear`` and ``rst_n`` drop any update in flight without a ``upd_done``, and a new init is needed afterwards. Updates sent before any init are never accepted.

For the decision-directed phase the stage needs the weights of update n before it can form the reference of update n + 1, so its loop is the 28 cycles to ``upd_done`` plus its own slicer latency, unless it uses the delayed update. With the stage's delay D = 2 and its 23-cycle chain, three updates span 28 + 23 = 51 cycles against 3 x 17 = 51.

Number formats
--------------

The init computes rsqrt(2·``init_power``) = y·2\ :sup:`−E`. E is the block exponent of the burst, so x / 2\ :sup:`E` has a power in [0.5, 2), and the initial factor is 16·y on the diagonal (between 8 and 16), which equals (δ·power)\ :sup:`−1/2` in those units with δ = 2\ :sup:`−7`. All quantities below are in these normalized units, except the weights, which map x to the output at the scale of x. Rounding is to nearest (half up) everywhere and every narrowing saturates.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - quantity
     - format
     - notes
   * - x, d
     - ``ch_iq_t``
     - 16 bits per part, from the stage
   * - L, ℓ\ :sub:`j`, gain
     - Q6.14 signed
     - ℓ is bounded by the row norms of L
   * - b = (x / 2\ :sup:`E`)\ :sup:`H` L
     - Q8.10 signed
     - full-precision sum, then shifted by E + 4
   * - H\ :sub:`j`
     - Q18.16 unsigned
     - \|b\|² is exact in 20 fraction bits and rounded to 16, saturates at 2\ :sup:`18`
   * - T\ :sub:`j`
     - Q16.18 signed
     -
   * - r\ :sub:`j`
     - y Q0.17 with exponent k
     - r = y·2\ :sup:`8−k`, k = ⌊lead/2⌋ of H as a Q.16 integer
   * - c\ :sub:`j`, s\ :sub:`j` (with λ\ :sup:`−1/2`)
     - Q2.16 signed
     -
   * - λ\ :sup:`−1/2`
     - Q1.16 unsigned
     - from rsqrt(λ) at init
   * - normalized error e / 2\ :sup:`E`
     - Q6.12 signed
     - e itself is kept with 18 fraction bits
   * - weights inside
     - Q4.18 signed
     - rounded to Q4.16 for ``rls_weights``

The reciprocal square root normalizes its input to u in [1, 4) (Q2.16, truncated), looks up y\ :sub:`0` and y\ :sub:`0`\ :sup:`3` (Q0.18) in a 512-entry table indexed by the exponent parity and eight bits after the leading one, and returns y = 1.5·y\ :sub:`0` − u·y\ :sub:`0`\ :sup:`3`/2 in Q0.17, at most 1 − 2\ :sup:`−17`. Its relative error is below 1.7·10\ :sup:`−5`. The table is generated by ``rtl/combiner/gen_rsqrt_table.py``.

Error budget
------------

The widths follow from the combiner's SINR target, within 0.5 dB of the Wiener solution at SNR 10 and 20 dB. The double-precision recursion already loses up to 0.38 dB (8PSK at 10 dB) and 0.24 dB at 20 dB to the estimation from about 142 samples (combiner document, SNR sweep). We give fixed point 0.1 dB at SNR 20 dB, which is 2.3 % more noise and interference at the output, and split it as below. Each share is an output error power relative to the output's own noise and interference at the Wiener weights.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - word
     - share
     - what it covers
   * - input x, d
     - none
     - fixed by the stage at 16 bits. The rounding of the 12-bit samples and of the loader is part of the noise that the Wiener reference counts.
   * - factor L, lead ℓ
     - 0.8 %
     - gain direction and size through the whole burst, accumulated rounding at λ = 1
   * - gain, H, r, c, s
     - 0.4 %
     - one update's gain and conversion factor
   * - error e
     - 0.2 %
     - the size of one weight step
   * - weights
     - 0.4 %
     - the weights inside and at the port
   * - recombination
     - 0.5 %
     - z rounded to 16 bits, in the stage (combiner document)

A rounding of the factor, gain or conversion factor does not bias the weights, because w' = w + k conj(e) forms e with the weights actually held. A wrong gain only moves the weights along a slightly wrong direction, and later updates correct what they can see. The weights and the error therefore need only the resolution of one step, and the factor only a relative accuracy of about 10\ :sup:`−3`.

The width of each word and its range:

- **Factor, Q6.14.** The diagonal starts at 16·y, in (8, 16]. In the directions that the burst excites the entries fall to about (N·P)\ :sup:`−1/2` ≈ 0.04 after N = 142 updates of unit power in four directions, which leaves 9 to 10 significant bits at 2\ :sup:`−14`. A dead element grows by λ\ :sup:`−1/2` per update, at most 2 at λ's lower limit, and saturates at 32, which needs the six integer bits. Its b is zero, so the saturated entry reaches neither the gain nor the weights.
- **b, Q8.10.** The first update has \|b\| ≤ 16·\|x / 2\ :sup:`E`\|, so eight integer bits hold an element up to 8 times the training rms (18 dB). A saturated input above that saturates b for that update only, because L shrinks after it. Late in a burst the elements are about 0.1 to 0.3, 7 to 8 bits at 2\ :sup:`−10`. c and s are formed from the rounded b, so the rounding acts as a small change of the input to the factor's update and keeps the rotation unitary.
- **H, Q18.16, and T, Q16.18.** \|b\|² has 20 fraction bits, rounded to 16. H ≥ λ > 0.25 keeps at least 14 significant bits. T = ℓ·H\ :sup:`1/2` reaches 2\ :sup:`15`, while ℓ at small H needs 13 fraction bits of it, so T keeps 34 bits. No width below 25 bits would take a piece out of its multipliers.
- **Gain, Q6.14.** \|k\| ≤ λ\ :sup:`−1/2` max \|L\|/2 at the first update, and about \|x / 2\ :sup:`E`\|/N late in a burst, where 2\ :sup:`−14` is below 10\ :sup:`−3` of it. The conversion factor γ = λ / H\ :sub:`0` is checked on H with its 16 fraction bits.
- **Error, Q6.12.** The first error is d itself, at most a few times the input rms, so six integer bits hold it with margin. Late errors are at the noise, 10\ :sup:`−2` to 10\ :sup:`−1` of the input rms at SNR 20 to 30 dB, where 2\ :sup:`−12` keeps 7 to 10 bits of each step.
- **Weights, Q4.18 inside, Q4.16 at the port.** The weights carry x to z at the scale of x, so they are near 1 for the strongest stream and below 8 for any stream. A late step is about \|w\|/N·\|e\|/\|d\|, 10\ :sup:`−4`, and 2\ :sup:`−18` holds it to 4 %. At the port, rounding to 2\ :sup:`−16` adds about 10\ :sup:`−7` of the output noise.
- **c and s, Q2.16, and λ\ :sup:`−1/2`, Q1.16.** \|c\| and \|s\| are at most λ\ :sup:`−1/2` < 2, and 16 fraction bits keep their rounding below that of the factor.

The diagonal stays real in fixed point whatever the rounding. ℓ\ :sub:`j+1` is zero in row j because the entries above the diagonal are constant zero, so the diagonal of L'\ :sub:`j` is c\ :sub:`j` L\ :sub:`jj` and stays real. H\ :sub:`j+1` ≥ λ and H\ :sub:`j` < 2\ :sup:`18` give c\ :sub:`j` ≥ r\ :sub:`j` > 2\ :sup:`−9`, so the diagonal stays positive while L\ :sub:`jj` ≥ 2\ :sup:`−6`. A factor clipped at its Q6.14 ceiling can push it lower with no saturated input. A weakly excited direction that clips still feeds b, H and the rotations, so the factor no longer matches the inverse correlation, and a run of small cosines can drive a diagonal entry to zero. A zero diagonal stays zero for the rest of the burst, because the new diagonal is c\ :sub:`j` L\ :sub:`jj`. On the recursion's test bursts the model's fixed-point factor kept a smallest diagonal of 0.031 (516 LSB). H\ :sub:`0` ≥ λ holds after rounding because every term of the prefix sum is non-negative, so γ stays in (0, 1]. ``pyr_comb_rls_chk`` asserts ``rls_gamma_ok`` and ``rls_diag_ok`` on every update.

The model's fixed-point recursion (``FixedQrRls`` in the reference model, used by ``combine`` when the receiver configuration has ``comb_fixed_point`` set) applies exactly these formats and roundings to the same prefix-sum recursion. It is written from this table, not from the RTL, and computes the roots and the rotation factors once, without the pipeline's intermediate roundings, so it is not bit-exact. ``dv/unit/comb_rls/fixed_figures.py`` runs each two-wave burst of the combiner document twice from the same generator state, once with the double-precision recursion and once with the fixed-point one. The combiner document gives its results: the mean loss changes by less than 0.001 dB in every cell and by at most 0.019 dB on one burst.

Limits
------

- λ must be above 0.25. Smaller values overflow λ\ :sup:`−1/2` and the rotation factors.
- A direction that the inputs never excite grows by λ\ :sup:`−1/2` per update and saturates the factor at 32 after enough updates with a small λ. The double-precision model has no such limit, and its fixed-point model saturates in the same way.
- The diagonal is kept positive only while the factor stays below its ceiling. On a clean GMSK single-path burst of ``combiner_invariants`` at λ = 0.75 (0xC000) a weakly excited direction clips from update 8, a diagonal entry falls to 1 LSB, and c·L\ :sub:`jj` rounds to 0 at update 107. The factor also clips on that burst at 0xE000 and 0xE666, where the smallest diagonal is 4,687 LSB in the RTL and 846 LSB in the fixed-point model, and no bound keeps it off zero there.
- Elements of x / 2\ :sup:`E` above about 8 in magnitude saturate b in the first update. This needs a single input far above the training power.
- ``init_power`` of 0 is taken as 1.

Multipliers
-----------

Every multiplier has registered operands and a registered result. The first operand is one piece up to 24 bits and the second up to 18 bits. Wider operands are split into unsigned 16-bit lower pieces and a signed top piece, so no piece product is larger than 24 x 18 bits. Each piece product is built at the width of its two pieces and registered, and the pieces are summed in a second stage. With the formats above, every product but r T has its wider operand first and fits one piece: conj(x) L and w\ :sup:`H` x are 22 x 16 bits, conj(b) L, s ℓ, c L and the weight step 20 x 18 bits. The scalar products (λ\ :sup:`−1/2` scaling, Newton step, c, s and √(H/λ)) are single 18-bit products in one stage.

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - multipliers
     - stage (cycles after accept)
     - real products
     - piece products
   * - conj(x) L, then w\ :sup:`H` x
     - 1 (1 to 8), error 13
     - 32
     - 32
   * - conj(b) L and \|b\|², then s ℓ
     - 6 (6 to 13), 15 (15 to 22)
     - 34
     - 34
   * - r T, then the gain r\ :sub:`0` ℓ\ :sub:`0`
     - 13 (13 to 20), gain 23
     - 16
     - 32
   * - c L
     - 15 (15 to 22)
     - 16
     - 16
   * - scalars and Newton step
     - 10 to 13
     - 8
     - 8
   * - weight step k conj(e)
     - 26
     - 32
     - 32

A column spends one cycle in each stage, so each column product keeps its multipliers busy 8 cycles in 17. Three sets of multipliers take a second product in their idle cycles:

- The column read register takes the weights in cycle 12 after the accept, and the conj(x) L multipliers form the products of the a priori error w\ :sup:`H` x in cycle 13 (the imaginary part comes out negated and is negated back in the sum). The error's column sum takes three two-operand stages, because it has until the weight step in cycle 26 and its operands are the widest sums of the unit. The reference d is copied in cycle 16 for it, before the next accept can replace it.
- The conj(b) L multipliers also form s\ :sub:`j` ℓ\ :sub:`j+1` of the rotation. Their operand registers take b\ :sub:`j` and column L\ :sub:`j` in stage 5, and s\ :sub:`j` and ℓ\ :sub:`j+1` in stage 14 (zero for the first column). b and s are both 18 bits, so their register is shared as it is.
- The r T multipliers form the gain r\ :sub:`0` ℓ\ :sub:`0` of the last column in its stage 16. Their T operand register takes ℓ\ :sub:`0` in stage 15, and the r operand is chosen between the root and the held y\ :sub:`0`.

One update occupies the stage-6 set in cycles 6 to 13 and 15 to 22, the stage-1 set in 1 to 8 and 13, and the stage-13 set in 13 to 20 and 23. The next update comes 17 or more cycles later and starts with cycles 23, 18 and 30, so no two uses meet. The checker asserts it on every cycle (``share_clash``). The products and their rounding are those of the separate multipliers, so the results are unchanged bit for bit. This takes out 80 of the 194 multiplier instances.

Synthesis
---------

We synthesized ``pyr_comb_rls`` alone at 360 MHz against the slow ASAP7 corner (``make synth SYNTH_TOP=pyr_comb_rls SYNTH_FLIST=rtl/combiner/synth.f``, see ``tools/``). The column "shared, two pieces" has the shared multipliers and the 24-bit first operand in one piece, and the last column the words of `Error budget`_. The two-piece tree, run again before the narrowing, gave 231,756 cells, 23,105 registers and 32,295 µm² and missed the estimate by 4 ps, on the error's four-operand sum.

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 18 18

   * - figure
     - 19-cycle version
     - 17-cycle version
     - shared, two pieces
     - narrowed words
   * - cells
     - 327,202
     - 321,389
     - 228,399
     - 173,559
   * - registers
     - 35,093
     - 33,503
     - 23,104
     - 18,313
   * - area (µm²)
     - 45,830
     - 44,988
     - 31,850
     - 24,366
   * - slack, layout estimate
     - −20 ps
     - +86 ps
     - +46 ps
     - +49 ps
   * - worst slack, ideal clock before repair
     - −141 ps
     - −113 ps
     - −296 ps
     - −253 ps

The adders come out as carry chains, so the width of a sum sets a stage's delay more than the number of its operands. In the 17-cycle version the layout estimate's latest path ran from the rotation factor s into the rotation's partial products, which fan out to 32 multipliers, and the ideal-clock report also listed the error's pair sums and the column sum, both four-operand sums of about 44 bits. In the two-piece version the latest path, by both reports, ran from the shared operand registers of the conj(b) L set into its 24 x 17 piece products. With the narrowed words the error's sum was the latest path until it took a third stage, and the rounding shift of b until its shift amount was summed at init. The latest path is now the root's exponent k into the shift of the lead vector ℓ and the shared operand register.

Verification
------------

The unit test ``dv/unit/comb_rls`` drives the engine from files that ``gen_comb_rls.py`` writes at test time. The expected weights and errors come from the reference model's double-precision ``InverseQrRls``, run on the same integers with δ = 2\ :sup:`−7` and the given power. The generator also runs the model's ``FixedQrRls`` in the formats above and writes with every update the largest distance D of its weights from double precision so far in the burst. After every ``upd_done`` the testbench checks

- each weight within 4 LSB + 2·10\ :sup:`−3`·max\|w\| + 2·D of the model (``rls_weights``, Q4.16),
- the error within 1 LSB + Σ\|x\ :sub:`i`\|·(the weight tolerance of the update before) of the model, saturated to 16 bits,
- ``rls_gamma_ok`` and ``rls_diag_ok``.

The term 2·D lets the RTL round differently from the model where the formats leave a choice, but not depart from double precision by more than twice what the documented formats explain. Without it the fixed-point model itself would exceed the tolerance by up to 3.2 times (``comb_rls_twowave``).

Every update is sent back to back, after a random gap or after the previous ``upd_done``, and the testbench fails a gap above ``UpdateCycles`` (17) when the request was held. The checker asserts the handshakes, the budget, the ``upd_done`` latency, the status bits on every update and stable weights between updates.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - content
     - result
   * - ``comb_rls_twowave``
     - six bursts of 142 updates from the model's two-wave case at SNR 10, 20 and 30 dB, λ of 1.0, 0.99 and 0.875, rms 24, 1500 and 11000 LSB
     - pass, 852 updates, 17 cycles per update, latency 28, worst weight error 0.62 and worst error 0.50 of tolerance
   * - ``comb_rls_multipath``
     - six bursts from the urban6 profile with and without an interferer, GMSK and 8PSK, through the model's receiver
     - pass, 852 updates, 0.56 and 0.59 of tolerance
   * - ``comb_rls_random``
     - nine bursts of 20 to 150 random vectors with unequal stream gains, three bursts of 142 with one element dead (λ of 1.0, 0.99 and 0.875) and one of 142 with no input at all
     - pass, 1280 updates, 0.46 and 0.51 of tolerance
   * - ``comb_rls_events``
     - clear and reset a few cycles after an update in mid-burst, then a new init, init in the first cycle after reset
     - pass, 328 updates, no ``upd_done`` after the events, 0.41 and 0.18 of tolerance

We did not test λ at or below 0.25, inputs that saturate b, a factor that saturates in an excited direction, a burst of more than 150 updates, or the four-state simulator.
