Slot scheduler and burst memory
===============================

The scheduler keeps a TDMA frame model for each of the 35 carriers, counted in quarter symbols of the carrier's resampled stream. From it we send the guard strobes to the front end, open and close the capture windows, measure each slot's power and clip count, set the AGC gain per (carrier, slot), and hand one job descriptor per captured window to sync, in order of window close. The burst memory holds the windows: buffer A for even slots and buffer B for odd slots, each with one region of 376 samples per carrier.

The unit is ``pyr_scheduler #(NumAnt)`` in ``rtl/scheduler``, with ``NumAnt`` 1 (MON1) or 4 (MON4). It contains:

- ``pyr_sched_config``, the leads and window geometry derived from the global register fields,
- ``pyr_sched_frame``, the frame model, commit decisions, window openings and strobe points,
- ``pyr_sched_window``, the region states, sample indices, drops and suppressions,
- ``pyr_sched_data``, the sample delay and the power of each word,
- ``pyr_sched_agc``, the measurement per region, the gain table, the finalizer and the strobe outputs,
- ``pyr_sched_dispatch``, the job order queue, the window context store and the descriptor output,
- ``pyr_burst_memory``, the two buffers, the writer and the three read clients.

.. code-block:: text

   resamp_sched_word -> S1 phase -> S2/S3 positions -> S4 points -> S5 frame state -> S6 regions -> S7 measure, write
                                                                         |                 |             |
                                                        take, FRAME_NOW -+     drop, acquire +   strobes -+
                                                                                             close -> queue -> finalizer (divide, dB, AGC) -> dispatch -> sched_sync_job

Every stage holds its state in flops and reads and writes it in the same cycle, so two words of one carrier in consecutive cycles need no bypass, with one exception described under `Commits`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 22 36

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock, asynchronous reset (active low)
   * - ``regs_dp_clear``, ``regs_dp_drain``
     - in
     - 1, 1
     - soft reset of all control state, no new windows
   * - ``resamp_sched_valid``, ``resamp_sched_word``
     - in
     - ``carrier_word_t``
     - resampled stream, at most one word a cycle, 2 quarter symbols a word, ``frame_tag`` the bank frame mod 8
   * - ``chan_sched_frame_count``
     - in
     - 59 bits
     - bank frames the channelizer has scanned, for the timestamp
   * - ``nco_sched_freq_now``
     - in
     - [35][32]
     - NCO word in force per carrier (the NCO's ``nco_regs_freq_now``)
   * - ``regs_sched_cfg``
     - in
     - ``global_config_t``
     - global fields (``enable``, table bank and taps, AGC, window, guard)
   * - ``regs_sched_active``, ``regs_sched_shadow``
     - in
     - ``carrier_settings_t [35]``
     - active and shadow sets
   * - ``regs_sched_commit_pending``
     - in
     - 35
     - ``COMMIT`` bits
   * - ``sched_regs_commit_take``, ``sched_regs_commit_carrier``
     - out
     - 1, 6
     - commit taken, one a cycle
   * - ``sched_regs_bank_acquire``, ``_bank``
     - out
     - 1, 1
     - a window opened on this table bank
   * - ``sched_regs_frame_now``
     - out
     - [35][25]
     - ``{frame, slot}`` of each carrier's last word
   * - ``sched_regs_drop``, ``sched_regs_suppress``, ``sched_regs_clip``, ``sched_regs_stall``
     - out
     - 1 each
     - event pulses for the counters
   * - ``sched_regs_stalled``
     - out
     - 1
     - the input is stalled, for ``STATUS``
   * - ``sched_chan_strobe_valid``, ``sched_chan_strobe``
     - out
     - ``guard_strobe_t``
     - strobe to the channelizer
   * - ``sched_nco_strobe_valid``, ``sched_nco_strobe``
     - out
     - ``guard_strobe_t``
     - strobe to the NCO
   * - ``sched_resamp_strobe_valid``, ``sched_resamp_strobe``
     - out
     - ``guard_strobe_t``
     - strobe to the resampler
   * - ``sched_sync_job_valid`` / ``_ready``, ``sched_sync_job_desc``
     - out / in
     - ``job_desc_t``
     - jobs in order of window close
   * - ``sync_sched_release_valid``, ``_region``
     - in
     - ``region_t``
     - release token from sync (no-burst jobs)
   * - ``load_sched_release_valid``, ``_region``
     - in
     - ``region_t``
     - release token from the loader
   * - ``X_bmem_rd_valid`` / ``_ready``, ``X_bmem_rd_req``
     - in / out
     - ``bmem_read_t``
     - read request of client X (``sync``, ``est``, ``load``)
   * - ``bmem_X_rd_valid``, ``bmem_X_rd_data``
     - out
     - ``ant_iq_t``
     - read response of client X, antennas a build lacks are zero

Frame model
-----------

Word n of carrier c since the last reset is at stream quarter symbol ``phase = 2n mod 5000``. Its frame position is ``p = (phase - offset) mod 5000``, where ``offset`` is ``frame_offset`` of the active set (values 5000 to 8191 are taken less 5000). The word holds quarter symbols p and p + 1, and we say it covers point X when ``(X - p) mod 5000`` is 0 or 1. Every point of the frame is covered by exactly one word, and the word at or just before a point stands for it. This is the round-down rule, and ``(X - p) mod 5000`` is the ``half_sample`` of a slot start.

The word covering point 0 is the first word of a frame, and the word covering ``625 s - 1`` or ``625 s`` is the first of slot s. FRAME_NOW shows the frame and slot of a carrier's last word.

The points are derived from the global fields. ``GUARD`` is clamped to 24 to 624, so that every strobe falls in the slot before the one it names.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - point
     - position
   * - slot s starts
     - ``625 s``
   * - window of slot s opens
     - ``625 s - 4 WINDOW.pre``
   * - channelizer strobe for slot s
     - ``625 s - (625 - GUARD + LeadChanQsym)``
   * - NCO strobe for slot s
     - ``625 s - (625 - GUARD + LeadNcoQsym)``
   * - resampler strobe for slot s
     - ``625 s - (625 - GUARD + LeadResampQsym)``
   * - commit decision D
     - ``5000 - max(4 WINDOW.pre, 625 - GUARD + LeadChanQsym)``

At the defaults (pre 20, GUARD 616) the window of slot 0 opens at 4920, which is also D, and the strobes for slot 0 come at 4967, 4975 and 4987. With a window that opens less than 9 symbols before the slot, D is the channelizer strobe instead, so that the front end always switches settings at the strobe after the decision.

Each event is taken at the first word at or after its point, so that a change of ``WINDOW`` or ``GUARD`` that moves a point past a carrier's position delays the event instead of losing it. A word is in the zone of a point of slot s when its position, advanced by the point's lead (``4 WINDOW.pre`` for the opening, the strobe leads above), lies in ``[625 s - 1, 625 s + 623]`` modulo 5000, so the zone of slot 0 is 4999 and 0 to 623. It is in the decision zone when ``D - 1 <= p <= 4998``, which starts, like every other zone, with the word that covers its point. Words advance 2 quarter symbols at a time, so without a geometry change the first word in a zone is the word that covers its point, and a zone is entered late only after a change that moved the point behind the carrier's position.

Each carrier keeps three fields: ``decided`` (the commit for the frame that starts at the next point 0 has been decided), ``next_slot`` (the slot whose window opens next) and ``frame_next`` (the number of the frame that starts at the next point 0). For a word at position p:

1. If ``decided`` is clear and the word is in the decision zone, the commit decision is made as described under `Commits`_. Before its first decision after a reset, a carrier decides only on the word that covers D. If a commit is taken, the rest of the word uses the new offset and settings.
2. ``frame_now`` is ``frame_next`` if the word covers point 0, else ``frame_next - 1`` (22 bits, wrapping). An event for slot 0 on a word before point 0 carries ``frame_next``, every other event ``frame_now``.
3. If the word is in the opening zone of ``next_slot``, and that slot is not 0 or the frame is decided, the window event happens and ``next_slot`` advances. The event opens a window if the word covers the opening point and the window is due: ``ENABLE`` high, no drain, the carrier enabled and the slot in ``slot_mask`` of the settings in force, and a window length above 0. A late event (the word is in the zone but does not cover the point) opens nothing, and counts as suppressed if the window is due.
4. A word covering point 0 increments ``frame_next`` and clears ``decided``.

D lies between 4375 and 4975 for every setting, so the decision zone never reaches point 0, and because ``decided`` clears only at point 0 a carrier makes exactly one decision per frame. A geometry change can move D or an opening point behind a carrier after its event, and the event is then not repeated, because ``decided`` is still set and ``next_slot`` has moved on.

After ``rst_n`` every field is 0. After ``regs_dp_clear`` the phase, ``decided`` and ``next_slot`` are 0 and ``frame_next`` is ``frame_number`` of the active set, so the first frame that starts after a soft reset carries the committed number. Before its first decision a carrier opens no window.

The channelizer sends a word for every carrier in every bank frame, enabled or not (see the channelizer's page). Every carrier's phase therefore counts from the same word after a reset, and the frame model of a disabled carrier keeps running: it decides, sends strobes and numbers its frames, and only its windows are not due.

Commits
~~~~~~~

A commit is decided once a frame, at D of the active timing. If ``COMMIT`` is pending then, the shadow set is taken (``sched_regs_commit_take``), its offset applies from the same word, and the slot 0 window of the next frame opens with the new set, at the new timing's opening point. If ``frame_load`` is set, that frame is numbered ``frame_number``. A commit written after D waits for the next frame, including one written between the slot 0 window's opening and the boundary strobe. The window of slot 7 of the old frame, opened before D, finishes on the old set.

A commit that moves the frame earlier by d quarter symbols (0 < d < 2,500, taken modulo 5000) would put its own D before the active one. It is therefore decided at the shadow timing's D if it is pending by then. At that point any window of the old frame that has not yet opened is skipped, and each such window that would have been due under the settings in force before the take (``ENABLE``, the carrier's enable and its slot mask) counts as suppressed. A commit of an earlier frame that becomes pending only after its own D has passed waits for the next frame. A later frame (d of 2,500 or more) is taken at the active D and its slot 0 window opens 5000 − d quarter symbols later. Windows already open always finish on their latched values. A window due on a region whose earlier window is still open is suppressed and counted, so a (frame, slot) is never captured twice.

The register block copies the shadow set and clears ``COMMIT`` at the clock edge that samples the take, which is 6 cycles after the word. Words of the same carrier that are up to 5 cycles behind in the pipeline were placed with the old offset, so they take their positions and settings from the shadow set instead. This is the one forwarding path of the unit.

A commit that disables or enables a carrier is decided like any other. The carrier's words never stop, so the window of slot 7 of the old frame, opened before the disabling decision, receives all its samples and yields its job, and the windows after an enabling decision sit where they would have been had the carrier never been disabled. That window closes up to 127 quarter symbols past the boundary (727 after an early move), after the channelizer strobe that carries ``boundary``. The channelizer therefore holds a disabled carrier's old bin from that strobe until the carrier's channelizer strobe for slot 3, which takes effect 1,274 quarter symbols past the boundary at the earliest, so a bin written with the disable never reaches the window.

Words stop only before the input starts and in a stall, and then a disabled carrier has no D to wait for. A carrier that is disabled and has sent no word for a whole tick period of 2,048 cycles is idle. The tick is the last cycle of each period of a free-running 11-bit counter, which reads 0 in the first cycle after ``rst_n`` is released or ``regs_dp_clear`` ends, and a carrier is idle at a tick in cycle t if none of its words entered the unit in cycles t − 2048 to t − 1, so 2,049 to 4,096 cycles after its last word. Every carrier is idle after either reset. A commit for an idle carrier is taken in the cycle after ``COMMIT`` is seen (later if a word's take holds that cycle), one carrier a cycle, and the carrier then waits for its next D and opens no window before the slot 0 window that follows it. Its phase is kept. Windows are never closed for want of words, so an idle carrier's open windows wait for its words like any other's.

The shadow set must not be written while ``COMMIT`` is pending, because the take word reads the offset 4 cycles and the other fields 2 cycles before the register block copies the set.

Guard strobes
-------------

Each word covering a strobe point sends a ``guard_strobe_t`` on that strobe's port. The strobe carries the carrier, the frame and slot that start after it, ``boundary`` for slot 0, and the gain ``agc_enable ? table[c][s] : agc_fixed_gain``. The NCO and the resampler ignore the gain.

Each carrier keeps, per strobe kind, the slot of the next strobe it expects. Until its first decision after a reset, a word sends a strobe when it covers a strobe point. From that decision on, a word sends a strobe of a kind only for the expected slot, as soon as it is in that slot's zone, and the expected slot then advances. A strobe whose point a geometry change moved behind the carrier is thus sent late, on the next word. A decision sets the expected slot of every kind to 0. So a frame move never repeats a strobe:

- A move to a later frame takes the words back over points already passed. Their strobes are not sent again, and the next strobes are those of slot 0 of the new frame.
- A move to an earlier frame skips points. At the decision, the strobes still owed for slot ``next_slot - 1`` (the slot whose window event came last, up to 3 strobes) are sent with the take word, carrying the old frame number. This keeps the gain and NCO word of an open window of that slot in step with what the front end applies. Strobes of later slots of the old frame are not sent. Their windows are skipped and counted as suppressed.
- If the take word also covers a point of slot 0 in the new timing (a decision at the channelizer strobe), that strobe is sent and the owed strobe of the same kind is dropped. Strobes of one word then name two slots, and all of them carry the gain of the first valid one in the order channelizer, NCO, resampler.

At most one strobe point of one timing falls on a word, so only a take word can send more than one strobe.

Capture windows
---------------

A window opens on region (s mod 2, c) and latches its geometry, frame, slot, ``half_sample``, the ring of the settings in force, the table bank and its ``num_taps``, and whether it is the carrier's first captured window since a commit (``settings_changed``). It pulses ``sched_regs_bank_acquire`` with the bank. The geometry comes from ``WINDOW`` and ``GUARD`` at the opening, with ``slack = 625 - GUARD`` and h the half sample:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - window sample index
   * - ``length``
     - ``2 min(WINDOW.len, 188)``
   * - ``nominal``
     - ``2 WINDOW.pre``
   * - ``guard_open``
     - ``max(0, floor((4 pre - slack + h) / 2))``, at most ``length``
   * - ``guard_close``
     - ``floor((4 pre + GUARD + h) / 2)``, at most ``length``

``guard_open`` and ``guard_close`` are the samples covering the guard points before and after the slot, 312 or 313 samples apart (35 and 348 at the defaults with h = 0). Samples ``guard_open`` to ``guard_close - 1`` are measured. The power and the clipped words are taken over exactly these samples, whichever slot's gain made them, so a clip in the tail of the span steps down this slot's gain.

A region is free, open or busy. Opening takes a free region, the word that opens the window is sample 0, and every later word of the carrier is the next sample. After sample ``length - 1`` the region is busy and the window's job is queued. A word belongs to both buffers while their windows overlap. A release token frees a busy region. A token for a region that is not busy changes nothing and is flagged by the checker.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - window due on a region that is
     - outcome
   * - free
     - captured
   * - busy (its job not yet released)
     - not captured, ``sched_regs_drop``, no job
   * - open (after a commit that moved the frame)
     - not captured, ``sched_regs_suppress``, the open window finishes
   * - any, at a late event (after a geometry change)
     - not captured, ``sched_regs_suppress``

Drop and bank acquire leave 7 cycles after the opening word. Suppressions leave one pulse a cycle through a counter, since an early commit can suppress several windows with one word. The counter holds 255 pulses and none is lost.

Input stalls
~~~~~~~~~~~~

A stall is a run of 2,048 cycles without a word of any carrier. A gap counter counts the cycles since the last word entered S1 and stops at 2,048. It is armed by the first word after ``rst_n`` or ``regs_dp_clear`` and disarmed while ``regs_dp_drain`` or ``regs_dp_clear`` is high, so the start-up and the soft reset are never stalls. With a word in S1 in cycle t and none in cycles t + 1 to t + 2048, the armed counter detects the stall in cycle t + 2048:

- ``sched_regs_stall`` pulses in cycle t + 2049, for ``STALL_COUNT`` and the ``STALL`` interrupt,
- ``sched_regs_stalled`` is high from cycle t + 2049 until the cycle after the next word enters S1.

That next word sets a pending bit for every carrier other than its own. A word that finds its carrier's bit set, or the word that ends the stall, is the carrier's first word after the stall, and it clears the bit. When that word is written to an open region as a sample other than sample 0, the region's stall flag is set. The flag is cleared when the region captures a window and is read into the descriptor's ``stall`` field at dispatch, while the region is busy and cannot open again. A window that starts with the first word after a stall, or that closed before it, is not flagged. ``regs_dp_clear`` clears the pending bits, the flags and ``sched_regs_stalled``, and the counter stays disarmed until the first word after the clear, so a soft reset during a stall leaves the input reported as not stalled until words come and stop again.

Measurement and AGC
-------------------

Each word's power is ``P = sum over a < NumAnt of (I_a^2 + Q_a^2)`` on the 12-bit scale. For the measured samples of a window we sum P (34 bits) and count the words with ``clipped`` set (9 bits). When the window closes, the finalizer works through closed windows in close order, 54 cycles each:

1. ``power = floor(sum * 2^k / (guard_close - guard_open))`` with k = 6 (MON4) or 8 (MON1), by ``pyr_div_seq``. This is the mean ``|x|^2`` per antenna sample with 8 fraction bits, and 0 if nothing was measured.
2. ``L`` is the level of ``power / 2^30`` (full scale ``|x|^2 = 2^22``) in 1/64 dB, by ``pyr_log2db``: with ``lead`` the top set bit, m the 22 bits below it, ``i = m[21:16]``, ``f = m[15:0]`` and ``B[k] = round(2^16 · 10 log10(1 + k/64))`` (``B[64] = 197283``), ``L = floor(((lead - 30) · 197283 + B[i] + floor((B[i+1] - B[i]) · f / 2^16) + 512) / 2^10)``. ``L`` is -32768 for a power of 0.
3. ``err = -32 · AGC.target - L``, the distance to the target in 1/64 dB.
4. ``delta = floor((err · 2041 + 2^15) / 2^16)``, which is err in gain codes of ``10 log10(2) / 6`` dB, clamped to ``±AGC.step``. With a clipped sample, ``delta = -AGC.step``.
5. The gain for the same slot of the next frame is ``min(127, max(0, g + delta))``, where g is the gain in force for the window, and is written to the table whether or not the AGC is enabled.

Gain code g scales the channelizer output by ``2^(g/12)``, as the channelizer's page states. The gain in force for a window is the one its channelizer strobe carried. A window that opens after that strobe (pre below 9 symbols) takes the value the strobe would carry at its opening. ``sched_regs_clip`` pulses at the end of the finalization of a window with a clipped sample. The gain table is 0 after either reset.

Jobs
----

Closed windows enter a queue of region numbers in close order, and two windows closing on one word enter buffer A first. A job leaves when finalized, from the queue's head only. The queue holds 70 entries, one per region, and cannot overflow because a region stays busy until its release. The fields latched at the opening are kept in a ``pyr_ram_1r1w`` of 70 entries. The descriptor is:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - value
   * - ``region``, ``carrier``
     - (slot mod 2, carrier), the release token
   * - ``frame``, ``slot``
     - of the window, as latched at its opening
   * - ``length``, ``nominal``, ``half_sample``, ``guard_open``, ``guard_close``
     - geometry above
   * - ``timestamp``
     - 32 m + 31 for the bank frame m of the word of sample 0, m = F − ((F − tag) mod 8) with tag the word's ``frame_tag`` and F the registered ``chan_sched_frame_count`` 7 cycles after the word is on ``resamp_sched_word``. This is exact while F is less than 8 frames ahead of the word (at most 2 in the system). The unit forms it without a wide subtraction: the low bits of m are the tag, and the upper bits are F's, or the ones F had before they last changed when F's low bits are below the tag.
   * - ``gain``, ``clip_count``, ``power``
     - gain in force, clipped words and mean power over samples ``guard_open`` to ``guard_close - 1``
   * - ``nco_freq``
     - ``nco_sched_freq_now`` of the carrier 6 cycles after the word covering the resampler strobe of the slot, when the NCO has switched to the slot's word, loop correction included. A window that opens after that strobe takes the value 6 cycles after its opening word.
   * - ``ring``
     - of the settings in force at the opening
   * - ``table_bank``, ``num_taps``
     - ``TABLE_BANK`` at the opening and that bank's ``NUM_TAPS``
   * - ``settings_changed``
     - first captured window of the carrier after a commit
   * - ``stall``
     - the window holds the first word of its carrier after a stall at a sample other than sample 0

Burst memory
------------

Each buffer is one ``pyr_ram_1p`` of 35 x 376 words of ``24 NumAnt`` bits, addressed ``376 c + sample``. The writer presents a word's sample for A, B or both 7 cycles after the word and the macro writes it in the next cycle. A read request is accepted only if no write goes to its buffer in the cycle the read would use, so the writer always has priority. Among the clients that can be served we grant one a cycle, round robin from the client after the last one granted. A client that can be served is passed over at most twice, and ready never depends on anything but the request and the writer.

The response is valid exactly 3 cycles after the accepting cycle, in request order. ``ready`` is low while ``rst_n`` is asserted and during ``regs_dp_clear``, and responses still in flight at a soft reset are dropped.

Latency and cycle counts
------------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - from a word on ``resamp_sched_word`` in cycle t
     - cycle
   * - ``sched_regs_commit_take``, new ``sched_regs_frame_now``
     - t + 6
   * - strobes, ``sched_regs_drop``, ``sched_regs_bank_acquire``, a lone ``sched_regs_suppress``
     - t + 7
   * - ``sched_regs_stall`` after the last word entered S1 in cycle t + 1
     - t + 2050
   * - frame count taken for the timestamp (registered a cycle before)
     - t + 7
   * - burst memory write of the word
     - t + 8
   * - finalization of a closed window
     - 54 cycles, windows one after another
   * - job valid after its finalizer write, with the output free
     - 3 cycles
   * - read accepted in cycle r, response
     - r + 3

With 35 carriers aligned, the 35 windows of a slot close within about 900 cycles and the last is finalized about 1,900 cycles after its close. That adds at most one finalization, 54 cycles, to the first job's path to the combiner, well inside the 165,500-cycle reuse budget of the architecture.

Resets
------

``rst_n`` clears everything, including the gain table, and holds every valid and ready output low. A word offered in the first cycle after the release is taken as word 0 of its carrier. ``regs_dp_clear`` (two cycles) clears the same state, except that ``frame_next`` is loaded from the active set, drops every open window, queued job and read in flight, and makes every region free. A word offered in the first cycle after the clear is word 0 of its carrier.

Checkers
--------

The bound checkers assert the job and read handshakes, that the word of every window's sample 0 is at most 2 frames behind the frame count and no older than the last reset, the fixed read latency, the round-robin bound, one access per single-port buffer and cycle, the queue bound, legal region state changes, that windows open in slot order and never twice for one (frame, slot), at most one strobe point per word and timing, that no strobe kind repeats a (frame, slot) and strobes of one cycle name one carrier, that commits are taken only when pending and never twice in one frame, and that a region's stall flag is set only while it is open. ``pyr_scheduler_chk`` keeps its own view of every region (free, capturing, queued, handed to the back end) and counts a write to a region that is not capturing, a release of a region that is not handed out, or a read of such a region. Every captured region is thus released exactly once, never while free and never written while busy. The same rule is also stated against the design's region state in the one-expression form that SymbiYosys takes, for example ``assert property (@(posedge clk) !rst_n || !sync_sched_release_valid || (win_region_state[buffer][carrier] == REGION_BUSY))``. With ``+sched_chk_expect_faults`` the checker counts these faults without an error, for the test that provokes them.

Verification
------------

The testbench (``dv/unit/scheduler``) replays a cycle-stamped stimulus of words, register writes, holds and resets, and models the register block (a take copies the shadow set at its edge) and the back end: sync, estimator and loader stages that take jobs with random ready, read the windows through their own clients with random gaps, and return tokens from sync (no-burst jobs) or the loader. ``gen_sched.py`` builds each case with the transaction model ``sched_model.py``, written from this page, and writes the expected take, strobe, drop, acquire and FRAME_NOW of every word, every job descriptor with its stall flag, the stall pulses and the event counts. The stimulus is stamped in cycles, so the model follows the gap counter exactly. The testbench checks each of them at its stated latency, compares every sample read back with the word written, and checks each read response's cycle. It drives an NCO word in force that changes every cycle and a frame count that steps every 32 cycles, and tags every second word with the frame before the count, so the cycle in which each window samples them, and the frame behind every timestamp, are checked too. Words come faster than in the system (4.75 times with 35 carriers, more with fewer), and the testbench's back end releases fast enough for that, so the release budget is met in scaled time.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - content
   * - ``scheduler_frame``
     - Six carriers at offsets 0, 1, 313, 2499, 4999 and 1234 (both half-sample phases), 6 frames, frame numbers loaded at the first commit. Two geometry changes while ``ENABLE`` is low (pre 7 with D at the channelizer strobe, len 150, GUARD 600, bank 1; pre 31, len 200 clamped to 188, GUARD 624). Words of a carrier in consecutive cycles, also right after every take. Every slot start, strobe, frame number and descriptor.
   * - ``scheduler_aligned``
     - All 35 carriers at offset 0 for 3.1 frames, every slot captured and checked to be one job per (frame, slot), no drop. A third of the jobs are no-burst and released at sync, and the testbench pairs sync and loader releases into the same cycle.
   * - ``scheduler_backlog``
     - As aligned, then every release held for most of a frame: the 175 windows due on held regions drop exactly, the rest are captured, and capture resumes after the release.
   * - ``scheduler_commit``
     - Eight carriers under traffic: offset moves of +100, -100, +700 (slot 0 window 350 words later) and -700 (decided early, one skipped window and one window on a still-open region suppressed), ring, NCO and mask changes, a disable and a later enable, both taken at D, a frame number load, a commit written between the slot 0 window and the boundary strobe (taken a frame later), and ten random moves of ±100 with random settings.
   * - ``scheduler_agc``
     - Four carriers with empty, saturated and fixed levels per slot, one slot alternating between frames, clipped words inside and outside the measured span, AGC step and target changes, AGC disabled with a fixed gain, and a fixed gain changed between a window's opening and its strobe.
   * - ``scheduler_mon1``
     - MON1 build (24-bit words): four carriers, mixed levels and full-scale samples, heavy read contention with slow clients.
   * - ``scheduler_reset``
     - ``rst_n`` with windows open and a word in the first cycle after it, enabling through word-decided commits, then drain, ``regs_dp_clear`` and a word in the first cycle after it. No output is active and no read accepted during either reset.
   * - ``scheduler_release_fault``
     - A job released twice, a job released by both ports in one cycle, a free region released and read: the checker counts exactly 3 release faults and 1 read fault.
   * - ``scheduler_disable``
     - Seven carriers with traffic on every slot, whose words never stop. Carriers disabled with the window of slot 7 open, which finishes with its job, and enabled again after one frame (the enable written as soon as the disable is taken) and after three frames, with every window after the enable at the position it has in a run without the disable. A disable combined with an early move decided in slot 3 with its window open (the skipped windows counted) and an enable combined with an early move (nothing counted), two carriers disabled together, a disable that also retunes the bin, and three disable and enable cycles on one carrier. Nothing else is counted as suppressed.
   * - ``scheduler_front_disable``
     - Reorder buffer and scheduler back to back: 34 windows of four carriers read back sample by sample against the bins they opened on, three of them disabled with the window of slot 7 open (below).
   * - ``scheduler_chain``, ``scheduler_chain4``
     - Channelizer, carrier and timing recovery and scheduler in a chain (MON1 and MON4), eight carriers at offsets 100 to 4,999 with every slot captured, antenna valid held high (one joined sample every 4 cycles in MON1 and 12 in MON4) except for four gaps of 6,000 cycles, 440,000 cycles in MON1 and three times that in MON4. Every job's timestamp must be 32 floor(48 n / 65) + 31, for n the output sample of window sample 0 by the frame model and the loops idle, and no slot of a carrier may be missing.
   * - ``scheduler_geometry``
     - ``ENABLE`` low for 120 to 1,500 cycles around changes of ``WINDOW.pre`` (31 to 7 and back, 20 to 0) and ``GUARD`` (616 to 24 and back) that move D, the opening points and the strobe points past carriers in both directions, a change with a pending commit, and one change with ``ENABLE`` high. One decision per frame, no repeated window or strobe, and only the late windows that were due counted as suppressed.
   * - ``scheduler_stall``
     - Words 2,048 cycles apart (2,047 empty cycles, no stall) and 2,049 cycles apart (2,048 empty cycles, a stall), stalls of 3,000 to 40,000 cycles in mid-window on all carriers, a stall whose first word after it is the last sample of one window and sample 0 of the next, a long start-up delay and a soft reset during a stall (neither counted, and the stalled level low after the clear), and a second stall before every carrier has had a word after the first. Every stall pulse, the stalled level and every descriptor's stall flag are checked.
   * - ``scheduler_moves``
     - Seven carriers with traffic on every slot and frame numbers starting 2 to 4 below the wrap. 33 moves of 1 to 2,500 quarter symbols in both directions (among them 560 to 625 earlier, decided while the window of slot 7 is open and before some of its strobes), then a short pre-window (7 symbols) with early moves of 615 to 622 that leave owed strobes on a take word which also carries the slot 0 channelizer strobe. The generator checks with the model that no (frame, slot) is captured twice or out of order, that every skipped one is counted, and that strobes of a kind never repeat or go back.

``scheduler_front_disable`` runs a second testbench (``tb_sched_front``) in which the channelizer's reorder buffer feeds the scheduler directly, one word per carrier and bank frame, and takes its strobes, so the bin of every window sample is the reorder buffer's own. A source stands in for the FFT and writes random 24-bit bins, 160 cycles a bank frame. ``gen_front.py`` runs ``sched_model.py`` on the same word order to find every window and its first word, and the expected sample is the bin of the carrier's first setting, scaled by the top-level model's AGC at gain code 0. The testbench reads every window back through the loader's client and compares each sample. Without the NCO and the resampler in between, a strobe takes effect on the carrier's next word, about 11 words earlier than in the block, so a bin that switches too early shows in more samples here. The case has four carriers:

- carrier 5 disabled together with a bin change to the bin of carrier 12,
- carrier 12 enabled throughout on that bin,
- carrier 30 disabled without a bin change,
- carrier 19 disabled with a bin change and a frame move 600 quarter symbols earlier.

Before the hold of a disabled carrier's bin was added to the reorder buffer, the case failed on three windows: slot 7 of carrier 5 (39 of 376 samples from the new bin, from sample 337) and slots 6 and 7 of carrier 19 (27 and 339 samples).

Run ``make test-scheduler_<name>``. Each test takes about one minute, most of it the build. We have not tested: carrier numbers above 34 on the stream (they are dropped at the input), the shadow offset rewritten while ``COMMIT`` is pending, offsets from 5000 to 8191, or the real word rate. Four-state simulation and formal runs of the checkers have not been made for this unit alone.
