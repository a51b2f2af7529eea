Sync and detection
==================

The sync unit finds the midamble of every captured burst. For each job it reads the search region from burst memory, derotates it by π/2 and by 3π/8 per symbol, and correlates it with the eight midambles of the job's table bank. From the correlation energies it decides the modulation, the TSC, the burst timing and the range of starts from which the channel estimator chooses its LS window, and it screens out windows that clearly hold no burst. The job then goes to the channel estimator with a ``sync_result_t`` and the count of candidate starts. The estimator chooses the start of least LS residual and makes the final no-burst decision against the residual of its fit.

The correlator is the decimated sliding correlator with a sign-only reference of FPGA Implementation of RLS Adaptive Array with Real-time Synchronization Process, section 4.2.1. Each lag takes every second sample (one per symbol at two samples per symbol) against a ±1 reference, so it needs adders only. We use all 26 midamble symbols as the reference.

The unit also contains ``pyr_derotator``, which the channel estimator and the loader use to remove the detected rotation from burst samples.

Design
------

The unit is built from four blocks.

- The loader (``pyr_sync_load``) accepts a job, reads its 96-sample region from burst memory and writes it, derotated both ways, into the free bank of a two-bank region buffer. It computes the region energy on the way.
- The correlator (``pyr_sync_corr``) reads a full bank in 16 passes, one per rotation and TSC. It produces one lag energy per cycle.
- The decision block (``pyr_sync_decide``) forms the window sums of excess energy and the largest lag energy of each pass as the energies stream past, and keeps the energies of the best pass. After the last pass it scans them once for the peak's neighbours and the far excess, and forms the candidate LS window starts from the peak. It takes the log of the three energies around the peak through ``pyr_log2db``, runs the fit through ``pyr_div_seq`` and makes the no-burst and ambiguity decisions.
- The top (``pyr_sync``) holds the job control, the output register and the release and timing pulses.

The release pulse of a no-burst job goes to the channel estimator, which passes it on to the scheduler together with its own.

Loading the next job overlaps the search of the current one. A bank is freed when the result of its job enters the output register.

.. code-block:: text

   job --> loader --bmem reads--> 2 derotators --> region buffer (2 banks x 96 words)
                                      |                    |
                               region energy        correlator (16 passes x 96 reads)
                                                           |
                                                  lag energies, 1 per cycle
                                                           |
                                      decide: window sums, best pass, scan, log fit, ratios
                                                           |
                                      output register --> channel estimator (job, result, starts)
                                              +--> release (no burst) to the estimator, timing (good burst)

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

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
     - synchronous clear of all control state
   * - ``regs_sync_cfg``
     - in
     - ``global_config_t``
     - ``noburst_ratio`` and ``ambiguity_ratio`` are used
   * - ``regs_sync_midambles``
     - in
     - [2][8][26]
     - midambles of both banks, bit k is symbol k, value v gives 1 − 2v
   * - ``regs_sync_layout``
     - in
     - [2][6][8]
     - layout of both banks, field 2 (first training symbol) is used
   * - ``regs_sync_num_taps``
     - in
     - [2][3]
     - L of both banks
   * - ``sched_sync_job_valid``, ``_ready``, ``_desc``
     - in, out, in
     - ``job_desc_t``
     - jobs from the scheduler
   * - ``sync_bmem_rd_valid``, ``_ready``, ``_req``
     - out, in, out
     - ``bmem_read_t``
     - burst memory read requests
   * - ``bmem_sync_rd_valid``, ``_data``
     - in
     - ``ant_iq_t``
     - responses in request order, never refused
   * - ``sync_est_job_valid``, ``_ready``, ``_desc``, ``_result``
     - out, in, out, out
     - ``job_desc_t``, ``sync_result_t``
     - jobs to the channel estimator
   * - ``sync_est_job_starts``
     - out
     - ``starts_t`` (4)
     - candidate LS window starts after the first (s_hi − s_lo, 0 to 2L − 1), a payload of the job under ``sync_est_job_valid`` and ``_ready``
   * - ``sync_est_release_valid``, ``_region``
     - out
     - ``region_t``
     - one-cycle release of a no-burst job's region, passed on by the channel estimator
   * - ``sync_resamp_timing_valid``, ``sync_resamp_timing``
     - out
     - ``timing_estimate_t``
     - one-cycle timing estimate of a good burst

The parameter ``NumAnt`` (1 or 4) sizes the unit and selects the floor gain and no-burst shift of the decisions. Antennas a build does not have are ignored in the responses.

Search region
-------------

The region is 96 samples of every antenna. With ``ts`` the first training symbol of the job's bank (layout field 2), the nominal midamble start is window sample ``P0 = nominal + 2 ts``, and the region starts at ``R0 = P0 − 18``. Region sample n (0 to 95) is window sample ``(R0 + n) mod 512``, read with the job's region from burst memory in order of n. The region must lie inside the window, which holds for the default window settings.

Lag l (0 to 45) places reference symbol j (0 to 25) on region sample ``l + 2j``. A path with zero delay against the nominal position has its peak at lag 18. Lags run in half-symbol steps from −9 to +13.5 symbols against the nominal position, which covers the ±8-symbol search and a channel of 5 symbols beyond it.

Fixed point
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - quantity
     - format
     - rule
   * - input sample y
     - 12-bit I and Q
     - as read from burst memory
   * - rotation coefficients
     - signed Q1.14
     - ``C[p] = floor(16384 cos(pπ/16) + 0.5)``, ``S[p]`` likewise with sin, p = 0 to 31
   * - derotated sample d
     - ``ch_iq_t``, 3 fraction bits
     - ``d_i = (y_i C − y_q S + 1024) >> 11``, ``d_q = (y_i S + y_q C + 1024) >> 11``, arithmetic shifts
   * - correlator input x
     - 13-bit I and Q
     - ``x = d >> 3`` per component (floor)
   * - correlation C
     - 18-bit I and Q
     - ``C(l) = Σ_j m_j x(l + 2j)``, m_j = ±1 from the midamble
   * - squarer input
     - 16-bit I and Q
     - ``Cq = C >> 2`` (floor)
   * - lag energy E(l)
     - 34 bits
     - sum over antennas of ``Cq_i² + Cq_q²``
   * - noise floor T
     - 34 bits
     - ``(E_R · G) >> 10``, G = 69 (NumAnt 1) or 35 (NumAnt 4)
   * - excess X(l)
     - 34 bits
     - ``max(E(l) − T, 0)``
   * - window sum M
     - 38 bits
     - sum of X over a window of lags
   * - sidelobe R(k)
     - signed 6 bits
     - ``(26 − k) − 2 popcount((w ⊕ (w >> k)) ∧ (2^(26−k) − 1))``, k = 7 to 23, at most 19 in magnitude
   * - far factor V
     - 13 bits
     - ``3 (u² + 128)`` with ``u = 2ρ + Z``, ρ at most 19 and Z at most 5, so V is at most 5,931
   * - far floor T_F(d)
     - 35 bits
     - ``T + ((E* · V) >> 13)``, a 47-bit product, below 2\ :sup:`33` because T is below 2\ :sup:`29`, E* below 2\ :sup:`33` and V below 0.73 · 2\ :sup:`13`
   * - far excess A
     - 40 bits
     - sum of ``max(E(l) − T_F(d), 0)`` over up to 32 lags, at most 38 bits
   * - ambiguity products
     - 49 bits
     - ``512 A`` and ``ambiguity_ratio · M*`` (at most 46 bits), exact, nothing saturates
   * - log energy Λ
     - signed 16 bits, 1/64 dB
     - ``pyr_log2db`` of ``max(E, 1)``
   * - region energy E_R
     - 32 bits
     - sum over antennas and the 96 region samples of ``y_i² + y_q²``
   * - timing
     - signed, 1/256 sample
     - see `Timing`_

The rotation phase of region sample n is ``p = (−(R0 + n) · step) mod 32``, with step 4 for GMSK (π/4 per sample) and 3 for 8PSK (3π/16 per sample). Rotation 0 is GMSK and rotation 1 is 8PSK.

Decisions
---------

Target
~~~~~~

Timing within half a sample (128 in 1/256 sample) of the true delay, with modulation and TSC right and the burst not flagged no-burst, on at least 99.5% of bursts at Eb/N0 3 dB, with at most 1% of empty windows reported as bursts (no-burst flag clear) at the reset values. The requirements give the Eb/N0 without a channel, so the target is judged on the static single-path channel: a burst delay anywhere within ±8 symbols, a carrier offset up to ±1 kHz, any of the eight TSCs of the loaded set, both modulations, one antenna (MON1) and four antennas (MON4). It is measured after the channel estimator's presence decision, in the unit testbench of sync and estimator together and at the top level of both builds. The true delay is the peak of the noiseless energy of the burst's channel after the receive filter, summed over antennas.

The figures hold only for the midamble set they were measured with, because a wrong lag, TSC or rotation collects the set's aperiodic autocorrelation sidelobes and the cross-correlations between its sequences. Two kinds of set were used:

- The unit testbench's figures, and every rate in the known-issues list that names a sync test or ``make sync-rates``, hold for the sets that testbench draws at random, one per table bank. It keeps only sequences whose aperiodic autocorrelation sidelobes are at most 4 up to 14 symbols of shift and whose cross-correlations are at most 9.
- The top-level figures (``make top-rates``, ``make top-rates-mon4``) hold for the project's own eight midambles (0x33EB73E, 0x1123D12, 0x3944F94, 0x05C245C, 0x1608D60, 0x3ECA3EC, 0x2E25EE2, 0x262FA62). Their 16-symbol central parts have zero periodic autocorrelation at shifts 1 to 4 and are extended cyclically to 26 symbols. Their aperiodic autocorrelation sidelobes up to 14 symbols of shift reach 6 to 10, and their cross-correlations reach 17.

A set with larger sidelobes or cross-correlations than these has not been measured, and it can detect fewer bursts.

The multipath and co-channel figures are measured and reported beside the target. Their tests keep their own limits, which are the pass criteria of those tests: on the team's multipath profiles (two_path, urban6, weak_lead, late5) modulation and TSC right, and the burst not flagged no-burst, on at least 99.5% of bursts at Eb/N0 3 dB, and the co-channel limits under `No-burst and ambiguity`_. The known-issues list carries every case that misses them. Timing on multipath is reported against the noiseless strongest lag, without a limit.

A no-burst job still gets a record, with the no-burst flag and its measurements but no soft bits. Its region is freed without loading and it updates neither loop, so a burst wrongly flagged no-burst is lost.

Noise floor and excess
~~~~~~~~~~~~~~~~~~~~~~

A lag energy under a wrong rotation or TSC, or with no burst, is the correlation of data or noise with the sign reference. Its mean μ is 26/96 of the per-antenna sample power times 1/16 (the two bits dropped before squaring), so ``μ ≈ E_R · 26 / 1536`` whatever the burst, data and noise levels. The unit subtracts a floor of a fixed multiple β of μ from every lag energy:

- ``T = (E_R · G) >> 10``, with G = 69 (β = 3.98) when NumAnt is 1 and G = 35 (β = 2.02) when NumAnt is 4.
- ``X(r, t, l) = max(E(r, t, l) − T, 0)``, the excess of a lag.

With four antennas the lag energy of a wrong hypothesis is a chi-square of 8 degrees of freedom and a floor of twice its mean removes almost all of it. With one antenna it is exponential, and a floor of four times its mean was needed to hold the false-alarm rate of the no-burst rule under 1%. G is a constant of the build, not a register.

E_R is final when the search of a job starts, because the loader sums it while it writes the bank and a bank is searched only once it is full. The midambles are read from the job's table bank, which the register block refuses to rewrite while a job holds it.

Rules
~~~~~

The window length is ``D = 2L`` lags, with L the NUM_TAPS of the job's bank and 0 taken as 7. The starts are s = 0 to 46 − D.

- **Rotation and TSC.** ``M(r, t) = max over s of Σ X(r, t, l)`` for l from s to s + D − 1. The chosen pass (r*, t*) is the first maximum of M in the order rotation, then TSC. r* gives the modulation and t* the TSC. ``M* = M(r*, t*)``.
- **Peak.** l* is the first lag of maximum E(r*, t*, l) over the 46 lags of the chosen pass, and ``E* = E(r*, t*, l*)``.
- **LS candidates.** The candidate starts are every start whose window holds l*, from ``s_lo = max(l* − D + 1, 0)`` to ``s_hi = min(l*, 46 − D)``. There are 1 to D of them, one only at l* = 0 or 45. The job carries ``mid_start`` of s_lo in its result and ``starts = s_hi − s_lo`` beside it. The unit does not choose among the starts. The channel estimator fits each candidate and keeps the first of least LS residual (Channel estimator).
- **Fit.** For 0 < l* < 45 the log energies ``Λ(l) = log_db(max(E(r*, t*, l), 1))`` are taken in 1/64 dB by the common log unit (``pyr_log2db``, 64-entry table with linear interpolation). ``a = max(Λ(l*) − Λ(l* − 1), 0)`` and ``b = max(Λ(l*) − Λ(l* + 1), 0)``. If a + b > 0, ``q = floor((256 |a − b| + (a + b)) / (2 (a + b)))`` and ``frac = q`` when a ≥ b, else ``−q``. Otherwise, and at l* = 0 or 45, frac = 0. The division is done by the sequential divider.
- **No burst.** The job has no burst when ``2^k M* ≤ noburst_ratio · E_R``, with k = 8 when NumAnt is 1 and k = 9 when NumAnt is 4. This is a pre-screen that removes only windows that are clearly empty. A job that passes it goes to the channel estimator, which decides on M* against the residual noise of its own fit (Channel estimator, Presence decision).
- **Sidelobes.** w is the 26-bit midamble word of t* in the job's bank, bit j being reference symbol j. Its aperiodic autocorrelation at a shift of k symbols is ``R(k) = (26 − k) − 2 · popcount((w ⊕ (w >> k)) ∧ (2^(26−k) − 1))``, the number of equal minus the number of unequal symbol pairs k apart.
- **Far floor.** A lag l at distance ``d = |l − l*| ≥ 14`` has the floor ``T_F(d) = T + ((E* · 3 (u(d)² + 128)) >> 13)`` with ``E* = E(r*, t*, l*)``. Here ``u(d) = 2ρ(d) + Z(d)``, ``ρ(d) = max(|R(⌊d/2⌋)|, |R(⌈d/2⌉)|)``, and ``Z(d) = round(√(d/2))``, which is 3 for d = 14 to 24, 4 for d = 25 to 40 and 5 for d = 41 to 45. The floor is thus about ``(ρ + Z/2)² / 683`` of E* on top of T and 3/64 of E*.
- **Far excess.** ``A = Σ max(E(r*, t*, l) − T_F(|l − l*|), 0)`` over the lags with ``|l − l*| ≥ 14``. The distance is 7 symbols whatever L, so that a channel of up to 5 symbols of delay spread never reaches the far lags, even in a bank with a short window.
- **Ambiguous.** The job is ambiguous when it is not no-burst and ``512 A ≥ ambiguity_ratio · M*``. The ratio thus spans 0 to 255/512 of M* in steps of 1/512. At 0 every job that is not no-burst is ambiguous. M* = 0 always makes a job no-burst, so it is never ambiguous.

Why these rules
^^^^^^^^^^^^^^^

- The old window metric summed 14 plain lag energies, so under a wrong hypothesis it collected 14 lags of data and noise correlation, and with one antenna a wrong TSC won on 0.9% of single-path bursts at 3 dB. The excess window counts only lags above the floor. We compared it in the model with the sum of the strongest 2 to 8 lags of the window and with the single strongest lag. All give 99.9% or more on single path. The excess window with β = 2 was the best or equal best on the multipath profiles (urban6 with four antennas, modulation and TSC right: 99.30% against 98.50% for the old metric and 99.25% for the strongest four lags), and it streams through the existing window adder.
- The LS window must hold the whole channel, and the lag energies cannot show where it lies. A path weaker than the main path's own correlation sidelobe at its delay (aperiodic autocorrelation up to 10 of 26 for the project's midambles, about −8 dB) adds to that sidelobe coherently and can cancel it, so no rule on lag energies can tell on which side of l* it lies. The LS fit does see it, because a window that leaves the path out leaves its energy in the residual. The unit therefore passes every start that holds l* and lets the estimator choose by its residual. We compared rules in ``make sync-late5-study``, with the bit-exact sync and channel estimator in the receiver model at L = 7, 8PSK at Es/N0 30 dB and each path at its profile's power with its own phase. The main path of late5 lies from −0.5 to +5.5 symbols (mid) or from +5 to +8 symbols (edge), the other multipath profiles within −3 to +6 symbols and the single path within ±8 symbols, with 200 late5 bursts and 100 of each other profile on one antenna. Bit error rate in percent, with the lowest estimated SNR in dB:

  .. list-table::
     :header-rows: 1
     :widths: 28 12 12 12 12 12 12

     * - window start
       - late5 mid
       - late5 edge
       - urban6
       - weak_lead
       - two_path
       - single
     * - one start chosen on lag energies (floor T + E*/16 and plain window sum)
       - 1.90 (7.8)
       - 2.18 (7.5)
       - 1.35 (6.0)
       - 0.33 (3.8)
       - 0 (15.5)
       - 0 (21.6)
     * - least residual among the starts of that rule
       - 0.01 (16.6)
       - 0 (17.1)
       - 0.20 (6.0)
       - 0 (27.6)
       - 0 (28.0)
       - 0 (27.3)
     * - least residual among every start that holds l*
       - 0 (19.0)
       - 0 (18.5)
       - 0.01 (18.7)
       - 0 (27.6)
       - 0 (28.0)
       - 0 (27.3)

  With four antennas on late5 mid (200 bursts) the bit error rate falls from 2.68% to 0 and the lowest SNR rises from 7.1 to 18.9 dB. At Eb/N0 3 dB through the presence decision (MON1, 400 single-path bursts and 200 of each multipath profile with Rayleigh fading) the rule finds as many bursts or more: 100% of single path, two_path 83.5% against 81.0% and urban6 83.0% against 79.5%. The price is a few more empty windows reported as bursts, because the least of C residuals is smaller than one residual: MON1 0.67% against 0.40% and MON4 0.29% against 0.29% (10,000 windows each at the noise of a 3 dB burst, limit 1%).
- The parabola on lag energy has a bias of up to 13/256 sample for this pulse at Eb/N0 30 dB (1,000 bursts, one antenna, worst near 3/8 and 5/8 of a sample). The parabola on log energy (Gaussian fit) has a bias of at most 3.3/256 sample over the fractional range at 30 dB and at most 1.7/256 at 3 dB. Interpolating the complex correlation of each antenna at 1/8-sample steps with 4- to 8-tap windowed-sinc filters gave a larger spread at 3 dB (GMSK standard deviation 52 to 63 against 50 in 1/256 sample), and smoothing across lags with the pulse shape gained at most 2/256.
- The final no-burst decision is the channel estimator's (Channel estimator, Presence decision), which tests M* against the residual noise of its fit and, at a strict threshold, against the region energy. The unit's own rule is a pre-screen two octaves below the one it used when it decided alone (k = 6 and 7), so that it passes every burst of the target to the estimator (it rejected none of the 1,000 bursts of ``sync_rate_single_a1`` or of ``_a4``). Its figures as the only decision follow.
- The no-burst rule compares the decision metric M* with the region energy. At a false-alarm rate of 0.5% with one antenna, the plain window would miss 17% of single-path bursts and the excess window with a floor of 2μ 2.2%, against 0.95% for M* with 4μ. No statistic we tried (plain window, excess windows with floors of 1μ to 4μ, excess summed over the whole pass) missed fewer than 16% of two_path or 29% of urban6 bursts with one antenna at that false-alarm rate.
- The far excess measures what lies outside the burst's own channel around its peak. A window-based second-best statistic could not be placed beside a burst near either end of the 46 lags, and it depended on where ties placed the best window. Its floor is raised in proportion to the peak because on a single path the burst's own data and midamble sidelobes reach every antenna through the same channel, so with four antennas their energy still spreads like one antenna's and a floor of 2μ leaves much of it. The floor follows the chosen midamble's own sidelobe at each distance, for the reasons under `Ambiguity rule`_.

Limits of the rules
^^^^^^^^^^^^^^^^^^^

- With one antenna the timing spread of GMSK bursts at Es/N0 3 dB is 47 to 49/256 sample (standard deviation), so 0.8 to 1.2% of them land beyond half a sample whatever the thresholds. At 30 dB the spread is 10/256, so the loss is noise, not bias. No estimator from the channel estimator's LS taps did better (Channel estimator, Timing from the LS taps).
- With one antenna, multipath bursts at 3 dB spread their energy over several lags. When the unit decided alone, 2.6% (late5) to 32% (urban6) of them fell below the no-burst threshold that holds false alarms under 1%. After the channel estimator's presence decision 14.4% of urban6 bursts are still lost (Channel estimator, Presence decision).
- Every candidate window holds l*, so a channel is held whole only when all its paths and l* lie within one window of D lags. A longer channel, or a path before lag 0 of the search region, is cut whatever start the estimator chooses.
- A same-midamble burst less than 6.5 symbols from the peak lies inside the burst's own channel span and is not flagged (0% at 3 and 5 symbols in the table below). From about 6.5 symbols the second burst's main lobe reaches the first far lag (14 lags from the peak), so the flag rises before 7 symbols. The channel estimate then fits the sum of both channels, and the interferer shows only in the record's training-symbol errors and EVM.
- With one antenna the cross term of two equal-power same-midamble bursts (the other burst's data and midamble sidelobes against the reference) moves the weaker peak by up to about 40% in amplitude, and the correlator sees a signal-to-interference ratio of 0 dB. In 25 to 30% of such pairs 8 to 16 symbols apart the weaker peak does not rise enough above the far floor to be flagged.

Loop gating
~~~~~~~~~~~

A burst updates the timing loop under the same rule as the frequency loop: it is neither no-burst nor ambiguous, and its SNR from the channel estimator is at least ``SYNC.loop_quality``. The core takes the timing to the resampler from the job's sync result at the channel estimator's frequency pulse, which is sent only for such a burst. The record's loops-updated flag follows the same rule. A TSC other than the one a carrier was expected to carry is not a gate, because the TSC is detected blind. The size of a step is the resampler's (``TIMING_LOOP``).

Reset values
~~~~~~~~~~~~

Both builds reset ``noburst_ratio`` to 11 and ``ambiguity_ratio`` to 112. The builds differ in constants of the unit (the floor gain G and the pre-screen shift k) and of the channel estimator (A and Q), so the register block, its header and software see one reset value per field. One ratio sets the pre-screen and both of the estimator's tests.

Implementation
~~~~~~~~~~~~~~

- The floor is formed the cycle after the job starts, by a constant multiply of E_R. The correlator's first lag energy comes more than 50 cycles later.
- The lag energies enter the decision block through one more register stage, which also forms X. The pass stream keeps a running window sum of X for M(r, t), and the largest lag energy of the pass with its first lag. The first lag of a pass always loads them, and after it only a strictly greater energy replaces them. The energy leaving a window is taken from the history of plain energies and its excess formed again, so no second history is kept.
- At the end of each pass its M is compared with the best so far (strictly greater wins, so ties keep the earlier rotation and TSC). The first pass of a job is always kept. The plain energies, E*, l* and the midamble word w of a kept pass are taken together, w from the job's table bank for that pass's TSC, so no table is read after the passes.
- After the last pass the kept energies are scanned once, one lag per cycle, for the neighbours of l* and the far excess. The scan turns the kept array once round and leaves it in place. s_lo and s_hi are registered during the scan from l* and D, and ``starts`` is their difference, registered with the result.
- The far floor is formed in a pipeline of six stages beside the scan, which carries each lag energy and its distance d from l* along to meet its floor. The first stage shifts w by ⌊d/2⌋ and by ⌈d/2⌉, XORs each with w and masks it to the overlap. The second counts the ones of both words, and the third forms the magnitudes of both R(k), ρ and u, with Z(d) from two compares on d. The fourth squares u (6 bits) and forms V with one adder (``(u² + 128) + 2 (u² + 128)``). ``E* · V`` takes the last two stages, first as the partial products of E* with the low 7 and the high 6 bits of V, then as one three-input sum with ``T · 2^13`` whose upper bits are T_F. The near lags go through the same path with u forced to zero, and their term is zero. The scan still takes one lag per cycle. The pipeline and the sum of A drain while the logs and the fit run, so they add no cycle to a job.
- The three energies around l* go through ``pyr_log2db`` (34-bit input, 1/64 dB out, 6 cycles) on three cycles, and the fit divides with the sequential divider at 24 bits.
- The two ratio products are formed by shift and add while the fit runs. 512 A (the far excess shifted left by 9) is compared with ``ambiguity_ratio · M*`` as a 49-bit compare, and the job is ambiguous when it is at least as large.

Timing
~~~~~~

``timing = 256 (l* − 18) + frac − 128 · half_sample``, in 1/256 sample at 2 samples per symbol, positive when the burst is late. The half-sample term removes the half sample by which the slot start was rounded down.

Result fields
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - value
   * - ``no_burst``, ``ambiguous``
     - as above, ``ambiguous`` is 0 for a no-burst job
   * - ``modulation``, ``tsc``
     - r* and t*
   * - ``mid_start``
     - ``(P0 + s_lo − 18 + 2 (L − 1)) mod 512``, the window sample of training symbol L − 1 for the first LS tap of the first candidate start, phase 0. Phase 1 is the next sample. The channel estimator passes on the ``mid_start`` of the start it chooses.
   * - ``timing``
     - as above
   * - ``peak_energy``
     - M*, the best excess window
   * - ``region_energy``
     - E_R

When the result enters the output register, a no-burst job pulses ``sync_est_release_valid`` with its region, which the channel estimator passes on to the scheduler. A job that is neither no-burst nor ambiguous pulses ``sync_resamp_timing_valid`` with its carrier, frame, slot and timing. Both pulses come in the first cycle that the job is valid at the output. The unit knows no SNR, so the core does not take this pulse to the resampler. It sends the timing of a burst from the job's sync result at the channel estimator's frequency pulse, which comes only for a burst that passes the loop-quality gate, so both loops are updated by the same bursts.

Derotator
---------

``pyr_derotator #(TagW)`` turns one sample per cycle. Its latency is exactly 3 cycles, it has no stall, and a tag of ``TagW`` bits travels with each sample. ``regs_dp_clear`` and ``rst_n`` drop the samples in flight.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - port
     - dir
     - type
     - meaning
   * - ``in_valid``
     - in
     - 1
     - sample valid
   * - ``in_modulation``
     - in
     - ``modulation_e``
     - GMSK removes π/2 per symbol, 8PSK 3π/8 per symbol
   * - ``in_index``
     - in
     - 5
     - window sample number of the sample, modulo 32
   * - ``in_sample``
     - in
     - ``iq_t``
     - 12-bit sample
   * - ``in_tag``
     - in
     - ``TagW``
     - carried to ``out_tag``
   * - ``out_valid``, ``out_sample``, ``out_tag``
     - out
     - 1, ``ch_iq_t``, ``TagW``
     - 3 cycles after the input, with the rounding of the fixed-point table above

The phase reference is window sample 0 for every unit, so a sample is always given its own window sample number. The channel estimator and the loader must pass the low five bits of the window address they read, never an index relative to ``mid_start``. Any reference would do for the channel estimate, but the estimator and the loader must agree, and the window sample needs no arithmetic. The phase table has 32 entries because the step per sample is a multiple of π/16 for both modulations.

Cycle counts
------------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - step
     - MON4
     - MON1
   * - region load (one antenna per cycle through the derotators)
     - 384 cycles or more
     - 96 cycles or more
   * - 16 passes of 96 reads
     - 1,536
     - 1,536
   * - pipeline, one scan of 46 lags, logs, fit and division
     - about 100
     - about 100
   * - between results, jobs back to back (measured)
     - 1,635
     - 1,635
   * - longest job measured, accepted to result
     - 2,096
     - 1,855

The budget is 4,000 cycles per burst. Because the load overlaps the search, back-to-back jobs take one result per 1,635 cycles whatever the burst memory does, as long as the load of 96 words finishes within a search. The longest jobs were measured in ``sync_cycles_a4`` (burst memory ready 25% of cycles and a latency of 8 cycles) and ``sync_reset_a1``, from acceptance to result. Burst memory requests stop when the responses in flight could fill the 8-word response FIFO, so any read latency is tolerated.

Resets
------

``rst_n`` and ``regs_dp_clear`` both return every control flop to its reset state: both banks free, no job in the loader, the correlator and the decision block idle, the output register empty and no pulse. Jobs in the unit are lost. While ``rst_n`` is low, ``sched_sync_job_ready``, ``sync_bmem_rd_valid``, ``sync_est_job_valid`` and both pulses are low. ``sched_sync_job_ready`` rises in the second cycle after either reset, so a job offered in the first cycle is accepted one cycle later. The ready is also low in a cycle with ``regs_dp_clear`` high.

We assume that the burst memory drops its responses in flight on ``regs_dp_clear``, as every datapath unit clears its control state. A response that arrives with no request outstanding is dropped, and the clear also empties the response FIFO.

Verification
------------

The testbench (``tb_sync``) drives jobs with random gaps, models the burst memory with a random ready and a fixed latency, and stalls the output at random. In the rate and co-channel tests the channel estimator sits behind the unit in the same testbench (``WithEst``), with a second read port on the burst memory model and a pseudo-inverse memory written by the generator. These tests check the estimator's output flags and the releases it sends against the model and count their rates there, so the figures below are those after the presence decision. Every output is compared with an independent bit-accurate Python model written from this document (``sync_model.py``), field by field, together with the release and timing pulses. The testbench counts the cycles from acceptance to result for every job and fails any over 4,000. The bursts come from our own generator (``sync_signal.py``): the linearized GMSK pulse (main Laurent pulse, BT 0.3), both rotations, random data, 8PSK data points, multipath, and complex white noise at 8 samples per symbol through a windowed-sinc receive filter with its cutoff at 0.52 symbol rates (140 kHz, as the channelizer's default prototype), decimated to 2 samples per symbol and scaled to 12 dB below full scale. Eb/N0 is per antenna. The paths of a profile have fixed powers and arrival angles on a half-wavelength array, and each burst draws its own tap phases and direction. The midambles are our own, drawn at random and kept where every aperiodic autocorrelation sidelobe up to 14 symbols of shift is at most 4 and every cross-correlation between two sequences is at most 9.

The bursts of the rate and co-channel tests carry a carrier offset drawn uniformly within ±1 kHz. A single-path burst counts as right when it is not flagged no-burst, its modulation and TSC are right, and its timing is within half a sample (128) of the true peak. A multipath burst counts as right when it is not flagged no-burst and its modulation and TSC are right. The true peak is where the noiseless energy of the burst's channel, summed over antennas, is largest.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - test
     - what
     - result
   * - ``sync_derot``
     - derotator, every phase and modulation with full-scale corners and random samples, gaps, a clear in mid-stream
     - pass, 6,301 samples
   * - ``sync_exact_a4``, ``_a1``
     - 300 random jobs: random L (bank 0) and L = 0 (bank 1), both banks with different layouts and midambles, random ratios, Eb/N0 −2 to 30 dB on every profile, empty, all-zero and saturated windows, same-midamble pairs, random nominal position and half sample
     - pass, bit-exact
   * - ``sync_rate_single_a4``, ``_a1``
     - 1,000 single-path bursts at 3 dB (target 99.5% right) and 4,000 empty windows (target 99.0% flagged no-burst), through the channel estimator
     - MON4 pass, MON1 fail (see below)
   * - ``sync_rate_multi_a4``, ``_a1``
     - 300 bursts each of two_path, urban6, weak_lead and late5, and 300 at the ±8-symbol edges, at 3 dB, through the channel estimator
     - fail, see below
   * - ``sync_corner_a4``, ``_a1``
     - every TSC and modulation, bursts at and near ±8 symbols, a weak leading tap with the main tap 5 symbols later at +8 symbols (all at 10 dB, all right); empty windows, urban6 bursts at 3 dB and 16 co-channel pairs, reported only
     - pass
   * - ``sync_cochannel_a4``, ``_a1``
     - 800 equal-power co-channel pairs with the same midamble, 8 to 16 symbols apart, at 10 dB (target 99.5% ambiguous), and 800 single-path and multipath bursts at 3 dB (target 99.5% not ambiguous), reset values, through the channel estimator
     - MON4 pass, MON1 fail (see below)
   * - ``sync_target_a4``, ``_a1``
     - 3,000 bursts of the detection target at 3 dB with the project's midambles (bank 0) and 3,000 with a set drawn at random within the set property (bank 1), reset values, through the channel estimator (target at most 0.5% ambiguous each)
     - pass
   * - ``sync_cochannel_target_a4``, ``_a1``
     - the 800 pairs of ``sync_cochannel_*`` (testbench's set, bank 0) beside 3,000 bursts of the detection target at 3 dB with the project's midambles (bank 1), reset values, through the channel estimator. At least 98.8% (MON4) and 67.0% (MON1) of the pairs must be flagged ambiguous, the rates that a far floor of T alone gives on these pairs, and at most 0.5% of the target's bursts.
     - pass, pairs MON4 99.6% and MON1 73.8% flagged, target 0.20% and 0.17%
   * - ``sync_late5_a4``, ``_a1``
     - 2,400 bursts on late5 at Es/N0 30 dB, three in four 8PSK and the rest GMSK, with the project's midambles (bank 0) and the testbench's set (bank 1), L = 7, through the channel estimator. Two bursts in three have the 0 dB path from the nominal position to +8 symbols, and the rest have both paths anywhere within ±8 symbols. Besides the bit-exact checks, the LS window that ``mid_start`` gives must reach from one lag before the lead path's noiseless peak to one lag after the main path's, on every burst.
     - fail, the window misses the channel on MON4 914 (8PSK 714, GMSK 200) and MON1 756 (550, 206) bursts, and leaves the lead peak out on 396 and 411. Modulation and TSC are right on every burst.
   * - ``sync_ratio_zero_a4``, ``sync_ratio_full_a1``
     - the corner jobs with ``ambiguity_ratio`` 0 and 255
     - pass
   * - ``sync_reset_a4``, ``_a1``
     - 150 jobs with about 30 clears and hardware resets at random points, the next job offered in the first cycle after each
     - pass
   * - ``sync_cycles_a4``
     - jobs back to back, burst memory ready 25% of cycles, latency 8
     - 2,096 cycles at most
   * - ``sync_reset_a4_4state``
     - 40 jobs with clears and hardware resets, four-state, from a random start state of the unit
     - pass

Every test checks the results bit for bit, and the bound checkers (``pyr_sync_chk``, ``pyr_sync_load_chk``, ``pyr_sync_corr_chk``, ``pyr_sync_decide_chk``, ``pyr_derotator_chk``) run in every test. They cover the handshakes, the request credit and FIFO room, the bank states, the order of the lag stream, the peak, the candidate starts and ``mid_start`` against l* and D, ``starts`` against the descriptor's L at the port, the peak against the best excess window and the floor, the fit range, and the compute time of a job.

Rates at Eb/N0 3 dB
~~~~~~~~~~~~~~~~~~~

The CI runs use fixed seeds, reset values and the run sizes in the table of tests. ``make sync-rates`` runs the same cases with ``SYNC_RATE_COUNT`` bursts per run (20,000 by default) and as many empty windows. Since the final no-burst decision moved to the channel estimator, these runs measure the decisions at the estimator's output, in the block and in the model alike. The CI runs gave, bit-exact against the model:

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - case
     - bursts
     - MON4
     - MON1
     - target
   * - single path, right
     - 1,000
     - 100.0% (95% lower bound 99.7%)
     - 99.0% (98.3%)
     - 99.5%
   * - single path, rejected or found empty
     - 1,000
     - 0
     - 0.1%
     -
   * - empty windows reported as bursts
     - 4,000
     - 0.10%
     - 0.40%
     - at most 1%
   * - two_path, urban6, weak_lead, late5, right (multipath: modulation and TSC)
     - 300 each
     - 100.0%, 98.3%, 99.6%, 100.0%
     - 92.3%, 80.6%, 91.6%, 99.6%
     - 99.5%
   * - single path within 1 symbol of ±8 symbols, late5 from +6 to +8 symbols, right
     - 150 each
     - 100.0%, 100.0%
     - 99.3%, 99.3%
     - 99.5%
   * - equal-power co-channel pairs flagged ambiguous
     - 800
     - 99.6%
     - 73.8%
     - 99.5%
   * - equal-power co-channel pairs found empty
     - 800
     - 0
     - 16.5%
     -
   * - single-path and multipath bursts at 3 dB flagged ambiguous
     - 800
     - 0.12%
     - 0.12%
     - at most 0.5%
   * - detection target flagged ambiguous, project's and random midambles
     - 3,000 each
     - 0.13%, 0.03%
     - 0.07%, 0.13%
     - at most 0.5%

With one antenna 8 of the 10 single-path misses are GMSK bursts beyond half a sample, as the channel estimator's timing study predicts. Of the other two, one is found empty and one GMSK burst is taken for 8PSK with the wrong TSC. ``make sync-rates`` (20,000 single-path bursts, 4,000 per multipath profile, 2,000 per edge case and 20,000 empty windows per build) gives single path right on 100.00 % (MON4) and 99.30 % (MON1), empty windows reported as bursts on 0.24 % and 0.39 %, and modulation and TSC right on 98.78 to 100 % (MON4) and 83.38 to 99.75 % (MON1) of the multipath and edge cases, urban6 the lowest. The known-issues list gives each profile.

The tables that follow up to `No-burst and ambiguity`_ were measured before the final no-burst decision moved to the channel estimator, with the sync unit deciding alone at k = 6 (MON1) and 7 (MON4), and so also before the present LS candidate starts and far floor.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - case
     - bursts
     - MON4
     - MON1
     - target
   * - single path, right
     - 1,000
     - 100.0%
     - 98.5%
     - 99.5%
   * - empty windows flagged no-burst
     - 4,000
     - 100.0%
     - 99.27%
     - 99.0%
   * - two_path, right
     - 300
     - 100.0%
     - 77.6%
     - 99.5%
   * - urban6, right
     - 300
     - 98.3%
     - 69.0%
     - 99.5%
   * - weak_lead, right
     - 300
     - 99.6%
     - 79.3%
     - 99.5%
   * - late5, right
     - 300
     - 100.0%
     - 97.6%
     - 99.5%
   * - single path within 1 symbol of ±8 symbols, right
     - 150
     - 100.0%
     - 98.6%
     - 99.5%
   * - late5 from +6 to +8 symbols, right
     - 150
     - 100.0%
     - 95.3%
     - 99.5%

``make sync-rates`` with 20,000 bursts per run (4,000 per multipath profile and 2,000 per edge case) and 20,000 empty windows gave:

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - case
     - bursts
     - MON4
     - MON1
     - target
   * - single path, right
     - 20,000
     - 100.00%
     - 98.80%
     - 99.5%
   * - empty windows flagged no-burst
     - 20,000
     - 99.76%
     - 99.20%
     - 99.0%
   * - two_path, right
     - 4,000
     - 99.88%
     - 80.50%
     - 99.5%
   * - urban6, right
     - 4,000
     - 98.78%
     - 69.50%
     - 99.5%
   * - weak_lead, right
     - 4,000
     - 99.75%
     - 83.30%
     - 99.5%
   * - late5, right
     - 4,000
     - 100.00%
     - 97.15%
     - 99.5%
   * - single path within 1 symbol of ±8 symbols, right
     - 2,000
     - 100.00%
     - 98.35%
     - 99.5%
   * - late5 from +6 to +8 symbols, right
     - 2,000
     - 100.00%
     - 97.50%
     - 99.5%

Bit-exact model runs with larger samples (timing uniform within ±8 symbols, carrier offset within ±1 kHz, reset values):

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16

   * - case
     - bursts
     - MON4
     - MON1
   * - single path, right
     - 6,000
     - 100.00%
     - 98.90% (GMSK 97.82%, 8PSK 100.00%)
   * - single path, modulation and TSC right
     - 6,000
     - 100.00%
     - 99.95%
   * - single path, timing within half a sample
     - 6,000
     - 100.00%
     - 99.40%
   * - single path, flagged no-burst
     - 6,000
     - 0.00%
     - 0.50%
   * - empty windows reported as bursts
     - 20,000 (MON1), 6,000 (MON4)
     - 0.38%
     - 0.83% (95% interval 0.72% to 0.97%)
   * - two_path, modulation and TSC right, not no-burst
     - 2,000
     - 99.90%
     - 81.95%
   * - urban6, modulation and TSC right, not no-burst
     - 2,000
     - 98.90%
     - 67.05%
   * - weak_lead, modulation and TSC right, not no-burst
     - 2,000
     - 99.90%
     - 82.45%
   * - late5, modulation and TSC right, not no-burst
     - 2,000
     - 100.00%
     - 97.25%

Multipath timing within half a sample of the noiseless strongest lag (model, 2,000 bursts each, no target): MON4 two_path 99.70%, urban6 89.65%, weak_lead 99.50%, late5 99.95%; MON1 92.15%, 74.45%, 91.65% and 98.65%.

The detection target is met with four antennas on single path, at the edges and on two_path, weak_lead and late5. It is missed with four antennas on urban6 (modulation or TSC wrong, or no-burst, on 1.1% of bursts), and with one antenna on every case, for the reasons under `Limits of the rules`_.

No-burst and ambiguity
~~~~~~~~~~~~~~~~~~~~~~

The flag is specified for an equal-power burst at a delay of 8 symbols or more: at least 99.5% of such pairs at Eb/N0 10 dB must be flagged, and at most 0.5% of the bursts of the detection target. ``sync_cochannel_*`` measures the pairs with 800 pairs beside 800 single-path and multipath bursts at 3 dB. ``sync_target_*`` measures the target with 3,000 bursts of the project's own midambles and 3,000 of a set drawn at random within the property under `Ambiguity rule`_. ``sync_cochannel_target_*`` holds the pairs of ``sync_cochannel_*`` and the target on the project's midambles in one run, to the limits in the table of tests. The pairs of these tests are drawn on the testbench's set, with the delay uniform from 8 to 16 symbols (continuous) and both bursts within ±8 symbols, and every figure of this section holds for L = 7 (NUM_TAPS 0). All figures are after the channel estimator's presence decision. The model columns give the bit-exact model's decisions on cases drawn as the tests' generator draws them (``make sync-ambiguity-study SYNC_AMBIGUITY_ARGS=--unit-cases``). The unit columns give the RTL's figures in ``sync_cochannel_*`` and ``sync_target_*``.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - case
     - MON4 model
     - MON4 unit
     - MON1 model
     - MON1 unit
     - target
   * - equal-power pairs 8 to 16 symbols apart, 10 dB, flagged (800)
     - 99.6%
     - 99.6%
     - 74.3%
     - 73.8%
     - at least 99.5%
   * - single-path and multipath bursts at 3 dB, flagged (800)
     - 0.12%
     - 0.12%
     - 0.0%
     - 0.12%
     - at most 0.5%
   * - detection target, project's midambles, flagged (3,000)
     - 0.13%
     - 0.13%
     - 0.13%
     - 0.07%
     - at most 0.5%
   * - detection target, random set, flagged (3,000)
     - 0.03%
     - 0.03%
     - 0.17%
     - 0.13%
     - at most 0.5%

``sync_cochannel_target_*`` draws the same pairs as ``sync_cochannel_*`` and flags the same 797 (MON4) and 591 (MON1) of them. Its target figures are in the table of tests.

The next table gives the percentage of pairs flagged ambiguous against the relative power and the delay of a co-channel burst with the same midamble, modulation and TSC (bit-exact model, reset values, the testbench's midambles, ``make sync-ambiguity-study SYNC_AMBIGUITY_ARGS="--pairs 250"``). Both bursts are single-path with their own random phase and direction and lie within ±8 symbols. The first burst is at Eb/N0 10 dB and the second at the relative power given, 250 pairs per cell.

.. list-table::
   :header-rows: 1

   * - delay (symbols)
     - MON4 0 dB
     - MON4 −3 dB
     - MON4 −6 dB
     - MON4 −10 dB
     - MON1 0 dB
     - MON1 −3 dB
     - MON1 −6 dB
     - MON1 −10 dB
   * - 3
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
   * - 5
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
     - 0.0%
   * - 7
     - 98.0%
     - 46.8%
     - 1.2%
     - 0.4%
     - 73.6%
     - 25.6%
     - 1.2%
     - 0.0%
   * - 8
     - 99.6%
     - 85.2%
     - 2.8%
     - 0.0%
     - 75.2%
     - 32.8%
     - 2.8%
     - 0.0%
   * - 10
     - 98.8%
     - 76.8%
     - 3.2%
     - 0.8%
     - 72.0%
     - 35.2%
     - 2.8%
     - 0.0%
   * - 12
     - 99.2%
     - 86.4%
     - 6.0%
     - 1.2%
     - 71.6%
     - 33.2%
     - 2.8%
     - 0.0%
   * - 14
     - 98.8%
     - 76.0%
     - 5.2%
     - 0.4%
     - 69.2%
     - 33.2%
     - 6.0%
     - 0.0%
   * - 16
     - 99.6%
     - 78.8%
     - 5.6%
     - 1.2%
     - 79.2%
     - 38.4%
     - 8.0%
     - 0.4%

With one antenna 16.1% of the pairs in the model and 16.5% in ``sync_cochannel_a1`` (132 of 800) are also found empty by the channel estimator, because each burst sees the other at 0 dB and a pair that is not flagged meets the stricter region test.

Ambiguity rule
^^^^^^^^^^^^^^

On a single path the lag energy d lags from the peak holds the burst's own midamble sidelobe and the data under the shifted reference. At a shift of k = d/2 symbols the reference meets the midamble over 26 − k symbols, which give R(k), and the data over the other k, whose sum has a variance of about k at unit symbol power. Both are shaped by the pulse, an odd d falling between two symbol shifts. Both also reach every antenna through the same channel, so their share of E* does not fall with the number of antennas. The far floor follows this response. Its sidelobe term is about ``(ρ + Z/2)² / 683`` of E*, close to the ``(R + √k / 2)² / 676`` of a path whose data add half a standard deviation to the sidelobe. The constant 3/64 of E* on top holds the noise cross terms and the sidelobes of the other paths of a multipath channel, which sit at other distances from the peak. Where the set has no sidelobe the floor is 0.05 to 0.06 of E* above T, against 3/16 for a flat floor, so the second burst of a pair is flagged unless it lands on one of the set's large sidelobes.

The limit relies on one property of the loaded set. For each sequence, a noise-free burst that carries the midamble alone, through the pulse and the channelizer's default prototype (modelled by the testbench's 140 kHz receive filter), at every timing offset over one sample, must put at most 0.20 of E* on any lag 7 symbols or more from the peak. The project's own set reaches 0.188 (TSC 0, from its sidelobe of 10 at 16 symbols), and the testbench's set 0.103. ``sync_signal.far_response`` computes the figure, and the testbench draws its random set within it. The limit is a measured result for sets within the property and is not derived from it. Because the floor follows each set's own sidelobes, two sets of uniformly random sequences beyond the property (0.258 and 0.273) stayed within the limit as well (at most 0.27% of their target bursts flagged), but sets outside the property have not been qualified.

We compared rules on the bit-exact model through the presence decision (``make sync-ambiguity-study``). Scenes: the detection target (single path, delay uniform within ±8 symbols, offset within ±1 kHz, random TSC, both modulations, Eb/N0 3 dB, 4,000 bursts per set and build), single path at 10 and 30 dB (1,000 each), two_path, urban6, weak_lead and late5 at 3 dB (400 each), and equal-power same-midamble pairs 8 to 16 symbols apart at 10 dB (1,600). Sets: the project's, the testbench's, two random sets drawn within the property (far response 0.157 and 0.189) and four sets of eight uniformly random sequences (0.16 to 0.27). Candidates:

- the old rule (floor T, ``256 A ≥ ratio · M*``) and the same at 1/512,
- a far floor of 1.4 to 2.9 μ (G 50 to 100) instead of T,
- the largest far sum over 3 to 8 consecutive lags against M*,
- the strongest far lag against E*,
- the largest far window against the same window around the peak, on excess and on plain energy,
- the far floor raised by a flat κ·E* (κ = 0 to 1/2), summed or windowed, against M* or E*,
- the far floor that follows the sidelobes, ``(ρ + z√k)²`` at 2/3, 1 and 4/3 of E*/676 with z = 1/2 to 1, plus 0 to 3/32 of E*,
- with the chosen floor, the strongest far excess against M*/1024 and the largest excess of two adjacent far lags against M*/512 and M*/1024, alone or beside the sum.

A flat κ·E* was the only family of the first six that met the limit on every set, and the project's set needed κ = 3/16, which cost co-channel flags against the floor T alone. The floors that follow the sidelobes met the limit on every set in all their variants, and they trade co-channel flags against multipath flags through z and the constant term. Of the variants that flagged at least as many pairs as the floor T alone in the project set's larger run with four antennas and kept every target figure under 0.3%, gain 1, z = 1/2 and 3/64 of E* flagged the most pairs with one antenna. With one antenna the strongest far excess against M*/1024 flags more pairs (78.1% against 72.4% on the project's set) but 0.47% of the target and up to 1.5% of a multipath profile. Two adjacent lags against M*/512 flag fewer multipath bursts (0.75% against 1.25% on the project's set with four antennas) and fewer pairs (97.9% against 98.1%). Against M*/1024 they flag more pairs and up to 0.80% of the target. The sum was therefore kept.

Flagged ambiguous on 4,000 target bursts per set (``make sync-ambiguity-study``), in per cent, each cell giving the floor T alone (``256 A ≥ ratio · M*``), the flat floor T + 3E*/16 and the present far floor in that order (multipath the worst of the four profiles, co-channel after the presence decision):

.. list-table::
   :header-rows: 1

   * - set, build
     - target
     - target GMSK
     - 10 dB, 30 dB
     - multipath
     - co-channel
   * - project, MON4
     - 1.32, 0.30, 0.25
     - 1.58, 0.44, 0.34
     - 1.60 and 1.10, 0.20 and 0.30, 0.10 and 0.30
     - 2.00, 0.50, 1.25
     - 98.4, 96.8, 98.1
   * - project, MON1
     - 0.62, 0.35, 0.27
     - 0.91, 0.61, 0.56
     - 0.10 and 0.10, 0 and 0, 0 and 0
     - 0.75, 0.50, 1.00
     - 68.7, 58.3, 72.4
   * - testbench set, MON4
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, 0
     - 0.50, 0, 0.50
     - 98.4, 97.6, 99.2
   * - testbench set, MON1
     - 0, 0, 0
     - 0, 0, 0
     - 0, 0, up to 0.10
     - 0, 0, 0.25
     - 67.9, 55.7, 75.1
   * - two random sets within the property, MON4
     - 0.20 to 0.73, 0 to 0.10, 0.03 to 0.15
     - 0.25 to 0.99, 0 to 0.20, 0.05 to 0.30
     - up to 0.90, 0, up to 0.10
     - up to 1.25, up to 0.25, 0.50
     - 96.9 to 98.4, 96.0 to 97.2, 98.0 to 98.9
   * - two random sets within the property, MON1
     - 0.12 to 0.30, 0.05 to 0.15, 0.05 to 0.18
     - 0.20 to 0.61, 0.10 to 0.30, 0.10 to 0.35
     - up to 0.30, 0, up to 0.10
     - up to 1.25, up to 0.75, up to 1.50
     - 65.2 to 67.4, 54.6 to 57.9, 70.6 to 73.1
   * - four uniformly random sets, MON4
     - 0.22 to 1.62, 0 to 0.05, 0.05 to 0.15
     - 0.34 to 1.33, 0 to 0.10, 0.10 to 0.20
     - up to 1.70, up to 0.10, up to 0.30
     - up to 2.75, up to 0.25, up to 2.00
     - 96.5 to 98.2, 95.2 to 97.0, 97.6 to 99.2
   * - four uniformly random sets, MON1
     - 0.10 to 0.43, 0.05 to 0.18, 0.10 to 0.27
     - 0.20 to 0.86, 0.10 to 0.35, 0.20 to 0.56
     - up to 0.30, up to 0.10, up to 0.10
     - up to 1.25, up to 0.75, up to 0.75
     - 65.2 to 68.0, 55.6 to 58.0, 70.5 to 73.9

A larger run of the project's set (20,000 target bursts per build, 2,000 per multipath profile, 8,000 pairs, ``SYNC_AMBIGUITY_COUNT=20000 SYNC_AMBIGUITY_ARGS="--project-only --seed 9"``) gave:

.. list-table::
   :header-rows: 1

   * - build, far floor
     - target
     - 95% upper bound
     - GMSK
     - 10 dB, 30 dB
     - multipath
     - co-channel
   * - MON4, floor T
     - 1.23%
     -
     - 1.53%
     - 1.40%, 1.26%
     - 2.40%
     - 97.7%
   * - MON4, T + 3E*/16
     - 0.30%
     - 0.37%
     - 0.45%
     - 0.20%, 0.30%
     - 0.65%
     - 96.2%
   * - MON4
     - 0.15%
     - 0.21%
     - 0.25%
     - 0.12%, 0.08%
     - 1.10%
     - 97.9%
   * - MON1, floor T
     - 0.57%
     -
     - 0.97%
     - 0.26%, 0.36%
     - 0.95%
     - 67.9%
   * - MON1, T + 3E*/16
     - 0.29%
     - 0.36%
     - 0.51%
     - 0.08%, 0.12%
     - 0.45%
     - 57.1%
   * - MON1
     - 0.22%
     - 0.29%
     - 0.43%
     - 0.04%, 0.08%
     - 0.50%
     - 72.7%

Limits of the ambiguity rule:

- The limit applies to the target's bursts of both modulations together. GMSK alone is flagged on 0.25% (MON4) and 0.43% (MON1) of the project set's bursts in the larger run, and on up to 0.56% (MON1) in the runs of 4,000.
- The pairs stay below the target of 99.5%. The unit case's 99.6% on the testbench's set is one pair above the test's limit and does not show the target met, because 800 pairs cannot tell 99.5% from 99.2%. With four antennas the project's set is flagged about as often as with the floor T alone (97.9% against 97.7% in the larger run, 98.1% against 98.4% in the run of 4,000), because all eight of its sequences have a sidelobe of 10 at 16 symbols, where the floor rises to about 0.26 of E*. With one antenna 25 to 30% of the pairs are not flagged, because the cross term of the two bursts hides the weaker peak.
- M* is a window sum over 2L lags while A does not depend on L, so a bank with a shorter window flags more bursts at the same ratio. Only L = 7 was measured.
- A multipath profile is flagged on up to 1.1% of its bursts with the project's set (MON4, larger run), and on up to 2.0% with one of the uniformly random sets, against 0.65% and 0.25% with the flat floor. The sidelobes of a weaker path sit at distances from the peak where the floor follows the stronger path's sidelobes.

Not tested here
~~~~~~~~~~~~~~~

- Rayleigh fading and interferers other than the same-midamble co-channel case.
- A same-midamble burst closer than 7 symbols, and its effect on the record's training-symbol errors and EVM (a top-level case).
- Regions that wrap or leave the window (non-default window settings).
- Table banks rewritten under traffic, which the register block refuses while a job holds the bank.
- The timing-loop gating, which lies in the core (a top-level case).
- The unit in the top level and under the second simulator.
