Channel estimator
=================

The channel estimator takes one job at a time from sync, reads the midamble region of every antenna from burst memory through the shared derotator, and forms a least-squares (LS) estimate of L taps for every stream. Sync passes C candidate window starts, and when C > 1 we first fit every candidate and keep the start of least LS residual. A stream is one antenna at one T/2 phase (stream 2a + p), so MON4 has 8 streams and MON1 has 2. From the residual of the fit we form the stream covariance, the noise per stream, SNR and C/I, and from the correlation of the samples with the reconstructed training signal we estimate the burst's frequency error. The estimator also makes the final decision whether the window holds a burst, from the sync unit's decision metric against the residual of the fit. The job leaves with its descriptor, the sync result with ``mid_start`` of the chosen window and a ``chan_result_t``, and a burst that may steer the carrier loop also sends one ``freq_estimate_t`` to the NCO.

The datapath has one lane per stream. A lane holds its taps, rebuilds the training signal from them, forms the residual and owns one complex multiplier with an accumulator. A sequencer issues one op per cycle to all lanes together, in passes over a small sample RAM: the search passes over the candidate starts, the LS pass, the tap energy pass, the frequency pass and one covariance pass per stream, then three refinements of the frequency estimate. A refinement derotates the samples in the RAM by the estimate so far, fits the taps again and measures the rotation that is left. Only the refinements wait, each for the step of the pass before, so the length of a job depends only on L, C and the stream count.

The unit is ``pyr_chanest #(NumAnt)`` in ``rtl/chanest``. It contains:

- ``pyr_chanest_fetch``, burst memory reads, one ``pyr_derotator`` per antenna and the sample RAM writes,
- ``pyr_chanest_seq``, the op sequencer and the pseudo-inverse reads,
- ``pyr_chanest_lane``, one per stream,
- ``pyr_chanest_search``, the residual energies of the search passes and the choice of the start,
- ``pyr_chanest_sum``, the sums over lanes for the tap energy and the half correlations,
- ``pyr_chanest_cov``, the reciprocal scaling of the covariance rows, the noise, the C/I pairs and the block-scaled covariance,
- ``pyr_chanest_post``, the normalizer, ``pyr_cordic_vec``, ``pyr_log2db`` and the final SNR, C/I and frequency,
- ``pyr_chanest_presence``, the presence decision and the region releases.

``pyr_derotator`` and its package come from ``rtl/sync`` and must be compiled before ``rtl/chanest/rtl.f``. Two ``pyr_nco_sincos`` (with ``pyr_nco_sincos_rom``) come from ``rtl/nco`` and give the refinements' rotation. ``rtl/chanest/deps.f`` lists them.

Ports
-----

.. list-table::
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
   * - ``regs_dp_clear``
     - in
     - 1
     - soft reset of all control state
   * - ``regs_est_cfg``
     - in
     - ``global_config_t``
     - ``loop_quality`` and ``noburst_ratio`` are used
   * - ``regs_est_midambles``
     - in
     - [2][8][26]
     - ``MIDAMBLE`` words of both table banks
   * - ``est_regs_pinv_rd_en``, ``est_regs_pinv_rd_addr``
     - out
     - 1, ``PinvAddrW``
     - pseudo-inverse read, address {bank, tsc, tap, n}
   * - ``regs_est_pinv_rd_data``
     - in
     - ``PinvW``
     - entry read in the cycle before, signed Q1.15
   * - ``sync_est_job_valid`` / ``sync_est_job_ready``
     - in / out
     - 1
     - job transfer from sync
   * - ``sync_est_job_desc``, ``sync_est_job_sync``
     - in
     - ``job_desc_t``, ``sync_result_t``
     - job payload
   * - ``sync_est_job_starts``
     - in
     - ``StartsW``
     - job payload, C − 1 candidate starts after the first (0 to 2L − 1)
   * - ``est_bmem_rd_valid`` / ``est_bmem_rd_ready``
     - out / in
     - 1
     - burst memory read request
   * - ``est_bmem_rd_req``
     - out
     - ``bmem_read_t``
     - region of the job and window address
   * - ``bmem_est_rd_valid``, ``bmem_est_rd_data``
     - in
     - 1, ``ant_iq_t``
     - read response, in request order, never refused
   * - ``est_load_job_valid`` / ``est_load_job_ready``
     - out / in
     - 1
     - job transfer to the selector or combiner
   * - ``est_load_job_desc``, ``est_load_job_sync``, ``est_load_job_chan``
     - out
     - ``job_desc_t``, ``sync_result_t``, ``chan_result_t``
     - job payload, descriptor unchanged, sync result with ``mid_start`` of the chosen start and otherwise unchanged but for a job found empty
   * - ``est_nco_freq_valid``, ``est_nco_freq``
     - out
     - 1, ``freq_estimate_t``
     - one-cycle loop estimate for a good burst
   * - ``sync_est_release_valid``, ``sync_est_release_region``
     - in
     - 1, ``region_t``
     - one-cycle release of a job that the sync unit rejected
   * - ``est_sched_release_valid``, ``est_sched_release_region``
     - out
     - 1, ``region_t``
     - releases to the scheduler, at most one per cycle

Operation
---------

Job flow
~~~~~~~~

``sync_est_job_ready`` is high only while the unit is idle, which is after the previous job has left. The accepted descriptor and sync result are held until the job leaves, together with L, C and the job's training word ``regs_est_midambles[table_bank][tsc]``. L is the descriptor's ``num_taps``, and a value of 0 is taken as 7.

Sync reports ``mid_start`` of the first candidate start and ``starts`` = C − 1. The candidates are the C consecutive starts whose window holds the peak lag (Sync and detection, Rules), so C ≤ 2L. For C > 1 the job begins with the search passes, which fit every candidate and take c* as the first candidate of least residual energy R(c). The job then runs on the window at candidate c*, and every result is that of a job given ``mid_start`` + c*. The output sync result carries ``mid_start`` = (``mid_start`` + c*) mod 512, so the units after the estimator find the burst where the taps put it. A job with C = 1 and a no-burst job run no search and keep ``mid_start``.

We choose the window by the LS residual because a path weaker than the main path's correlation sidelobe does not show in the lag energies, while a window that leaves it out leaves its energy in the residual of the fit (Sync and detection, Why these rules).

A burst job runs the fetch, the passes, the measurements and the presence decision, and then shows ``est_load_job_valid``. Its results stay in the output registers until ``est_load_job_ready`` takes them. A no-burst job reads nothing and goes straight to the output with the floor result given under `Special cases`_. An ambiguous burst is processed in full.

In the first cycle of the output, a good burst pulses ``est_nco_freq_valid`` with the carrier, frame and slot of the descriptor and the frequency error. A burst is good when it is neither no-burst nor ambiguous after the presence decision and ``snr_db`` ≥ 16 · ``loop_quality`` (1/64 dB against 1/4 dB).

Samples
~~~~~~~

With N = 27 − L, ``mid_start`` is the window sample of training symbol L − 1 as sync reports it, so the training sample of symbol m = L − 1 + n of stream 2a + p is window sample mid_start + 2n + p, for n = 0 to N − 1. The fetch reads the 2N + 2⌊C/2⌋ window samples mid_start + j, j = 0 to 2N + 2⌊C/2⌋ − 1, modulo 512, one request per cycle while the memory takes them, and the passes start when the last one is written. Sample j goes to row ⌊j/2⌋ of the RAM of phase j mod 2. Every read word carries all antennas, and antenna a is derotated by its own ``pyr_derotator`` with the window address as the index, as the sync unit's document defines. The derotated sample y has the ``ch_iq_t`` format.

Each phase has a 27 x (32 · NumAnt) sample RAM behind ``pyr_ram_1r1w``, so one read of row n gives sample n of every stream. A job fills N + ⌊C/2⌋ ≤ N + L = 27 rows of each. Both RAMs are 4,096 bits or smaller and are built from flops.

The job at candidate c* reads stream (a, p) from the RAM of phase (c* + p) mod 2 at rows ⌊(c* + p)/2⌋ + n. Each RAM therefore has its own first row, an odd c* swaps the RAMs of the two lane phases, and a derotate op writes each sample back to the row it was read from.

Tap k of a stream multiplies training symbol m − k, so the L taps are at symbol spacing and the two phases of an antenna interleave them at T/2. The estimate therefore covers L symbols of delay (7 at most), the 2L lags of the sync unit's LS window (Sync and detection, Rules). A path or part of the channel outside that window is not in the taps. Its energy stays in the residual, where it counts as noise in the covariance, the noise, SNR and C/I, and the combiner and equalizer receive it as noise.

Passes
~~~~~~

Every op multiplies an operand a by the conjugate of an operand b in every lane and adds the product to the lane's accumulator. The op carries flags that restart the sum and mark its last term. An op takes eleven stages: the read in stage 0, the reconstruction in stages 2 and 3, the residual in stage 4, the operand choice in stage 5, the four products in stage 6, the complex sums in stage 7 and the accumulation in stage 8. The 38-bit accumulator is kept as two 19-bit halves with the carry between them registered, so the last carry is added in stage 9 and the finished sum is taken by its consumer in stage 10. An LS sum starts from 2\ :sup:`14` instead of 0, which rounds the tap without a further add.

.. list-table::
   :header-rows: 1
   :widths: 14 22 24 40

   * - pass
     - ops
     - a, b
     - result
   * - search LS (pass i)
     - L · N
     - y[n] at row i + n of both RAMs, PINV[k][n]
     - taps at sample offsets 2i (phase-0 lanes) and 2i + 1 (phase-1 lanes)
   * - gap
     - 8 idle cycles
     -
     - the last tap is written before the residual pass reads the taps
   * - residual (pass i)
     - N
     - e\ :sub:`s`\ [n], e\ :sub:`s`\ [n]
     - ρ of every lane, summed over the antennas of each phase into Q(2i) and Q(2i + 1)
   * - choice
     - 15 idle cycles
     -
     - c* and the first rows of the job
   * - LS
     - L · N (k outer, n inner)
     - y\ :sub:`s`\ [n], PINV[k][n]
     - tap h\ :sub:`s`\ [k] after every N ops
   * - gap
     - 8 idle cycles
     -
     - the last tap is written before any pass reads the taps
   * - energy
     - L
     - h\ :sub:`s`\ [k], h\ :sub:`s`\ [k]
     - tap energy, summed over lanes
   * - frequency
     - N
     - y\ :sub:`s`\ [n], r\ :sub:`s`\ [n]
     - two half correlations, summed over lanes
   * - covariance
     - S · N (row i outer)
     - e\ :sub:`i`\ [n], e\ :sub:`s`\ [n]
     - row i of the covariance, one entry per lane
   * - wait, setup
     - until the step is known, then 5 cycles
     -
     - rotation step and starting phases
   * - derotate
     - N
     - y\ :sub:`s`\ [n], (cos, sin) of phase p
     - y\ :sub:`s`\ [n] rotated back, written to its row in stage 9
   * - LS, gap, frequency
     - L · N, 8, N
     - as above, on the derotated y and the refitted taps
     - refitted taps g\ :sub:`s`, two half correlations

The search passes run only for C > 1, for i = 0 to ⌊C/2⌋. Pass i fits, in every lane, the sequence at sample offset q = 2i + p from ``mid_start`` with the job's pseudo-inverse and rounding, and forms its exact residual energy ρ\ :sub:`a`\ (q). The search block adds the antennas of each phase into Q(q), forms R(c) = Q(c) + Q(c + 1) for the candidates c < C and keeps the first least R(c). The compare is unsigned, and a later candidate replaces the minimum only when it is strictly less, so a tie keeps the earlier start. Every search loads the minimum from R(0), and each add and compare has a cycle of its own. For even C the last pass also forms Q(C + 1), which is discarded. A search pass follows the one before without a gap, because its first tap is written N + 10 cycles after the last residual op has read the taps, and the job's own LS pass overwrites the taps of the search.

The pseudo-inverse is read in one run of L · N cycles per LS pass, and at least N + 8 cycles without a read separate two runs.

The wait to frequency passes run three times. The first fit's taps stay in the lane for the output, and the refits go to a second tap set that only the refinements' reconstruction reads. Nothing reads the original y after the first derotate op, because the energy, first frequency and covariance passes are all issued before it. A derotate op writes row n of both sample RAMs in stage 9, and the LS pass that follows first reads row n at least N − 9 cycles later.

In a covariance pass the residual of stream i is sent to every lane. The row is then copied to a hold register and scaled there one column at a time, from column i on, while the next row accumulates. Entries left of the diagonal are not formed. Each sum also enters a store of S(S + 1)/2 entries at full width, in the order of c(i, j). After the last entry the unit registers the covariance exponent and turns the store once through one rounder, one entry per cycle, so that every entry comes back to its place as a mantissa (37 cycles in MON4, 4 in MON1). The turn falls within the refinements that follow the covariance passes.

Measurements
~~~~~~~~~~~~

The two half correlations and the counted covariance pairs go through one normalizer and one ``pyr_cordic_vec`` (24-bit input, 16-bit angle, 16 iterations). The half correlations give two angles and the pairs give magnitudes, which are summed. After the last pass the tap energy, the total noise and the interference sum go through one ``pyr_log2db`` in consecutive cycles, and SNR and C/I are formed from the three results. Each pair of angles gives a frequency step four cycles after the second one, which goes to the sequencer and is added to the estimate.

Number formats
--------------

Every quantity is an integer. Shifts are arithmetic, so x >> s is floor(x / 2\ :sup:`s`). sat16 saturates to −32768 .. 32767. Complex values are handled as their real and imaginary parts, each rounded and saturated on its own.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - quantity
     - format
     - definition
   * - y\ :sub:`s`\ [n]
     - 16-bit I, Q
     - derotated sample, 3 fraction bits on the 12-bit scale
   * - acc\ :sub:`s,k`
     - exact
     - Σ\ :sub:`n=0..N−1` PINV[k][n] · y\ :sub:`s`\ [n]
   * - h\ :sub:`s`\ [k], k < L
     - 16-bit I, Q
     - sat16((acc\ :sub:`s,k` + 2\ :sup:`14`) >> 15), 3 fraction bits; taps k ≥ L and streams ≥ S are 0
   * - t[j]
     - ±1
     - 1 − 2 · bit j of the training word
   * - r\ :sub:`s`\ [n]
     - exact, 20 bits
     - Σ\ :sub:`k<L` t[L − 1 + n − k] · h\ :sub:`s`\ [k]
   * - ρ\ :sub:`a`\ (q)
     - exact, 36 bits
     - Σ\ :sub:`n` (e\ :sub:`I`\ [n]\ :sup:`2` + e\ :sub:`Q`\ [n]\ :sup:`2`) of antenna a at sample offset q
   * - R(c)
     - exact, 39 bits
     - Q(c) + Q(c + 1), Q(q) = Σ\ :sub:`a` ρ\ :sub:`a`\ (q)
   * - e\ :sub:`s`\ [n]
     - 16-bit I, Q
     - sat16(y\ :sub:`s`\ [n] − r\ :sub:`s`\ [n])
   * - E
     - exact, 40 bits
     - Σ\ :sub:`s`\ Σ\ :sub:`k<L` (h\ :sub:`I`\ :sup:`2` + h\ :sub:`Q`\ :sup:`2`)
   * - X\ :sub:`1`, X\ :sub:`2`
     - exact, 40 bits
     - Σ\ :sub:`s`\ Σ y\ :sub:`s`\ [n] · conj(sat16(r\ :sub:`s`\ [n])) over n < H and over n ≥ N − H, H = floor(N/2)
   * - acc\ :sub:`ij`
     - exact, 38 bits
     - Σ\ :sub:`n` e\ :sub:`i`\ [n] · conj(e\ :sub:`j`\ [n]), i ≤ j
   * - avg\ :sub:`ij`
     - 35 bits
     - (acc\ :sub:`ij` · R[L] + 2\ :sup:`18`) >> 19
   * - ``noise[s]``
     - 32 bits
     - Re avg\ :sub:`ss`, limited to 0 .. 2\ :sup:`32` − 1, on the ChW scale squared
   * - ``cov_exp``
     - 5 bits
     - max(0, lead − 14), lead the highest one of the OR over every acc\ :sub:`ij` part x of x (x ≥ 0) or −x − 1 (x < 0), −1 if none
   * - ``covariance[c(i,j)]``
     - 16-bit I, Q
     - sat16(round(acc\ :sub:`ij`, ``cov_exp``)), round(x, 0) = x and round(x, k) = (x + 2\ :sup:`k−1`) >> k
   * - N\ :sub:`tot`
     - 35 bits
     - Σ\ :sub:`s` ``noise[s]``
   * - I
     - 48 bits
     - Σ over the counted pairs of the magnitude of avg\ :sub:`ij`, below

The covariance is averaged over the residual's degrees of freedom, N − L = 27 − 2L, so the noise of a white residual is unbiased. R[L] = round(2\ :sup:`19` / (27 − 2L)). The upper triangle is stored row major over ``MaxStreams``, entry c(i, j) = 8i − i(i − 1)/2 + (j − i), whatever the build, and entries of streams the build does not have are 0.

The covariance leaves as the sums with one block exponent per job, so the residual covariance in 1/64 LSB\ :sup:`2` is ``covariance[c(i,j)]`` · 2\ :sup:`cov_exp` / (27 − 2L). The factor 1/(27 − 2L) is common to the job and is not applied, because the combiner's reference unit needs the covariance only up to a positive factor. A residual below about 4 LSB rms per stream gives ``cov_exp`` = 0 and the exact sums. Otherwise the largest part lies in [2\ :sup:`14`, 2\ :sup:`15`], and a mantissa is within half a step of its sum, or within one step where it saturated. A residual part is at most 32767, so the sums stay below 2\ :sup:`36` and ``cov_exp`` at or below 21, and a 12-bit full-scale residual gives 19. ``noise`` keeps the full resolution of 1/64 LSB\ :sup:`2`, and it never reaches its limit, because the average is below 2 · 32767\ :sup:`2` · N / (N − L) < 2\ :sup:`32`. m, ``cov_exp`` and the store are cleared when a job is taken, and ``cov_exp`` is registered only after the job's last entry.

The other values keep their range at every level that 12-bit samples give. A tap reaches ±4096 LSB, twice the sample range, and saturates only for a fit far from the window. E, the half correlations, N\ :sub:`tot`, I and the logarithm inputs are exact for every residual that e can hold.

Covariance range
~~~~~~~~~~~~~~~~

The residual reaches the range of the samples whenever an interferer is as strong as the burst, so the covariance must cover every residual that 12-bit samples give, down to the few LSB of a weak burst. We compared the block exponent on the sums above with the former form, sat16((avg\ :sub:`ij` + 128) >> 8), which saturates at 131,068 LSB\ :sup:`2` (a residual of about −15 dBFS per stream), on the combiner's two-wave case: four λ/2 elements, the desired burst at 0°, an interferer at −40° with another TSC, white noise, L = 7, 48 bursts a cell (seed 5301, ``dv/unit/combiner/cov_range_study.py``). The windows were scaled to the total power per antenna given (burst, interferer and noise, against a full-scale complex amplitude of 2048), rounded and clipped to 12 bits, and passed through the model's estimator, the covariance form under test and the model's combiner. For the interferer 6 dB above the burst its midamble was replaced by random symbols, as sync would otherwise take it for the burst. Where the former form's clipped matrix was indefinite the reference unit's pivot floor was emulated, and where the model's combiner then gave no result the burst is counted as failed and left out of the mean.

Each cell gives the mean loss against the Wiener solution, as the combiner document defines it, in dB, with the block exponent first and the former form second, and the former form's failed bursts in brackets. The target is 0.5 dB. ``cov_exp`` ran from 14 to 16 at −3 dBFS, 11 to 13 at −12 dBFS, 5 to 7 at −30 dBFS, 0 or 1 at −50 dBFS and 0 at −60 dBFS.

.. list-table::
   :header-rows: 1

   * - total power
     - GMSK, C/I 0, SNR 10
     - GMSK, C/I 0, SNR 20
     - GMSK, C/I −6, SNR 10
     - GMSK, C/I −6, SNR 20
   * - −3 dBFS (windows clip)
     - 0.23, 1.03 (10)
     - 0.23, 0.55 (1)
     - 0.21, 3.31 (1)
     - 0.19, 2.40 (1)
   * - −6 dBFS
     - 0.22, 0.83 (24)
     - 0.22, 0.43 (14)
     - 0.22, 2.97 (4)
     - 0.19, 2.28 (3)
   * - −9 dBFS
     - 0.22, 0.53 (7)
     - 0.22, 0.34 (5)
     -
     -
   * - −12 dBFS
     - 0.22, 0.22
     - 0.22, 0.22
     - 0.22, 0.77 (4)
     - 0.19, 0.43 (5)
   * - −20 dBFS
     - 0.22, 0.22
     - 0.23, 0.23
     - 0.22, 0.22
     - 0.19, 0.19
   * - −30 dBFS
     - 0.23, 0.23
     - 0.24, 0.24
     -
     -
   * - −40 dBFS
     - 0.24, 0.24
     - 0.22, 0.22
     -
     -
   * - −50 dBFS
     - 0.24, 0.28
     - 0.25, 0.25
     - 0.23, 0.26
     - 0.70, 0.84
   * - −60 dBFS
     - 0.27, 0.31
     - 0.46, 0.43
     -
     -

With 8PSK and C/I 0 dB the block exponent gave 0.43 and 0.25 dB at −6 dBFS (former form 2.48 and 1.49 dB, 14 failed bursts each), 0.42 and 0.25 at −12 dBFS (the same with the former form) and 0.39 and 0.26 at −50 dBFS (former form 0.98 and 0.38), at SNR 10 and 20 dB.

The block exponent meets the target in every cell but one. From −20 to −40 dBFS it equals the former form, which clips from −12 dBFS up. The exception, C/I −6 dB at −50 dBFS and SNR 20 dB, is one burst that both forms lose (the 95th percentile is 0.48 dB). Such bursts come with the stronger interferer at any level: with the interferer's TSC drawn otherwise, the cell at −6 dBFS and SNR 20 dB read 0.56 dB, of which one burst lost 16.3 dB and the other 47 at most 0.55 dB. At −60 dBFS the burst is about 1.4 LSB rms, the rounding of the samples is the larger part of the noise and both forms lose 0.43 to 0.46 dB. At −50 dBFS the former form's step of 4 LSB\ :sup:`2` costs 8PSK bursts (0.98 against 0.39 dB at SNR 10 dB). In a first run, with the windows not rounded to 12 bits and the loss taken against the exact covariance, we also tried a fixed shift of 12 in place of 8, which removed the clip but lost 2.8 to 4.3 dB at −40 dBFS, where its entries keep too few bits, and a block exponent on the averages, which matched the exact covariance in every cell. We did not take the unrounded 35-bit averages into the reference unit either. They would serve as well but widen the channel result by 36 x 38 bits, which the loader and both banks of the combiner stage would have to hold. The block exponent adds 5 bits. Against a block exponent on the averages the sums keep 13 to 25 times the resolution only where that exponent would be 0, below about −35 dBFS, and need no rounding of the average first.

Coherent interference
~~~~~~~~~~~~~~~~~~~~~

The counted pairs (i, j), i < j, are the cross terms that white noise leaves at zero. With more than one antenna they are the pairs of the same T/2 phase on two different antennas, 12 pairs in MON4.

With one antenna (MON1) no pair is counted. The only cross term is the one between the two T/2 phases, and the receive filter correlates noise between the phases just as it correlates an interferer, so that term cannot tell interference from noise. Telling them apart by the residual's deviation from white noise does not work per burst either: over 13 to 25 degrees of freedom the correlation coefficient of the residual scatters by about ±0.2, and its value for noise depends on the loaded prototype filter. MON1 therefore reports the carrier to interference-plus-noise ratio of the residual, defined below. With an interferer that dominates the residual it reads the C/I, and without one it reads the SNR.

Note that in both builds an interferer carrying the same midamble within the tap span is fitted into the taps, so it leaves no residual and C/I does not see it. On our generator with an equal-power GMSK interferer of the same midamble, aligned within half a symbol, MON1 C/I reads 27.7 dB on average (17.5 to 36.2 dB over 8 bursts) at an SNR of 30 dB.

The magnitude of a pair goes through the normalizer and the CORDIC. The normalizer takes the smallest shift s (0 to 16) that brings both parts of a 40-bit signed value into 24 signed bits, so the magnitude of a pair is mag(avg\ :sub:`I` >> s, avg\ :sub:`Q` >> s) · 2\ :sup:`s`. The CORDIC magnitude is within one step plus 2\ :sup:`−18` of the exact magnitude, as the common blocks' document states.

SNR and C/I
~~~~~~~~~~~

Both are in 1/64 dB. dB(x) is the ``pyr_log2db`` output for x (IN_W 48, no fraction bits), which is within 0.57 steps of 640 · log10(x).

- ``snr_db`` = sat16(dB(E) − dB(N\ :sub:`tot`)). This is the total channel energy over the total residual noise, which equals the mean per-stream channel energy over the mean per-stream noise.
- ``cir_db`` = sat16(dB(E) − dB(I) + C) with more than one antenna, with C = round(640 · log10(P / S)) for P counted pairs and S streams. C is +113 in MON4 (P = 12, S = 8), so that C/I is the mean per-stream channel energy over the mean magnitude of a counted pair.
- ``cir_db`` = ``snr_db`` with one antenna, that is C/(I+N) from the same two logarithms.

Frequency error
~~~~~~~~~~~~~~~

The angles a\ :sub:`1` and a\ :sub:`2` of X\ :sub:`1` and X\ :sub:`2` are taken from the CORDIC after the same normalization, in 1/65536 turn. The common blocks' document bounds their error by 1 + 3,687 / \|z\| steps, which is about one step once a correlation needs a shift. A zero correlation is given angle 0. With Δ = (a\ :sub:`2` − a\ :sub:`1`) as a 16-bit signed value and Dc = N − H symbols between the half centres,

f = (Δ · K[L] + 4) >> 3, K[L] = round(2\ :sup:`19` · 65 / (96 · Dc)).

This is Δ / 65536 turns in Dc symbols, turned into NCO words of 2\ :sup:`32` per 400 kHz (one symbol is 65/96 of a 400 kHz sample). A positive value means that the burst's phase advances, so its carrier lies above the NCO frequency. The word is unambiguous up to half a turn between the halves, ±10.4 kHz for L = 1 and 2 and ±13.5 kHz for L = 7.

.. list-table::
   :header-rows: 1

   * - L
     - N
     - N − L
     - H
     - Dc
     - R[L]
     - K[L]
   * - 1
     - 26
     - 25
     - 13
     - 13
     - 20972
     - 27307
   * - 2
     - 25
     - 23
     - 12
     - 13
     - 22795
     - 27307
   * - 3
     - 24
     - 21
     - 12
     - 12
     - 24966
     - 29582
   * - 4
     - 23
     - 19
     - 11
     - 12
     - 27594
     - 29582
   * - 5
     - 22
     - 17
     - 11
     - 11
     - 30840
     - 32272
   * - 6
     - 21
     - 15
     - 10
     - 11
     - 34953
     - 32272
   * - 7
     - 20
     - 13
     - 10
     - 10
     - 40330
     - 35499

For odd N the middle sample belongs to neither half.

Each of the four frequency passes gives a step f\ :sub:`i` (i = 1 to 4), and ``freq_error`` = f\ :sub:`1` + f\ :sub:`2` + f\ :sub:`3` + f\ :sub:`4`. The sum cannot overflow, since each step is at most 2\ :sup:`15` · K[L] / 8. After pass i (i = 1 to 3) the samples are derotated by f\ :sub:`i`, so that the next fit sees the rotation that the estimate so far has missed. The derotation turns sample n of phase p back by the angle of f over its distance from the centre of the observation, so the refit taps keep their phase:

- s = ((f · 48396 + 2\ :sup:`15`) >> 16) mod 2\ :sup:`32`, the phase of one half symbol in 2\ :sup:`−32` turn (48396 = round(2\ :sup:`16` · 48 / 65), because one half symbol is 48/65 of a 400 kHz sample),
- θ = (2n + p − (N − 1)) · s mod 2\ :sup:`32`,
- c, s' = the cosine and sine of the 13-bit phase ((θ + 2\ :sup:`18`) mod 2\ :sup:`32`) >> 19, from the NCO's first-octant table (amplitude 32767, sampled at half-step centres),
- y ← (sat16((y\ :sub:`I` c + y\ :sub:`Q` s' + 2\ :sup:`14`) >> 15), sat16((y\ :sub:`Q` c − y\ :sub:`I` s' + 2\ :sup:`14`) >> 15)).

The sequencer forms s from two 16-bit partial products and keeps one phase accumulator per T/2 phase, which starts at (p − (N − 1)) · s and adds 2s per row. A refinement's angles stay well inside the CORDIC's range (about 4,300 steps at most at 5 kHz with L = 7).

Angle and magnitude CORDIC
~~~~~~~~~~~~~~~~~~~~~~~~~~

The angles and the pair magnitudes come from one vectoring CORDIC (``pyr_cordic_vec`` with IN_W 24, ANGLE_W 16 and ITER 16). Its results are defined exactly by the steps below, so a model can match it bit for bit. Every value is an integer, x >> k is an arithmetic shift right (floor of x / 2\ :sup:`k`), and x mod m is the residue in 0 to m − 1.

The input is the normalizer's output (i, q), two 24-bit two's complement values with no fraction bits. The datapath carries G = 6 guard bits (⌈log\ :sub:`2` ITER⌉ + 2). x and y are 32-bit signed values, and the angle z is a 22-bit unsigned value in which a full turn is 2\ :sup:`22`.

Pre-rotation turns a vector in the left half plane by a quarter turn:

- i ≥ 0: (x, y, z) = (i · 2\ :sup:`6`, q · 2\ :sup:`6`, 0)
- i < 0 and q ≥ 0: (x, y, z) = (q · 2\ :sup:`6`, −i · 2\ :sup:`6`, 2\ :sup:`20`)
- i < 0 and q < 0: (x, y, z) = (−q · 2\ :sup:`6`, i · 2\ :sup:`6`, 2\ :sup:`22` − 2\ :sup:`20`)

The negations are exact, including that of −2\ :sup:`23`.

Then 16 iterations run, k = 0 to 15, each on the values of the one before:

- y ≥ 0: x ← x + (y >> k), y ← y − (x >> k), z ← (z + A[k]) mod 2\ :sup:`22`
- y < 0: x ← x − (y >> k), y ← y + (x >> k), z ← (z − A[k]) mod 2\ :sup:`22`

The arctangent table is A[k] = (T[k] + 2\ :sup:`17`) >> 18, where T[k] = floor(2\ :sup:`40` · atan(2\ :sup:`−k`) / 2π + 1/2) is the arctangent in 2\ :sup:`−40` turn. The 16 entries are:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A[k]
     - 524288
     - 309505
     - 163534
     - 83012
     - 41667
     - 20854
     - 10430
     - 5215
   * - k
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A[k]
     - 2608
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20

x and y stay within 32 signed bits for every input, and x is never negative after the pre-rotation, so no step wraps or saturates. With x, z the values after the last iteration, the outputs are:

- angle = ((z + 2\ :sup:`5`) mod 2\ :sup:`22`) >> 6, taken as a 16-bit two's complement value in 2\ :sup:`−16` turn, so that angles near a half turn read −32768,
- magnitude = ((x · 159188 + 2\ :sup:`23`) >> 24) mod 2\ :sup:`24`, unsigned, where 159188 is 1/K = 0.607253 in 18 fraction bits.

The magnitude needs no saturation, because its largest value (11,863,305 for i = q = −2\ :sup:`23`) is below 2\ :sup:`24`. A zero input gives magnitude 0 and angle 18183 (the table's sum, rounded), which the estimator replaces by angle 0 as stated above. The result leaves 20 cycles after its input.

We checked this text against the RTL. A direct transcription of the steps above in Python matched ``pyr_cordic_vec`` in simulation on all 20,788 inputs of the kind the CORDIC unit test draws (its special points, circles and random magnitudes). The same transcription, with G = ⌈log\ :sub:`2` ITER⌉ + 2, a quarter turn of 2\ :sup:`ANGLE_W + G − 2`, A[k] rounded from T[k] to ANGLE_W + G bits and a magnitude shift of 18 + G, also matched at the unit test's two sizes (IN_W 16, ANGLE_W 16, ITER 16 and IN_W 24, ANGLE_W 20, ITER 20).

Accuracy of the frequency estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The range of the estimate is ±5 kHz, five times the carrier loop's ±1 kHz pull-in. A single LS fit describes part of a rotation across the midamble with its L taps, so the reconstructed signal follows part of the rotation and the first step reads low (a quarter to a third of a 5 kHz offset for L = 7). Each refinement leaves about that fraction of what it sees, so three leave well under 1 %. Beyond the range the first estimate is too far off for the refinements to converge, and at 12 kHz even its sign was right on only 22 to 38 % of bursts. The loop must not rely on estimates there.

We measured a double-precision form of the method on bursts from our generator (30 dB SNR, delay spread of 0 or 1 symbol, GMSK and 8PSK, 60 bursts per cell, both signs of the offset). The error is given towards zero as positive, first for the single fit and then after the three refinements.

.. list-table::
   :header-rows: 1

   * - antennas, L
     - 1 kHz: mean, std (Hz)
     - 5 kHz: mean, std (Hz)
   * - 4, L = 5
     - 72, 60 → 0, 12
     - 621, 336 → 3, 13
   * - 4, L = 7
     - 181, 82 → −1, 14
     - 1384, 487 → 19, 30
   * - 1, L = 5
     - 80, 78 → 1, 27
     - 609, 353 → −2, 27
   * - 1, L = 7
     - 179, 94 → 0, 33
     - 1390, 499 → 24, 47

The mean error is inside the standard deviation in every cell. Each refinement divides what it measures by the fraction that it sees, so the noise of the estimate grows. At 1 kHz and 3 dB SNR the standard deviation grows from 246 to 283 Hz (4 antennas, L = 5) and from 243 to 362 Hz (4 antennas, L = 7), and the loop gains see this noise.

Presence decision
-----------------

The sync unit rejects only the windows that are clearly empty (Sync and detection, Rules). At the reset ratio it passed 66 % (MON1) and 80 % (MON4) of the 4,000 empty windows of ``sync_rate_single_a1`` and ``_a4``, and no single-path burst of the study below. The estimator decides whether a window that sync passed holds a burst. With ρ = ``noburst_ratio``, M* the best excess window (``peak_energy`` of the sync result), E_R the region energy (``region_energy``) and N_tot the sum of ``noise`` over the streams, the job holds a burst when either of these holds:

- ``2^A · M* > ρ · E_R``, the sync unit's own statistic at a strict threshold,
- ``Q · M* > ρ · N_tot``, the same metric against the residual noise of the fit.

Otherwise the job is found empty. A and Q are constants of the build, like the sync unit's floor gain and pre-screen shift, so one register value serves both builds. For a job that sync flagged ambiguous, A is the sync unit's former no-burst shift, so that such a job is kept at least as readily as when sync decided alone.

.. list-table::
   :header-rows: 1

   * - build
     - A
     - Q
     - sync pre-screen k
   * - MON1
     - 5, and 6 for an ambiguous job
     - 48
     - 8
   * - MON4
     - 7
     - 64
     - 9

Every term is an exact integer (M* below 2\ :sup:`38`, E_R below 2\ :sup:`32`, N_tot below 2\ :sup:`35`), so the model predicts the decision bit for bit.

The residual of the fit holds the noise but not the burst, while the region energy holds both. At Eb/N0 3 dB a burst's own data energy is about that of the noise, so M*/E_R of a burst lies closer to that of an empty window than M*/N_tot does, and the second test is the sharper one. It is weak where a second burst lies on the carrier: an equal-power burst with the same midamble outside the fitted span goes into the residual, and the region energy holds both bursts. Such a pair is usually flagged ambiguous, and the first test then has the sync unit's former threshold. This costs no false alarms in the study, because no empty window that passed the pre-screen was flagged ambiguous.

The estimator reads ``noburst_ratio`` when it starts the decision, and the sync unit when it starts its own. The register takes effect as written, like ``loop_quality``, so a write while jobs are in flight may reach a job at one unit and not at the other. The model assumes the settings in force for the whole job, and the tests write them only with no job in flight.

A job found empty leaves as a no-burst job. ``no_burst`` is set and ``ambiguous`` cleared in the sync result that goes on, the channel result is the floor result of `Special cases`_, no loop estimate is sent, and the region is released. Its record reads like that of a job the sync unit rejected.

The products ρ · E_R, ρ · N_tot and Q · M* are formed by shift and add over eight multiplier bits, in halves with the carry registered, and the comparisons are taken in halves and then joined. N_tot is final once the passes have left the pipeline and the covariance scaler is idle, which is where the decision starts. It runs beside the logarithms and adds no cycles to a job (`Cycle count`_).

Region release
~~~~~~~~~~~~~~

The sync unit's releases for the jobs it rejects pass through the estimator, which sends at most one release per cycle on ``est_sched_release_valid``. Both sources are registered. When both come in the same cycle, the sync unit's goes first and the estimator's follows in the next cycle. Neither source sends more than one release per job, and the sync unit's jobs are at least 1,683 cycles apart, so a release waits at most one cycle. The estimator releases a job found empty in the first cycle of its output, after every read of its samples. The loader then sees a no-burst job and releases nothing. Either reset drops a release that is registered or waiting, as it drops every job in flight.

Study
~~~~~

We compared presence statistics on the model at Eb/N0 3 dB with ``make sync-timing-study``: the sync unit's bit-exact model, the integer LS fit of this document, L = 7, the reset ratio, 6,000 single-path bursts (delay within ±8 symbols, offset within ±1 kHz, every TSC, both modulations) and 6,000 empty windows with the noise of a 3 dB burst, per build, then 1,000 urban6 bursts and 1,000 co-channel pairs per build. The first table gives the single-path bursts lost at the threshold of each statistic that gives the false-alarm rate shown, with one antenna.

.. list-table::
   :header-rows: 1

   * - statistic
     - 1 % false alarms
     - 0.5 % false alarms
   * - M* against E_R (the sync unit's)
     - 0.57 %
     - 0.95 %
   * - M* against N_tot
     - 0.07 %
     - 0.13 %
   * - energy of the three taps around the strongest against the residual
     - 0.52 %
     - 0.97 %
   * - energy of all taps against the residual
     - 4.52 %
     - 7.48 %

With four antennas no statistic lost a burst. The rule above, after the pre-screen and at the reset ratio, gave the figures below. The co-channel pairs are equal-power bursts with the same midamble 8 to 16 symbols apart at Eb/N0 10 dB, as in the sync unit's tests.

.. list-table::
   :header-rows: 1

   * - case
     - MON1 (A = 5, or 6 if ambiguous, Q = 48)
     - MON4 (A = 7, Q = 64)
   * - empty windows reported as bursts
     - 0.32 % of 6,000 (95 % upper bound 0.46 %)
     - 0.22 % of 6,000 (95 % upper bound 0.34 %)
   * - single-path bursts rejected or found empty
     - 0.20 % of 6,000
     - 0 of 6,000
   * - urban6 bursts rejected or found empty
     - 15.4 % of 1,000 (29.0 % with the sync unit alone at k = 6)
     - 0.5 % of 1,000 (0.5 % with the sync unit alone at k = 7)
   * - co-channel pairs found empty
     - 14.5 % of 1,000 (15.9 % with the sync unit alone at k = 6)
     - 0 of 1,000 (0 with the sync unit alone at k = 7)

In MON1, Q = 56 would lose fewer bursts (0.07 %) but reports 0.75 % of empty windows (95 % upper bound 0.96 %), too close to the limit, and Q = 40 loses 0.47 %. In MON4 the region test at the shift that the sync unit used alone keeps urban6 where it was, because the fit test is the weaker one on urban6 bursts whose channel partly falls outside the fitted span.

Timing from the LS taps
~~~~~~~~~~~~~~~~~~~~~~~

The record and the timing loop take the sync unit's timing (Sync and detection, Timing). We studied refining it here from the LS taps, which are fitted at full precision over the whole training sequence, and kept the sync unit's value because no estimator from the taps did better. The taps of stream 2a + p at tap k stand for the T/2 position j = 2k + p, and their energies summed over antennas give 2L position energies. The study is the single-path run above, with the pulse fit on the first 1,500 bursts. The table gives the bias and the standard deviation of the timing error in 1/256 sample over the bursts with modulation and TSC right, leaving out errors beyond one sample (at most 0.13 % of GMSK bursts with one antenna, none with four), and the share of bursts beyond half a sample.

.. list-table::
   :header-rows: 1

   * - estimator
     - 1 antenna GMSK
     - 1 antenna 8PSK
     - 4 antennas GMSK
     - 4 antennas 8PSK
   * - sync unit, log parabola on lag energies (kept)
     - 1.8, 48.5, 1.19 %
     - −0.6, 30.1, 0
     - −0.7, 25.2, 0
     - 0.1, 18.0, 0
   * - log parabola around the strongest tap position
     - 2.2, 58.3, 3.06 %
     - 0.1, 33.4, 0
     - −1.0, 30.0, 0
     - 0.1, 18.6, 0
   * - log parabola around the sync unit's peak
     - 2.1, 56.7, 2.41 %
     - 0.1, 33.2, 0
     - −0.9, 29.7, 0
     - 0.1, 18.6, 0
   * - parabola on the tap energies
     - 2.2, 59.8, 3.59 %
     - 0.4, 34.6, 0.07 %
     - −1.3, 31.2, 0
     - 0.1, 20.5, 0
   * - log parabola of the pulse's own curvature, strongest tap
     - 2.2, 59.6, 3.62 %
     - 0.1, 34.4, 0.03 %
     - −1.1, 30.5, 0
     - 0.1, 19.1, 0
   * - the same on the sync unit's lag energies
     - 1.4, 50.2, 1.58 %
     - −0.3, 31.4, 0
     - −0.6, 26.2, 0
     - 0.2, 19.5, 0
   * - known pulse fitted over all 2L taps, 1,500 bursts
     - 2.6, 55.7, 2.36 %
     - −1.8, 33.1, 0
     - 0.5, 30.0, 0
     - −0.0, 18.6, 0
   * - mean of the sync unit's and the strongest-tap estimates
     - 2.0, 51.0, 1.48 %
     - −0.2, 30.0, 0
     - −0.8, 26.3, 0
     - 0.1, 16.8, 0

Each cell gives the bias, the standard deviation and the share beyond half a sample. In single runs before this one, taking the residual's noise level off the energies before the logarithm changed nothing, because the correlator's peak stands far above its noise at this Eb/N0.

The LS fit spends L − 1 training symbols on the channel's memory and has 2L free taps, so each tap carries the noise of 27 − L observations, while each lag of the correlator sums all 26 training symbols. The tap energies are therefore noisier than the lag energies they replace, and fitting the pulse's shape over all 2L taps adds the noise of the taps away from the peak. Averaging the two estimates does not help either, because their errors come mostly from the same noise.

Special cases
-------------

- A no-burst job has every tap, noise and covariance entry 0, ``cov_exp`` 0, ``snr_db`` and ``cir_db`` at the floor −32768, and ``freq_error`` 0, and it sends no loop estimate. A job that the sync unit rejected reads neither burst memory nor the pseudo-inverse. A job found empty by the presence decision gets the same result after its passes.
- A residual of exactly 0 (a noiseless window that the taps fit) gives all covariance entries 0 and ``cov_exp`` 0, which the reference unit takes as white noise.
- If E is 0, ``snr_db`` and ``cir_db`` are −32768. Otherwise a zero N\ :sub:`tot` gives ``snr_db`` = 32767 and a zero I gives ``cir_db`` = 32767 (with one antenna, ``cir_db`` follows ``snr_db``).
- Saturation of y − r, of r for the frequency pass and of the taps is defined above. It only occurs for windows that are far from the model, such as a wrong placement or a full-scale square wave.

Cycle count
-----------

The first passes take L · N + 8 + L + N + S · N cycles and each refinement about 5 + N + L · N + 8 + N more, plus a wait for the step of the pass before (about 30 cycles, hidden behind the covariance passes for the first refinement). A job with C > 1 adds (⌊C/2⌋ + 1) · (L · N + 8 + N) cycles of search passes and 15 cycles for the choice. Before the passes the fetch takes 2N + 2⌊C/2⌋ requests plus the memory latency and 3 cycles of derotation, and after them about 30 cycles drain the pipeline and run the logarithms. We measured, from the job transfer in to the first cycle of the output, for jobs with C = 1:

.. list-table::
   :header-rows: 1

   * - build, L
     - memory
     - cycles
   * - MON4, L = 7
     - always ready, latency 3
     - 1,096 at most (``chanest_freq4``)
   * - MON4, L = 7
     - ready 25 % of cycles, latency 8
     - 1,236 at most over 40 jobs (``chanest_budget4``)
   * - MON1, L = 5 and 7
     - always ready, latency 3
     - 976 at most (``chanest_freq1``)

The presence decision runs beside the logarithms and left both figures of MON4 unchanged. By the counts above, a MON4 job at L = 7 and C = 14 adds 8 · 168 + 15 = 1,359 cycles of search and 14 reads, so with the memory ready 25 % of cycles it takes about 2,650 cycles. The stage budget is 4,000 cycles. The next job can be taken in the cycle after the output transfer.

Timing
------

We synthesized the MON4 estimator alone at the slow corner with the project's constraints and the layout flow's synthesis settings. By the estimate of the layout the 2,778 ps clock is met with 23 ps to spare. The worst path by ideal clocks is the 16x16 product in the lanes, and by the layout estimate the reciprocal product of the covariance scaling. The unit has 133,333 cells, 27,322 of them registers, of which 6,912 hold the two sample RAMs and 2,736 the covariance sums (``make synth SYNTH_TOP=pyr_chanest SYNTH_FLIST="rtl/common/common.f rtl/chanest/deps.f rtl/chanest/rtl.f" SYNTH_DIR=build/synth_chanest``). The rotation step is formed from two 16-bit partial products over two cycles to keep it off the critical path. In the search block every add and compare of 39 bits has a cycle of its own, and the antenna pair sums load in every cycle without an enable, because an enable from the residual dump would reach every bit ahead of the adders and make that path slower than the lanes' product.

Resets
------

``rst_n`` returns every control flop to idle, and ``regs_dp_clear`` does the same synchronously. Both discard the job in flight, and no output or loop estimate follows for it. While either is asserted, ``sync_est_job_ready``, ``est_load_job_valid`` and ``est_bmem_rd_valid`` are low, and a job offered in the first cycle after the release is taken. The derotators, our own valid pipes beside the CORDIC and the logarithm, and the search block's pipe, pass count and c* are cleared too, so results still in flight are never taken for the next job. ``sync_est_job_starts`` follows the same rules as the rest of the job payload. We rely on the burst memory dropping its read pipeline on ``regs_dp_clear``, which it does. Responses that arrive while no read of the job is outstanding are ignored.

Verification
------------

The testbench ``tb_chanest`` has a job source with random gaps, a burst memory with random ready and a fixed latency that drops its pipeline on either reset, a one-cycle model of the pseudo-inverse port, an output sink with random ready and a monitor of the loop estimates. The expected results come from ``dv/unit/chanest/chanest_model.py``, written from this document. The generator ``gen_chanest.py`` builds our own training sequences (16-symbol cores with 5-symbol cyclic extensions), their pseudo-inverses for every L, and bursts at 2 samples per symbol from a linearized GMSK pulse (the main Laurent pulse for BT 0.3), GMSK or 8PSK symbols with their rotations, multipath of up to 5 symbols including a weak leading path, an optional co-channel interferer, AWGN and a frequency offset, for 1 and 4 antennas.

Taps, noise, covariance entries and ``cov_exp`` are compared exactly. SNR and C/I are compared within the bounds of the logarithm and the CORDIC (2 steps for SNR, more for C/I as the model computes per job). The frequency error is compared within the CORDIC's angle bound, turned into words.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - what it covers
   * - ``chanest_mon4``
     - 95 jobs, 4 antennas, L = 0 to 7, GMSK and 8PSK, SNR 0 to 40 dB, interferers, wrong placement, no-burst, ambiguous, zero, noise-only and full-scale windows, weak and strong bursts, best excess windows one below, at and one above either presence threshold; memory ready 70 %, output ready 60 %, back-to-back jobs, a sync release every 1 to 40 cycles
   * - ``chanest_mon1``
     - the same for 1 antenna with 145 jobs, memory latency 6, memory ready 50 %, output ready 40 %
   * - ``chanest_release1``
     - 145 jobs of the same kinds with a sync release every 1 to 3 cycles, so that the releases of jobs found empty meet sync releases in the same cycle
   * - ``chanest_freq4``, ``chanest_freq1``
     - 8 bursts at each of +1, −1, +5 and −5 kHz for L = 5 and again for L = 7, 30 dB SNR, spread 0 or 1 symbol, against the model and against the true offset within 0.05 times the offset plus 150 Hz (L = 5) or 200 Hz (L = 7). The generator also requires the model's mean error of each cell to lie within the cell's standard deviation. 8 more bursts at ±1 kHz and 3 dB SNR are held to the model only.
   * - ``chanest_reset4``, ``chanest_reset1``
     - 12 resets each, a soft reset and ``rst_n`` in each of fetch, passes and output wait, a job offered in the first cycle after every reset, the aborted job never delivered
   * - ``chanest_cir1``
     - 40 jobs, 1 antenna, L = 5, SNR 30 dB: 16 without an interferer, 16 with a random-data co-channel interferer at C/I 10 dB and 8 with an equal-power interferer carrying the same midamble. Besides the model, C/I is held within 4 dB of the true C/(I+N) (30 dB and 9.96 dB) on every burst of the first two groups, and the model's mean error over each group within 0.75 dB (measured +0.19 dB with a standard deviation of 0.71 dB, and +0.26 dB with 0.84 dB). The third group is held to the model only.
   * - ``chanest_range4``, ``chanest_range1``
     - 40 jobs each over the level range: an interferer at or 6 dB above the burst near full scale and at a few LSB, noise-only windows from 1 to 1,450 LSB rms, weak and strong bursts, L = 0, 1, 5 and 7, so that ``cov_exp`` runs from 0 to 18
   * - ``chanest_budget4``
     - 40 jobs with L = 7 and 4 antennas, memory ready 25 % and latency 8, every job within 4,000 cycles
   * - ``chanest_reset4_4state``
     - ``chanest_reset4`` in the four-state simulator, every register starting unknown

Every test also checks a job offered in the first cycle after the initial reset, the descriptor passed on unchanged, the sync result unchanged but for the flags of a job found empty, every sync release out in the next cycle and every job found empty releasing its region once, in its first output cycle or the next, the region and bank of every read, and that a burst expected to steer the loop sent exactly one estimate and no other burst sent one. Jobs whose SNR is too close to the loop quality to tell are not held to either.

The checker ``pyr_chanest_chk`` asserts the handshakes (output and request held while stalled, no transfer in reset or soft reset, one job at a time), that reads happen only in the fetch and pseudo-inverse reads only in the passes, that C ≤ 2L for every job taken, that every job fetches exactly 2N + 2⌊C/2⌋ samples, that the passes and measurements finish within 1,200 cycles plus L · N + N + 8 for every search pass and 24 for the choice, that no tap is written while a later op reads the taps, that no row of either RAM is read before its derotated sample is back, that every row read was written by the job's fetch, that no first-fit op follows a derotate op, that a job runs ⌊C/2⌋ + 1 search passes for C > 1 and none for C = 1, all before its first energy op, that c* < C, that the output ``mid_start`` is the input's plus c* (plus 0 without a search), that a pseudo-inverse run lasts at most L · N cycles and two runs are at least N + 8 cycles apart, that a covariance row never overruns the scaler and the two normalizer inputs never meet, that a loop estimate comes only in the first output cycle of a good burst, that a held release never meets a sync release, and that taps beyond L are 0, the covariance diagonal is real, a nonzero ``cov_exp`` leaves some mantissa part at 2\ :sup:`14` or above in magnitude, ``cov_exp`` is at most 21, a no-burst result is the floor result and, in MON1, ``cir_db`` equals ``snr_db``. It covers C = 1, C = 2L, even C, odd c*, c* = 0 and c* = C − 1.

Not covered:

- The frequency estimate is not tested against the true offset for L other than 5 and 7, nor beyond ±5 kHz.
- MON4 C/I against a true carrier-to-interference ratio. The tests hold it to its definition only. Note that the magnitude of an estimated cross term is not zero for white noise, so MON4 reads about 7 dB above the SNR when there is no interferer.
- A change of ``loop_quality`` during a job, and tables rewritten during a job, which the bank rules exclude.
