Burst loader and selector
=========================

The burst loader reads the aligned burst of a job from burst memory through the shared derotator into the input buffer of the next stage, and returns the region's release token. In MON1 the next stage is the selector, which picks the stronger T/2 stream and copies it to the prefilter. The MON4 combiner will take the loader over unchanged.

Loader
------

The loader takes one job at a time from the channel estimator (``est_load_job_*``). For a burst it reads ``2 * ZLen`` = 360 samples, two T/2 phases for each of the 180 buffer entries. Entry e holds burst symbol n = e − ``ZPad`` (so entry 0 is burst symbol −16), and phase p of burst symbol n is window sample

    w = ``mid_start`` − 2 (L − 1) + 2 (n − t) + p,

where t is the first training symbol of the job's layout bank (``LAYOUT[2]``) and L is the job's ``num_taps`` (0 counts as 7). ``mid_start`` is the window sample of training symbol L − 1, so burst symbol n lines up with the first channel tap. Samples are issued in the order entry 0 phase 0, entry 0 phase 1, entry 1 phase 0 and so on.

A sample is replaced by zero when w is outside the window (w < 0 or w ≥ ``length``) or outside the slot's guard strobes (w < ``guard_open`` or w ≥ ``guard_close``). This keeps a neighbouring slot, taken at its own gain, out of the burst. A zero sample is still read from address 0 so that every request has a response, which keeps the pairing of responses and tags simple.

Every sample passes through one ``pyr_derotator`` per antenna with index w modulo 32 and the job's detected modulation. The derotated samples (``ch_iq_t``, ``ChFrac`` fraction bits) are written to the buffer at address {p, e}, all antennas in one word.

At most four reads are outstanding. The loader issues only while the buffer shows ``buf_load_free``. When all 360 samples have been written, the loader pulses ``load_sched_release_valid`` with the job's region and then offers the job on ``load_buf_job_*``. A no-burst job is offered at once, with no reads and no release, since sync has released it.

After ``regs_dp_clear`` the loader drops its outstanding count, so memory responses still in flight are ignored. The upstream stages are empty after a clear, so no new read can meet them.

Selector (MON1)
---------------

The selector owns a two-bank buffer of 2 x 256 entries per bank in a ``pyr_ram_1r1w``. A job transfer from the loader marks the fill bank full, and the selector works on full banks in order.

For a burst, the selector computes the energy of each stream s (stream 2a + p for antenna a and phase p) as the sum of |h_s[k]|² over the job's L taps (0 counts as 7), one tap per cycle, and picks the stream with the highest energy (the lowest stream number on a tie). It then waits for ``sel_pre_free``, copies entries 0 to 179 of that stream to the prefilter's buffer at the same entry numbers, and transfers the job with:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``comb_result_t.c``
     - the taps of the chosen stream, taps L and above zero
   * - ``comb_result_t.sigma2``
     - the channel estimator's noise of the chosen stream
   * - ``comb_result_t.stream``
     - the chosen stream
   * - ``burst_meas_t.snr_db``, ``cir_db``, ``freq_error``
     - the channel estimator's values
   * - ``burst_meas_t.noise_db``
     - 10 log10 of the chosen stream's noise in 1/64 dB, less 5394 (a full-scale 12-bit sample with three fraction bits) and less 32 per gain step, so it is input referred. −8192 (−128 dB) for zero noise.
   * - ``burst_meas_t.low_quality``
     - SNR below 16 times ``SYNC.loop_quality`` (0.25 dB steps to 1/64 dB), or no burst

A no-burst job waits for ``sel_pre_free`` and is transferred without a copy, with ``comb_result_t`` zero.

Cycle counts
------------

The loader takes about 365 cycles per burst when memory reads are granted at once. The selector takes L cycles per stream and three of pipeline for the energies, eight for the noise conversion and 181 for the copy, about 210 cycles in MON1. Both are far inside the 4,000-cycle stage budget.

Testing
-------

The loader and selector are exercised in the MON1 top-level tests. A unit testbench of their own is listed in the test plan.
