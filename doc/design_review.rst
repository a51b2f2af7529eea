Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and reported only faults they could show. A second review of the plan added the cases R2-1 to R2-6. The table keeps each failing case, its severity, the fix now in the design, and the test or run that covers it. Where the covering test is not yet written, the test plan lists it and the known-issues list says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Timing taken from a channel-wide energy window lands anywhere on the 4 to 5 symbol plateau of a single-path burst, so only about 1 burst in 5 to 11 is within half a sample at Eb/N0 3 dB.
     - high
     - The window metric picks only the rotation, TSC and LS placement. Timing is the strongest single-lag energy inside that window, refined by a parabolic fit.
     - ``sync_rate_*`` and ``make sync-rates`` (unit), ``make top-rates`` (MON1). The target is met only with four antennas on a single path, see the known issues.
   * - DR-2
     - A combiner trained on 20 midamble snapshots for 8 weights stays about 2 dB from the Wiener solution, and the decision-directed halves reach 0.5 dB only near their ends.
     - high
     - One recursion per burst (training, right half forward, left half backward), then the whole burst is recombined with the final weights.
     - Combiner testbench on the two-wave case at SNR 10 and 20 dB.
   * - DR-3
     - Loop updates applied when the back end finishes give a loop delay that depends on the carrier's place in the queue, so the loops oscillate and the model cannot follow them.
     - high
     - The estimates of burst s are applied at the guard strobe that ends slot s + 1. A late estimate is dropped and counted.
     - ``nco_late``, ``resampler_late``, ``nco_loop``, ``resampler_loop``, ``top_aligned``, ``top_corner``.
   * - DR-4
     - AGC gain stepping on block boundaries lands inside bursts, and the record's single gain is then wrong.
     - high
     - Gain per (carrier, slot), switched only at the guard strobe, carried in the descriptor.
     - ``channelizer_gain*``, ``scheduler_agc``, ``top_agc``.
   * - DR-5
     - A no-burst job never frees its region, so every later slot of that parity on the carrier drops. No-burst and ambiguous jobs also steered the loops.
     - high
     - A release token in the descriptor, returned at sync for a no-burst job and at the loader otherwise. Loop estimates are sent only for good bursts.
     - ``scheduler_aligned``, ``scheduler_release_fault``, ``selector_main``, ``make formal`` (region rules proved on the window tracker).
   * - DR-6
     - A commit at the frame boundary meets two open windows, so a record gets the wrong settings or frame number, and a frame-offset change duplicates or truncates a window.
     - high
     - Each window latches its settings, bank and frame number when it opens and finishes on them. A realigning commit suppresses and counts windows on still-open regions and never captures a (frame, slot) twice.
     - ``scheduler_commit``.
   * - DR-7
     - A reset in mid-transfer leaves a DMA burst half written, a register write without response, a stream record without ``tlast``, or the antennas out of step.
     - high
     - ``rst_n`` is asserted with the interconnect and sources. The soft reset drains the ports before clearing the datapath. The antenna inputs share one handshake.
     - ``channelizer_reset*``, ``regs_mon1``, ``stream_out_flow``, ``demapper_flow``, ``top_reset``.
   * - DR-8
     - A DMA error on one ring stalls the whole output or loses records uncounted, and a full ring with writes in flight puts the overrun count on the wrong record.
     - medium
     - A stopped ring never stalls the output. Its records are dropped and counted until software clears the error. The count is latched when a slot is allocated.
     - ``dma_error`` (other rings finish with memory frozen for the stopped ring), ``dma_full``, ``dma_random``, ``mon4_rings``.
   * - DR-9
     - A 175-symbol window misses the prefilter's span for a burst at the +8-symbol edge.
     - medium
     - Windows of up to 188 symbols. Every back-end stage takes at most 4,000 cycles per burst.
     - ``sync_corner_*``, ``sync_cycles_a4``, ``chanest_budget4``, ``selector_cycles``, ``prefilter_bursts``, ``equalizer_8psk``.
   * - DR-10
     - Reading all history banks for 256 of every 900 cycles leaves about 36 input samples per frame nowhere to go.
     - medium
     - A per-antenna input FIFO of one frame drained in idle cycles, and 13 history blocks.
     - ``channelizer_rate*``.
   * - R2-1
     - The combiner trains on one raw antenna's channel, which carries the interferer's projection onto the training columns, so trained C/I is about 9 dB and the SINR misses the target by nearly 3 dB.
     - high
     - The reference channel is taken from the antenna channels after whitening with the estimator's covariance (``pyr_comb_ref``: Cholesky with diagonal loading, two power iterations). Confirmed in the double-precision model first.
     - ``comb_ref_main`` against the model, ``combiner_two_wave`` (two of four cells 0.52 dB from Wiener, listed in the known issues), ``mon4_interferer``.
   * - R2-2
     - With the strobe at quarter symbol 600, a gain raised for an empty next slot lands on the last samples of a burst with 5 symbols of delay spread.
     - high
     - The default strobe point is quarter symbol 616. The descriptor carries the window positions of both strobes, and the loader zeroes samples outside them.
     - ``scheduler_frame``, ``scheduler_agc``, ``selector_main`` (zeroing), ``top_agc``.
   * - R2-3
     - A DMA error or soft reset between the writes of one record leaves a ring slot without a descriptor, and software waits on it.
     - high
     - The head advances and the overrun count clears only when the descriptor write returns OKAY. The unfinished slot is reused. Head and count survive the soft reset.
     - ``dma_error`` and ``dma_reset`` (an error on a body beat and on a descriptor, a soft reset between the bursts of one record), ``dma_smoke``, ``mon4_rings``, ``mon4_reset``.
   * - R2-4
     - The 33 correlation lags end at +8 symbols, so a late burst whose main tap comes 5 symbols after a weak leading tap is never correlated on its main path.
     - high
     - 46 lags, so every one of the 33 window starts has a full 14-lag window, and the strongest lag is searched over all of them.
     - ``sync_corner_a4``, ``sync_corner_a1``.
   * - R2-5
     - A commit written between the slot 0 window opening and the boundary strobe gives the new front-end settings to a window that latched the old set.
     - medium
     - The commit is decided once, when the slot 0 window opens. A later request waits for the next frame.
     - ``scheduler_commit``.
   * - R2-6
     - Power and clip count taken over the whole window include the neighbouring slots at their own gains, and the NCO word is sampled at the wrong time.
     - medium
     - Power and clips are measured between the slot's two guard strobes. The gain and NCO word in force there are latched into the descriptor.
     - ``scheduler_agc``, ``top_agc``.
