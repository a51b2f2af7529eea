Equalizer
=========

The equalizer is a delayed-decision feedback sequence estimator (DDFSE) on symbol-spaced samples, so it does not depend on the antenna count. Its state is the previous symbol, which gives 8 states for 8PSK and 2 for GMSK. Taps b\ :sub:`0` and b\ :sub:`1` of the shortened channel are in the trellis, and taps b\ :sub:`2` to b\ :sub:`6` are fed back per survivor from each state's own history.

Both halves of a burst start from the known training symbols at the midamble edges and run outward. The right half runs forward to the end of the burst with ``b_right``. The left half runs backward to symbol 0 with ``b_left``, because its samples were filtered by the time-reversed prefilter and see ``b_left`` as a causal channel when read backward. The two halves share one datapath and are interleaved step by step, so each hides the add-compare-select latency of the other.

The module is ``pyr_equalizer`` in ``rtl/equalizer``. It contains:

- ``pyr_eq_table``, the per-burst table of every tap times every constellation point,
- ``pyr_eq_trellis``, the step sequencer and the survivor state of both halves,
- ``pyr_eq_bmu``, four branch metric units,
- ``pyr_eq_acs``, add-compare-select, hypothesis rows and normalization,
- ``pyr_eq_store``, the survivor and hypothesis store, traceback and the output queue.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 22 44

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
   * - ``regs_eq_layout``
     - in
     - [2][6][8]
     - ``LAYOUT`` fields of both table banks
   * - ``regs_eq_midambles``
     - in
     - [2][8][26]
     - ``MIDAMBLE`` words of both table banks
   * - ``pre_eq_free``
     - out
     - 1
     - the bank being filled is free
   * - ``pre_eq_wr_en``, ``pre_eq_wr_addr``, ``pre_eq_wr_data``
     - in
     - 1, ``ZAddrW``, ``ch_iq_t``
     - burst buffer write, entry 0 is burst symbol −16
   * - ``pre_eq_job_valid`` / ``pre_eq_job_ready``
     - in / out
     - 1
     - job transfer, marks the bank full
   * - ``pre_eq_job_desc``, ``_sync``, ``_meas``, ``_pre``
     - in
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``pre_result_t``
     - job payload
   * - ``eq_demap_job_valid`` / ``eq_demap_job_ready``
     - out / in
     - 1
     - job transfer to the demapper
   * - ``eq_demap_job_desc``, ``_sync``, ``_meas``, ``_sigma2``
     - out
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``Sigma2W``
     - job payload, ``sigma2`` is σ'\ :sup:`2` from the prefilter
   * - ``eq_demap_sym_valid`` / ``eq_demap_sym_ready``
     - out / in
     - 1
     - symbol transfer
   * - ``eq_demap_sym``
     - out
     - ``eq_symbol_t``
     - one equalized symbol
   * - ``eq_demap_sym_last``
     - out
     - 1
     - with the last symbol of a burst job

Input
-----

The burst buffer has two banks of ``ZLen`` (180) entries in one 1R1W RAM. The prefilter fills the bank that ``pre_eq_free`` shows free, then transfers the job, which marks that bank full. We take full banks in order. A bank is freed when its trellis has finished and its job has been passed on, which is before its symbols leave. The prefilter can therefore fill the next bank while we send symbols. Writes are registered together with their bank, so a job transfer in the cycle after the last write is safe.

Entry m holds burst symbol m − 16. One entry per symbol means the left and right prefilter outputs share the midamble entries. We read entries below training start + 13 as left-half samples (time-reversed prefilter) and the others as right-half samples. The prefilter must write them that way. Only entries of symbols 0 to burst length − 1 are read.

The layout comes from the job's table bank: field 2 is the training start t\ :sub:`0` and field 5 the burst length N (values above 148 are taken as 148). The right half has N − t\ :sub:`0` − 26 symbols and the left half t\ :sub:`0`. A burst job needs t\ :sub:`0` + 26 ≤ N ≤ 148, which the checker asserts. The training sequence is ``regs_eq_midambles[table_bank][tsc]``, and bit k is training symbol t\ :sub:`0` + k.

Symbols and states
------------------

8PSK point p is exp(j2πp/8). An 8PSK state or decision is the point number. A GMSK state or decision d is 0 or 1 and stands for point 4d, so 0 is +1 and 1 is −1. A training bit v is point 4v, which is state 4v for 8PSK and state v for GMSK.

Number formats
--------------

Every quantity is an integer. Samples and taps are on the ``ch_iq_t`` scale (16-bit two's complement, 3 fraction bits on the 12-bit I/Q scale).

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - quantity
     - format
     - definition
   * - sample y\ :sub:`n`, tap b\ :sub:`k`
     - 16-bit signed I, Q
     - as written by the prefilter
   * - product P\ :sub:`k`\ [p]
     - 17-bit signed I, Q
     - b\ :sub:`k` times point p, below
   * - residual z
     - 20-bit signed I, Q
     - exact, never overflows
   * - branch metric
     - 19 bits
     - min(2\ :sup:`19` − 1, (z\ :sub:`I`\ :sup:`2` + z\ :sub:`Q`\ :sup:`2`) >> 10)
   * - path metric, hypothesis metric, error
     - ``MetricW`` (20) bits
     - unsigned, normalized as below

The 45-degree products use c = 23170 (1/√2 in Q0.15) with rounding half up:

- w\ :sub:`I` = ((b\ :sub:`I` − b\ :sub:`Q`)·c + 2\ :sup:`14`) >> 15 and w\ :sub:`Q` = ((b\ :sub:`I` + b\ :sub:`Q`)·c + 2\ :sup:`14`) >> 15, with an arithmetic shift,
- P[0] = b and P[1] = w,
- P[p + 2] = j·P[p], that is (−Q, I), so even points rotate b and odd points rotate w exactly.

The residual z is formed without rounding, and its I and Q parts are clamped to 16 bits before the squarer. A clamped part squares to at least 2\ :sup:`30`, which already saturates the branch metric, so the clamp never changes a metric. The branch metric is in units of 1,024 ``ch_iq_t`` LSBs squared.

Trellis step
------------

A step of a half at symbol n works on the survivors after symbol n − 1 (right half) or n + 1 (left half). We write n − k for the symbol k steps back in the half's own direction. For a source state s with metric M(s) and history h\ :sub:`2` … h\ :sub:`6` (the survivor's symbols n − 2 to n − 6) and a hypothesis x, where P\ :sub:`k`\ [s] is the product for the point of state s:

- z(s) = y\ :sub:`n` − P\ :sub:`1`\ [s] − Σ P\ :sub:`k`\ [h\ :sub:`k`] over k = 2 to 6,
- bm(s, x) = branch metric of z(s) − P\ :sub:`0`\ [x],
- the candidate is M(s) + bm(s, x),
- the new metric of state x is the smallest candidate over s, and its survivor is that s. A tie goes to the lowest s,
- the row of source s is the smallest candidate over x,
- the best is the smallest new metric. New metrics and rows are stored less the best, so the best state has 0,
- the history of state x becomes s followed by the first four entries of the history of s.

The first step of a half has a single source, the training symbol at the midamble edge, with metric 0. Its history is the next five training symbols into the midamble. For the right half that is symbol t\ :sub:`0` + 25 with t\ :sub:`0` + 24 down to t\ :sub:`0` + 20, and for the left half symbol t\ :sub:`0` with t\ :sub:`0` + 1 up to t\ :sub:`0` + 5.

Decisions come from the survivor of the best end state, which is the lowest state whose final metric is 0. We keep per symbol the survivor pointer of every state and trace back from the end of each half. The error of a symbol is the branch metric of the branch that the decided path took into it, that is the squared magnitude of y\ :sub:`n` − Σ b\ :sub:`k`\ x̂\ :sub:`n−k` over the path's own decisions, shifted right by 10 and saturated like every branch metric.

Soft output
-----------

The hypothesis metrics start from max-log rows with one step of look-ahead. The row r\ :sub:`n`\ [x] of symbol n is the row of source x in the step at n + 1 (in the half's direction), less that step's best, so it has a zero and stays within 2 · (2\ :sup:`19` − 1). The last symbol of a half has no later step, and its row is the final state metrics. The first step's row is not used, because its previous symbol is a training symbol.

The minimum of a row can name another symbol than the traced-back decision d. We therefore send the metrics relative to the decision:

- m[d] = 0,
- m[x] = max(0, r\ :sub:`n`\ [x] − r\ :sub:`n`\ [d]) for every other hypothesis x of the modulation,
- entries 2 to 7 stay at 2\ :sup:`20` − 1 for GMSK.

A competitor that the row prefers to the decision is clamped to 0 and never made better than the decision. With the demapper's rule for Δ, the minimum on the side of the decided bit is then 0 and the other is at least 0, so the sign of Δ never contradicts the decision. For a training slice and for the last symbol of a half, r\ :sub:`n`\ [d] is already 0, so their metrics are the rows themselves.

Note that Δ is 0 for a bit whose competitor is clamped, and a small Δ also rounds to a soft value of 0 in the demapper. A 0 carries no sign and is read as bit 0, so the demapper gives such a data bit the value +1 or −1 by the decided bit. On bursts of the flat 8PSK scene of ``make ber`` at Eb/N0 5 dB (the model's back end alone, 4 antennas, 40 bursts, 13,920 bits) 0.5 % of bits had Δ = 0. With 0 read as bit 0 the record's signs made 146 errors against 123 for the decisions (161 with the rows used as they are). With a 0 read as the decided bit they made the decisions' 123.

Training slices
---------------

Every training symbol is sliced with its known neighbours fed back, so the demapper can count training-symbol errors. Training symbol k < 13 uses ``b_left`` with symbols k + 1 to k + 6 as the older symbols, and k ≥ 13 uses ``b_right`` with symbols k − 1 to k − 6. All of them are training symbols. The branch metrics of the 8 (GMSK 2) hypotheses, less their minimum, are the hypothesis metrics. The decision is the lowest hypothesis with metric 0, and the error is its branch metric.

Metric bound
------------

Every state is reachable from every state in one step. A new metric is therefore at most the best old metric (0) plus one branch metric, so normalized metrics never exceed 2\ :sup:`19` − 1. A candidate is at most 2·(2\ :sup:`19` − 1) and fits 20 bits, and so do the rows. ``pyr_eq_acs_chk`` asserts every part of this on every step: source metrics within the bound, no carry out of any candidate, normalized metrics within the bound with a zero at the best state, and rows within 2·(2\ :sup:`19` − 1) with a zero.

Output
------

Each job first goes out on the job port with its descriptor, sync result, measurements and σ'\ :sup:`2`. The job transfer of a job comes after the last symbol transfer of the job before it, and its symbols follow it. A no-burst job (``sync_result_t.no_burst``) is not processed and has no symbol transfers. Its job transfer is the whole job and stands for its ``last``.

A burst job then gives one symbol per burst symbol, 148 for the standard layout, in this order:

#. the training symbols, t\ :sub:`0` to t\ :sub:`0` + 25,
#. the right half in traceback order, N − 1 down to t\ :sub:`0` + 26,
#. the left half in traceback order, 0 up to t\ :sub:`0` − 1.

``eq_demap_sym_last`` is high with the final one. An empty half is skipped.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``index``
     - burst symbol number
   * - ``decision``
     - point (8PSK) or d (GMSK, bit 0)
   * - ``metric[x]``
     - hypothesis metric of state x relative to the decision (see `Soft output`_). GMSK fills entries 2 to 7 with 2\ :sup:`20` − 1
   * - ``error``
     - branch metric of the decided branch, zero-extended

Datapath and schedule
---------------------

Each issue cycle takes one source state and one group of four hypotheses. A step issues every source (one for a first step or a training slice) and every group (two for 8PSK, one for GMSK), so an 8PSK step takes 16 issue cycles and a GMSK step 2. Sources come in increasing order, which gives the tie rule above. The table gives the work of each cycle after the issue cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - issue
     - step sequencer picks half, source and group, reads the source's metric and history, reads y\ :sub:`n`
   * - 1
     - table lookups: tap 1 of the source, taps 2 to 6 of its history, tap 0 of the four hypotheses
   * - 2, 3
     - residual z(s) in two adder levels
   * - 4
     - residual of each hypothesis, clamp to 16 bits
   * - 5
     - eight 16 x 16 squarers
   * - 6
     - sum, shift and saturation to the branch metric
   * - 7
     - candidates
   * - 8
     - column minima and survivors, minimum of the group
   * - 9
     - source row, step minimum, capture on the last cycle of a step
   * - 10
     - normalization and best state
   * - write-back
     - survivor state of the half, survivor and hypothesis store

The output side reads one symbol per cycle from the stores: the read and traceback, then a register stage, then the metrics relative to the decision (an 8 to 1 select of r[d] and eight clamped 20-bit subtractions) into a four-entry output queue. A symbol read in cycle t enters the queue in cycle t + 3, so a read is issued only while the queued symbols and those issued in the two cycles before (read, not yet queued) are fewer than four. ``pyr_eq_store_chk`` asserts that the queue never holds more than four and is never written full.

A step's result is written back 11 cycles after its last issue cycle, and the half can issue its next step in the cycle after that. The sequencer takes the training slices first and then alternates between the halves whenever both are ready. An 8PSK step of one half covers the latency of the other, so the pair takes 32 cycles. A half with no partner runs at 27 cycles per 8PSK step and 13 per GMSK step.

.. list-table::
   :header-rows: 1
   :widths: 44 18 38

   * - phase
     - cycles
     - note
   * - job start, table fill, trellis start
     - 19
     - 14 taps, one per cycle, through a three-stage pipeline
   * - training slices
     - 52 (GMSK 26)
     - one slice per 2 (GMSK 1) cycles
   * - trellis, standard layout
     - about 1,950 (GMSK about 800)
     - 61 steps per half
   * - output
     - 148
     - one symbol per cycle when the demapper is ready

The time from the job transfer to the last symbol of an 8PSK burst depends on the layout, because a half without a partner runs at 27 cycles per step instead of 16. Without output backpressure we measured:

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - data symbols in the left and right half
     - cycles
     - bound
     - test
   * - 61 and 61 (standard layout)
     - 2,168
     - 3,000
     - ``equalizer_8psk``
   * - 26 and 96
     - 2,927
     - 3,000
     - ``equalizer_lopsided``
   * - 0 and 122 (midamble at the burst start)
     - 3,504
     - 3,520
     - ``equalizer_lopsided``

The time grows with both halves, so the 3,000-cycle budget of an 8PSK burst covers every layout whose longer half has at most 96 data symbols. That includes every layout with the midamble in the middle third of a 148-symbol burst. A layout with a longer half of 97 to 122 symbols takes up to 3,504 cycles, which is outside the budget but within the 4,000 cycles of a back-end stage. The checker asserts that set-up, training slices and trellis finish within 128 + 28 cycles per data symbol.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - memory
     - size
     - kind
   * - burst buffer
     - 360 x 32 b
     - ``pyr_ram_1r1w``, prefilter writes, trellis reads
   * - survivor store
     - 148 x 179 b
     - ``pyr_ram_1r1w``, best state, 8 survivors, 8 branch metrics
   * - hypothesis store
     - 148 x 160 b
     - ``pyr_ram_1r1w``, 8 metrics
   * - product table
     - 2 x 7 x 8 x 34 b
     - flops
   * - job store
     - 2 jobs
     - flops, one per bank

Resets
------

``rst_n`` and ``regs_dp_clear`` both return every control register to idle: banks empty, sequencer, pipeline valids, drain and output queue. ``pre_eq_free`` and ``pre_eq_job_ready`` are low while either is asserted and high in the first cycle after, and every valid output is low during ``rst_n``. ``eq_demap_sym_valid`` is also low in a cycle with ``regs_dp_clear`` high. Jobs in the banks and symbols not yet sent are discarded. Tables, survivor state and stores are datapath registers that are rewritten before they are read, so they need no reset.

Verification
------------

The testbench ``tb_equalizer`` in ``dv/unit/equalizer`` drives the prefilter side and models the demapper with random ``ready``. ``gen_equalizer.py`` draws bursts on our multipath profiles (single path, urban, hilly, a two-ray channel with 5 symbols of delay, and a shortened channel with a weak leading tap) and writes them with the expected symbols from ``eq_model.py``. The model is written from this document and keeps whole decision paths per state (register exchange) instead of tracing back. Every symbol is compared in order on index, decision, all eight metrics, error and ``last``, and the job payload is compared on the way through.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - test
     - content
     - result
   * - ``equalizer_gmsk``
     - 24 GMSK bursts, five profiles at 30, 12, 6 and 2 dB, and halves of 52 and 64 symbols from table bank 1. At 30 dB every decision equals the transmitted symbol.
     - pass, 3,528 symbols
   * - ``equalizer_8psk``
     - the same for 8PSK at 35, 20, 12 and 6 dB. Cycles per burst are printed and checked against 3,000.
     - pass, worst 2,168 cycles
   * - ``equalizer_lopsided``
     - 8PSK on every profile at 20 and 35 dB, with a lone 122-symbol right half (bound 3,520 cycles) and with halves of 26 and 96 symbols (bound 3,000)
     - pass, 3,504 and 2,927 cycles
   * - ``equalizer_stress``
     - −10 to 0 dB and channels up to 7 times the normal level, so branch metrics saturate (599 saturated values), a layout with the midamble at the start (one 122-symbol half), 60 % output ``ready``
     - pass, metric assertions silent
   * - ``equalizer_flow``
     - 45 % ``ready`` on both output ports, gaps in the buffer writes, back-to-back jobs through both banks, no-burst jobs, one-symbol halves, ``regs_dp_clear`` and ``rst_n`` each once in the trellis and once in the output, a buffer write in the first cycle after every reset
     - pass, 9 jobs lost to the 4 resets as intended
   * - ``equalizer_flow_4state``
     - the flow case in the four-state simulator, every register without reset starting at x
     - pass

Run them with ``make test-equalizer_gmsk`` (and ``_8psk``, ``_lopsided``, ``_stress``, ``_flow``, ``_flow_4state``). The bound checkers are on in every test, and ``pyr_eq_store_chk`` asserts that every symbol sent has metric 0 at its decision. Synthesis of the unit alone at the slow corner meets the 360 MHz clock by the layout estimate, with 422 ps to spare (37,830 cells, 9,632 of them registers).

We did not test a layout with an empty right half, a table bank rewritten during a job (the register block refuses it), or samples that break the left/right placement rule above. The soft output is compared bit for bit with the model here, and its effect on the bit error rate is measured by ``make ber`` (see the test plan).
