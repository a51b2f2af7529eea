Combiner reference channel
==========================

The reference channel is the channel the MON4 combiner trains its weights to. We whiten the eight stream channels with the channel estimator's residual covariance, run two power iterations toward their dominant direction, turn the result so that its largest tap is real and positive, and scale it to the energy of the strongest raw stream. A raw antenna channel would carry the interferer's projection onto the training columns, which costs nearly 3 dB of SINR on the two-wave case.

The unit is ``pyr_comb_ref`` in ``rtl/combiner``. It takes one job at a time from the combiner stage and holds the result until the stage takes it. It contains:

- ``pyr_comb_ref_pkg``, the formats, op codes and the shift-and-round function,
- ``pyr_comb_ref_seq``, the program and the issue of lane terms,
- ``pyr_comb_ref_lane``, four lanes, each a ``pyr_cmult`` (18 x 16 bits) with an accumulator,
- ``pyr_comb_ref`` itself, with the work store, the operand and result paths, the selections and one ``pyr_rsqrt`` (36-bit input).

Every square root and reciprocal goes through ``pyr_rsqrt``. There is no divider.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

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
     - synchronous clear of all control state (the soft reset)
   * - ``in_valid`` / ``in_ready``
     - in / out
     - 1
     - job transfer, ``in_ready`` is low while a job is in flight or its result waits
   * - ``in_chan``
     - in
     - ``chan_result_t``
     - taps ``h`` and the ``covariance`` mantissas are used, the rest (``cov_exp`` among it) is ignored
   * - ``in_num_taps``
     - in
     - ``TapsW``
     - L, where 0 counts as 7; taps L and above are taken as zero
   * - ``out_valid`` / ``out_ready``
     - out / in
     - 1
     - result transfer, the result is held while ``out_ready`` is low
   * - ``out_h_ref``
     - out
     - ``taps_t``
     - reference channel, format and scale of ``chan_result_t.h``, taps L and above zero
   * - ``out_stream``
     - out
     - 3
     - strongest whitened stream, for ``comb_result_t.stream``

Algorithm
---------

The unit computes what the reference model's ``reference_channel(h, cov, "power")`` computes, with h the 8 x L taps and cov the Hermitian matrix built from the upper triangle (the lower triangle is the conjugate, the diagonal is its real part and negative diagonal entries count as 0).

1. E\ :sub:`s` = Σ\ :sub:`k` \|h\ :sub:`s,k`\ \|\ :sup:`2` for every stream, and E\ :sub:`raw` = max E\ :sub:`s`.
2. A = cov + (tr(cov) / 32) I, which is the model's loading of a quarter of the mean diagonal.
3. The lower Cholesky factor C of A, and hw = C\ :sup:`−1` h by forward substitution. Both come from one left-looking factorization of the 15 x 8 matrix that stacks A and h\ :sup:`H`, so the tap rows end up holding conj(hw).
4. The start stream w\ :sub:`s` is the first s with the largest Σ\ :sub:`k` \|hw\ :sub:`s,k`\ \|\ :sup:`2`. It is ``out_stream``.
5. Two power iterations from ref = hw\ :sub:`w`: v = hw · ref\ :sup:`H`, ref ← conj(v)\ :sup:`T` · hw. Between the steps each vector is only brought to a block exponent, since the end result is normalized anyway.
6. k\ :sub:`max` is the first tap with the largest \|ref\ :sub:`k`\ \|, and the output is ref · conj(ref\ :sub:`kmax`) / \|ref\ :sub:`kmax`\ \| · sqrt(E\ :sub:`raw`) / \|ref\|.

The whitening needs only relative scale, so A and h each get their own block exponent first. Neither changes the result. For the same reason the unit reads the estimator's covariance mantissas and ignores their exponent ``cov_exp`` and the common factor 1/(27 − 2L) (channel estimator, Number formats).

Number formats
--------------

Every quantity is an integer. Complex values are rounded and saturated part by part. ``round(x, s)`` is floor((x + 2\ :sup:`s−1`) / 2\ :sup:`s`) for s > 0 and x · 2\ :sup:`−s` otherwise, and ``sat(x, w)`` limits x to ±(2\ :sup:`w−1` − 1).

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - quantity
     - format
     - definition
   * - work entries
     - 18 bits, 16 fraction bits
     - the factor C, the scaled-but-unpivoted column s, conj(hw), the final vectors
   * - broadcast operand b
     - 16 bits
     - sat(round(x, 2), 16) of a work entry (14 fraction bits), a block-scaled vector or a mantissa
   * - T
     - 18 bits
     - Σ\ :sub:`i` cov\ :sub:`ii`, lt its leading-one position
   * - Ã\ :sub:`ij`
     - work
     - sat(round(cov\ :sub:`ij`, lt − 15), 18), so tr(Ã) lies in [2\ :sup:`17`, 2\ :sup:`18`) of 2\ :sup:`18`
   * - load
     - work
     - round(T, lt − 10), in [1/64, 1/32), added to every diagonal; 1/2 with zero diagonal and zero Ã
   * - h̃
     - work
     - sat(round(conj(h), lh − 11), 18) with lh the leading one of the OR of all tap parts (ones' complement of negatives), so the largest part lies in [2\ :sup:`11`, 2\ :sup:`12`] and \|hw\| stays below 2
   * - products
     - 35 bits
     - a (18 bits) times conj(b) (16 bits), exact
   * - accumulator
     - 40 bits
     - exact sum of up to eight products and the start value
   * - pivot d\ :sub:`j`
     - work
     - round(acc, 14), raised to 2\ :sup:`9` (1/128) if below; rsqrt gives r = m · 2\ :sup:`8−e` with m the mantissa rounded to Q0.15
   * - C\ :sub:`ij`, conj(hw)
     - work
     - sat(round(s\ :sub:`ij` · m, 7 + e), 18)
   * - E\ :sub:`s`
     - 36 bits
     - Σ (4h) · h in raw units, exact; whitened energies likewise from the work entries
   * - v, ref during the iterations
     - 40 bits
     - exact sums; used as b after sat(round(x, lead − 14), 16), lead the leading one of the vector
   * - Y
     - work
     - final ref, sat(round(x, lead − 15), 18), so its largest part lies in [1/2, 1)

The last steps use the tap energies P\ :sub:`k` of Y and N = Σ P\ :sub:`k`. With E\ :sub:`raw` = eM · 2\ :sup:`el − 14` (eM 15 bits) and the rsqrt mantissas mE, mN, mP and exponents eE, eN, eP of E\ :sub:`raw`, N and P\ :sub:`kmax`, we form Q = round(eM · mE, 13), YQ = round(Y\ :sub:`kmax` · b(Q), 15), T\ :sub:`k` = round(Y\ :sub:`k` · conj(b(YQ)), 15), then round(T · mN, 15) and the output round(· mP, eN + eP + eE − el), saturated to 16 bits and conjugated.

A pivot below the floor can only come from an indefinite covariance, because the loading keeps every pivot of a definite one at or above 1/64. The estimator's mantissas are within one step of an exactly semidefinite matrix whose largest part is at least 2\ :sup:`14`, or exact, so they never reach the floor. The floor keeps the unit running on other inputs, and the result is then not defined by the model.

Sequence and cycle count
------------------------

The sequencer steps through a fixed program of ops. A lane op issues one term per cycle to all four lanes, one row per lane, with a common b operand. Its rows go in batches of four, and every term of a batch is issued before the next batch. A term's result is in the work store six cycles after its issue.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - op
     - rows x terms
     - work
   * - RAWE
     - 8 x L
     - raw energies, before the first column overwrites the raw taps of stream 0
   * - CHOL j
     - (8 − j + L) x (j + 1)
     - init term (A\ :sub:`ij` or conj(h), normalized), then − Σ\ :sub:`m<j` X\ :sub:`im` conj(C\ :sub:`jm`); row j is the pivot and goes to the rsqrt
   * - SCALE j
     - (7 − j + L) x 1
     - column j times the pivot's rsqrt
   * - WE, SELW
     - 8 x L
     - whitened energies and the start stream
   * - P1, P2
     - 8 x L, L x 8
     - the two halves of a power iteration, each followed by a block exponent step
   * - COPY, NORM, SELY
     - L x 1
     - Y into the work store, its tap energies, k\ :sub:`max`, N and their rsqrt
   * - EQ, YQ, OUT1, MULN, MULP
     - 1 or L x 1
     - the output scale and rotation

An op waits for the lanes to drain only where it reads results of the op before it early. CHOL j + 1 and WE start as soon as their first read of the previous op's results falls six cycles after that op began. SELRAW and the rsqrt of E\ :sub:`raw` fall into the wait for the first pivot. A selection takes two cycles for the pairwise and final compares.

We measured 393 cycles from the transfer in to ``out_valid`` for L = 7, the most over every test (``make test-comb_ref_cycles``, ``make test-comb_ref_main`` and ``make test-comb_ref_reset``), which is within the budget of about 400. The Cholesky part takes about 205 cycles, and 8 x 12 of them are the rsqrt latency of the pivots, which no amount of lanes removes. Shorter L needs fewer cycles.

Timing
------

The work store reads are 108-to-1 multiplexers in front of the multiplier input registers. The normalizing shift of the modes A_INIT and A_RAW4 sits between a lane's read and its a operand, and the rounding shifter between the accumulator and the result register. To keep the address decode out of the read, the sequencer decodes each lane address and the broadcast address to a one-hot select in the cycle it issues the term and registers the select beside the term. The read is then an AND-OR over the 108 entries. It still happens in the issue cycle, so the write latency, the hazard rule and the cycle counts above are unchanged. The b of a self product is rounded from the raw entry, which gives the same value because self products use only the modes A_X and A_RAW4.

The unit alone is synthesized by ``make synth SYNTH_TOP=pyr_comb_ref SYNTH_FLIST=rtl/combiner/synth.f SYNTH_DIR=build/synth_ref``, like the builds (synthesis notes).

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - figure
     - address decoded at the read
     - decoded select registered
   * - cells
     - 96,845
     - 89,776
   * - registers
     - 9,188
     - 9,716
   * - area, µm²
     - 12,700
     - 12,181
   * - verdict at 2,778 ps
     - met with 44 ps to spare
     - met with 20 ps to spare
   * - latest path (ideal clocks)
     - ``g_lane[3].u_lane.ctl_s3`` to ``acc_q``, −62 ps
     - ``g_lane[1].u_lane.u_mult.b_im_s1`` to ``ri_s2``, −63 ps

Synthesis spends any slack on area, so alone the unit meets the clock either way, and the estimate's latest path runs in a lane's accumulator in both runs. The run with the registered select has 7 % fewer cells. With it the latest read path (``u_seq.issue_a_select`` to ``g_lane[2].u_lane.u_mult.a_re_s1``) has −46 ps with ideal clocks. The read decides the margin only in MON4 (synthesis notes).

Accuracy
--------

Against the model in double precision on the same quantized inputs, the largest tap error over all tests was 0.056 % of \|h\ :sub:`ref`\ \| (for \|h\ :sub:`ref`\ \| above 200 LSB, less the half LSB of output rounding). The testbench allows 0.4 % of \|h\ :sub:`ref`\ \| plus 1 LSB per tap.

The stream choice and k\ :sub:`max` depend on comparisons. Where two whitened streams or two taps are within 1 % of each other, the generator writes the model's result for each close choice and the testbench accepts any of them with its stream.

Special cases
-------------

- All-zero taps give all-zero output and stream 0, with any covariance.
- A zero covariance diagonal makes A = I/2, so the whitening is the identity, as in the model.
- An indefinite covariance still gives a result within the cycle budget (see the pivot floor), but it is not checked against the model.

Resets
------

``rst_n`` and ``clear`` return the job control, the sequencer, the lane valids, the rsqrt tags and the selection steps to idle. While either is asserted, ``in_ready`` and ``out_valid`` are low, and a job offered in the first cycle after the release is taken. The result of an aborted job is never delivered. The rsqrt and the multipliers keep no state that the clear would have to reach, because only our own tag and valid pipes decide what is taken from them.

Verification
------------

The testbench ``tb_comb_ref`` drives jobs with random gaps (the first in the first cycle after reset), takes results with a random ``out_ready`` and compares them with the expected values from ``gen_comb_ref.py``. The generator takes channel estimates from the model's estimator on windows from the model's generator, four antennas with white noise, and quantizes them to the ``chan_result_t`` formats. In ``comb_ref_range`` the covariance sums are scaled to a level drawn over the whole range of 16-bit residuals and rounded by the estimator's own rule and model, mantissas and ``cov_exp``. The other tests draw the mantissas at a level of their own, with any ``cov_exp``. The expected result is the model's ``reference_channel`` in double precision on the mantissas times 2\ :sup:`cov_exp`.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - what it covers
   * - ``comb_ref_main``
     - 108 jobs: the two-wave case (desired at 0°, equal-power interferer at −40°, SNR 10 and 20 dB, L = 5 and 7), multipath profiles (two paths, urban6, weak lead) with no, equal, 10 dB stronger and 10 dB weaker interferers at SNR 5 to 30 dB and L = 1 to 7, zero taps, zero covariance, zero L code, full-scale and very weak taps, a single tap of −32768, a saturated covariance; output ready 60 %
   * - ``comb_ref_reset``
     - 68 jobs with 10 soft resets and 10 resets at random points of a job, output ready 50 %
   * - ``comb_ref_range``
     - 80 jobs as the estimator delivers them (two-wave, two paths and urban6, no, equal or 6 dB stronger interferer, SNR 10 to 30 dB, L = 1, 3, 5 and 7), the largest diagonal sum from 1 to 2\ :sup:`35` (``cov_exp`` 0 to 19), and the special cases; output ready 70 %
   * - ``comb_ref_cycles``
     - 20 back-to-back jobs with the output always ready, every job within 400 cycles

Every test checks the taps above L, the stream, the held output while stalled and one job at a time. The checker ``pyr_comb_ref_chk`` asserts the handshakes, that no job runs longer than 450 cycles, that taps above L are zero, that no term reads a work entry that an earlier term has still to write, that a self product (b the rounded a) is issued only with the modes A_X and A_RAW4, and that every registered select is the decode of the address issued with it. We checked that the hazard assertion and the testbench both fail when the chained start is made three cycles early, and that the select assertion fails in ``make test-comb_ref_cycles`` when the lane selects are decoded from the address with its lowest bit inverted.

Not covered:

- ``NumAnt`` = 1. The unit always works on eight streams, which is the MON4 build.
- Results on indefinite covariances, where the model has none.
