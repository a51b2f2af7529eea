Reference model
===============

The reference model is a double-precision Python/NumPy transaction model of the whole receiver, in the package ``pyrmodel`` under ``dv/model``. It was written from the requirements, the architecture, the design review, the interface document and the unit documents, without reading the RTL. Tests import it with ``PYTHONPATH=dv/model`` and call it from their generators at test time, or run its command line. It needs Python 3 and NumPy only.

Every stage is a function or a small class that takes a transaction and returns one, so a unit test can call one stage alone and the top level can chain them all. Arithmetic is double precision except where a unit document fixes an integer format and the model follows it. The channelizer, AGC, NCO and resampler have an integer mode of their own, and the sync unit and the channel estimator have one that runs the bit-exact models of their unit testbenches (below).

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - module
     - contents
     - main entry points
   * - ``params``
     - rates, sizes, register reset values, ``GlobalConfig``, ``CarrierConfig``, ``ReceiverConfig``
     - ``hz_to_nco``, ``bin_frequency``
   * - ``tables``
     - training sequence search, layout, Gray labels, pseudo-inverses, register images of a table bank
     - ``Tables``, ``search_midambles``
   * - ``pulse``
     - main Laurent pulse of GMSK (BT 0.3, memory 4), unit energy, centred on its peak
     - ``c0(t)``
   * - ``stimulus``
     - bursts, profiles, array, emitters, burst-level windows, wideband antenna streams
     - ``make_burst``, ``make_case``, ``wideband_streams``
   * - ``channelizer``
     - prototype design and report, filter bank in double precision and in the unit's integer arithmetic, AGC
     - ``FilterBank``, ``integer_bank``, ``integer_agc``, ``next_gain``
   * - ``carrier``
     - 32-bit NCO in double precision and in the unit's integers, the second-order frequency loop
     - ``Nco``, ``FrequencyLoop``, ``rotator``
   * - ``timing``
     - cubic Lagrange Farrow at 65/48 in double precision and in the unit's integers, the timing loop
     - ``interpolate``, ``interpolate_integer``, ``TimingLoop``
   * - ``framing``
     - quarter-symbol frame model, windows, strobes, dispatch order, region drops
     - ``slot_timing``, ``dispatch_order``, ``region_drops``
   * - ``sync``
     - derotation, correlator, window metric, timing, no-burst and ambiguity
     - ``synchronize``
   * - ``chanest``
     - LS estimate, residual covariance, SNR, C/I, frequency error
     - ``estimate``
   * - ``fixed``
     - sync and channel estimator in the units' integers, from ``dv/unit/sync/sync_model.py`` and ``dv/unit/chanest/chanest_model.py``
     - ``synchronize``, ``estimate``, ``noise_db``
   * - ``combiner``
     - MON1 selector, MON4 inverse QR-RLS combiner
     - ``select``, ``combine``, ``InverseQrRls``
   * - ``prefilter``
     - MMSE-DFE feedforward filter and shortened channel per half
     - ``design``, ``filter_right``, ``filter_left``
   * - ``equalizer``
     - DDFSE with per-survivor feedback and hypothesis metrics
     - ``ddfse``
   * - ``demap``
     - soft values, training-symbol errors, ``Record`` with its byte image
     - ``soft_values``, ``Record.to_bytes``, ``Record.from_bytes``
   * - ``receiver``
     - back end, one window and its ``JobDesc`` in, one record out
     - ``process``
   * - ``toplevel``
     - antenna streams in, records out, loops closed per carrier
     - ``run``
   * - ``measure``
     - BER, detection and timing rate, combiner SINR against Wiener, 8PSK theory
     - ``ber_point``, ``detection_figure``, ``combiner_figure``
   * - ``hexio``, ``__main__``
     - files for the testbenches and the command line
     - ``python3 -m pyrmodel``

Conventions
-----------

- Symbols have unit energy. GMSK symbols are ±1 (bit v gives 1 − 2v), 8PSK point p is exp(j2πp/8) and carries the bits of ``LABEL[p]``, first-sent bit first. Training symbols are ±1 for both modulations. A burst is rotated by π/2 (GMSK) or 3π/8 (8PSK) per symbol and shaped by the Laurent pulse.
- Windows are sampled at two samples per symbol. Window sample ``nominal`` (2·``WINDOW[4:0]``) is the nominal burst start, half a sample later when ``half_sample`` is set.
- Derotation multiplies window sample k by exp(−jθk/2), so sync, the estimator and the loader all use window sample 0 as phase reference.
- Burst symbol n of T/2 phase p is window sample ``mid_start + p + 2(n − t0 − L + 1)``, where ``mid_start`` is that of the LS window the channel estimator chose and t\ :sub:`0` the first training symbol. Streams are numbered 2·antenna + phase.
- The symbol-spaced burst buffer starts at burst symbol −16 (``ZPAD``) and has 180 entries. Samples outside the window are taken as zero.
- Eb/N0 is per antenna. Noise of PSD N0 is white at 2 samples per symbol and then passes a 41-tap lowpass cut off at 130 kHz with unit passband gain (``noise="bank"``), so one T/2 phase sees the noise the front end leaves. The combiner's two-wave case uses white noise (``noise="white"``) and states the SNR per sample.

Stimulus
--------

Training sequences come from a seeded search (``MIDAMBLE_SEED``). The central 16 symbols must have zero periodic autocorrelation at shifts 1 to 4. Each of the 24 classes that qualify (cyclic shift, negation, reversal) offers its cyclic shifts with a 7-tap LS noise gain below 0.39, and 200 seeded greedy restarts pick one member of each of eight classes so that the worst pair leaves the least correlation energy in a 7-symbol window, also under the ±π/8 residual rotation that a wrong modulation hypothesis leaves. The 26-symbol midamble is the central part with a cyclic prefix and suffix of 5. The search takes about a second and is cached per process. ``python3 -m pyrmodel tables`` prints the sequences.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - table
     - content
   * - layout
     - 3, 58, 61, 87, 58, 148 (``LAYOUT[0..5]``): tails of 3 symbols at point 0
   * - labels
     - Gray, ``LABEL[p] = p xor (p >> 1)``
   * - pseudo-inverse
     - (AᵀA)⁻¹Aᵀ for the bank's L, rounded to Q1.15, A built from training symbols L − 1 to 25

The profiles are static (fixed tap phases) or Rayleigh block fading per burst. Each path is a plane wave on a λ/2 uniform linear array at the signal's angle plus the path's offset, so the antennas are phase coherent.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - profile
     - delays (symbols)
     - powers (dB), angle offsets (degrees)
   * - ``single``
     - 0
     - 0
   * - ``two_path``
     - 0, 2.6
     - 0, −3; 0, 8
   * - ``urban6``
     - 0, 0.8, 1.7, 2.6, 3.8, 5.0
     - −3, 0, −2, −6, −8, −10; 0, 4, −6, 9, −12, 15
   * - ``weak_lead``
     - 0, 1.2, 2.9
     - −10, 0, −4; 0, −3, 5

``make_case`` gives one window with the desired burst, its timing offset, frequency offset, interferers (C/I, angle, TSC or the same TSC, timing, modulation) and noise, and records the true timing as the peak of the composite response energy summed over antennas. ``wideband_streams`` places every planned burst of every carrier at quarter symbol ``5000 f + 625 s + frame_offset`` of its carrier, shifts it to its bin centre plus its own offset, sums the carriers per antenna and adds noise over the whole band. ``to_input_words`` rounds and saturates to 16-bit I/Q.

Receiver chain
--------------

**Channelizer.** ``FilterBank`` computes frame m (complete with sample 32m + 31) as Σ\ :sub:`p` exp(j2πbp/64) u\ :sub:`p` with u\ :sub:`p` = Σ\ :sub:`q` h[p + 64q] x[32m + 31 − p − 64q] and the circular shift on odd frames, so bin b is the input shifted down by b·200 kHz. ``integer_bank`` and ``integer_agc`` follow the channelizer document bit for bit: branch sums rounded by 15 bits to 18 bits, the radix-2\ :sup:`2` levels with twiddles rounded by 14 bits, and the gain split into a shift and a 2\ :sup:`r/12` mantissa. We checked both against the channelizer testbench's own model on random inputs, the reference prototype and a saturating random prototype, and they agree on every word. The reference prototype is a 768-tap Kaiser-windowed sinc (cutoff 140 kHz, β 11) scaled to codes summing to about 2\ :sup:`22`, with 0.006 dB ripple to 90 kHz, 107.2 dB image rejection (200 to 300 kHz) and 115.0 dB alias rejection (300 kHz and above) before rounding.

**AGC.** Gain code g multiplies by 2\ :sup:`g/12` from a code-0 scale that maps 16-bit full scale to 12-bit full scale. The next frame's gain for a slot moves toward ``AGC.target`` by at most ``AGC.step`` codes, and a slot with a clipped word steps down by ``AGC.step``. Window power and clipped words are taken over the measured samples, ``guard_open`` to ``guard_close - 1``, and the record's power is that less g/2 dB.

**NCO and frequency loop.** Bank samples are derotated by the 32-bit phase before each step. A good burst's estimate e (NCO word units) updates ``rate += round(e / 2^ki)`` and ``offset += round(e / 2^kp) + rate``, with round(x) = floor(x + 1/2), a shift of 0 turning its term off and both sums wrapping at 32 bits. The word in force is ``ACT_NCO + offset``. The first ``loop_acq_count`` estimates use ``loop_acq_kp_shift`` with the rate held, as the carrier recovery document's acquisition gear and its restart and retune rules state. In integer mode the derotation uses the carrier recovery document's table (the top 13 phase bits, 32767 cos and sin at the centre of each step) and its rounding and saturation.

**Resampler and timing loop.** Output sample n is the cubic Lagrange interpolation at bank position −2 + (n + φ/256)·48/65, so it stands between bank frames k − 2 and k − 1 of the word k that makes it, and taps before frame 0 are zero. Every strobe sets the ramp: R = round(t / 2^``TIMING_LOOP.shift``) (t itself at shift 0) for the timing t of a burst that is neither no-burst, ambiguous nor low quality, else 0. The next floor((625 − ``GUARD``)/2) outputs each move φ by clamp(R, ±min(``TIMING_LOOP.ramp``, 64)), and the rest of R is dropped. Both loops take their estimates from the same bursts. In integer mode the position is counted in 1/1040 of a bank frame and the weights are the resampler document's Q.17 integers.

**Frame model.** Quarter symbol Q of a carrier is output sample Q/2. Slot g starts at 625g + ``frame_offset``, its window opens 4·``WINDOW[4:0]`` quarter symbols earlier, rounded down to a sample (the remainder is ``half_sample``), and holds 2·``WINDOW[15:8]`` samples. The strobe ending slot g is at quarter symbol 625g + ``GUARD`` + ``frame_offset``, on the output sample that covers it (the quarter symbol halved and rounded down), as the scheduler places it. It switches the gain to that of slot g + 1 and applies the estimates of burst g − 1. As in the scheduler, the channelizer's strobe falls on the output that covers the guard point less 24 quarter symbols and the NCO's on the one less 16, and each unit applies it from the bank frame after the one that made that output (output n of frame k stands between frames k − 2 and k − 1).

**Sync.** Each of the two rotations is removed and every lag ℓ correlates window samples ``r0 + ℓ + 2i`` (i = 0 to 25) with the ±1 midamble, with ``r0 = nominal + 2 t0 − 18``, so lag 18 is a path at the nominal position. There are 33 + 2L − 1 lags (46 for L = 7), so every one of the 33 window starts has a whole window of 2L lags. Energy is summed over antennas. The best window metric over rotation, TSC and start decides the rotation and TSC (ties to GMSK, then the lower TSC). The timing is the first strongest lag ℓ* of that pass, refined by a three-point parabola clamped to ±0.5, less 18 and half a sample when ``half_sample`` is set. Every start whose window of 2L lags holds ℓ* is a candidate LS window. ``mid_start`` is that of the first, ``r0 + start + 2(L − 1)``, and ``starts`` counts the candidates after it.

- No burst: the best window energy is at most ``SYNC.noburst/4`` times the energy of the region's samples (96 per antenna from ``r0``), which is the sync unit's rule without its fixed-point scaling. At the reset ratio (32) the ratio of the two is about 22 for noise and 45 to 55 for a burst at Eb/N0 3 dB.
- Ambiguous: the excess of the chosen pass over the noise floor and 3/16 of the peak lag energy, summed over the lags 7 symbols or more from the peak, reaches ``SYNC.ambiguity/512`` of the best excess window.

In integer mode ``fixed.synchronize`` gives the sync unit's result bit for bit: the window is placed in a 512-sample buffer at address 0, and the unit testbench's model forms the lag energies, the decisions, ``mid_start``, ``starts`` and the timing code, and the integer no-burst rule replaces the one above.

**Channel estimator.** With more than one candidate the estimator first chooses the LS window. Q(q) is the residual energy, summed over antennas, of the LS fit to the derotated samples ``mid_start + q + 2n`` (n = 0 to 26 − L), and candidate c has R(c) = Q(c) + Q(c + 1). The first candidate c* of least R(c) is taken, and the estimate is made at ``mid_start`` + c*. ``receiver.placed`` gives the sync result with that ``mid_start``, which every later stage is given.

h = P·y per stream on training symbols L − 1 to 25. The residual covariance is EEᴴ/(27 − 2L), the noise floor its mean diagonal, the signal the mean tap energy per stream. SNR is signal over noise floor. C/I is signal over the mean magnitude of the same-phase cross-antenna terms (MON1: equal to SNR). The frequency error is the phase step between the correlations of the two halves of the observations with the reconstructed training signal, summed over streams, divided by 2π times the distance between the half centres.

In integer mode ``fixed.estimate`` follows the channel estimator document: the search's residual sums and choice, and the taps, residual, covariance and noise per stream are exact, and SNR (and MON1 C/I, which equals it) comes from the common decibel conversion, which is exact too. The angles of the half correlations and the magnitudes of the MON4 pairs come from ``fixed.cordic_vector``, which follows the channel estimator document's section on its CORDIC step by step, so the frequency error and the MON4 C/I are meant to be exact too. The result still carries the CORDIC's bound against the exact angle and magnitude (``freq_tol``, ``cir_tol``), and the top-level tests compare the MON4 C/I within it. They compare the frequency exactly on records whose carrier is still in step with the model. ``top_directed`` and ``top_random`` matched on all 14 and 271 such records, and ``mon4_directed``, ``mon4_rings``, ``mon4_reset``, ``mon4_interferer`` and ``mon4_ber`` on all 11, 12, 20, 15 and 88. The per-pass bound counts both angles (1 + 3,687/\|z\| steps each, plus one step) and, for the first three passes, twice, because a different step also moves the samples of the next pass. The noise field is then the selector's ``noise_db`` from the integer noise (MON4: the sum of the eight noise values shifted right by 3).

**Loaded burst.** The combiner and the selector take the window with every sample outside the slot's guard strobes set to zero, as the loader does, so a neighbouring slot at its own gain stays out of the burst. Sync and the channel estimator see the whole window.

**Selector (MON1).** The T/2 phase with more tap energy, its taps and its residual power.

**Combiner (MON4).** x[n] holds both phases of every antenna, M = 8. The reference channel is chosen by ``comb_reference``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - mode
     - reference channel
   * - ``power`` (default)
     - two power iterations toward the dominant direction of the whitened channel G = C⁻¹H, started from G's strongest row, where C is the Cholesky factor of the residual covariance with 0.25 times its mean diagonal added
   * - ``eigen``
     - the dominant right singular vector of G
   * - ``whitened``
     - G's strongest row
   * - ``raw``
     - the strongest raw stream, as first planned

The reference is scaled to the strongest raw stream's energy. ``InverseQrRls`` keeps a lower-triangular factor of the inverse correlation matrix, annihilates λ\ :sup:`−1/2`\ xᴴS from the last column with c = √(g\ :sub:`i−1`/g\ :sub:`i`) and s = a\ :sub:`i`/√g\ :sub:`i`, and asserts a real positive diagonal and γ in (0, 1] on every update. It starts from I/√δ with δ = 0.01 times the mean training-sample power. Training runs over the 27 − L observations. The trained combined channel and its residual give a prefilter per direction, and the recursion continues over the right half forward and the left half backward: z is formed with the current weights, the MMSE-DFE decides symbol i once z[i + 15] exists, and the update for that symbol's input is applied then, 15 steps late. The reference is the trained combined channel applied to the decisions. The whole burst is then recombined with the final weights, c = wᴴĤ, and σ² is the training residual over 27 − 2L.

**Prefilter.** For c and σ² we solve the 16-tap MMSE-DFE with feedforward taps on z[n] to z[n + 15] and feedback on L − 1 past symbols. b is the actual causal response after the filter (a biased main tap and the feedback taps), and σ'\ :sup:`2` is the precursor energy plus the filtered noise. The left half uses the time-reversed channel and reads z backward. The record uses the mean σ'\ :sup:`2` of the two halves.

**Equalizer.** We follow the equalizer document in double precision: state is the previous symbol, b\ :sub:`0` and b\ :sub:`1` in the trellis, b\ :sub:`2` onward from each survivor, metrics normalized to the best, ties to the lower state, hypothesis metrics from the rows of the next step, final metrics for the last symbol, decisions from the lowest best end state, and the training slices split at training symbol 13 between the left and right prefilter outputs.

**Demapper.** A bit's value is the least hypothesis metric with the bit at 1 less the least with it at 0, times K/(16σ'\ :sup:`2`), so K = 16 gives natural-log likelihood ratios. As in the demapper document, the magnitude is rounded half away from zero and held within 1 to 31, and the sign is that of the decided bit. Only the layout's data fields are output, left half first. EVM follows the demapper document: the mean decided-branch error over the data symbols against the symbol power S/(M C) that the 26 training slices give, where S sums their hypothesis metrics and C is 4 (GMSK) or 16 (8PSK). A no-burst record has EVM −32768.

**Noise field.** The noise is referred to the input like the power: 10 log\ :sub:`10` of the noise over 2048\ :sup:`2`, less g/2 dB. MON1 takes the selected stream's residual, MON4 the mean of the eight streams'.

**Record.** ``Record.to_bytes`` gives the 64-byte header of the interface document and the soft bytes padded to 16. ``hexio.record_words`` splits it into 128-bit words with byte 0 in bits 7:0.

Options
-------

``toplevel.run`` takes ``integer_bank`` (channelizer, AGC, NCO and resampler in integers), ``committed`` and ``stalls``, and ``ReceiverConfig.integer_back_end`` puts sync and the channel estimator in integers wherever they are called. A run starts with a commit unless ``committed`` is False, which stands for a soft reset with no commit after it, and then the first records carry no settings-changed flag. ``ReceiverConfig`` carries the antenna count, ``combiner`` (``rls`` for MON4, ``select`` for MON1), the global register fields in ``glob`` (``GlobalConfig``, at the interface's reset values), and the model's own choices: ``comb_reference``, ``comb_update_delay`` (extra delay beyond 15), ``comb_decision_directed``, ``rls_delta``, ``lag_nominal`` and ``extra_lags``. ``integer_back_end`` is off by default, and the top-level tests switch it on. ``CarrierConfig`` is the active set of one carrier (enable, bin, ring, loop shifts, NCO word, frame offset, slot mask, frame number). Its ``enable_changes`` lists enable commits after the start as (frame, enable), each effective from slot 0 of that frame. Every carrier's frame model runs from sample 0 whether it is enabled or not, as in the interface document, so such a change selects only which frames' windows are captured, and strobes, loops and the gain table go on through the disabled frames. The first record after each change carries the settings-changed flag. ``stalls`` lists the index of the first input sample accepted after each input stall, and a record is flagged when its window holds the first output of the resampler made from that sample's bank frame at a sample other than its first. ``Tables`` takes midambles, layout, labels, L and an optional loaded pseudo-inverse.

Calling the model
-----------------

A unit generator builds its stimulus and takes the expected values from the stage it checks:

.. code-block:: python

   from pyrmodel import params, receiver, stimulus, sync, tables
   tab = tables.Tables()
   cfg = params.ReceiverConfig(antennas=4)
   case = stimulus.make_case(rng, tab, "8psk", 3, "urban6", "static", 6.0, 4, timing=2.5)
   res = receiver.process(case.window.samples, receiver.job_for_window(case.window), tab, cfg)
   res.sync, res.chan, res.comb, res.pre_right, res.record.to_bytes()

The command line writes files with fixed seeds:

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - command
     - output
   * - ``python3 -m pyrmodel tables DIR``
     - ``midambles.hex``, ``layout.hex``, ``labels.hex``, ``pinv.hex`` (address (8t + k)·32 + n), ``proto.hex`` (768 codes), ``bank.txt`` (offset and value of every table register), ``report.txt``
   * - ``python3 -m pyrmodel bursts DIR``
     - ``windows.hex`` (one 96-bit ``ant_iq_t`` per line, windows in order), ``jobs.txt``, ``sync.txt``, ``records.hex``, ``expected.json``, ``truth.json``
   * - ``python3 -m pyrmodel stream DIR``
     - ``ant0.hex`` to ``ant3.hex`` (one 32-bit ``{Q, I}`` per line), ``carriers.txt``, ``records.hex``, ``records.txt``, ``truth.json``
   * - ``python3 -m pyrmodel measure ber|detect|combiner``
     - tables on standard output

``bursts`` and ``stream`` take ``--seed``, ``--antennas``, ``--profile``, ``--fading`` and ``--ebn0``. ``bursts`` also takes ``--count``, ``--modulation``, ``--interferer C/I,angle[,same[,timing]]``, ``--empty-every``, ``--freq``, ``--timing-spread`` and ``--level``, and ``stream`` takes ``--carriers``, ``--frames``, ``--aligned``, ``--freq``, ``--empty-every`` and ``--level``. Text files hold one line per job, record or carrier, as decimal fields:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - file
     - fields
   * - ``jobs.txt``
     - carrier, frame, slot, window samples, nominal, half_sample
   * - ``sync.txt``
     - no burst, ambiguous, 8PSK, TSC, mid_start (of the window the channel estimator chose), timing (1/256 sample)
   * - ``records.txt``
     - carrier, frame, slot, flags, TSC, 8PSK, gain, timing, freq_error, nco_freq, soft bits
   * - ``carriers.txt``
     - bin, frame offset, NCO word, ring, proportional shift, integral shift, slot mask

``python3 -m pyrmodel.selftest`` checks the CORDIC against the points that the channel estimator document gives and against the common blocks' bounds on random inputs, then checks the chain end to end in double precision and prints the figures below. It exits 1 on a failure and ends with ``TEST PASSED`` on success. ``make test-model_selftest`` runs it as part of ``make test`` (about 25 s of processor time), with its log in ``build/tests/model_selftest``.

At Eb/N0 40 dB every burst must be decoded without a bit error. A burst that sync takes for the wrong modulation or TSC is decoded again with the right ones, from sync's candidate windows and timing for that hypothesis and the channel estimator's choice among them, and must then be exact as well. Such a miss fails the run on the single path, where the detection target applies. On urban6 it is counted and printed, because blind detection on multipath is measured by the sync rate tests. The case that used to fail is one of these: a one-antenna GMSK burst on urban6 (TSC 1, 2.95 symbols early) that sync takes for TSC 3 at 40 dB, and that the channel estimator then finds empty. The unit's integer sync takes the same decision. With one antenna the noise floor under the lag energies is 69/64 of the region energy, and the static urban6 channel spreads its energy over so many lags that most of it stays under that floor, so a wrong TSC with two strong lags wins.

Measured figures
----------------

All figures are from the model alone, with the seeds in the code. They were taken before the channel estimator chose the LS window and have not been taken again, apart from the self-test, which passes in ``make test``.

.. list-table:: Self-test, Eb/N0 40 dB, static channels, timing within ±6 symbols
   :header-rows: 1
   :widths: 20 20 20 40

   * - build
     - profile
     - modulation
     - result
   * - MON4, MON1
     - single, urban6
     - GMSK, 8PSK
     - 0 bit errors in 6 bursts each, 20 to 110 ms per burst. One MON1 urban6 GMSK burst detected wrong and decoded exactly with the right TSC

.. list-table:: Combiner SINR on the two-wave case, mean of 60 bursts
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - λ
     - SNR
     - RLS
     - Wiener
     - gap
   * - 0.99 (reset)
     - 10 dB
     - 17.81 dB
     - 18.20 dB
     - 0.39 dB
   * - 0.99 (reset)
     - 20 dB
     - 27.58 dB
     - 28.12 dB
     - 0.54 dB
   * - 1.0
     - 10 dB
     - 17.87 dB
     - 18.20 dB
     - 0.33 dB
   * - 1.0
     - 20 dB
     - 27.66 dB
     - 28.12 dB
     - 0.46 dB

The largest SINR of any weights is 18.45 and 28.45 dB. With the strongest raw stream as reference, the gap was 2.8 dB at 10 dB and 7.0 dB at 20 dB. With the strongest whitened row it was about 0.5 and 0.4 dB, but about 1.5 dB lower in absolute SINR than with the ``power`` reference.

.. list-table:: Modulation right and timing within half a sample, Eb/N0 3 dB, static channels, 400 bursts each, timing uniform over ±8 symbols
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - profile
     - MON4 GMSK
     - MON4 8PSK
     - MON1 GMSK
     - MON1 8PSK
   * - single
     - 1.000
     - 1.000
     - 0.963
     - 0.998
   * - two_path
     - 0.983
     - 0.980
     - 0.843
     - 0.905
   * - urban6
     - 0.890
     - 0.983
     - 0.208
     - 0.458
   * - weak_lead
     - 0.913
     - 0.920
     - 0.748
     - 0.850

.. list-table:: Raw BER, static channels, 60 bursts per point, timing within ±2 symbols (lost: bursts with a wrong modulation or TSC, counted as half their bits wrong)
   :header-rows: 1
   :widths: 22 12 22 22 22

   * - build, profile
     - Eb/N0
     - GMSK (lost)
     - 8PSK (lost)
     - 8PSK on AWGN, array gain added
   * - MON4, single
     - 3 dB
     - 5.8e-4 (0)
     -
     -
   * - MON4, single
     - 6 dB
     - 0 (0)
     - 1.4e-3 (0)
     - 6.1e-5
   * - MON4, urban6
     - 9 dB
     - 8.3e-3 (1)
     - 2.5e-2 (1)
     - 4.2e-8
   * - MON4, urban6
     - 15 dB
     -
     - 8.3e-3 (1)
     - 1.8e-26
   * - MON1, single
     - 6 dB
     - 8.3e-3 (0)
     - 6.8e-2 (0)
     - 2.0e-2
   * - MON1, single
     - 12 dB
     -
     - 1.6e-3 (0)
     - 6.3e-5

The MON4 urban6 floor is one burst lost in sync (an 8PSK burst taken as GMSK, TSC 7, at the last window start), not equalizer errors.

Known weaknesses
----------------

- The selector, combiner, prefilter, equalizer and demapper are double precision, so the soft values, EVM and training errors are compared with tolerances or statistically.
- The top level's frequency loop runs on the model's own estimates, so once one differs from the block's, that carrier's NCO phase and so its window samples drift from the block's by an LSB or two, and its later records can no longer be compared field by field.
- The top level assumes that the back end keeps up. It makes no drop, takes no commits and no soft reset, and models no DMA ring. ``framing.region_drops`` gives the drops for given release times.
- Blind TSC and modulation detection by the window metric is weak on multipath at Eb/N0 3 dB, because wrong hypotheses collect data correlation over 14 lags. The composite peak of a profile with close paths is also flat, so timing within half a sample is met on single path but not on every profile.
- The channel estimator takes the least of up to 2L residuals, so the residual noise of an empty window reads low and empty windows pass the presence decision slightly more often than with one fixed window.
- The cubic Farrow at 400 kS/s has an interpolation error that varies with the fraction, which sets a noise floor near 30 dB on the top level.
