Channelizer
===========

The channelizer splits each antenna stream into 64 bins of 200 kHz with a 2x oversampled polyphase filter bank and a 64-point FFT, picks the bin of each carrier and applies the carrier's AGC gain. It is ``pyr_channelizer #(NumAnt)`` in ``rtl/channelizer``, with ``NumAnt`` 1 (MON1) or 4 (MON4). One filter and one FFT serve all antennas in turn.

.. code-block:: text

   ant -> input FIFOs -> history (13 banks) -> 12 MACs -> FFT (R2^2 SDF) -> reorder buffer -> AGC -> NCO
          32 per ant,    drained when idle     + prototype   one bin a cycle   bit reversal,      per carrier
          joined                                                            carrier scan

Every 32 joined samples make a frame (400 k frames/s, 900 cycles). When a frame is complete, the filter runs one branch a cycle for each antenna in turn (NumAnt x 64 cycles), and the FFT turns each antenna's 64 branch outputs into 64 bins. After the last antenna the reorder buffer holds the frame, and a scan of the 35 carriers emits one word for every carrier, enabled or not, in carrier order, with all antennas in the word.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 
     - clock, synchronized asynchronous reset
   * - ``regs_dp_drain``, ``regs_dp_clear``
     - in
     - 
     - soft reset: hold the inputs, then clear the control state
   * - ``ant_chan_valid``
     - in
     - ``[NumAnt]``
     - sample valid per antenna
   * - ``ant_chan_data``
     - in
     - ``in_iq_t [NumAnt]``
     - 16-bit I/Q per antenna
   * - ``chan_ant_ready``
     - out
     - ``[NumAnt]``
     - ready per antenna, from registers only
   * - ``chan_regs_ant_full``
     - out
     - ``[NumAnt]``
     - input FIFO full per antenna, for ``STATUS.ANT_FULL``
   * - ``chan_regs_join_idle``
     - out
     - 1 bit
     - some input FIFO empty, so no set can be joined (the soft reset waits for it)
   * - ``regs_chan_proto_wr_en``, ``_wr_addr``, ``_wr_data``
     - in
     - 10 + 18 bits
     - prototype write, coefficient k at address k
   * - ``regs_chan_proto_rd_addr``
     - in
     - 10 bits
     - prototype read address
   * - ``chan_regs_proto_rd_data``
     - out
     - 18 bits
     - coefficient at the address of the cycle before, 0 for addresses 768 and up
   * - ``regs_chan_settings``
     - in
     - ``carrier_settings_t [35]``
     - active settings, the channelizer uses ``enable`` and ``bin``
   * - ``sched_chan_strobe_valid``, ``sched_chan_strobe``
     - in
     - ``guard_strobe_t``
     - gain for a carrier, ``boundary`` to take its bin from the settings
   * - ``chan_nco_valid``, ``chan_nco_word``
     - out
     - ``carrier_word_t``
     - carrier words, at most one a cycle, ``frame_tag`` the frame number mod 8
   * - ``chan_sched_frame_count``
     - out
     - 59 bits
     - frames scanned since the last reset, for the timestamps

Input and history
-----------------

Each antenna has an input FIFO of its own, a ``pyr_fifo`` of 32 samples in flops (4,096 bits in MON4, the same storage as one FIFO with a lane per antenna). ``chan_ant_ready[a]`` is the FIFO's registered room flag gated by ``rst_n`` and ``regs_dp_drain``, so it never looks at a valid. A sample enters FIFO a in every cycle in which ``ant_chan_valid[a]`` and ``chan_ant_ready[a]`` are high, whatever the other antennas do. At the specified rate a FIFO holds at most about ten samples and ready stays high.

The join sits between the FIFOs and the sequencer. It offers a joined sample while every FIFO holds one, and one pop by the sequencer takes the head of every FIFO. The sequencer writes a joined sample into the history one antenna per cycle and pops after the last antenna. Every pop takes exactly one sample from each FIFO, so the samples accepted on an antenna less the samples joined are the fill of its FIFO, and no antenna runs more than 32 samples ahead of another. With every valid held high the FIFOs fill and ready throttles the input to the sequencer's rate (see `Latency and cycle counts`_).

The FIFOs have no clear. ``regs_dp_drain`` holds the ports, while the join and the sequencer go on as usual, so every complete set of samples in the FIFOs is joined during the drain and is lost with the rest of the datapath at the clear. What remains is each antenna's lead over the slowest one. ``chan_regs_join_idle`` is high while some FIFO is empty, and the register block starts the clear only when it is high. With the ports held, an empty FIFO stays empty until the drain ends, so no join can fire in the clear and no set the sequencer has begun is cut. The kept samples are the first ones joined after the soft reset, each with the first sample accepted on the antennas that were behind.

We keep the lead because the antennas are aligned by sample index only. Emptying the FIFOs would take more samples from an antenna that was ahead than from one that lagged, and the two would stay apart by the difference from then on. Holding the join as well would keep whatever the sequencer had not yet taken, which depends on the filter's progress and cannot be seen at the ports. ``rst_n`` empties the FIFOs, since the sources are reset with it. ``chan_regs_ant_full[a]`` is high while FIFO a holds 32 samples, which shows software which antennas wait for a stopped one.

The drain writes one antenna's sample per cycle into the history, only in cycles in which the filter does not read it and no finished frame is waiting for the filter. Joined sample n (counted from the last reset) goes to bank ``(n div 64) mod 13`` at offset ``n mod 64``. Each bank is a ``pyr_ram_1p`` of NumAnt x 64 words of 32 bits, addressed ``{antenna, offset}``, which is one fakeram7_256x32 macro in MON4 and flops in MON1. The bank never sees a read and a write in the same cycle.

The history holds 13 blocks because a frame spans 768 samples that start half way into a block in even frames. A bank that has not been written since the last reset stands for samples before sample 0, and its reads are replaced by zero. After a reset the outputs are therefore those of a bank filled with zeros.

A frame is complete when the drain writes the last antenna of sample 32m + 31. The filter then starts (if idle) and runs NumAnt x 64 read beats, then 64 flush beats that push the last antenna through the FFT without reading the history. The drain continues during the flush.

Filter
------

Frame m uses samples up to ``32m + 31``. Branch p (0 to 63) is

.. math::

   acc_m[p] = \sum_{q=0}^{11} h[p + 64q] \, x[32m + 31 - p - 64q]

for I and Q apart, computed exactly (37 bits). Samples before the first one accepted after a reset count as zero. The branch output is ``v_m[p] = sat18(floor((acc_m[p] + 2^14) / 2^15))``. With coefficients read as Q1.16 (prototype gain of 64 at DC when the codes sum to 2^22), v carries input LSBs with one fraction bit and one bit of headroom.

FFT input j of frame m is branch ``(32 * (m mod 2) - j) mod 64``. The reversed order makes the FFT's ``e^{-j}`` kernel give the bank's ``e^{+j}`` sum, and the 32 for odd frames is the circular shift that removes the (-1)^(km) of decimating by 32 with 64 branches. All 12 taps of a branch share one offset, ``(j + 31) mod 64``, and sit in 12 different banks, so one read of 12 banks gives a whole branch. The thirteenth bank is not enabled.

The 768 coefficients are flops in 12 banks of 64, coefficient k in bank ``k div 64`` at entry ``k mod 64``. A write takes effect for every read after it, so a write during a frame gives a frame of mixed coefficients. The coefficients have no reset: they keep their value through both resets and are undefined after power-up until written.

The MAC pipeline has six stages: coefficient read (stage 1), tap routing and zeroing (stage 2, the multiplier input registers), 24 products of 18 x 16 bits (stage 3), two adder levels to three partial sums (stage 4), the final three-input sum (stage 5), and rounding with saturation (stage 6).

FFT
---

The FFT is a radix-2^2 single-delay-feedback pipeline: BF2I and BF2II butterflies with delays 32 and 16, a twiddle multiplier, delays 8 and 4, a twiddle multiplier, and delays 2 and 1. It takes one branch output per beat in natural order and gives the bins in bit-reversed order. The beats of a run (NumAnt frames and the flush frame) are contiguous, so every stage keeps 64-beat alignment from the position tag that travels with each beat.

The arithmetic, level by level for a block of N = 64, 16 and 4 points, is:

1. BF2I: with d the N words of the block in stream order, ``a[n] = d[n] + d[n + N/2]`` and ``b[n] = d[n] - d[n + N/2]`` for n below N/2.
2. BF2II: for ``H = a`` (k1 = 0) and ``H = b`` (k1 = 1), with ``y[n] = H[n + N/4]`` multiplied by -j when k1 = 1, the outputs are ``H[n] + y[n]`` (k2 = 0) and ``H[n] - y[n]`` (k2 = 1) at stream position ``k1 N/2 + k2 N/4 + n`` for n below N/4.
3. For N = 64 and 16, the word at position (k1, k2, n) is multiplied by ``W_N^(n (k1 + 2 k2))`` with ``W_N = exp(-j 2 pi / N)``. Each component of the product is rounded as ``floor((p + 2^13) / 2^14)`` and saturated to the word width at that point.
4. Each quarter of N/4 words then goes through the next level as its own block.

The word at output position s is bin ``bitrev6(s)``. Bin k holds the frequency k x 200 kHz (bins 32 to 63 are the negative frequencies).

.. list-table:: Word widths and scaling
   :header-rows: 1
   :widths: 34 16 50

   * - point
     - bits (I, Q)
     - scaling
   * - branch output, FFT input
     - 18
     - half input LSB
   * - after BF2I (32), BF2II (16)
     - 19, 20
     - none, one bit of growth per butterfly, exact
   * - after twiddle W64
     - 20
     - unity, rounded by 14 bits, saturated
   * - after BF2I (8), BF2II (4)
     - 21, 22
     - none, exact
   * - after twiddle W16
     - 22
     - unity, rounded by 14 bits, saturated
   * - after BF2I (2), BF2II (1), bins
     - 23, 24
     - none, exact

Twiddle e (0 to 45, with W16 entries at 4e) holds ``round(2^14 cos(2 pi e / 64))`` and ``round(-2^14 sin(2 pi e / 64))`` as 16-bit signed values, in ``pyr_chan_twiddle_rom``, which ``gen_chan_roms.py`` writes. A twiddle of 1 (16384) passes its input unchanged. A twiddle output saturates only when the words before it are near full scale in both components, which takes saturated branch outputs, as a full-range random prototype gives.

Bins, reorder and strobes
-------------------------

The FFT output of antenna a is written to its own ``pyr_ram_1r1w`` of 2 x 64 words of 48 bits (one fakeregfile_128x64 macro) at ``{buffer, bin}``. The two halves are a ping-pong, so the next frame can be written while the last is read. When the last antenna's bin 63 position is written, the frame is ready, and a scan visits carriers 0 to 34, one a cycle, and reads each carrier's bin from all antennas at once.

Each carrier keeps a latched bin, a registered copy of its ``enable`` and its gain.

- Every carrier gets a word in every frame. A disabled carrier's words keep its frame model in the scheduler running, so that its windows after an enable sit where they would have been without the disable, and so that the windows it opened before the disable receive all their samples.
- The enable copy is the setting of the cycle before. While it is low, the latched bin follows ``bin`` of the settings, so a carrier that is enabled starts on the bin written with the enable. After a disable the old bin is held from the carrier's boundary strobe until its strobe for slot 3, because the window of the last slot before the disable still takes the carrier's words up to 127 quarter symbols past the boundary (727 after a commit that moves the frame earlier), and the slot 3 strobe comes at quarter symbol 1,274 at the earliest. A new ``bin`` written with the disable waits until then.
- A strobe for the carrier with ``boundary`` set loads the bin from the settings. A change of ``bin`` alone does not move an enabled carrier.
- A strobe for the carrier loads its gain. The frame and slot fields of the strobe are not used.
- ``regs_dp_clear`` loads every bin from the settings and sets every gain to 0, and a disabled carrier's bin follows the settings from then on. ``rst_n`` sets the gains and bins to 0 and the enable copies to low, so the bins follow the settings from the first cycle.

Frames are numbered from 0 after either reset, and every carrier word of frame m carries ``frame_tag`` = m mod 8. ``chan_sched_frame_count`` counts the frames scanned and steps in the cycle in which a scan reads carrier 34, so a word of frame m leaves while the count is m, or m + 1 for the last five carriers. Scans are at least NumAnt x 64 + 64 cycles apart, the filter's run for a frame. The scheduler rebuilds each timestamp from the two (interface document, Record format).

A strobe in cycle t applies to every word of that carrier that leaves in cycle t + 6 or later, and words leaving before that carry the previous gain and bin. The word of carrier c leaves exactly c - c0 cycles after the word of carrier c0 of the same frame, because the scan reads one carrier a cycle and the AGC has a fixed latency of 5 cycles.

AGC
---

The gain is common to the antennas of a carrier. Gain code g (0 to 127) is split into ``e = g div 12`` (0 to 10, by comparisons with 12, 24, ..., 120) and ``r = g - 12 e``. Each component X (24 bits) of every antenna then goes through:

1. ``Y = floor((X * 2^e + 2^6) / 2^7)``, saturated to 16 bits.
2. ``P = Y * M[r]`` with ``M[r] = round(2^15 * 2^(r / 12))`` (32768, 34716, 36781, 38968, 41285, 43740, 46341, 49097, 52016, 55109, 58386, 61858).
3. ``out = floor((P + 2^18) / 2^19)``, saturated to 12 bits (-2048 to 2047).

``clipped`` is set in the word when any saturation of step 1 or 3 happened in any component of any antenna. Antennas the build lacks are zero.

Full scale: a complex tone of amplitude A at a bin centre gives a bin of magnitude ``A * S / 2^15``, where S is the sum of the coefficient codes. With S = 2^22 (DC gain 64 in Q1.16, as our reference prototype has) the bin is A x 128, and the output magnitude before saturation is ``A * 2^(g/12) / 16``. Gain code 0 therefore maps an input tone of full scale (A = 2^15) to the 12-bit full scale (2^11), and every code adds 0.5 dB. A tone at P dBFS at the input reaches the output at P + g/2 dBFS, so the scheduler's input-referred power is the measured power less g/2 dB. A full-scale tone is at the saturation edge at code 0 and clips at any higher code.

Latency and cycle counts
------------------------

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - quantity
     - MON4
     - MON1
   * - filter beats per frame (read, then flush)
     - 256 + 64
     - 64 + 64
   * - drain cycles per frame
     - 128
     - 32
   * - MAC pipeline, sequencer to FFT input
     - 6
     - 6
   * - FFT, input beat to output (63 beats of delay, 12 registers)
     - 75
     - 75
   * - scan read to carrier word
     - 5
     - 5
   * - last sample of a frame accepted to word of carrier c (FIFO empty, filter idle)
     - 349 + c
     - 154 + c
   * - input rate with ``tvalid`` always high (burst test)
     - 11.9 cycles a sample
     - 4.0 cycles a sample

The frame work (NumAnt x 64 read beats, 64 flush beats and the drain) fits the 900-cycle frame with room to spare, and the last word of a frame leaves within 383 cycles (MON4) of its last sample.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - reset
     - behaviour
   * - ``rst_n``
     - Ready is low while asserted. Every control flop is reset: FIFOs empty, frame count 0, history read as zero, filter idle, FFT and reorder buffer empty, no word in flight, gains 0. Ready is high in the first cycle after release, and a sample offered then is taken. The prototype is kept.
   * - ``regs_dp_drain``
     - Ready is low. The join goes on until some FIFO is empty, and every joined sample is processed, so the words of every frame completed before or during the drain still leave.
   * - ``regs_dp_clear``
     - Ready is low and no sample is joined. The control state is cleared as for ``rst_n`` except the input FIFOs, which keep the antennas' lead, bins are loaded from the settings, and nothing leaves after it. Ready is high for every FIFO with room in the first cycle in which drain and clear are both low.

Unknown state
-------------

The prototype has no reset, so from power-up until software writes it the filter computes undefined branch outputs, and every bin of those frames is undefined (x in a four-state simulation). The filter, the FFT and the reorder buffer run as usual in that time, and the buffer stores these bins. Every carrier reads the buffer in every frame, enabled or not, because a disabled carrier's words keep its frame phase (see the enable section), so undefined words do leave the channelizer for disabled carriers. They reach no window, because a disabled carrier opens none, and once the prototype is written the filter history, the NCO and the resampler of every carrier hold known values again within about 24 bank frames.

We weighed holding off the bin writes until the prototype is known and kept the writes. Knowing that the prototype is complete would take a written flag per coefficient. With a reset, the flags would stop the filter after every ``rst_n`` although the coefficients survive it, so software would have to write the prototype again after each reset. Without a reset, the flags would be as undefined as the coefficients after power-up. Clearing the prototype at reset would change the interface in the same way. Each of these changes what software sees, and none removes an undefined word that a carrier could read.

The checks are therefore placed where a carrier reads the buffer:

- The buffer RAMs are instantiated with ``WRITE_DATA_KNOWN`` cleared, so their wrapper checker requires a known address on every write and read but no known write data.
- The reorder checker requires the write enable, the read enable, both buffer selects and both addresses to be known in every cycle after reset.
- It requires the read data of every antenna to be known in the cycle after every read of a carrier in use, and that carrier's word to be known five cycles later. A carrier is in use while it is enabled and after a disable until its first boundary strobe. The carrier number of every word must be known.

A carrier enabled before the prototype is written after power-up therefore gets undefined words, and the checkers flag them in simulation. Software writes the prototype before it enables the first carrier. The checks do not cover the last window's words after the boundary strobe that follows a disable (up to 127 quarter symbols), which come from the held bin of a carrier that was enabled, and so checked, until the disable.

``channelizer_xstart4_4state`` and ``channelizer_xstart1_4state`` run from x. The bench feeds eight frames (256 samples per antenna) before it writes the prototype, with every carrier disabled, and then runs the tone case. To see that the read check can fail, we ran the one-antenna case once with carrier 0 enabled during those frames (``+early_enable=1``, no make target). The read check fired once in each of the eight frames, the word check with it, and the bench counted the words as unexpected. The top-level runs from x (``make test-top_directed_xstart`` and ``make test-mon4_directed_xstart``) pass with the same checks.

Reference prototype
-------------------

Our tests use a 768-tap Kaiser-windowed sinc (cutoff 140 kHz, beta 11) scaled so that the codes sum to about 2^22 and rounded to 18 bits (largest code 91,732). ``chan_gen.py`` designs it and prints its response.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - property
     - value
   * - passband ripple to 90 kHz
     - 0.01 dB
   * - response at 100 kHz
     - -0.07 dB
   * - largest response at 200 kHz and above (adjacent bin centre)
     - -102.5 dB
   * - alias rejection, 300 kHz and above (folds into the band after decimation)
     - 102.5 dB
   * - measured: tones at -14.7 dBFS, empty bins at gain code 127
     - 95.0 dB (MON4), 95.5 dB (MON1)
   * - measured: mirror bins (64 - k) of the tones
     - 95.6 dB (MON4), 96.1 dB (MON1)

The measured figures sit below the prototype's own because the tones carry 16-bit quantization noise, which alone is 99.4 dB below them in a bin.

Verification
------------

The testbench (``dv/unit/channelizer``) drives the antenna sources, strobes, settings and prototype port of ``pyr_channelizer`` and compares every word with a bit-accurate frame model in Python (``chan_model.py``), written from the arithmetic above. The model works frame by frame on whole arrays and knows nothing of the beat timing. ``chan_gen.py`` writes the stimulus and expected words for each test. Every word and the prototype read-back are checked. In every cycle the bench also works out each FIFO's fill from the samples it has seen accepted and the samples joined, which it counts from the join handshake inside the unit, and checks each antenna's ready, its full flag and ``chan_regs_join_idle`` against it. The joined count must equal the segment's length before every soft reset and at the end. Every word's ``frame_tag`` must be its frame mod 8, and the frame count at the word its frame or the next.

Each antenna's source offers its samples on its own schedule and holds a sample until it is taken. Antenna 0 stops at the end of a segment, while the others can run up to a segment ahead, so no set of the next segment can be joined early. The generator places a few extra samples per antenna (1, 9 and 3 in turn) ahead of every segment that follows a soft reset, and shortens the segment before so that they complete no frame. Before the soft reset the bench waits 1,200 cycles, checks that the whole segment has been joined and waits until every other antenna has accepted the extra samples. Antenna 0 then offers them back to back, the last one in the cycle before the drain rises, which stands for the cycle of the register write, and each must be taken. Like the register block, the bench raises the clear only once the words are out and ``chan_regs_join_idle`` is high, and the joined count must then include every extra set. The next segment's words are compared with the model from a cleared state, starting from the sample after the extra ones on every antenna, which is where the kept samples of the leading antennas begin.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test (4 and 1 antennas)
     - what it covers
   * - ``channelizer_tone``
     - Reference prototype, five tones 37.3 kHz off their bin centres on every antenna with different phases, 13 carriers on tone, empty and mirror bins in scrambled carrier order. Bit-exact words, and leakage at least 85 dB below the tones.
   * - ``channelizer_random``
     - Three prototypes (small random, full-range random that saturates the branches and about 50 twiddle outputs, random Kaiser design), full-scale random inputs, random bin tables with repeated bins, random enables (a disabled carrier's words are checked like any other's, on the bin it follows), bin changes with and without boundary strobes, random gains. Soft reset between the three.
   * - ``channelizer_rate``
     - ``tvalid`` exactly every 28 cycles for 400 frames, all 35 carriers. Ready must be high in every cycle after reset, and each frame's last word must leave within 900 cycles of its last sample.
   * - ``channelizer_burst``
     - Every ``tvalid`` always high for 150 frames, so the FIFOs fill and ready throttles the input. The input rate must be at least twice the specified rate.
   * - ``channelizer_gain``
     - Tones from -61 to -11 dBFS, a new gain for ten carriers every frame, bins moved by boundary strobes, and three strobes a frame placed exactly 6 cycles before their carrier's word leaves or one cycle later, which pins the strobe timing to the cycle. A sixth to a quarter of the words are clipped.
   * - ``channelizer_reset``
     - Seven segments joined by ``rst_n`` (mid-stream, 0 to 27 cycles after a sample) and by the soft reset, with antenna valids skewed by up to 3 cycles and a different signal on every antenna. After each release a sample offered in the first cycle must be taken, and the words must match a run from a cleared state. Words cut off by ``rst_n`` may only belong to frames finished less than 900 cycles before it.
   * - ``channelizer_skew``
     - Four segments joined by soft resets and ``rst_n``. Each source lags by its own number of samples (0 to 70, a new level every 40 to 200 samples, reached by a ramp) and has random gaps of up to 60 cycles, so a FIFO fills while another antenna lags, ready drops, and sources that catch up send bursts. Strobes come at frame 0 only. The run must see a full FIFO and, in MON4, two antennas 32 samples apart. The frame latency is not checked. ``make test-channelizer_skew4`` saw a full FIFO in 86,471 cycles and kept 165 samples over its two soft resets after discarding 1 and 9 complete sets, and ``make test-channelizer_skew1`` saw one in 70 cycles.
   * - ``channelizer_xstart``
     - Four-state from x only. Eight frames are taken before the prototype is written, with every carrier disabled, then the tone case follows (see `Unknown state`_). Words of that time are counted and only their carrier numbers are checked. With ``+early_enable=1`` carrier 0 is enabled during those frames, and the reorder checker then fails the run, as it must (run by hand, not in ``make test``).

The bound checkers assert the input handshake (ready low in reset, drain and clear and never high with a full FIFO, the join idle flag held through the drain once high, no join and no complete set in the clear), the antenna FIFOs and the join (ready equal to the registered room flag, the full flag, a join offered exactly while every FIFO holds a sample, the join idle flag, accepted less joined equal to the fill on every antenna, the accepted counts of two antennas at most 32 apart, and every joined sample equal to the one accepted with the same index, from a scoreboard of 64 samples per antenna), the history port (no read and write in one cycle, no drain while the filter reads or a frame waits), the filter run length, the reorder buffer (at most two frames, no write over an unread frame), the scan order, the buffer's enables, addresses and read data (see `Unknown state`_), the output (every word comes from a read five cycles before, in carrier order, absent antennas zero, no word after a clear), and the frame count (steps of one, cleared by the soft reset, every word's tag the count's low bits or those of the count less one).

The join is also proved with SymbiYosys on ``pyr_chan_in_fifo`` with two antennas and FIFOs of three samples (``make formal-chan_join-prove``, unbounded by 4-induction). The ports, the drain, the pop and ``rst_n`` are free. The solver picks one sample index, the same on both antennas, and the harness records the sample accepted with that index on each. The properties are the checker's above, the scoreboard replaced by that index: the joined sample with the picked index carries the recorded sample on both antennas. Invariants on the FIFOs' counts, flags and pointers and on the place of the picked sample behind the read pointer make them inductive. The harness adds that the join idle flag, once high in a drain, stays high until the drain ends. ``make formal-chan_join-cover`` reaches a full FIFO beside an empty one, the picked sample joined with the other antenna two samples ahead, the picked sample joined during a drain, a join after a drain that went idle with samples kept, and the picked index after the counts wrap. ``make formal-planted`` runs the search from reset (task ``bmc``) on copies of the block with the join offered when antenna 0 alone holds a sample, with the join held through the drain, and with the idle flag raised only when every FIFO is empty, and each copy fails a property.

We have not tested prototype writes during a running frame (the outcome is defined but not modelled) or strobes for carrier numbers 35 to 63 (the checker flags them, the channelizer ignores them).

Synthesis of the MON4 unit alone at the slow corner, with the macros as black boxes (``make synth SYNTH_TOP=pyr_channelizer SYNTH_FLIST="rtl/common/common.f rtl/channelizer/rtl.f"``), meets the 2,778 ps clock by its layout estimate with 2 ps to spare: 118,410 cells, 24,971 of them flops (13,824 for the prototype, 4,096 for the storage of the four input FIFOs), 23,540 µm² of standard cells. The longest path is a MAC partial sum (stage 3 to stage 4). The input path is far from critical. Its longest path then ran from ``rst_n`` through the join to the 64-bit joined-sample count, which the unit no longer has, with 150 ps to spare. The FFT twiddle products (up to 22 x 16 bits) and the MAC products (18 x 16 bits) are a little wider than the 16 x 16 guide, with registers at both ends. The unit has not been placed and routed.

Unknown words after the channelizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The undefined words of carriers out of use travel on through the NCO, the resampler's queue and its history, and they end at the scheduler, which takes no word of a carrier without an open window. We kept the filter bank writing every bin and made the checkers of those blocks follow the reorder checker's rule instead. Holding the writes back would need a record of which coefficients are defined, which the prototype cannot keep because it survives both resets (see `Unknown state`_), while the undefined words reach no window. Enables, counts and carrier numbers must be known in every cycle, and data must be known wherever it was made from known words:

- The NCO's checker requires a known output word for every known input word, and it compares the clip flag with ``===``.
- The FIFO's checker compares every word with ``===``, so a word must leave the queue exactly as it entered.
- The resampler's checker predicts which taps of each window are known, from the words it pops and from the carrier's history, and requires those taps, their history read, the window register and the output to be known.
- The 1R1W RAM checker lets an unknown word be written only over a word that is still unknown from power-up.

A carrier in use has known words at the reorder buffer, so an unknown that one of these blocks adds to such a carrier fails that block's checker, and the burst memory's checker still requires known write data for every word taken into a window. Both top-level runs from x pass with these checkers (``make test-top_directed_xstart``, 14 records, and ``make test-mon4_directed_xstart``, 11 records). To see that the checks can fail, we ran the MON1 case once with unknowns forced into enabled carriers (by hand, no make target): into the NCO's input register for carrier 7, into word stage 5 of the resampler for carrier 19 and into its window register for carrier 34. The NCO's word check fired on carrier 7 only, the window and history checks on carrier 19, the window register check on carrier 34 and the output check on 19 and 34. The RAM checkers of the history and of the sync unit's region store and the burst memory's checker fired on the same words further on.
