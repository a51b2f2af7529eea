Pyrolusite-RX specification
===========================

Pyrolusite-RX is a four-antenna, 35-carrier GSM-R monitoring receiver on one 360 MHz clock. It takes phase-coherent 12.8 MS/s antenna streams, splits them into 35 carriers, and turns every captured normal burst (GMSK or 3π/8-rotated 8PSK) into one record of soft bits and measurements. The ports, registers and record format are in the interface document. This document describes how the block works inside, unit by unit, and the rules that the units follow between them.

.. code-block:: text

   ant0..3 -> channelizer -> NCO -> resampler -> scheduler / burst memory --job--> sync -> channel estimator
   AXIS       PFB, FFT, AGC         Farrow 2 sps   frame model, windows                           |
                  ^ gain      ^ freq loop  ^ timing loop      |                                   v
                  +-----------+------------+---- guard strobes              selector (MON1) or combiner (MON4)
                                                                                                  |
   AXI4-Lite -> registers, shadow sets, tables, irq        prefilter -> equalizer -> demapper -> stream (MON1) or DMA (MON4)

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - antennas
     - combining
     - output
   * - MON4
     - 4
     - inverse QR-RLS, 4 antennas x 2 taps at T/2
     - 128-bit AXI4 DMA master to descriptor rings
   * - MON1
     - 1
     - none, the stronger T/2 phase is selected
     - 64-bit AXI4-Stream

One core, ``pyr_rx_core``, is parameterized by antenna count, combiner and output. ``pyr_mon1_top`` and ``pyr_mon4_top`` wrap it with the final port lists.

Rates
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - rate
     - cycles at 360 MHz
   * - antenna sample, per antenna
     - 12.8 MS/s
     - 28.125
   * - channelizer frame (32 new samples)
     - 400 k/s
     - 900
   * - carrier word (35 carriers, all antennas in one word)
     - 14 M/s
     - 25.7
   * - resampled word, 2 samples per symbol
     - 18.96 M/s
     - 19.0
   * - symbol
     - 270.833 k/s
     - 1,329
   * - slot, 156.25 symbols
     - 1,733 /s
     - 207,692
   * - bursts, 280 per TDMA frame
     - 60,667 /s
     - 5,934
   * - every back-end stage per burst, worst case
     -
     - 4,000 at most
   * - equalizer per 8PSK burst, longer half at most 96 data symbols
     -
     - 3,000 at most
   * - equalizer per 8PSK burst, longer half 97 to 122 data symbols
     -
     - 3,520 at most

Unit interfaces
---------------

The units follow a small set of rules at their boundaries, so that they can be built and tested apart. Signals are named source_destination_meaning, for example ``sched_sync_job_valid``.

Front-end streams
~~~~~~~~~~~~~~~~~

The channelizer, NCO and resampler pass ``carrier_word_t`` words with a valid and no ready. A receiver takes every valid word. Every antenna of a carrier is in the same word, and antennas a build does not have are zero. Words of one carrier keep their order. The channelizer sends the 35 carriers of a filter bank frame in carrier order, so a receiver sees at most one word per cycle and on average one word every 25.7 cycles.

Guard strobes
~~~~~~~~~~~~~

The scheduler keeps each carrier's frame model and sends a ``guard_strobe_t`` (valid only) to each front-end unit once per slot. The strobe names the slot that starts after it and carries the gain for that slot. The strobe for the channelizer is sent when the frame model passes quarter symbol ``GUARD − LeadChanQsym`` of the ending slot, the one for the NCO at ``GUARD − LeadNcoQsym`` and the one for the resampler at ``GUARD − LeadResampQsym``, so that each change reaches the resampler output at the guard point. A unit applies a strobe from the next word of that carrier that it emits. ``boundary`` is set on the strobe before slot 0, where the front-end settings of the carrier (bin, NCO word) are taken from the active set.

Loop estimates
~~~~~~~~~~~~~~

The channel estimator sends ``freq_estimate_t`` to the NCO as a one-cycle valid, and in the same cycle the core sends the burst's ``timing_estimate_t`` to the resampler, taking the timing from the sync result that the estimator holds. No-burst, ambiguous and low-quality bursts (SNR below ``SYNC.loop_quality``) send neither, so both loops are updated by the same bursts and the record's loops-updated flag holds for both. The estimate of burst (f, s) is applied at the strobe that starts slot s + 2, which is the strobe ending slot s + 1. An estimate that arrives after that strobe has passed is dropped, and the unit pulses ``nco_regs_late`` or ``resamp_regs_late``.

Burst memory reads
~~~~~~~~~~~~~~~~~~

The burst memory has three read clients: sync, the channel estimator and the loader (selector or combiner). A client sends ``bmem_read_t`` requests over valid/ready, and receives ``ant_iq_t`` words with a valid, in request order, a fixed number of cycles after acceptance. A client never refuses a response. The memory gives its writer priority, so a request can wait.

Release tokens
~~~~~~~~~~~~~~

A region (buffer, carrier) is busy from window close until its token returns. The channel estimator returns it for a no-burst job, whether the sync unit rejected the job (its release passes through the estimator) or the estimator's presence decision found it empty. The loader returns it for every other job once it has loaded the burst. Each return is a one-cycle valid with a ``region_t``, and the estimator sends at most one per cycle. The estimator's and the loader's can come in the same cycle, and both are taken.

Job chain
~~~~~~~~~

Jobs flow over valid/ready, one job per transfer, in order.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - payload
   * - scheduler
     - sync
     - ``job_desc_t``
   * - sync
     - channel estimator
     - ``job_desc_t``, ``sync_result_t``, the count of candidate LS window starts after the first (``StartsW`` bits)
   * - channel estimator
     - selector or combiner
     - ``job_desc_t``, ``sync_result_t``, ``chan_result_t``
   * - selector or combiner
     - prefilter
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``comb_result_t``, and the burst buffer
   * - prefilter
     - equalizer
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``pre_result_t``, and the burst buffer
   * - equalizer
     - demapper
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, then ``eq_symbol_t`` per symbol
   * - demapper
     - output
     - ``rec_word_t`` words, header first, ``last`` on the final word

A no-burst job passes every stage without processing and still yields a record.

The ``mid_start`` of the sync unit's result names the first candidate LS window. The channel estimator chooses one of the candidates and passes the sync result on with that window's ``mid_start``, which every later stage uses.

Ping-pong buffers
~~~~~~~~~~~~~~~~~

Burst data passes to the selector or combiner, the prefilter and the equalizer through a two-bank buffer owned by the receiving stage. The receiver shows ``*_free`` high while a bank is free for filling. The sender writes that bank through ``*_wr_en``, ``*_wr_addr`` and ``*_wr_data``, and then transfers the job. The transfer marks the bank full, and the receiver works on full banks in order. A bank becomes free again when the receiver has finished with it. The sender must not write while ``*_free`` is low.

Tables and settings
~~~~~~~~~~~~~~~~~~~

The register block holds the two table banks. Midambles, layout, labels and L of both banks are flat outputs. The pseudo-inverse is read through a port with one cycle of latency. The per-carrier active settings are outputs (``carrier_settings_t`` per carrier), as is ``global_config_t``. The prototype coefficients are held in the channelizer, which the register block writes through a write port.

The scheduler decides each commit when the slot 0 window of a carrier opens, takes the shadow set directly at that point, and pulses ``sched_regs_commit_take`` with the carrier, which copies the shadow set into the active set and clears ``COMMIT``. A window pulses ``sched_regs_bank_acquire`` with its bank when it opens, and the demapper pulses ``demap_regs_bank_release`` when that job's record is done.

Soft reset
~~~~~~~~~~

The register block raises ``regs_dp_drain`` when ``SOFT_RESET`` is written. The antenna inputs stop accepting, the scheduler opens no window, and the output finishes a record it has started and then raises ``out_regs_idle``. The antenna join keeps running and raises ``chan_regs_join_idle`` once some antenna FIFO is empty, which it stays until the drain ends because the inputs are held. The register block waits for both and then holds ``regs_dp_clear`` high for two cycles. Every datapath unit treats it as a synchronous reset of its control state. After that, ``regs_dp_drain`` falls and ``SOFT_RESET`` reads 0.

Events
~~~~~~

Counters and interrupts are fed by one-cycle pulses: ``sched_regs_drop``, ``sched_regs_clip``, ``sched_regs_suppress``, ``nco_regs_late``, ``resamp_regs_late`` and ``demap_regs_record``, and from the DMA ``dma_regs_ring_full`` and ``dma_regs_error``.

MON4 combiner and DMA
---------------------

The combiner takes the selector's place in MON4, behind the same loader, and the DMA master takes the stream output's place. Three rules shape them beyond their unit notes.

- The combiner trains on a reference built from the antenna channels after whitening with the channel estimator's covariance, not from the channel of one raw antenna. A raw antenna channel carries the interferer's projection onto the training columns, which costs nearly 3 dB of SINR on the two-wave case. ``pyr_comb_ref`` uses two power iterations on the whitened channel with diagonal loading of a quarter of the mean diagonal, as the reference model does.
- The combiner instantiates the prefilter's ``pyr_dfe_solver`` again. Its 1,120 cycles fit the 4,000-cycle stage budget only because the recursion accepts an update every 17 cycles and the next job's reference and power and the last job's recombination overlap the current job.
- The DMA master advances a ring's head, and clears its overrun count, only when the descriptor write returns OKAY. After an error response or a soft reset between the writes of one record, the next record reuses the unfinished slot and carries the count. Head, tail and overrun counts survive the soft reset.

BER against theory
------------------

The requirements hold the raw BER to 8PSK AWGN theory for one antenna plus the array gain, which is 6.02 dB for four antennas over one on a flat channel. Theory then reaches 1e-2 at an Eb/N0 of 1.27 dB per antenna. The receiver cannot reach it, because the GMSK-like pulse puts intersymbol interference on 8PSK and the receiver knows neither the channel nor the interference. We therefore state the gap as a budget, measured on the model one change at a time on the flat scene of the back-end BER bench (single path, angle within ±50°, timing within ±2 symbols, 8PSK, L = 7).

Every step is swept in 0.5 dB steps with 2,000 bursts per point, and the Eb/N0 at 1e-2 comes from a quadratic fit of log BER over the points around it. The interval is 1.96 bootstrap standard deviations over bursts. Steps 1 and 2 use ideal detectors that the receiver does not have. Steps 3 and 4 combine the four antennas with the known spatial channel, which is exactly one antenna with 6.02 dB more Eb/N0, and equalize the stronger T/2 phase as the MON1 selector does. Steps 5 to 7 are the MON4 receiver.

.. list-table:: Flat channel, 8PSK, Eb/N0 per antenna at a raw BER of 1e-2
   :header-rows: 1
   :widths: 6 44 14 12 12 12

   * - step
     - receiver
     - Eb/N0
     - share
     - above theory
     - measured by
   * - 1
     - matched filter, ISI removed by a genie, known channel
     - 1.20 ± 0.03 dB
     - −0.07 dB
     - −0.07 dB
     - ``make ber-ladder``
   * - 2
     - full-state MLSE on the pulse (64 states), known channel
     - 2.09 ± 0.03 dB
     - +0.89 dB
     - +0.83 dB
     - ``make ber-ladder``
   * - 3
     - prefilter and 8-state DDFSE, known channel
     - 2.50 ± 0.04 dB
     - +0.40 dB
     - +1.23 dB
     - ``make ber-ladder``
   * - 4
     - the same with the LS channel estimate and its residual power
     - 3.84 ± 0.04 dB
     - +1.34 dB
     - +2.57 dB
     - ``make ber-ladder``
   * - 5
     - RLS combiner trained on the midamble only, four antennas
     - 5.69 ± 0.05 dB
     - +1.85 dB
     - +4.42 dB
     - ``make ber-ladder``
   * - 6
     - decision-directed combiner, the model's decisions
     - 4.80 ± 0.04 dB
     - −0.89 dB
     - +3.53 dB
     - ``make ber-ladder``
   * - 7
     - signs of the model's soft values
     - 4.80 ± 0.05 dB
     - +0.00 dB
     - +3.53 dB
     - ``make ber-ladder``

Step 1 checks the calibration. The burst windows measure 5.97 dB at a nominal Eb/N0 of 6.00 dB (symbol energy per antenna over the data fields, noise density in the passband), and an 8PSK carrier through the filter bank and the AGC's 12-bit rounding measures 6.01 dB when the input noise density is N0 = Es/(3 Eb/N0). With white noise in place of the burst-level noise the matched-filter bound reaches 1e-2 at 1.26 ± 0.03 dB, on theory. The 0.07 dB it gains with the burst-level noise come from the noise cut-off at 130 kHz, because the pulse reaches slightly further. ``make ber-ladder`` fails when the windows are more than 0.1 dB off their Eb/N0, the front end more than 0.15 dB (its record is shorter), or the bound with white noise more than 0.1 dB off theory.

The shares are owned as follows:

- The pulse (step 2) is the floor of any receiver and is not a loss of the design.
- Step 3 is about 0.14 dB for the 8-state trellis against a full-state trellis on the same symbol-spaced stream, and about 0.27 dB for equalizing one T/2 phase instead of the matched filter. The second part belongs to the ladder's single-stream front end. MON4 forms z from both phases.
- The LS estimate (step 4) leaves an error of about 0.39 σ² in the 7 taps, taken from 20 observations, and the combined channel c = wᴴĥ keeps it.
- The combiner costs 0.96 dB net over step 4 (steps 5 and 6). Training alone sets 8 weights from 20 observations, and the decision-directed pass recovers half of it.
- Soft signs (step 7) equal the decisions, since the equalizer's metrics are relative to the decided path and the demapper signs every soft value with the decided bit and never sends 0.

The back-end BER bench measures the same scene with 12-bit windows and without sync losses. It found the model 3.62 dB and the block 3.63 dB above theory, in agreement with steps 6 and 7.

``make ber`` holds both to the ladder. It fails when the model's decisions are more than 3.53 dB above theory, or the block's soft signs more than 3.83 dB (step 7 plus the 0.3 dB that the requirements allow between block and model), by more than 1.96 bootstrap standard deviations of its own flat-channel points. These limits are the measured ladder, not targets. A change of the model's method is followed by ``make ber-ladder`` and new limits.

Records against the reference model
-----------------------------------

The top-level tests compare every record with the reference model's record for the same window. The model runs the channelizer, AGC, NCO, resampler, sync and the channel estimator in the arithmetic of their unit documents, and the selector, combiner, prefilter, equalizer and demapper in double precision. Its loops run on its own estimates. These fields must always be exact: length, version, carrier, frame, slot, num_taps, ring, sequence, soft_bits, the settings-changed flag, the reserved bytes and the padding. A soft byte must be a 6-bit value sign-extended to 8 bits, and the loops-updated flag must be set exactly when none of no burst, ambiguous and low quality is.

A record is in step with the model when its gain equals the model's, neither the block nor the model counts a clipped sample in its slot, and every earlier record of its carrier sent the loops what the model's sent: the same loops-updated flag and, with the flag, the same ``freq_error`` and the same timing ramp. The block then sees the model's own samples, so sync and the channel estimator must give the model's results.

.. list-table:: Record in step with the model
   :header-rows: 1
   :widths: 18 34 48

   * - field
     - tolerance
     - reason
   * - TSC, modulation, flags, timing, snr
     - exact
     - the sync unit's correlator, decisions and parabola and the common decibel conversion are specified to the bit
   * - noise
     - exact (MON1), ±1/64 dB (MON4)
     - the combiner document leaves the rounding of the mean of the eight noise values open
   * - cir
     - exact (MON1, equal to snr), MON4 within 1 + 640 log10(1 + B/I) in 1/64 dB
     - the common CORDIC is specified by its bound. B sums the magnitude bounds (1 + 2\ :sup:`−18` \|z\|, times 2\ :sup:`s`, plus our rounding) over the counted pairs and I is their sum
   * - freq_error
     - Σ over the four passes of d · K[L] / 8 NCO words, with d = a\ :sub:`1` + a\ :sub:`2` + 1 steps for the last pass and twice that for the first three, where a is 1 + 3,687 / \|z\| for each angle. About 93,000 words (8.7 Hz) on a strong burst
     - the CORDIC angles are specified by their bound, the model takes the exact angle rounded to a step, and a different step also moves the samples that the next pass sees

A record that is not in step sees samples that differ from the model's by an LSB or two, because a loop estimate that the CORDIC bound let differ has moved its NCO. The model's decisions can then be marginal, and its fields are compared with tolerances that cover a differing sample. For each such record the test also accepts any lag within 1/1.05 of the chosen pass's strongest as the peak, any candidate start of that peak whose LS residual is at most 1.05 times the least, and the other T/2 phase where the two phases' tap energies are within 5 %. It accepts the other side of a decision that is within a factor of 1.1 of its threshold (detection, the sync unit's no-burst pre-screen, the channel estimator's region test, ambiguous) or, for the estimator's fit test, within a factor of 1.41 (1.5 dB, as the residual noise of such a record may move), of a low-quality decision within 1.5 dB, and of a clipped flag where the model counts 1 to 3 clipped samples.

.. list-table:: Record not in step, and fields that are never exact
   :header-rows: 1
   :widths: 18 34 48

   * - field
     - tolerance
     - reason
   * - timing
     - ±16/256 sample on the burst position (timing plus the grid phase rebuilt from the block's own records), ±64/256 where the gain differs from the model's, either side clips or the model's SNR is below ``SYNC.loop_quality``
     - a differing sample moves the lag energies by the correlator's roundings. A gain one code apart scales and clips the samples differently, and below the loop quality the peak is flat enough for a rounding to move the refinement by 20/256
   * - carrier frequency (rebuilt NCO word plus ``freq_error``)
     - ±40 Hz at an SNR of 15 dB and above, doubled for every 6 dB below, not checked below 6 dB
     - the estimate is the angle between two half-midamble correlations, and a differing sample moves it in proportion to their noise amplitude
   * - snr
     - ±1 dB, plus a quarter of every dB by which the model's value exceeds 20 dB
     - above 20 dB the samples' roundings set the figure more than the channel does
   * - noise
     - the snr tolerance plus 0.5 dB
     - the residual of one T/2 phase, from about 21 observations
   * - cir
     - the snr tolerance plus 1 dB (MON4)
     - the cross terms are small and shift with every rounding of the residuals
   * - evm (always)
     - ±2 dB plus the snr rule on −evm, not checked above −10 dB
     - the model's prefilter and equalizer are double precision, the demapper estimates the symbol power from the 26 training slices and the model from the shortened channel, and the estimate assumes right decisions
   * - training_errors (always)
     - ±(2 + model / 2), where the model's SNR is at least 6 dB
     - each error is a marginal decision of the double-precision equalizer
   * - gain (always)
     - ±1 code
     - the AGC step uses the block's own decibel table, so a power at a rounding edge can step one code differently
   * - power (always)
     - ±0.25 dB, plus 10 log10(1 + 0.5 / P) for a slot of mean power P in 12-bit LSB²
     - a strobe can fall one sample apart at either end of the slot. A slot below two codes of the block's mean power (8 fraction bits) may read −32768
   * - clip_count (always)
     - ±(3 + model / 16)
     - the model counts resampled samples with a clipped bank frame among their four taps, and strobe positions can differ by a sample at each end
   * - timestamp (always)
     - equal, and equal steps from the carrier's last record, while both records are compared field by field; otherwise ±96 input samples, and ±40 on the step
     - both take the bank frame of the window's first sample by the rule of the record format. Once the carrier's timing loop has taken another estimate than the model's, the first sample can lie in another bank frame (32 samples each)

A slot in which the model counts clipped samples is compared in timing only. The soft bits are compared as errors against the transmitted bits: the block may make at most F m + 3 √(F m) errors, where m is the model's count by its own soft signs and F the model's ratio of errors at 0.3 dB less SINR (the top-level test note derives F per case).

Units
-----

Each unit has its own note in ``doc/units``, included here in the order of the data flow. The register block follows the interface document.

.. include:: units/channelizer.rst
.. include:: units/nco.rst
.. include:: units/resampler.rst
.. include:: units/scheduler.rst
.. include:: units/sync.rst
.. include:: units/chanest.rst
.. include:: units/selector.rst
.. include:: units/combiner.rst
.. include:: units/comb_rls.rst
.. include:: units/comb_ref.rst
.. include:: units/prefilter.rst
.. include:: units/equalizer.rst
.. include:: units/demapper.rst
.. include:: units/stream_out.rst
.. include:: units/dma.rst
.. include:: units/common.rst
