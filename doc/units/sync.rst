Sync and detection
==================

The sync unit finds the midamble of every captured burst. For each job it reads the search region from burst memory, derotates it by π/2 and by 3π/8 per symbol, and correlates it with the eight midambles of the job's table bank. From the correlation energies it decides the modulation, the TSC, the placement of the channel estimate, the burst timing, and whether the window holds a burst at all. The job then goes to the channel estimator with a ``sync_result_t``.

The correlator is the decimated sliding correlator with a sign-only reference of FPGA Implementation of RLS Adaptive Array with Real-time Synchronization Process, section 4.2.1. Each lag takes every second sample (one per symbol at two samples per symbol) against a ±1 reference, so it needs adders only. We use all 26 midamble symbols as the reference.

The unit also contains ``pyr_derotator``, which the channel estimator and the loader use to remove the detected rotation from burst samples.

Design
------

The unit is built from four blocks.

- The loader (``pyr_sync_load``) accepts a job, reads its 96-sample region from burst memory and writes it, derotated both ways, into the free bank of a two-bank region buffer. It computes the region energy on the way.
- The correlator (``pyr_sync_corr``) reads a full bank in 16 passes, one per rotation and TSC. It produces one lag energy per cycle.
- The decision block (``pyr_sync_decide``) forms the window sums as the energies stream past and keeps the energies of the best pass. After the last pass it scans them once for the peak, its neighbours and the best competing window, runs the parabolic fit through ``pyr_div_seq`` and makes the no-burst and ambiguity decisions.
- The top (``pyr_sync``) holds the job control, the output register and the release and timing pulses.

Loading the next job overlaps the search of the current one. A bank is freed when the result of its job enters the output register.

.. code-block:: text

   job --> loader --bmem reads--> 2 derotators --> region buffer (2 banks x 96 words)
                                      |                    |
                               region energy        correlator (16 passes x 96 reads)
                                                           |
                                                  lag energies, 1 per cycle
                                                           |
                                      decide: window sums, best pass, scan, fit, ratios
                                                           |
                                      output register --> channel estimator
                                              +--> release (no burst), timing (good burst)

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
   * - ``sync_sched_release_valid``, ``_region``
     - out
     - ``region_t``
     - one-cycle release of a no-burst job's region
   * - ``sync_resamp_timing_valid``, ``sync_resamp_timing``
     - out
     - ``timing_estimate_t``
     - one-cycle timing estimate of a good burst

The parameter ``NumAnt`` (1 or 4) sizes the unit. Antennas a build does not have are ignored in the responses.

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
   * - window energy W(s)
     - 38 bits
     - sum of E over a window of lags
   * - region energy E_R
     - 32 bits
     - sum over antennas and the 96 region samples of ``y_i² + y_q²``
   * - timing
     - signed, 1/256 sample
     - see `Timing`_

The rotation phase of region sample n is ``p = (−(R0 + n) · step) mod 32``, with step 4 for GMSK (π/4 per sample) and 3 for 8PSK (3π/16 per sample). Rotation 0 is GMSK and rotation 1 is 8PSK.

Decisions
---------

The window length is ``D = 2L`` lags, with L the NUM_TAPS of the job's bank and 0 taken as 7. With L = 7 the window covers 7 symbols and there are 33 starts. In general the starts are s = 0 to 46 − D, so every start has a full window inside the 46 lags.

- **Window.** ``W(r, t, s) = Σ E(r, t, l)`` for l from s to s + D − 1. The best window (r*, t*, s*) is the first maximum in the order rotation, then TSC, then start. Rotation r* gives the modulation and t* the TSC.
- **Peak.** l* is the first lag of maximum energy E(r*, t*, l) in the best window.
- **Fit.** For 0 < l* < 45, ``a = max(E(l*) − E(l* − 1), 0)`` and ``b = max(E(l*) − E(l* + 1), 0)``. If a + b > 0 the fit is ``q = floor((256 |a − b| + (a + b)) / (2 (a + b)))``, which is 128 (a − b) / (a + b) in magnitude, rounded half up, and ``frac = q`` when a ≥ b, else ``−q``. Otherwise, and at l* = 0 or 45, ``frac = 0``. The divider is ``pyr_div_seq`` with 44-bit operands.
- **No burst.** The job has no burst when ``64 W* ≤ noburst_ratio · E_R``, with W* the best window energy. At the reset value 32 this is W* ≤ E_R / 2.
- **Ambiguous.** ``W_other`` is the largest W(r*, t*, s) over the starts with ``|s − s*| ≥ D``, or 0 if there is none. The job is ambiguous when it is not no-burst and ``256 W_other ≥ ambiguity_ratio · W*``.

We compare the best window energy and not the strongest single lag with the region energy, because a multipath burst spreads its energy over several lags. In a model run of 1,000 urban6 bursts at Eb/N0 3 dB and 1,000 empty windows with four antennas, the lowest 0.5% of bursts and the highest 0.5% of empty windows overlapped with the single-lag statistic, while the window statistic kept them apart.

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
     - ``(P0 + s* − 18 + 2 (L − 1)) mod 512``, the window sample of training symbol L − 1 for the first LS tap, phase 0. Phase 1 is the next sample.
   * - ``timing``
     - as above
   * - ``peak_energy``
     - W*
   * - ``region_energy``
     - E_R

When the result enters the output register, a no-burst job pulses ``sync_sched_release_valid`` with its region. A job that is neither no-burst nor ambiguous pulses ``sync_resamp_timing_valid`` with its carrier, frame, slot and timing. Both pulses come in the first cycle that the job is valid at the output. The unit does not know the SNR, so the channel estimator's low-quality decision cannot gate the timing estimate here.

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
   * - pipeline, scan of 46 lags, fit and division
     - about 110
     - about 110
   * - job accepted to result, unit idle, burst memory ready 90% (measured)
     - 2,039
     - 1,760
   * - between results, jobs back to back (measured)
     - 1,645
     - 1,645
   * - longest job seen in any test, accepted to result
     - 2,088
     - 1,875

The budget is 4,000 cycles per burst. Because the load overlaps the search, back-to-back jobs take one result per 1,645 cycles whatever the burst memory does, as long as the load of 96 words finishes within a search. The longest case we measured (burst memory ready 25% of cycles and a latency of 8 cycles) took 2,088 cycles from acceptance. Burst memory requests stop when the responses in flight could fill the 8-word response FIFO, so any read latency is tolerated.

Resets
------

``rst_n`` and ``regs_dp_clear`` both return every control flop to its reset state: both banks free, no job in the loader, the correlator and the decision block idle, the output register empty and no pulse. Jobs in the unit are lost. While ``rst_n`` is low, ``sched_sync_job_ready``, ``sync_bmem_rd_valid``, ``sync_est_job_valid`` and both pulses are low. ``sched_sync_job_ready`` rises in the second cycle after either reset, so a job offered in the first cycle is accepted one cycle later. The ready is also low in a cycle with ``regs_dp_clear`` high.

We assume that the burst memory drops its responses in flight on ``regs_dp_clear``, as every datapath unit clears its control state. A response that arrives with no request outstanding is dropped, and words left in the response FIFO are drained before the next job is accepted.

Verification
------------

The testbench (``tb_sync``) drives jobs with random gaps, models the burst memory with a random ready and a fixed latency, and stalls the output at random. Every output is compared with an independent bit-accurate Python model written from this document (``sync_model.py``), field by field, together with the release and timing pulses. The testbench counts the cycles from acceptance to result for every job and fails any over 4,000. The bursts come from our own generator (``sync_signal.py``): the linearized GMSK pulse (main Laurent pulse, BT 0.3), both rotations, random data, 8PSK data points, multipath, and complex white noise at 8 samples per symbol through a windowed-sinc receive filter with its cutoff at 0.52 symbol rates (140 kHz, as the channelizer's default prototype), decimated to 2 samples per symbol and scaled to 12 dB below full scale. Eb/N0 is per antenna. The paths of a profile have fixed powers and arrival angles on a half-wavelength array, and each burst draws its own tap phases and direction. The midambles are our own, drawn at random and kept where every aperiodic autocorrelation sidelobe up to 14 symbols of shift is at most 4 and every cross-correlation between two sequences is at most 9.

A burst counts as right when it is not flagged no-burst, its modulation and TSC are right, and its timing is within half a sample (128) of the true peak. The true peak is where the noiseless energy of the burst's channel, summed over antennas, is largest.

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
     - 300 random jobs: random L (bank 0) and L = 0 (bank 1), both banks with different layouts and midambles, random ratios, Eb/N0 −2 to 30 dB on every profile, empty, all-zero and saturated windows, random nominal position and half sample
     - pass, bit-exact
   * - ``sync_rate_single_a4``, ``_a1``
     - 1,000 single-path bursts at 3 dB
     - MON4 pass (99.9%), MON1 fail (98.1%)
   * - ``sync_rate_multi_a4``, ``_a1``
     - 300 bursts each of two_path, urban6, weak_lead, late5 and edges at 3 dB
     - fail, see rates below
   * - ``sync_corner_a4``, ``_a1``
     - every TSC and modulation, bursts at and near ±8 symbols, a weak leading tap with the main tap 5 symbols later at +8 symbols (all at 10 dB, all right); empty windows and urban6 bursts at 3 dB for the no-burst rates; the co-channel case at the default ratio, reported
     - pass
   * - ``sync_cochannel_a4``, ``_a1``
     - 64 equal-power co-channel pairs with the same midamble, 8 to 12 symbols apart, and 64 clean bursts, at 10 dB and ambiguity ratio 128
     - fail, see below
   * - ``sync_reset_a4``, ``_a1``
     - 150 jobs with about 30 clears and hardware resets at random points, the next job offered in the first cycle after each
     - pass
   * - ``sync_cycles_a4``
     - jobs back to back, burst memory ready 25% of cycles, latency 8
     - pass, 2,088 cycles at most

Every test checks the results bit for bit, and the bound checkers (``pyr_sync_chk``, ``pyr_sync_load_chk``, ``pyr_sync_corr_chk``, ``pyr_sync_decide_chk``, ``pyr_derotator_chk``) run in every test. They cover the handshakes, the request credit and FIFO room, the bank states, the order of the lag stream, the peak inside the window, the fit range, and the compute time of a job.

Rates at Eb/N0 3 dB
~~~~~~~~~~~~~~~~~~~

``make sync-rates`` runs the rate tests with ``SYNC_RATE_COUNT`` bursts per run (20,000 by default). The figures below are from 5,000 bursts per run (1,000 per multipath profile), with the register defaults.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - profile
     - bursts
     - MON4 right
     - MON1 right
     - target
   * - single path
     - 5,000
     - 99.96%
     - 98.6%
     - 99.5%
   * - two_path (0 and −3 dB, 2.6 symbols apart)
     - 1,000
     - 98.2%
     - 88.5%
     - 99.5%
   * - urban6 (six taps over 5 symbols)
     - 1,000
     - 89.7%
     - 70.7%
     - 99.5%
   * - weak_lead (−10 dB lead, main tap 1.2 symbols later)
     - 1,000
     - 98.6%
     - 88.6%
     - 99.5%
   * - late5 (−10 dB lead, main tap 5 symbols later)
     - 1,000
     - 100.0%
     - 97.8%
     - 99.5%
   * - edges (single path within 1 symbol of ±8 symbols, late5 from +6 to +8 symbols)
     - 1,000
     - 99.8%
     - 96.0%
     - 99.5%

The target of 99.5% is met with four antennas on the single path, the late burst and the edges. It is missed with one antenna on every profile, and with four antennas on two_path, weak_lead and urban6. With one antenna the misses are wrong TSCs, fits just over half a sample and, on multipath, the strongest lag moving to another tap. The urban6 misses come mostly from its broad peak, where the noise moves the strongest lag along a plateau of taps 0.8 symbols apart.

No-burst and ambiguity
~~~~~~~~~~~~~~~~~~~~~~

With the reset values (no-burst ratio 32, ambiguity ratio 192):

- Empty windows at the noise level of a 3 dB burst are flagged no-burst in every one of 200 cases with four antennas (false-alarm rate 0 of 200) and in 62.5% with one antenna (false alarms 37.5%).
- Bursts at 3 dB are missed (flagged no-burst) in none of 5,000 single-path bursts with four antennas and in 0.26% with one. On urban6 the miss rate is 1.7% with four antennas and 3.7% with one (1,000 bursts each).
- An equal-power co-channel burst with the same midamble, 8 to 12 symbols away, is flagged ambiguous in 94% of cases with four antennas and 44% with one. At ambiguity ratio 128 the figures are 94% and 88%, and then 3 of 64 clean one-antenna bursts at 10 dB are flagged too. The two bursts' cross terms move each window energy by up to about 40% per antenna, and the interferer doubles the region energy, so some pairs are flagged no-burst instead.

Not tested here
~~~~~~~~~~~~~~~

- Bursts with a frequency offset, Rayleigh fading, and interferers other than the same-midamble co-channel case.
- Regions that wrap or leave the window (non-default window settings).
- Table banks rewritten under traffic, which the register block refuses while a job holds the bank.
- The unit in the top level and under the second simulator.
