MON1 top-level tests
====================

The top-level testbench ``tb_mon1`` (``dv/top``) drives ``pyr_mon1_top`` through its ports only: the antenna source, the AXI4-Lite master and the record sink from ``dv/bfm``. Every record that leaves the stream port is compared with the record that the reference model gives for the same window. ``gen_top.py`` builds each case on a fixed seed, runs the model (``top_model.py``, which calls ``pyrmodel.toplevel.run`` with the channelizer, AGC, NCO, resampler, sync and channel estimator in their integer modes) and writes the antenna stream, the register values and the expected records into the test's folder. The record checks are in the package ``top_check_pkg``, which the MON4 testbench shares.

How a test runs
---------------

1. ``rst_n`` is asserted with the sources and the sink, and released. A register read and one antenna sample are offered in the first cycle after the release, and both must be taken within 16 cycles. The read returns the reset value of ``AGC`` (or of ``IRQ_ENABLE`` after a later reset). The source then offers nothing until step 6.
2. ``ID``, ``BUILD``, ``CTRL`` and ``STATUS`` are read. A table write to bank 0, which is active after reset, must return SLVERR. The case's tables go into bank 1 and ``CTRL.TABLE_BANK`` selects it.
3. The prototype is written (first reset only) and read back in part. After a later ``rst_n`` it is only read back, because it survives the reset.
4. The bus responses of the interface document are tried once: an unmapped read and write (DECERR, data 0), a write to ``ID`` (OKAY, ignored), a byte write of ``IRQ_ENABLE`` (only byte 0 changes) and a byte write to a table (SLVERR).
5. Global registers that the case changes are written and read back, ``IRQ_ENABLE`` is set to ``DROP``, ``LATE``, ``RECORD`` and ``STALL``, and every carrier's ``SET_*`` registers are written, read back and committed. After ``rst_n`` every carrier is disabled and no carrier word has been made, so these commits are taken without a frame decision (interface document, section Where requests meet). The testbench polls ``COMMIT`` with the input idle. Every ``COMMIT`` must read 0 within 5,000 cycles, no antenna sample may be taken meanwhile, and ``ACT_CTRL``, ``ACT_NCO`` and ``ACT_FRAME`` must then equal the values written to ``SET_*``.
6. ``CTRL`` is written with ``ENABLE``, ``SOFT_RESET`` and the table bank, and the source starts offering the segment's stream. The frame models then restart from the active settings with the input count at 0, which is where the model starts. No sample may be taken until ``SOFT_RESET`` has read 0, and the input must be ready in the cycle after that read. Every carrier is then committed again with the same settings, because the soft reset clears the settings-changed flag of the commits made during set-up. The commit is taken at the carrier's first frame boundary, before its first window opens. A carrier write that a case places at sample 0 (``top_disable``) goes into this commit, because the shadow set must not be written while a commit is pending.
7. The segment's stream is fed at 225 cycles per 8 samples (12.8 MS/s), or in the full-rate cases as fast as the block takes it. Records are checked as they arrive. When the stream has been taken, the testbench waits up to 900,000 cycles for every required record and 160,000 cycles more, then checks the counters, ``IRQ_STATUS``, ``irq``, ``STATUS``, ``FRAME_NOW`` and ``NCO_NOW``.

Every case has its own cycle budget, and the testbench fails the case once the budget is spent. It is the sum over the segments of the samples at 225/8 cycles each and 2,360,000 cycles for the set-up, the drain and the waits for the last records, plus the length of every input gap the case makes. The run also fails when no sample, record beat or register response has come for 2,000,000 cycles. The wall-clock limit of the make target therefore only stops a simulator that hangs.

A segment can instead end with ``rst_n`` or with a soft reset, while a record is on the stream. After ``rst_n`` steps 2 to 6 run again. Records of the new segment are then compared with a new model run that starts from sample 0 again. No commit follows a soft reset that ends a segment, so the first record of each carrier in the next segment must have the settings-changed flag clear (interface document, where requests meet).

A record is required when its window closed at least 256 input samples before the end of its segment. A segment that ends with a reset is cut at the first record on the stream in its last 3,000 samples, and there a record is required when its window closed at least 12,000 samples before the segment's end. Windows that close later may give a record. If they do, it is checked like any other.

Record checks
-------------

Records are matched by (carrier, frame, slot). A record that the model does not have, or that arrives twice, fails the test. Within a carrier the slots must rise and ``sequence`` must count from 0. Across carriers a record must not leave after one whose window closed more than 64 input samples later.

The fields are compared as the specification's section on records against the reference model states, with its tolerances. The generator runs the model with sync and the channel estimator in integer mode and writes, beside each record, the bounds that the CORDIC leaves on ``freq_error`` and the MON4 C/I (an ``E`` line after the record's ``R`` line).

The testbench keeps a flag per carrier that says whether its loops are still the model's. It clears the flag when a record's loops-updated flag differs from the model's, or when a record with the flag sends a different ``freq_error`` or a different timing ramp. While the flag is set, a record with the model's gain and no clipped sample is compared field by field with the model's own result (``check_exact``). Every other record is compared with the wider tolerances and the alternative window starts under `Marginal decisions`_. The run prints how many records were compared each way. A slot in which the model counts clipped samples is compared in timing only, because its residual depends on how each rounding meets the clipping.

The MON1 ``cir`` field equals ``snr``, as the channel estimator document defines it for one antenna, and ``noise`` is the selector's ``noise_db`` of the selected stream.

Loops
-----

The estimates of slot g of a carrier take effect from slot g + 2. The testbench rebuilds each carrier's loops from the block's own records, by the rules of the carrier recovery and timing recovery documents:

- ``nco_freq`` must equal ``ACT_NCO`` plus the frequency loop (``R += round(e / 2^ki)``, ``F += round(e / 2^kp) + R``, a shift of 0 turning its term off) run on the block's own ``freq_error`` of every record with the loops-updated flag. This is exact.
- The grid phase of the timing loop is the sum, over every record that is neither no-burst nor ambiguous, of ``round(timing / 2^TIMING_LOOP.shift)`` limited to what the ramp reaches between the guard point and the end of the slot (16/256 sample at the register defaults). The burst position, timing plus grid phase, must be within the timing tolerance of the model's, which is its timing plus the model's exact grid phase at the middle of the midamble.
- The carrier frequency, the rebuilt NCO word plus ``freq_error``, must be within the frequency tolerance of the model's. A wrong ``nco_freq`` field therefore fails only its own check. The model's NCO word is taken at the middle of the midamble, because the model latches it at the opening strobe, where a timing ramp can leave it one update behind the word that derotated the burst.

These position and frequency rules apply to records that are no longer in step with the model. Comparing positions and frequencies rather than the loop inputs keeps one differing estimate from failing every later record of the carrier. ``NCO_NOW`` at the end must be the rebuilt word with none, some or all of the last estimates applied.

The model's loops follow the same documents, so the generator checks that this rebuild gives the model's own grid phase within 4/256 sample. The cases still keep every carrier within about an eighth of a symbol of its slot start, and the rates case switches both loops off.

Marginal decisions
------------------

Once a carrier's loops have left the model's, its samples differ from the model's by an LSB or two, and some model decisions are then too close for the block to be held to them. The generator marks them, and the testbench accepts either outcome on a record that is not in step:

- detection, when another modulation or TSC reaches 1/1.1 of the best window metric,
- no burst, when the best window energy is within a factor of 1.1 of the sync unit's threshold,
- ambiguous, when the ratio is within a factor of 1.1 of its threshold,
- low quality (and so loops updated), when the SNR is within 1.5 dB of ``SYNC.loop_quality``,
- clipped, when the model counts 1 to 3 clipped samples,
- power, when the slot's mean power is below two codes of the block's representation (8 fraction bits), where the block may read 0.

When the block takes the other side of a marginal detection or no-burst decision, the rest of the record is not compared, except that a record flagged no burst must have no soft bits. The counts are printed.

Samples an LSB or two apart can move the peak to another lag of nearly equal energy, or the LS window to another candidate start whose residual is close to the least, and the SNR, EVM, frequency estimate and decisions depend on the start the block takes. The generator therefore runs the model's back end again for every lag within 1/1.05 of the strongest lag of the chosen pass, taken as the peak with the channel estimator's search over its own candidate starts, and for every candidate start whose residual is at most 1.05 times the least, and writes the measurements of each. Where the two T/2 phases' tap energies are within 5% of each other, it also writes the measurements with the other phase selected. A record must match one set in all of timing, carrier frequency, SNR, C/I, noise, EVM and training errors, and a record that matches no set fails. Up to eight sets are written per record.

Bits
----

The sign of each soft byte is the block's decision, and a soft byte of 0 counts as an error. We count errors against the transmitted bits and disagreements with the model's decisions. The model is scored by its own soft values read like the block's, which compares like with like. Its soft values take the sign of the decided bit and are never 0, as the demapper document defines them, so this score equals that of its hard decisions.

- In a case at high SNR with no adjacent carriers, every burst that the model decodes without error must also be decoded without error by the block.
- In every case the block's errors must not exceed F m + 3 √(F m), derived below, where m is the model's soft-value errors.

The limit for the 0.3 dB target follows from the model's own slope on the same bursts. Let m be the model's soft-value errors and m' those of a second model run of the same case with 0.3 dB less SINR, so F = m'/m. A block exactly 0.3 dB worse than the model makes about F m errors, and its count has a spread of about the square root of that. The limit at three standard deviations is therefore F m + 3 √(F m). The second run lowers Eb/N0 so that the noise and interference of a burst at the case's median SINR grow by 0.3 dB. In ``top_random`` and ``top_aligned`` the adjacent carriers hold the median SINR near 11.8 dB, so Eb/N0 goes from 20 to 18.3 dB. In ``mon4_interferer`` the combiner removes the interferer, so Eb/N0 goes from 9 to 8.7 dB.

.. list-table:: Bit-error limit for 0.3 dB, from model runs of the cases (all bits of each case)
   :header-rows: 1
   :widths: 20 16 16 12 36

   * - case
     - m
     - m'
     - F
     - limit F m + 3 √(F m)
   * - ``top_random``
     - 4,192
     - 4,567
     - 1.089
     - 4,770 (1.14 m)
   * - ``top_aligned``
     - 5,086
     - 5,328
     - 1.048
     - 5,547 (1.09 m)
   * - ``top_corner``
     - 1,339
     - 1,333
     - 1.0
     - 1,449 (1.08 m)
   * - ``mon4_interferer``
     - 28
     - 42
     - 1.5
     - 61 (2.19 m)

``top_corner`` has no adjacent carriers, so its second run lowers Eb/N0 from 25 to 24.7 dB. Its errors come from the same-TSC interferer and the ±1 kHz carriers before pull-in, which the noise barely moves, so we take F = 1. The testbench applies the limit with F taken from the table by the name of the test's folder. The other cases have no run of their own and take F = 1.5, the steepest of the four. Their model counts are 0 to a few errors, where the limit is 0 to a few errors. The runs were made with the model as it stands here, the MON4 case with sync and the channel estimator still in double precision. With both in integer mode the model's count on ``mon4_interferer`` stays at 28 errors. The second MON4 count of 42 errors has a spread of about 6, so its F is known only to about ±0.25.

Counters and status
-------------------

The counters are cleared by a write when each segment starts. After a drained segment ``DROP_COUNT``, ``LATE_COUNT`` and ``SUPPRESS_COUNT`` must read 0, ``RECORD_COUNT`` the number of records and ``CLIP_COUNT`` the number of records with the clipped flag. ``IRQ_STATUS`` must show ``RECORD`` and neither ``DROP`` nor ``LATE``, and ``irq`` must follow it and fall when it is cleared. ``STATUS`` must show the active bank in use and the other idle. ``FRAME_NOW`` must be past each carrier's last record, or at its slot where the window closes before the guard point, and ``NCO_NOW`` must be the rebuilt word with none, some or all of the last estimates applied.

Tests
-----

Run ``make test-top_<name>``. The case folder is ``build/tests/top_<name>``, with ``gen.log`` from the generator and ``run.log`` from the simulator. The plusarg ``+dump`` prints every record's main fields as it arrives.

The cases of ``make test`` run about one frame after their set-up. The runs of more than a frame (``top_agc``, ``top_enable`` and ``top_geometry``) are in ``make regress`` with the same checks, and each feature they reach is also reached by a shorter case of ``make test`` (test plan, section Features in make test and make regress).

``top_directed`` runs in Verilator, because only Verilator counts line and branch coverage. Every other case runs in the four-state simulator, with the design started from random two-state values drawn from ``SEED``, and in Verilator where that simulator is missing. Two more runs of the directed case are in ``make test``:

- ``top_directed_4state`` runs it in the four-state simulator from a random two-state start, like the other cases.
- ``top_directed_xstart`` runs it in the four-state simulator on the RTL with every register starting at x. The bound checker fails the run on every clock edge, from the second edge of reset on, where a control output is unknown. The block takes samples before the prototype is written, so the first bins are unknown, and they must reach no carrier word.

.. list-table:: MON1 cases
   :header-rows: 1
   :widths: 13 9 8 10 60

   * - test
     - set
     - frames
     - seeds
     - content
   * - ``top_directed``
     - test
     - 0.5
     - 101, 102
     - Four carriers (0, 7, 19, 34) on bins two apart, one all GMSK and one all 8PSK on every slot, one GMSK on even slots and one 8PSK on odd slots, Eb/N0 30 dB, one timing per carrier. Carrier 7's frame number wraps at 2^22. Carrier 19 is 600 Hz off its bin and ``SET_NCO`` removes it.
   * - ``top_random``
     - test
     - 0.5
     - 201, 202
     - All 35 carriers on random bins (adjacent ones included), offsets 128 to 1,300 quarter symbols, random modulation, TSC and single or two-path profile on every (frame, slot), ±300 Hz with ``SET_NCO`` 0, loop gains kp 2 to 3 and ki 5 to 6, random frame numbers, Eb/N0 20 dB, output ``tready`` low half the time. The timing loop is off (shift 15), because a two-path burst can move the strongest lag by five samples from one slot to the next.
   * - ``top_bank``
     - test
     - 1.0
     - 401, 402
     - Six carriers at offsets 300 to 350. At 0.45 frame the idle bank is loaded with the same midambles in a rotated order and selected between window openings. Writes to the old bank and the new one must return SLVERR, the old bank must become idle, and a write to it must then succeed. Records of windows opened after the switch carry the new TSC numbers.
   * - ``top_reset``
     - test
     - 0.45, 0.4, 0.25
     - 501, 502
     - Six carriers. ``rst_n`` while a record is on the stream near 0.45 frame, then the set-up again and 0.4 frame, then a soft reset while a record is on the stream, then 0.25 frame.
   * - ``top_aligned``
     - test
     - 1.1
     - 601, 602
     - All 35 carriers at offset 256, all slots, random bins and bursts, Eb/N0 20 dB, output always ready. Every slot of the first frame must give a record on every carrier, and ``DROP_COUNT`` must stay 0.
   * - ``top_corner``
     - test
     - 0.8
     - 701, 702
     - Carriers at +1 kHz and -1 kHz from their bins with ``SET_NCO`` 0, a weak-lead profile with its strongest path on the slot start, and two carriers with an equal-power interferer on the same TSC 7 symbols late on odd slots (ambiguous in the model on at least two of them).
   * - ``top_gate``
     - test
     - 0.9
     - 901, 902
     - Four carriers 400 to 900 Hz off their bins with ``SET_NCO`` 0, each at its own timing 0.03 to 0.13 symbol from the slot start, loop gains kp 2 and ki 5 and the timing loop at its reset value. Even slots at Eb/N0 25 dB, odd slots 25 dB weaker (SNR -0.5 to 4.8 dB in the model, below ``SYNC.loop_quality``). The record checks then hold both loops and the loops-updated and low-quality flags to the model, so a weak burst that steered either loop would fail.
   * - ``top_stall``
     - test
     - 0.6
     - 1001, 1002
     - Six carriers on every slot, Eb/N0 25 dB. The antenna stream is held for 800 cycles at 0.1 frame (never a stall), for 6,000 cycles before a bank frame in the middle of a window near 0.25 frame, and for 40,000 cycles before the bank frame whose first output is the last sample of a window near 0.45 frame, so that the first word after the stall closes that window.
   * - ``top_disable``
     - test
     - 1.18
     - 1301, 1302
     - Five carriers at offsets 128 to 176, timing loop off, Eb/N0 25 dB. The changes are taken at the decision before frame 1. Carrier 5 is disabled from frame 1, carrier 12 is disabled and set back in the shadow set before its commit is taken, and carrier 18 is disabled by the commit that starts the run and enabled from frame 1. Carrier 25 has an empty slot 0 in frame 0 and a saturated one (-4 dBFS) in frame 1, and carrier 30 a strong slot 2 (-10 dBFS) before an empty slot 3.
   * - ``top_window``
     - test
     - 0.55
     - 1401, 1402
     - Six carriers, timing loop off, Eb/N0 25 dB, one of them (carrier 32) at offset 1,500. The ``WINDOW`` change of ``top_geometry``, with ``ENABLE`` low around it, is made within the first frame, just after a carrier's decision before frame 0, with the late carrier tried first.
   * - ``top_shortwindow``
     - test
     - 1.4
     - 1501, 1502
     - Carriers 8 (bin 10, +600 Hz, Na 6, ka 2, kp 6, ki 13) and 9 (bin 30, -500 Hz, kp 2, ki 5) with ``SET_NCO`` 0, a GMSK burst in every slot at Eb/N0 30 dB, carrier 8 late by 0.15 to 0.35 symbol and carrier 9 early by as much. ``WINDOW`` pre 20 and length 140, so every window closes 120 symbols after its slot start, before the guard strobe (616) that applies the estimates of the slot before. ``TIMING_LOOP`` gain shift 2 and ramp limit 16. Input at the front end's full rate.
   * - ``top_fastinput``
     - test
     - 0.85
     - 1601, 1602
     - Eight carriers (3, 8, 13, 18, 22, 27, 30, 34) on every slot, offsets 140 to 686, Eb/N0 25 dB, input at the front end's full rate. The stream is held for 6,000 cycles four times, each 0, 8, 20 or 40 samples after the bank frame of a window's first sample is complete, so that some windows start with no input arriving and the others with the front end full.
   * - ``top_late5``
     - test
     - 1.0
     - 1701, 1702
     - Six carriers (5, 18, 31, 9, 22, 0) on bins 3, 8, 13, 18, 23 and 28, an 8PSK burst on the late5 profile in seven slots of eight, Es/N0 30 dB, the 0 dB path from +3 to +8 symbols after the slot start, ``AGC`` off at gain code 24, both table banks loaded, input at the front end's full rate (`Weak lead path`_).
   * - ``top_urban6``
     - test
     - 1.0
     - 1801, 1802
     - The carriers, settings and checks of ``top_late5``, an 8PSK burst on the urban6 profile in seven slots of eight, Es/N0 30 dB, the 0 dB path from 4 symbols early to 7.5 symbols late (`Urban6 cases`_).
   * - ``top_agc``
     - regress
     - 1.6
     - 301, 302
     - Three carriers. Slot 0 and 3 empty, slot 1 at -16 dBFS in frame 0 and -4 dBFS (clipped) in frame 1, slot 2 at -10 dBFS. So an empty slot precedes a saturated one and a strong slot precedes an empty one, each with different gains.
   * - ``top_enable``
     - regress
     - 3.45
     - 1101, 1102
     - Six carriers on every slot, timing loop off. Carrier 4 is disabled from frame 1 and its enable is written 0.3 frame after the disable is taken, carrier 10 is disabled for frames 1 and 2, carrier 17 is disabled and set back in the shadow set before its commit is taken, and carrier 33 is disabled from frame 1 to the end.
   * - ``top_geometry``
     - regress
     - 1.5
     - 1201, 1202
     - Six carriers on every slot, timing loop off. ``ENABLE`` is low for 2,500 cycles after ``WINDOW`` is written from 20 to 12 symbols before the slot. The write comes 32 samples after carrier 1's decision for frame 1, where a second decision would be made if the moved decision point were taken again, and no opening point before or after the change falls in the time ``ENABLE`` is low.

The generator refuses a case that no longer does what it is for: the directed case must have no marginal record and no model bit error, the AGC case a clipped window in frame 1 and different gains on neighbouring slots, the corner case ambiguous records and both edge carriers moved toward their offsets, the aligned case a record for every slot, the gate case loops updated by every good burst, by no weak one, and a third or more of the weak bursts taken as low quality, and the disable case its required records in the planned frames, the settings-changed flag on the planned records only and a clipped slot 0 of carrier 25 in frame 1 at a higher gain than in frame 0. The late5 cases must have at least five required bursts at each position of the 0 dB path.

Enable, window changes and input stalls
---------------------------------------

In these cases the testbench acts on the block at set input sample counts of the segment. It commits a carrier's ``SET_CTRL`` (with the frame number load bit of ``SET_FN`` cleared, so the frame model keeps numbering the frames), rewrites ``SET_CTRL`` without a commit, reads ``COMMIT`` and ``ACT_CTRL`` half way between two decisions, drops ``ENABLE`` around a ``WINDOW`` write, or holds the antenna stream for a number of cycles. The generator places the writes at least 0.1 frame from the carrier's decisions and the ``ENABLE`` low time where no window opens.

The reference model takes the commits of ``top_enable`` and ``top_disable`` in its carrier settings (``enable_changes``). The window changes of ``top_geometry`` and ``top_window`` are not in it, so ``top_model.run_with_changes`` runs the model's carrier chains for those cases. Both follow the interface document's rules for carrier enable and disable and for window geometry changes:

- a commit is taken at the decision before a frame, where its slot 0 window opens,
- a disabled carrier's frame model, strobes and slot count run on, and only its windows are not opened,
- the window of slot 7 before a disable finishes and gives its record,
- the first record after every commit carries the settings-changed flag, and ``sequence`` goes on from the last record,
- a window keeps the geometry in force when it opens.

``run_with_changes`` places the geometry change by the input sample that makes each window's first sample, which is exact only with the grid phase at 0, so these cases run with the timing loop off. Every carrier's records are checked as in the other tests, so a window after an enable that does not sit where the model puts it fails on its timestamp, its timestamp step or its frame and slot. ``SUPPRESS_COUNT`` must read 0 at the end.

The stall flag of each record is computed by the generator from the input stall rule of the interface document: the first word of a carrier after a gap is its first resampler output whose newest input lies in the bank frame of the first sample after the gap, and a window that holds that word at a sample other than its first is flagged. Every test compares flag 6 with this, so a record flagged without a stall fails. In ``top_stall`` the testbench checks, 2,400 cycles into each gap of 2,200 cycles or more, that ``STATUS.STALLED``, ``IRQ_STATUS.STALL`` and ``irq`` are set and that ``STALL_COUNT`` has grown by one, and 4,000 cycles after the input resumes that ``STALLED`` has fallen. The 800-cycle gap must leave ``STALL_COUNT`` unchanged. At the end the input has stopped, so ``STALL_COUNT`` must read one more than the stalls made and ``STALLED`` must read 1.

Full-rate input
---------------

In ``top_shortwindow`` and ``top_fastinput`` the source offers every sample at once and ``tready`` alone paces the input, which is the front end's full rate (interface document, Antenna inputs). The records are checked as in the other cases. In every case a record in step must carry the model's timestamp exactly, and its step from the carrier's last record must equal the model's when that record was in step too, while a record out of step is allowed the specification's ±96 and ±40. The timestamp names the last joined sample of the bank frame of the window's first sample, so here it must not depend on the input rate, on the gaps or on the front end's backlog.

In ``top_shortwindow`` the window of slot s + 1 closes, and its estimates are made, before the strobe that applies the estimates of slot s. The loops must still take every estimate at its own strobe (carrier recovery document, Estimate timing), so ``LATE_COUNT`` must read 0, every ``nco_freq`` must be the word rebuilt from the block's own estimates with the acquisition gear of ``SET_CTRL``, and ``NCO_NOW`` must be that word at the end. The generator refuses the case if a window closes after the strobe that ends its slot, if a carrier misses a slot, or if the model's bursts do not steer the loops.

Weak lead path
--------------

``top_late5`` and ``mon4_late5`` send 8PSK over the late5 profile, where a path 10 dB down arrives 5 symbols ahead of the main path. The 7-tap estimate can hold both paths, and the cases hold the block to almost no bit error at high SNR. The two cases share their carriers, slots and checks, and differ only in the build and the seeds.

The set-up is that of every case, with these values:

- both table banks hold the project's midambles with their pseudo-inverses for ``NUM_TAPS`` 7 (the case's tables go into bank 1 as always, and into bank 0 once bank 1 is active),
- ``AGC`` with enable 0 and fixed gain code 24, ``WINDOW``, ``GUARD``, ``SYNC``, ``TIMING_LOOP``, ``SOFT`` and ``COMBINER`` at their reset values,
- six carriers (5, 18, 31, 9, 22, 0) on bins 3, 8, 13, 18, 23 and 28 at offsets 140 to 340 quarter symbols, slot mask 0xFF, no frequency offset and ``SET_NCO`` 0, rings 0 to 3 in turn in MON4.

Every slot but one a frame holds an 8PSK normal burst with random TSC and data, 2,771 rms at the 16-bit input (the sum of both paths), with complex white noise at Es/N0 30 dB. Each path has its own random phase, and both arrive from broadside, so the four MON4 antennas see the same channel. The 0 dB path lies 3, 5, 6.5, 7.5 or 8 symbols after the slot's nominal start, taken in turn from slot to slot, so the lead path lies between 2 symbols before and 3 symbols after it. The input runs at the front end's full rate for one frame, which gives 42 records, 36 of them bursts.

Records are compared with the model as in every case. Apart from the model, the testbench scores the block's hard decisions (the signs of its soft bytes, a 0 counting as wrong) against the sent bits of every burst detected as sent, that is with the sent modulation and TSC and flagged neither no-burst nor ambiguous. 8PSK at Es/N0 30 dB has a symbol error rate far below 1e-6, so the case fails when such a burst has more than one wrong bit of its 348, and when fewer than 95 % of the bursts sent are detected as sent. A burst counts as sent when its record is required or has arrived. A ``FIGURE`` line gives the bursts sent and detected, the wrong bits and the worst burst with its carrier, frame number, slot, timing and SNR. The plan file carries these limits as ``expect burst_errors`` and ``expect detected_ppm``, and the second bank as ``both_banks``.

Urban6 cases
------------

``top_urban6`` and ``mon4_urban6`` take the carriers, level, settings and checks of the late5 cases and send 8PSK over the urban6 profile, whose six paths span 5 symbols with the 0 dB path second. Each path has its own random phase. In MON4 each path arrives from its own direction (the profile's angle offsets), so the antennas see different channels.

The 0 dB path lies 4 and 2 symbols before the slot's nominal start and 0, 2, 4, 6 and 7.5 symbols after it, in the seven slots that follow the empty one. It rises from slot to slot, so that a channel reaching 11.7 symbols late never runs into an early burst in the next slot. It starts no earlier than 4 symbols before the slot, because an 8PSK burst more than about 5 symbols early loses its first bits on any profile, which these cases are not about. The generator refuses the case unless enough required bursts lie at every position.

Figures
-------

Every run ends with ``FIGURE`` lines: the records checked and how many marginal decisions the block took the other way, the bits compared with the errors of the block and of the model and their disagreements, the mean soft magnitude of both, and the largest differences in timing, frequency, SNR, EVM, power and timestamp. The largest differences are taken over every record that matched, including fields that a record's SNR or clipping leaves unchecked. Two more lines give the records compared field by field and those compared by tolerance after their carrier's loops left the model's, with the largest ``freq_error`` difference in step, and the bit-error limit with its F.

Stimulus
--------

Carriers sit on their bins at -30 dBFS each (16-bit scale), with the case's offsets, and the noise is white over the whole 12.8 MHz band at the level that gives the case's Eb/N0 for one bit a symbol: N0 is the carrier power over Eb/N0 times the symbol rate. The prototype is the model's reference design, rounded to 18 bits. Carriers on adjacent bins interfere with each other by some 10 to 20 dB, so the cases with all 35 carriers are limited by that, not by the noise, and the zero-error rule applies only to the cases with empty bins between carriers.

Results
-------

Each test was run on the MON1 top as integrated at the time of writing, with ``SEED`` 1, the shared checks and the model of this page. These runs (all in Verilator but ``top_directed_4state``) were made with the earlier set-up, which fed zeros until the first frame decisions took the set-up commits, and with the longer cases of that time (0.75 to 3.45 frames). The present cases have been run again for their outcome and time (test plan, section Running the checks), and the figures below were not measured again on them. The bit figures give the block's errors and the model's soft-value errors (equal to its hard-decision errors), and the records compared field by field are those in step with the model.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - test
     - result
     - figures
   * - ``top_directed``
     - pass
     - 14 records, 4 field by field, no bit error in 3,248 bits, largest differences 2/256 sample, 8.9 Hz, 0.20 dB SNR, 0.83 dB EVM, 0.02 dB power, ``freq_error`` in step within 22,185 words of the model
   * - ``top_random``
     - pass
     - 271 records, 52 field by field, block 4,214 and model 4,192 bit errors in 60,204 bits (limit 4,768), largest differences 3/256 sample, 33.4 Hz, 0.58 dB SNR, 0.02 dB power
   * - ``top_agc``
     - pass
     - 36 records, 6 field by field, no bit error in 5,568 bits, no empty window taken the other way (block and model now share the sync unit's no-burst rule), largest differences 2/256 sample, 29.7 Hz, 0.53 dB SNR, 1.83 dB EVM, 0.08 dB power
   * - ``top_bank``
     - pass
     - 42 records, 16 field by field, one bit error in both block and model (limit 5.2)
   * - ``top_reset``
     - pass
     - 42 records in three segments, 24 field by field (every segment starts in step), no bit error in 8,352 bits, settings-changed flag clear on the first records after the soft-reset cut
   * - ``top_aligned``
     - pass
     - 315 records, 51 field by field, ``DROP_COUNT`` 0, block 5,103 and model 5,086 bit errors in 75,284 bits (limit 5,549), largest differences 3/256 sample, 27.8 Hz, 0.27 dB SNR, 0.02 dB power
   * - ``top_corner``
     - pass
     - 42 records, 9 field by field, block and model 1,339 bit errors each in 8,816 bits (limit 1,449), ``freq_error`` in step within 70,997 words of the model
   * - ``top_directed_4state``
     - pass
     - 14 records, 4 field by field, 2,605 checks
   * - ``top_stall``
     - pass
     - 40 records, 16 of them flagged as spanning a stall, 10 field by field, no bit error in 9,744 bits. Both stalls seen in ``STATUS``, ``IRQ_STATUS``, ``irq`` and ``STALL_COUNT`` and cleared after the input resumed, the 800-cycle gap not counted, ``STALL_COUNT`` 3 and ``STALLED`` 1 with the input stopped at the end. The simulation took 1,375 s, 386 s of it CPU time, at a load of about 30 on 8 cores.
   * - ``top_enable``, ``top_geometry``
     - not run to the end
     - see the known issues
   * - ``top_gate``
     - pass
     - 33 records, 3,079 checks, flags, NCO words and burst positions as the model's, two marginal no-burst decisions on weak bursts taken the other way
   * - ``top_shortwindow``
     - pass
     - 21 records, all field by field, 2,867 checks, ``LATE_COUNT`` 0, block and model 262 bit errors each in 2,436 bits (the 140-symbol window cuts the burst's tail), 505,372 cycles in the four-state simulator
   * - ``top_fastinput``
     - pass
     - 45 records, all field by field, 3,939 checks, every timestamp and every step from the carrier's last record equal to the model's, no bit error in 10,556 bits, 399,089 cycles in the four-state simulator
   * - ``top_late5``
     - fail
     - 42 records, all field by field. All 36 bursts detected as sent, one of them with 3 wrong bits, 3 wrong bits in 12,528 in block and model alike. The burst is carrier 0, frame 0, slot 4 (TSC 2, 0 dB path at +8 symbols, timing 4,044/256 sample, SNR 18.27 dB), received with the NCO 54.9 Hz off (known issues, MON1 frequency estimate on late5).
   * - ``top_urban6``
     - pass
     - 1 wrong bit in the bursts detected as sent

The machine ran at a load of about 21 on its 8 cores, and the tests took 8 to 20 minutes each, two at a time. ``top_agc`` passed the 900 s limit of the test script once under that load, so the runs after it were made with ``TEST_TIMEOUT`` 2700. The build takes 5 to 8 minutes with two jobs under the same load.

Known problems
--------------

- A flop with an asynchronous reset is cleared in simulation only by a falling reset edge. The synchronized reset can start low from a random two-state value and give none, so the testbench holds ``core_rst_n`` high until ``rst_n`` falls at 1 ns. Without it about twenty bound checkers fire at the first clock edge in the four-state run.
- The model latches the NCO word at the middle of the midamble, where the scheduler document takes it 6 cycles after the resampler strobe's word. A timing ramp can leave the two one update apart, so ``nco_freq`` is checked against the word rebuilt from the block's own records instead.

Simulation speed
----------------

Verilator runs the MON1 top at 11,800 cycles a second with an idle datapath and 8,000 to 17,000 cycles a second in the tests, so a TDMA frame (1.66 million cycles) takes two to three minutes. The scheduler's AGC, window and frame blocks and the memory models take about 40% of that time. The four-state simulator needs about a quarter of Verilator's processor time for a case and no build of its own, which is why every case but ``top_directed`` runs there.

The set-up commits are taken before the input starts (step 5), where the earlier set-up fed some 235,000 cycles of zeros until the first frame decisions. The cases of ``make test`` are therefore sized at about one frame after the set-up.

MON4 top-level tests
====================

``tb_mon4`` drives ``pyr_mon4_top`` through its ports: the antenna source with one AXI4-Stream handshake per antenna, the AXI4-Lite master and ``pyr_axi_mem_bfm``, a write-only AXI4 memory with random ready and response delays, chosen error responses and a sparse store. The testbench plays ring software. It polls each ring's descriptor at the head, checks it, clears it and moves ``RING_TAIL``, and it watches every write for the AXI rules and for writes outside a slot. ``gen_mon4.py`` builds the cases from ``top_model.py`` with the model in its MON4 configuration (four antennas, the QR-RLS combiner), and the record checks, tolerances and loop rebuild are those of MON1 above. The MON4 ``noise`` field is compared with the mean noise of the eight streams, referred to the input like ``power``. ``gen_mon4.py`` runs sync and the channel estimator in integer mode, as ``gen_top.py`` does, and writes an ``E`` line after every record, so a MON4 record in step is compared field by field with ``check_exact``. The MON4 noise is allowed one step there, because the rounding of the mean of the eight noise values is left open.

Set-up and soft reset
---------------------

The MON4 set-up follows the MON1 steps, with these differences:

- After ``rst_n`` every antenna offers one sample within 2 cycles of the release, and each sample must be taken within 16 cycles. No DMA write may be in flight then.
- Before the carriers are written, every ring register must read its reset value, and each ring's base, size and enable are written and read back. On the first reset ``RING_CFG`` is also written below and above its size range and must read back clamped. Each later ``rst_n`` moves the ring bases by 16 MB.
- The commits must be taken within 5,120 cycles, which allows for 4,096 cycles without a carrier word and one round of ``COMMIT`` reads, and no sample may be taken meanwhile.

A soft reset that ends a segment comes just past the close of a window whose ring takes records, so that its record is on its way to the DMA. The antennas are first brought to the same sample count and stopped. In ``mon4_skew`` and ``mon4_skew_reset`` every soft reset then starts with the first samples of the next segment in the antenna FIFOs, 0, 32, 17 and 5 on antennas 0 to 3. Antenna 0 holds none, so nothing is joined, and ``STATUS.ANT_FULL`` must show antenna 1 alone. These samples must come out first and aligned after the soft reset. During the drain every antenna offers its next sample, and each must be ready in the first cycle after ``SOFT_RESET`` reads 0, unless its FIFO was left full. After the soft reset no DMA response may be outstanding, no record may have started without its descriptor, and every ring must keep its head, tail, configuration and overrun count. Every carrier is then committed again, as in MON1.

The generator writes the case's cycle budget into its plan: the input at the nominal rate with a quarter to spare, 1,200,000 cycles a segment for the set-up, the drain and the last records, and the input gaps. The testbench fails a run that passes its budget, or that has no sample, DMA beat or register response for 2,000,000 cycles.

Antenna modes
-------------

The antenna source runs in lockstep unless a case chooses a staggered mode (bus-functional models note, section Antenna source). ``mon4_skew`` and ``mon4_skew_reset`` use both staggered modes:

- bounded, with each antenna's lag wandering up to 500 cycles and gaps of up to 40 cycles, which mostly keeps the antennas within the lead at which ``tready`` stays high,
- beyond, with lags up to 1,500 cycles (53 samples) and gaps of up to 100 cycles, which takes the leaders to the FIFO bound of 32.

The source's checker requires ``tready`` low on an antenna that is 32 samples ahead of the slowest.

Tests
-----

``mon4_directed`` runs in Verilator, which counts coverage. Every other case runs in the four-state simulator from a random two-state start of the design, as the MON1 cases do, and in Verilator where that simulator is missing. ``mon4_directed_4state`` and ``mon4_directed_xstart`` run the directed case in the four-state simulator from a random two-state start and with every register at x, as their MON1 counterparts do. ``mon4_ber`` runs in Verilator. ``mon4_aligned``, ``mon4_detect_long``, ``mon4_detect_random_long`` and ``mon4_ber`` are in ``make regress``, and the other cases are in ``make test``.

The results given for ``mon4_directed`` to ``mon4_stall`` and for ``mon4_aligned`` were measured with the earlier set-up, which fed zeros until the first frame decisions took the set-up commits. Of the cases added since then, only the two-wave, detection, late5 and urban6 cases have results here, measured on the present design with the present set-up.

.. list-table:: MON4 cases
   :header-rows: 1
   :widths: 13 8 8 27 27 17

   * - test
     - set
     - frames
     - stimulus
     - checks
     - result
   * - ``mon4_directed``
     - test
     - 0.6
     - four carriers on four rings (one base above 4 GB), GMSK and 8PSK at different angles, Eb/N0 20 dB, a frame number that wraps, 600 Hz removed by ``SET_NCO``, memory busy 10 %
     - every record field, hard bits against the sent bits, descriptors, AXI rules
     - pass, 11 records
   * - ``mon4_rings``
     - test
     - 0.7
     - eight carriers on four rings, a 2-slot ring held by slow software, SLVERR on a body and DECERR on a descriptor of another ring with clears, a ring enabled late, memory busy 30 %
     - full bit, ``RING_FULL``, ``RING_DROPS``, stop bit, ``DMA_ERROR``, exact overrun counts, slot and head reused after a clear, no drops on the other rings
     - pass, 20 records, 12 dropped and counted
   * - ``mon4_reset``
     - test
     - 0.4, 0.4, 0.3
     - ``rst_n`` during a DMA burst, then a soft reset during a burst with a full ring, then a drained segment
     - first-cycle register read and one sample on every antenna after each reset, antenna alignment, nothing outstanding after the soft reset, heads, tails and counts kept
     - pass, 20 records in 3 segments
   * - ``mon4_interferer``
     - test
     - 0.5
     - five carriers, an equal-power co-channel interferer at −40° on another TSC, Eb/N0 9 dB
     - records decoded, bit errors at most F m + 3 √(F m) with F = 1.5
     - pass, 34 block and 28 model errors in 2,436 bits (limit 61)
   * - ``mon4_stall``
     - test
     - 0.45
     - five carriers on four rings, Eb/N0 20 dB, antenna 2 alone held for 5,000 cycles in the middle of windows, then antennas 0 and 3 held for 20,000 cycles until the first word after the gap closes a window
     - stall flags against the generator's, ``STATUS.STALLED``, ``IRQ_STATUS.STALL``, ``irq`` and ``STALL_COUNT`` during and after each stall and with the input stopped at the end, as in ``top_stall``
     - not yet run to the end (known issues)
   * - ``mon4_skew``
     - test
     - 0.5
     - five carriers on four rings, Eb/N0 20 dB, memory busy 10 %, antennas bounded from the start and beyond the bound from 0.25 frame, FIFOs preloaded at the soft reset
     - every record field with the antennas staggered, ``tready`` at the FIFO bound, ``STATUS.ANT_FULL`` and the first cycle after the soft reset
     - none recorded
   * - ``mon4_skew_reset``
     - test
     - 0.4, 0.4, 0.3
     - five carriers on four rings, memory busy 20 %, ``rst_n`` with the antennas beyond the bound, then a soft reset with them bounded and the FIFOs preloaded, then a drained segment beyond the bound, each cut while a record is on its way to the DMA
     - as ``mon4_reset``, with the preloaded samples first and aligned after the soft reset
     - none recorded
   * - ``mon4_aligned_frame``
     - test
     - 1.1
     - the scene of ``mon4_aligned``
     - as ``mon4_aligned``, with a record for each of the 280 slots of the first frame
     - none recorded
   * - ``mon4_aligned``
     - regress
     - 2.1
     - all 35 carriers at offset 256 on 32 odd bins and bins 10, 22 and 44, a random burst in every slot, nine carriers a ring on all four rings of 32 slots (one base above 4 GB), Eb/N0 20 dB, timing loop off, memory busy 30 %
     - a record for each of the 560 slots of the first two frames, ``DROP_COUNT`` 0, every record field, the records of one ring in window-close order with ties by carrier number, descriptors and AXI rules
     - pass, 560 records (144, 144, 144 and 128 on rings 0 to 3), none dropped, block 162 and model 151 bit errors in 130,616 bits (limit 272)
   * - ``mon4_ber``
     - regress
     - 0.5
     - the scene of ``make ber-top`` with the offset in the NCO and the loop held
     - record checks and the paired bit-error test (`Test in make regress`_)
     - pass on the present scene
   * - ``mon4_two_wave_agc``
     - test
     - 1.1
     - three carriers, each slot a wanted burst from 0° and a burst of random symbols from −40° (`Two-wave cases`_), C/I 0 dB on one carrier and −6 dB on two, ``AGC`` at reset with every window at its target of −12 dBFS at gain 0
     - record checks, bit-error limit, at most 1,000 bit errors per million on the bursts detected as sent
     - fails, 362 errors in the 3,016 bits of the 12 bursts detected as sent (limit 3), model 0
   * - ``mon4_two_wave_fixed``
     - test
     - 1.1
     - six carriers with the same slots, C/I 0 dB on four and −6 dB on two, the wanted burst at C/I 0 dB 2,771 at the 16-bit input, ``AGC`` off with fixed gain code 26, windows at −5.9 to −5.3 dBFS
     - as ``mon4_two_wave_agc``
     - fails, 1,617 errors in the 8,236 bits of the 37 bursts detected as sent (limit 8), model 0
   * - ``mon4_detect``
     - test
     - 1.1
     - the detection-target scene on 32 carriers, every slot busy, the default midamble set (`Ambiguity on the detection target`_)
     - record checks, at most 0.5 % of the bursts flagged ambiguous
     - passes, 0 of 244 bursts flagged, every record field by field as the model's
   * - ``mon4_detect_random``
     - test
     - 1.1
     - as ``mon4_detect``, with a set of eight midambles drawn at random by the generator and their pseudo-inverses
     - as ``mon4_detect``
     - passes, 0 of 244 bursts flagged, every record field by field as the model's
   * - ``mon4_late5``
     - test
     - 1.0
     - the scene of ``top_late5`` on four antennas with the same channel on each, its six carriers on rings 0 to 3 in turn (`Weak lead path`_)
     - record checks, at most one wrong hard bit in a burst detected as sent, at least 95 % of the bursts detected as sent
     - passes, no wrong bit
   * - ``mon4_urban6``
     - test
     - 1.0
     - the scene of ``top_urban6`` on four antennas, each path from its own direction, the six carriers on rings 0 to 3 in turn (`Urban6 cases`_)
     - as ``mon4_late5``
     - passes, 1 wrong bit
   * - ``mon4_detect_long``
     - regress
     - 4.1
     - the scene of ``mon4_detect`` on another seed
     - as ``mon4_detect``
     - passes, 1 of 1,012 bursts flagged (5 allowed)
   * - ``mon4_detect_random_long``
     - regress
     - 4.1
     - the scene of ``mon4_detect_random`` on another seed, with the same drawn midambles
     - as ``mon4_detect``
     - passes, 0 of 1,012 bursts flagged (5 allowed)

In ``mon4_interferer`` the block makes 1.21 times the model's errors. The comparison of loaded bursts below was made with an earlier model, when the counts were 53 and 45. ``make mon4-front`` runs the case with the back-end tap and compares every loaded burst with the model's window: 13 of 15 are equal within the derotator's rounding, one has a gain one code apart and one took the other side of a marginal TSC decision. The channel estimates agree to −55 dB. The excess sits on one 8PSK burst (carrier 34, frame 1360, slot 0), where the decision-directed combiner has a decision with no slicer margin. The model's combiner on the block's loaded burst and channel codes makes 12 errors there, the block 10 and the model on its own input 3. ``make top-front-random`` does the same for MON1: the sync decision and mid_start agree on 268 of 271 bursts, and by the equalizer's decisions the block makes 4,316 errors against the model's 4,287 on the same 266 bursts. The loaded samples there differ by up to 1.5 LSB on a part of each burst (median −44 dB), where the NCO word switches at a different bank frame.

The descriptor sequence number continues across a soft reset, and dropped records are counted in ``RECORD_COUNT``.

Two-wave cases
--------------

``mon4_two_wave_agc`` and ``mon4_two_wave_fixed`` put the two-wave case of the combiner target at the top level. Every slot holds a normal burst of random modulation and TSC on a single static path from 0°, the same on all four antennas, with a delay uniform within ±1 symbol of the slot start. On the same bin and at the same time a second emitter sends random symbols of the same modulation over the whole burst, with no midamble, from −40°, so antenna a is turned by exp(−jπ·a·sin 40°). A carrier at C/I −6 dB has its wanted burst 4 dB below that of a carrier at 0 dB, so every carrier carries the same total power. White noise is set to Es/N0 20 dB for the weaker wanted burst. The generator refuses the AGC case when the median window power is more than 2 dB from the AGC target, and the fixed-gain case when it is more than 6 dB below full scale.

At the AGC target three carriers are the most that the 16-bit input carries at gain 0, and they still clip 408 input samples. The model sees the same clipped input. We place the carriers at the target at gain 0 because the AGC steps at most 6 dB a frame and a case of about one frame could not wait for it.

The records are held to the model as in every MON4 case. The model runs sync and the channel estimator in the units' integer arithmetic and the combiner in double precision on a covariance that is never saturated. Both cases also run with the zero-error rule, since Es/N0 is 20 dB and no carrier has a neighbour.

The bit-error limit F m + 3 √(F m) is loose here, because the sync method takes the wrong TSC or modulation on about half of the C/I −6 dB bursts (11 of 16 and 8 of 15 in the two cases, and 1 of the 38 bursts at 0 dB), and those bursts lose half their bits in model and block alike. We therefore also hold the block to the requirement directly. On the bursts that the block detected with the sent TSC and modulation, its soft bits may have at most 1,000 errors per million. The combiner target leaves about 26 dB of SINR on this case, where neither modulation makes an error in practice, and 1e-3 is the 8PSK bit-error rate at about 15 dB. The limit therefore leaves 10 dB for the losses of the 7-tap estimate and of the combiner's training, and still stops a combiner that passes the interferer. The model makes no error on these bursts in either case.

Ambiguity on the detection target
---------------------------------

``mon4_detect`` and ``mon4_detect_random`` run the scene of the sync unit's target on 32 carriers on odd bins with empty bins between them, every slot busy, for 1.1 frames. Every burst is a single static path from 0°, with random modulation and TSC and a delay uniform within ±8 symbols. Eb/N0 is 3 dB per antenna for both modulations, so 8PSK slots are 4.77 dB louder. Each carrier has its own offset uniform within ±1 kHz with ``SET_NCO`` 0 and both loop shifts 0, and the timing loop is off (shift 15), as in the rates case. ``mon4_detect`` loads the default midamble set. ``mon4_detect_random`` loads eight sequences that the generator draws at random from its own seed, with the pseudo-inverses that the model computes for ``NUM_TAPS`` 7.

Every record is checked against the model, and the run fails when the count of bursts flagged ambiguous passes 0.5 % of the bursts, rounded down. With about 244 bursts a run may have one flag. This is a check at the limit's expected count, not a measurement of the share. A decision rule that flags a share p of these bursts passes with a probability of 0.99 at p = 0.05 %, 0.91 at 0.2 %, 0.66 at 0.5 % and 0.04 at 2 %. A rule that is to pass on any seed must therefore stay well below the limit. A share with confidence bounds needs the longer runs below.

With the far floor that follows the chosen midamble's sidelobes (sync document, Rules) neither case flags a burst, and the block takes the same decisions as the model's sync, which follows the unit's own integer rules.

``mon4_detect_long`` and ``mon4_detect_random_long`` run the same scenes for 4.1 frames (1,012 bursts each) in ``make regress``, with the same rule, so five flags are allowed. A rule at 0.2 % passes there with a probability of 0.98, at 0.5 % with 0.60 and at 1 % with 0.06. Their counts give the share with one-sided Clopper-Pearson bounds at 95 %: 0.10 % (at most 0.47 %) for the default set and 0 (at most 0.30 %) for the drawn set (``make regress``, run alone on this tree). Each took about 7 processor minutes (435 s and 390 s, 7 million cycles) and 9 to 10 minutes of wall time with two runs side by side.

Each of the four cases of ``make test`` takes one to two and a half processor minutes, generation included: 68 s (``mon4_two_wave_agc``), 72 s (``mon4_two_wave_fixed``), 135 s (``mon4_detect``) and 126 s (``mon4_detect_random``), about 2 million cycles each in the four-state simulator. Generating the 32 carriers takes about half of the detection cases' time.

In ``mon4_aligned`` the windows of nine carriers on one ring close in the same bank frame, and the interface document orders their records by carrier number. The timing loop is off so that every carrier's grid phase stays at 0 and its windows close in the same bank frame as the model's, and the generator refuses the case if a grid phase moves. The simulation of 3.5 million cycles took 1,967 s, of which 877 s were CPU time, on a machine at a load of about 28 on 8 cores, and generating the case took about 4 minutes of CPU time (``make test-mon4_aligned``, with the earlier set-up). The case runs 2.1 frames, the least that holds a record for every slot of two whole frames, so it is in ``make regress``. ``mon4_aligned_frame`` runs the same scene for 1.1 frames in ``make test``, the least that holds every slot of one frame.

BER at the top level
--------------------

``make ber-top`` measures the raw BER of MON4 at the top level against the double-precision model on the same transmitted bursts. It runs ``tb_mon4`` with the plusarg ``+records``, which writes every record that software reads to ``records.txt`` in the case folder, and ``gen_ber_top.py`` scores the soft bytes. The record checks of the testbench run as in every MON4 test, and a run whose record checks fail fails ``make ber-top``.

The scene is built by ``gen_ber_top.py`` on the MON4 case format of ``gen_mon4.py``:

- 32 carriers on odd bins, so that no two are adjacent, with every slot captured. Even carriers are 1 kHz above their bin and odd carriers 1 kHz below, ``SET_NCO`` is 0 and the loop has the recommended gear (ka = 2 for 16 estimates, then kp = 6 and ki = 13).
- GMSK and 8PSK alternate by slot, so that the AGC of a slot sees a steady level. GMSK slots are at −40 dBFS and 8PSK slots are raised by the difference of the two Eb/N0 plus 4.77 dB, so that each modulation has its own Eb/N0 per antenna. The carriers sit 10 dB below the other cases because 32 carriers at −30 dBFS clip the 16-bit input, and the generator refuses a case whose input clips.
- The profiles single, two_path, urban6 and weak_lead take turns every second slot, so that each modulation meets each profile equally often, with static taps, a direction uniform within ±50° and a timing uniform within ±2 symbols. urban6 has the longest delay spread, 5 symbols.
- The timing loop is off (``TIMING_LOOP.shift`` 15), because the profiles move the strongest lag by up to a symbol from one burst to the next.

Bits are counted as follows:

- A soft byte is an error when its sign differs from the sent bit, and a soft byte of 0 is an error. The model is scored by the same rule on its own soft values.
- A record with a different number of bits than were sent (the other modulation) counts half its bits wrong.
- The first 96 slots (12 frames) of each carrier are counted apart, because the loop needs them to pull in from ±1 kHz and settle to its tracking noise in this scene (carrier recovery document, section Loop design study). They are reported but not judged.
- A required record that does not arrive fails the run.

The reference is the model's double-precision path (``toplevel.run`` without ``integer_bank``) on the same 16-bit antenna words, which the generator compares with the words the testbench feeds. Its bank uses the unquantized prototype, its AGC, NCO and resampler work in floating point and round only to the 12-bit carrier words, and its back end (sync, channel estimator with the unquantized pseudo-inverse, combiner, prefilter, equalizer and demapper) is in double precision. Its loops run on its own estimates. The expected records of the record checks come from ``top_model.py``, which runs the bank, AGC, NCO, resampler, sync and channel estimator in their integer modes and the rest of the back end in double precision. The BER figures never use that run.

The model is run three times on the same bursts: at the operating point and 0.5 dB either side, with only the noise scaled. Its slope s is the change of log10 BER between the two outer runs per dB, and the gap is log10(block errors / model errors) / s. The model's Eb/N0 at 1e-2 is found from the same slope. The interval is the 2.5 and 97.5 percentiles of 1,000 bootstrap draws of whole carriers, with the slope drawn again each time. We draw carriers, not bursts, because a carrier's loop ties its bursts together. ``make ber-top`` fails when the interval lies above 0.3 dB, when the model's 1e-2 point is more than 0.5 dB from the operating point, or when a record is missing.

Operating points
~~~~~~~~~~~~~~~~

We placed the operating points with ``gen_ber_top.py sweep DIR 9101 16 16 STEP... --ebn0 6.8 10.5`` (16 carriers, 16 frames, the loop gear, slots counted from 96 on, about 246 settled bursts of each modulation). The model's settled GMSK BER was 1.87e-2 at 4.0 dB, 1.31e-2 at 4.5 dB, 9.81e-3 at 5.0 dB, 7.11e-3 at 5.5 dB and 5.40e-3 at 6.0 dB, so GMSK runs at 5.0 dB. Its settled 8PSK BER was 1.55e-2 at 11.2 dB, 1.15e-2 at 11.7 dB, 1.06e-2 at 12.2 dB, 9.67e-3 at 12.7 dB and 8.27e-3 at 13.2 dB, so 8PSK runs at 12.5 dB. The 8PSK slope there is about 0.1 decades per dB against 0.26 between 11.2 and 11.7 dB, because of the detection floor described below, so its gap in dB will have a wide interval.

The first case of ``make ber-top`` (seed 9101, 32 carriers, 16 frames, ``gen_ber_top.py case DIR 9101 16 32 --ebn0 5.0 12.5``) then gave a settled GMSK BER in the model of 2.00e-2, 1.43e-2 and 9.57e-3 at 4.5, 5.0 and 5.5 dB, which puts its 1e-2 point 0.48 dB above the operating point. Its settled 8PSK BER was 1.39e-2, 1.14e-2 and 1.27e-2 at 12.0, 12.5 and 13.0 dB, so on that case the 8PSK slope is too flat for the operating-point rule. Generating the case took 27 min 47 s of processor time. The simulation was not run.

Before the profiles were spread over both modulations, every 8PSK burst was on two_path or weak_lead and every GMSK burst on single or urban6. GMSK then ran at 6.8 dB, and 8PSK at 10.5 dB, near 2e-2, because the model's settled 8PSK BER stayed near 1.4e-2 above 11 dB even with the offset in the NCO and the loop held.

Before the gear the model's 8PSK BER stayed near 4e-2 from 11 to 14 dB, because the loop took a quarter of every noisy estimate and its word wandered by 200 to 300 Hz. The carrier recovery document, section Loop design study, has the measurements behind the gear.

8PSK floor in the model
~~~~~~~~~~~~~~~~~~~~~~~

We traced the model's 8PSK errors on this scene with the offset in the NCO and the loop held (``--preset --hold``), so that the loop plays no part. ``make ber-floor`` runs ``dv/ber/floor.py`` on seed 9101, 6 frames and 32 carriers at 8PSK Eb/N0 12, 14 and 20 dB, with GMSK 3.7 dB lower as the operating points were spaced before this study. It scores every 8PSK record of the double-precision model against the sent bits and sorts each burst by its outcome, in this order: no burst, wrong modulation (a record with the other bit count, counted half wrong), wrong TSC, timing more than half a sample from the true delay, and detected right. It then decodes every burst again with one part of the receiver replaced at a time:

.. list-table:: Steps of the study
   :header-rows: 1
   :widths: 16 84

   * - step
     - receiver
   * - model
     - the model's own record
   * - sync
     - true modulation and TSC, and the 7-tap LS placement that leaves the least of the noise-free burst outside it, with the LS estimate from the midamble
   * - taps
     - as sync, with the true 7 taps per stream and the residual covariance of the window against them
   * - ls9, ls11
     - as sync, with an LS estimate of 9 or 11 taps per stream (model only)
   * - taps11
     - as taps, with 11 true taps per stream
   * - mrc7, mrc
     - the combiner replaced by maximum-ratio combining on the true 7 or 11 taps
   * - mlse
     - as taps, with a full-state MLSE (262,144 states) in place of the DDFSE, on the first 10 bursts of each profile
   * - bypass
     - the front end bypassed: a burst-level window of ``make ber`` with the same profile, direction and timing through the model receiver
   * - bypass_sync
     - as bypass, with true modulation, TSC and placement

The true taps are fitted over the whole burst to the model's windows of the same scene without noise, scaled by the gain ratio of the two runs and taken over the slot's own samples.

Profiles of the scene
^^^^^^^^^^^^^^^^^^^^^

The first finding was in the scene itself. The profile stepped with every slot, and so did the modulation, both from the parity of slot plus carrier, so every 8PSK burst was on two_path or weak_lead and every GMSK burst on single or urban6. The profile now steps every second slot (``((slot + carrier) // 2 + frame) mod 4``), so both modulations meet all four profiles equally often. The tables below give the scene before this change (measured by ``floor.py run DIR --profiles two_path,weak_lead`` with the former profile rule, the MLSE then on the first 24 bursts) and after it (``make ber-floor``).

Scene as it was
^^^^^^^^^^^^^^^

.. list-table:: 8PSK BER by outcome, 374 bursts per profile, share of each outcome in the profile's BER
   :header-rows: 1
   :widths: 10 12 12 16 16 16 18

   * - Eb/N0
     - profile
     - BER
     - wrong modulation
     - wrong TSC
     - detected right
     - no burst, timing off
   * - 12 dB
     - two_path
     - 7.16e-3
     - 3 bursts, 4.0e-3
     - 2 bursts, 2.8e-3
     - 369 bursts, 3.6e-4
     - none
   * - 12 dB
     - weak_lead
     - 2.41e-2
     - 5 bursts, 6.7e-3
     - 8 bursts, 1.1e-2
     - 361 bursts, 6.8e-3
     - none
   * - 14 dB
     - two_path
     - 6.72e-3
     - 3 bursts, 4.0e-3
     - 2 bursts, 2.7e-3
     - 369 bursts, 0
     - none
   * - 14 dB
     - weak_lead
     - 1.99e-2
     - 5 bursts, 6.7e-3
     - 8 bursts, 1.1e-2
     - 361 bursts, 2.6e-3
     - none
   * - 20 dB
     - two_path
     - 6.82e-3
     - 3 bursts, 4.0e-3
     - 2 bursts, 2.8e-3
     - 369 bursts, 0
     - none
   * - 20 dB
     - weak_lead
     - 1.76e-2
     - 5 bursts, 6.7e-3
     - 8 bursts, 1.1e-2
     - 361 bursts, 8.5e-5
     - none

The floor of 1.22e-2 at 20 dB is 18 bursts of 748 that sync decides wrongly, the same bursts at every Eb/N0. Eight are taken as GMSK TSC 0 (five of them TSC 7 bursts), and ten as another 8PSK TSC (nine as TSC 5, from TSC 7, 2 and 6). Each is placed 2 to 12 symbols from the burst. A wrong TSC leaves nearly half the bits wrong, and a wrong modulation counts half.

.. list-table:: 8PSK BER by step, scene as it was (two_path, weak_lead)
   :header-rows: 1
   :widths: 16 28 28 28

   * - step
     - 12 dB
     - 14 dB
     - 20 dB
   * - model
     - 7.16e-3, 2.41e-2
     - 6.72e-3, 1.99e-2
     - 6.82e-3, 1.76e-2
   * - sync
     - 1.77e-4, 3.87e-3
     - 0, 1.08e-4
     - 0, 0
   * - taps
     - 0, 1.69e-4
     - 0, 0
     - 0, 0
   * - ls11
     - 2.01e-2, 3.70e-2
     - 5.53e-3, 1.16e-2
     - 0, 0
   * - taps11
     - 7.7e-6, 3.07e-4
     - 0, 0
     - 0, 0
   * - mrc
     - 0, 4.53e-4
     - 0, 0
     - 0, 0
   * - mrc7
     - 0, 3.23e-4
     - 0, 0
     - 0, 0
   * - mlse (13 and 11 bursts)
     - 0, 0
     - 0, 0
     - 0, 0
   * - bypass
     - 1.34e-3, 1.74e-2
     - 2.68e-3, 1.52e-2
     - 1.34e-3, 9.63e-3
   * - bypass_sync
     - 0, 2.30e-3
     - 0, 5.4e-5
     - 0, 0

With the right detection the BER falls to 1e-4 or less from 14 dB on both profiles, so nothing after sync floors. The burst-level windows of ``make ber`` show the same misses without the front end. Sync alone on such windows (8PSK, weak_lead, 400 bursts, directions within ±50°, timing within ±2 symbols, ``floor.py detect``) took 5 or 6 bursts wrongly at 3, 6, 12, 20 and 40 dB, 4 of them a TSC 7 burst taken as TSC 5. The misses therefore come from sync's window metric over this training set on these channels. Neither the front end, the levels of the scene nor the loop causes them.

Scene with every profile
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table:: 8PSK BER by outcome, 187 bursts per profile (``make ber-floor``)
   :header-rows: 1
   :widths: 10 12 12 16 16 16 18

   * - Eb/N0
     - profile
     - BER
     - wrong modulation
     - wrong TSC
     - detected right
     - timing off
   * - 12 dB
     - single
     - 0
     - none
     - none
     - 187 bursts, 0
     - none
   * - 12 dB
     - two_path
     - 5.46e-3
     - 1 burst, 2.7e-3
     - 1 burst, 2.8e-3
     - 185 bursts, 3.1e-5
     - none
   * - 12 dB
     - urban6
     - 1.27e-2
     - none
     - 1 burst, 2.9e-3
     - 180 bursts, 8.5e-3
     - 6 bursts, 1.4e-3
   * - 12 dB
     - weak_lead
     - 1.89e-2
     - none
     - 4 bursts, 1.1e-2
     - 183 bursts, 7.9e-3
     - none
   * - 14 dB
     - single
     - 0
     - none
     - none
     - 187 bursts, 0
     - none
   * - 14 dB
     - two_path
     - 5.49e-3
     - 1 burst, 2.7e-3
     - 1 burst, 2.8e-3
     - 185 bursts, 0
     - none
   * - 14 dB
     - urban6
     - 4.12e-3
     - none
     - 1 burst, 3.0e-3
     - 180 bursts, 9.5e-4
     - 6 bursts, 2.2e-4
   * - 14 dB
     - weak_lead
     - 1.32e-2
     - none
     - 4 bursts, 1.1e-2
     - 183 bursts, 2.6e-3
     - none
   * - 20 dB
     - single
     - 0
     - none
     - none
     - 187 bursts, 0
     - none
   * - 20 dB
     - two_path
     - 5.47e-3
     - 1 burst, 2.7e-3
     - 1 burst, 2.8e-3
     - 185 bursts, 0
     - none
   * - 20 dB
     - urban6
     - 2.97e-3
     - none
     - 1 burst, 3.0e-3
     - 180 bursts, 0
     - 6 bursts, 0
   * - 20 dB
     - weak_lead
     - 8.11e-3
     - none
     - 3 bursts, 8.0e-3
     - 184 bursts, 9.2e-5
     - none

No burst was found empty. The six urban6 bursts with their timing off are decoded as well as the others, because the composite peak of that profile is flat. Over the four profiles the BER is 9.27e-3 at 12 dB, 5.71e-3 at 14 dB and 4.14e-3 at 20 dB. At 20 dB every step from sync on is free of errors on every profile, and bypass leaves 5.49e-3 on weak_lead.

.. list-table:: 8PSK BER by step at 12 dB, 187 bursts per profile (``make ber-floor``)
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - step
     - single
     - two_path
     - urban6
     - weak_lead
   * - model
     - 0
     - 5.46e-3
     - 1.27e-2
     - 1.89e-2
   * - sync
     - 0
     - 0
     - 9.70e-3
     - 3.13e-3
   * - taps
     - 0
     - 0
     - 1.08e-4
     - 2.00e-4
   * - ls9
     - 0
     - 1.83e-3
     - 2.13e-2
     - 1.22e-2
   * - ls11
     - 2.2e-4
     - 2.11e-2
     - 5.32e-2
     - 3.98e-2
   * - taps11
     - 0
     - 3.1e-5
     - 7.22e-4
     - 3.84e-4
   * - mrc
     - 0
     - 0
     - 1.08e-4
     - 5.69e-4
   * - mrc7
     - 0
     - 0
     - 2.46e-4
     - 3.84e-4
   * - mlse (10 bursts each)
     - 0
     - 0
     - 0
     - 0
   * - bypass
     - 0
     - 5.41e-3
     - 1.80e-3
     - 8.68e-3
   * - bypass sync
     - 0
     - 0
     - 2.69e-3
     - 1.94e-3

.. list-table:: 8PSK BER by step at 14 dB, 187 bursts per profile (``make ber-floor``)
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - step
     - single
     - two_path
     - urban6
     - weak_lead
   * - model
     - 0
     - 5.49e-3
     - 4.12e-3
     - 1.32e-2
   * - sync
     - 0
     - 0
     - 2.89e-3
     - 4.61e-4
   * - taps
     - 0
     - 0
     - 0
     - 0
   * - ls9
     - 0
     - 0
     - 5.29e-3
     - 1.18e-3
   * - ls11
     - 4.6e-5
     - 2.30e-3
     - 2.45e-2
     - 1.86e-2
   * - taps11
     - 0
     - 0
     - 0
     - 0
   * - mrc
     - 0
     - 0
     - 0
     - 0
   * - mrc7
     - 0
     - 0
     - 0
     - 0
   * - mlse (10 bursts each)
     - 0
     - 0
     - 0
     - 0
   * - bypass
     - 0
     - 0
     - 2.64e-3
     - 1.35e-2
   * - bypass sync
     - 0
     - 0
     - 1.08e-4
     - 1.84e-4

Conclusions
^^^^^^^^^^^

We draw these conclusions:

- The profile stepping was a defect of the scene and is fixed. The operating points were placed again on the new scene (`Operating points`_).
- What is left of the floor is blind detection, a method of the sync unit. Its window metric over this training set takes 2 of 187 two_path bursts, 3 or 4 of 187 weak_lead bursts and 1 of 187 urban6 bursts for another TSC or for GMSK, at every Eb/N0 we ran. A remedy needs either the sync unit's RTL or another training set, which every test would follow, so we made no change and reported the figures for review.
- The structure that the requirements fix does not limit 8PSK at 1e-2 on these profiles. With the right detection and the true 7 taps per stream, the DDFSE's 8 states leave at most 2.0e-4 at 12 dB and no error at 14 dB on any profile. Longer true channels, maximum-ratio combining and the full-state MLSE do no better within these counts. Longer LS estimates are worse, because the 26-symbol midamble leaves 27 − L observations.
- On urban6 the 7-tap LS estimate costs most of the rest (9.70e-3 against 1.08e-4 with the true taps at 12 dB). Through the front end it costs more than on burst-level windows (2.69e-3 there), so the longer response of the bank and the resampler adds to the estimate's error.

The double-precision model therefore reaches 1e-2 for 8PSK on single (no error from 12 dB), on two_path (5.5e-3 from 12 dB, the floor of its two misdetected bursts) and on urban6 (at about 12.4 dB, interpolated in log BER between 12 and 14 dB). On weak_lead it reaches 1e-2 only between 14 and 20 dB (1.32e-2 and 8.11e-3), and its floor is that of its misdetected bursts, 8.0e-3 to 1.1e-2. Over the four profiles it is already below 1e-2 at 12 dB with the loop held, and extrapolation from 12 and 14 dB puts the crossing at about 11.7 dB.

Results
~~~~~~~

The figures below are from the scene before the loop gear (6 frames, 24 slots of pull-in, kp = 2 and ki = 5, 8PSK at 14 dB), and ``make ber-top`` has not completed on the present scene. We ran the first case of ``make ber-top`` (seed 9101, 32 carriers, 6 frames, 1,496 records) on the MON4 top and model of that time, with ``SEED`` 1, by the target's own commands issued one at a time, with the model runs beside the simulation. The second case (seed 9102) and the target as a whole were not run for lack of time. The simulation took 3,343 s for about 10.3 million cycles, with two jobs on a loaded machine, and generating the case and the three model runs took about 19 minutes more.

.. list-table:: MON4 raw BER at ±1 kHz on the multipath profiles, settled slots (364 bursts of each modulation)
   :header-rows: 1
   :widths: 12 10 14 14 28 22

   * - modulation
     - Eb/N0
     - block
     - model
     - gap (95 % interval)
     - model slope, 1e-2 point
   * - GMSK
     - 6.8 dB
     - 1.144e-2
     - 1.127e-2
     - +0.03 dB (−0.02 to +0.11)
     - 0.199 decades/dB, 7.06 dB
   * - 8PSK
     - 14.0 dB
     - 4.135e-2
     - 4.226e-2
     - −0.15 dB (−0.39 to +0.02)
     - 0.064 decades/dB, none (23.8 dB by the slope)

During pull-in (the first 24 slots of each carrier) the block had a GMSK BER of 4.82e-2 against the model's 4.71e-2, and an 8PSK BER of 0.138 against 0.138.

The record checks failed on three records, so the run failed on them as well. Two are the gains of carrier 23 in frame 2401006: after 5 clipped samples in slot 0 of the frame before, the block stepped slot 0 down by ``AGC.step`` (32 to 20) and the model stepped slot 1 down instead. The model counted clips over the bank frames at the slot's own gain instead of over the measured samples, so a clip in a slot's tail stepped the next slot down, as in the MON1 ``top-rates`` run. The model now counts clipped words over ``guard_open`` to ``guard_close - 1``, and the run has not been repeated. The third is an EVM 4.8 dB better than the model's on one 8PSK burst (carrier 25, frame 2415255, slot 2) whose other fields agree.

GMSK meets the target with its whole interval below 0.3 dB. For 8PSK the block is no worse than the model, but the model is at 4e-2, not 1e-2, and its slope is a third of the GMSK slope, so the figure does not answer the target as stated. ``make ber-top`` fails on the operating-point rule for 8PSK for that reason.

Test in make regress
~~~~~~~~~~~~~~~~~~~~

``make test-mon4_ber`` runs the same bench for half a frame (seed 9201, 32 carriers, 88 records) in Verilator. It is part of ``make regress``, not of ``make test``. ``SET_NCO`` is set to each carrier's offset and the loop is held (kp = ki = 0), so no slot goes to pull-in and block and model derotate every burst with the same word. GMSK runs at 5.0 dB and 8PSK at 12.5 dB. Two runs took 522 and 565 s with two jobs on a loaded machine, most of it in the simulator (about 1.2 million cycles), and must also pass its record checks.

At these points the block and the model agree on nearly every burst, and the errors of both sit on a few bursts that fail whole. A burst decoded as the other modulation counts half its bits, which gives the 174 and 58 errors seen below. We therefore hold the block to the model by a paired test rather than by the slope:

- d is the block's errors less the model's on each burst, and the excess is the sum of d.
- Under the null that block and model are exchangeable on every burst, each d is as likely to take either sign. The test draws 100,000 sign patterns and fails when the chance of an excess at least as large as the measured one is below 0.001.
- A block equal to the model therefore fails with a probability of 0.1% per modulation, within the precision of the draws.

To see what the test detects, we added errors to the block's bursts at random (binomial, a fixed fraction of the model's BER on every burst) in the records of seed 9201 and of a second run on seed 9202, and counted the failures in 200 trials.

.. list-table:: Share of failing trials with extra block errors
   :header-rows: 1
   :widths: 16 20 16 16 32

   * - modulation
     - extra errors
     - seed 9201
     - seed 9202
     - gap at the model's slope
   * - GMSK
     - 14 %
     - 0.02
     - 0.00
     - 0.3 dB
   * - GMSK
     - 30 %
     - 0.94
     - 0.58
     - 0.6 dB
   * - GMSK
     - 50 %
     - 1.00
     - 0.99
     - 0.95 dB
   * - 8PSK
     - 5 %
     - 0.96
     - 0.32
     - not defined
   * - 8PSK
     - 10 %
     - 1.00
     - 0.94
     - not defined

The GMSK slope, 0.186 decades per dB, is from the model on the same scene over 3 frames (seed 9301, 32 carriers) at 4.5, 5.0 and 5.5 dB, where it gave 2.78e-2, 2.24e-2 and 1.81e-2. The 8PSK BER of that run does not fall over the same span (8.2e-3, 7.8e-3 and 8.7e-3), so an 8PSK gap in dB has no meaning here. The test stops a GMSK regression of about 0.6 dB and an 8PSK regression of a tenth more errors. A gap of 0.3 dB is below what half a frame can resolve and is left to ``make ber-top``.

On seed 9201 the block made 132 GMSK errors against the model's 133 (7 bursts differ) and 383 8PSK errors against 377 (1 burst differs), with chances of 0.62 and 0.50 under the null. Seed 9202 gave 98 against 99 and 176 against 174.

The figures above are from the scene before the profiles were spread over both modulations. On the present scene seed 9201 gave 97 GMSK errors against the model's 88 (8 bursts differ, chance 0.16) and 195 8PSK errors against 204 (3 bursts differ, chance 0.88), and the test passed with 147,063 checks on 88 records (``make test-mon4_ber``, 11 min 15 s with the testbench build).

Detection rates
===============

The detection target is measured at the top level of both builds by ``make top-rates`` (MON1) and ``make top-rates-mon4`` (MON4), which run outside ``make test``. Each runs a ``rates`` case through its testbench with ``+dump``, so every record is checked against the model as in the other tests. ``rates.py`` then counts the dumped decisions against the transmitted bursts. A burst is right when it is not flagged no burst, its modulation and TSC are right, and its timing is within half a sample (128/256) of the true delay, which the generator takes from the noiseless channel as the sync document defines it.

Case
----

- All 35 carriers and every slot, Eb/N0 3 dB per antenna for both modulations (8PSK slots 4.77 dB louder).
- Static single path, random modulation and TSC, and a delay drawn uniformly within ±8 symbols for every burst. In MON4 every burst also has its own direction within ±50°.
- Every carrier has its own offset, drawn uniformly within ±1 kHz, with ``SET_NCO`` 0 and both frequency loop shifts at 0. The loop is therefore off, and every burst reaches the sync with the whole offset of its carrier.
- ``TIMING_LOOP.shift`` is 15, which keeps the grid phase at 0, so the record's timing is the burst position. The generator refuses the case if the model's grid phase moves.
- MON1 carriers are all at offset 256, so every window closes together. MON4 carriers are staggered by 17 quarter symbols and spread over four rings of 256 slots, because the testbench needs the records of one ring to close at least 256 samples apart.

Bursts are counted where the block delivered the record, and the model is scored on the same bursts. ``rates.py`` fails when a required record is missing from the dump.

Adjacent carriers
-----------------

The 35 carriers do not fit on the 32 odd bins, so three of them sit on even bins (10, 22 and 44). The nine carriers on and beside those bins have a neighbour of equal power one bin away, and the neighbour's spectrum passes the prototype's transition band. The target's condition has no such neighbour, so we state the target on the 26 carriers whose neighbouring bins are empty ("clear") and report the nine others as a separate figure with no target. ``rates.py`` takes the groups from the bins in the case's carrier settings.

Each figure is given with one-sided Clopper-Pearson bounds at 95 %. The target is met at that confidence when the lower bound reaches 99.5 % and missed when the upper bound stays below it. A block with no wrong burst needs 598 bursts for the first, and a block at the model's one-antenna share (about 99.1 %) needs some 1,900 for the second. MON1 therefore runs 10.3 frames (2,835 records, 2,106 bursts on clear carriers) and MON4 4.3 frames (1,160 records, 862 on clear carriers). The run fails when the share on the clear carriers is below 99.5 %, and on any record check.

Results
-------

.. list-table:: Timing, modulation and TSC right and not flagged no burst, Eb/N0 3 dB
   :header-rows: 1
   :widths: 26 10 12 12 20 8 12

   * - figure
     - bursts
     - block
     - model
     - block, 95 % bounds
     - target
     - measured by
   * - MON4, clear carriers
     - 862
     - 100.00 %
     - 100.00 %
     - 99.65 % to 100 %
     - 99.5 %
     - ``make top-rates-mon4``
   * - MON4, adjacent carriers
     - 298
     - 100.00 %
     - 100.00 %
     - 99.00 % to 100 %
     - none
     - ``make top-rates-mon4``
   * - MON1, clear carriers
     - 2,106
     - 99.15 %
     - 99.15 %
     - 98.74 % to 99.45 %
     - 99.5 %
     - ``make top-rates``
   * - MON1, adjacent carriers
     - 729
     - 92.73 %
     - 92.73 %
     - 90.95 % to 94.25 %
     - none
     - ``make top-rates``

MON4 meets the target at 95 % confidence. All 1,160 records of the 4.3 frames arrived on the four rings with no drop, and the block and the model took the same detection decision on every burst. One record failed its checks (carrier 27, frame 31, slot 0, an 8PSK burst at 6.5 dB SNR with 10 training errors and an EVM of -5.9 dB where the model has 0 and -9.8 dB), so the run fails. The run took 3,058 s, of which 1,601 s were CPU time on a loaded machine.

MON1 misses the target at 95 % confidence, and the model misses it with the same bursts. All 18 wrong bursts on clear carriers are GMSK (98.30 % right against 100 % on 8PSK): 9 were flagged no burst, 9 had the timing more than half a sample off and one each had the wrong modulation or TSC (a burst can fail more than one). This is the sync unit's one-antenna figure (98.80 % at the burst level), so the top level adds no loss. Beside a neighbour GMSK falls to 86.48 %, mostly by timing (33 bursts) and no burst (27). All 2,835 records came with 280 slots a frame sustained over 10.3 frames with every window aligned, and the block took every detection decision as the model did. One record failed its checks, so the run fails: carrier 16, frame 22, slot 7 had gain 20 where the model had 25, after a clip in the tail of frame 21 slot 7. The block followed the scheduler document (32 − 12). The model counted that clip for the next slot and has since been fixed, and the run has not been repeated. The run took 5,296 s, of which 3,141 s were CPU time on a loaded machine.

Prototype and adjacent carriers
-------------------------------

The reference prototype is -1.2 dB at 120 kHz and -10.9 dB at 150 kHz, so the skirt of a neighbour 200 kHz away passes from about 60 kHz from the wanted carrier's centre. We checked in the model whether a prototype of the same length does better, on the MON1 layout of the rates case with another seed (8 frames at Eb/N0 3 dB, offsets within 1 kHz, 1,638 bursts on clear carriers and 567 on adjacent ones).

.. list-table:: MON1 model, Kaiser-windowed sinc of 768 taps
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - prototype
     - response at 100 kHz
     - image rejection
     - adjacent carriers right
     - clear carriers right
     - median SNR adjacent, clear
     - 8PSK BER clear, 10 dB
   * - cutoff 140 kHz, beta 11 (reference)
     - -0.07 dB
     - 107.2 dB
     - 95.06 %
     - 98.90 %
     - 5.26 dB, 6.40 dB
     - 1.23 %
   * - cutoff 120 kHz, beta 11
     - -1.18 dB
     - 110.7 dB
     - 98.41 %
     - 98.72 %
     - 6.16 dB, 6.83 dB
     - 1.42 %
   * - cutoff 110 kHz, beta 7
     - -2.39 dB
     - 79.4 dB
     - 98.77 %
     - 98.72 %
     - 6.58 dB, 7.01 dB
     - not run

A cutoff of 120 kHz removes most of the detection loss beside a neighbour, and the clear carriers stay within the sample's noise. It is not free, because the narrower passband adds intersymbol interference: on clear carriers with no carrier offset at Eb/N0 10 dB (3 frames, 291 8PSK bursts), the 8PSK raw BER rises from 1.23 % to 1.42 %. We therefore keep the reference prototype for the tests. A user whose carriers sit on adjacent bins can trade some 8PSK BER on clear carriers for detection beside a neighbour by loading a narrower prototype.
