Prefilter
=========

The prefilter turns each burst half into a channel whose energy sits in its leading taps, so that the equalizer's reduced-state trellis sees most of the channel. For each half it computes the 16-tap feedforward filter of a finite-length MMSE-DFE for the combined channel c and the noise power σ², filters the symbol-spaced burst z with it, and hands the filter's response to c (the shortened channel b) and the noise after the filter (σ'\ :sup:`2`) to the equalizer. The right half runs forward in time. The left half runs backward, so it is designed for the time-reversed channel. The stage does not depend on the antenna count.

The unit is ``pyr_prefilter`` in ``rtl/prefilter``. It contains:

- ``pyr_dfe_solver``, the MMSE-DFE solver for both directions, which the MON4 combiner instantiates again,
- ``pyr_dfe_lane``, one direction of the solver: sequencer ``pyr_dfe_seq``, wide complex multiply-accumulate ``pyr_dfe_mac``, a RAM for the system and its factor, and register files,
- ``pyr_pre_fir``, the 16-tap filter over one half, four taps per cycle,
- ``pyr_pre_pkg``, the unit's sizes, number formats and the solver's operation record.

Ports
-----

.. list-table:: pyr_prefilter
   :header-rows: 1
   :widths: 30 8 22 40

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
   * - ``regs_pre_layout``
     - in
     - [2][6][8]
     - ``LAYOUT`` fields of both table banks
   * - ``sel_pre_free``
     - out
     - 1
     - the bank being filled is free
   * - ``sel_pre_wr_en``, ``sel_pre_wr_addr``, ``sel_pre_wr_data``
     - in
     - 1, ``ZAddrW``, ``ch_iq_t``
     - burst buffer write, entry 0 is burst symbol −16
   * - ``sel_pre_job_valid`` / ``sel_pre_job_ready``
     - in / out
     - 1
     - job transfer, marks the bank full
   * - ``sel_pre_job_desc``, ``_sync``, ``_meas``, ``_comb``
     - in
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``comb_result_t``
     - job payload
   * - ``pre_eq_free``
     - in
     - 1
     - the equalizer's bank being filled is free
   * - ``pre_eq_wr_en``, ``pre_eq_wr_addr``, ``pre_eq_wr_data``
     - out
     - 1, ``ZAddrW``, ``ch_iq_t``
     - y' into the equalizer's burst buffer
   * - ``pre_eq_job_valid`` / ``pre_eq_job_ready``
     - out / in
     - 1
     - job transfer to the equalizer
   * - ``pre_eq_job_desc``, ``_sync``, ``_meas``, ``_pre``
     - out
     - ``job_desc_t``, ``sync_result_t``, ``burst_meas_t``, ``pre_result_t``
     - job payload, the first three passed on unchanged

.. list-table:: pyr_dfe_solver
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``, ``clear``
     - in
     - 1
     - clock, reset, soft reset
   * - ``in_valid`` / ``in_ready``
     - in / out
     - 1
     - problem transfer, ready while no problem is held
   * - ``in_taps``, ``in_num_taps``, ``in_sigma2``
     - in
     - ``taps_t``, ``TapsW``, ``Sigma2W``
     - c, L (0 is taken as 7) and σ²
   * - ``out_valid`` / ``out_ready``
     - out / in
     - 1
     - result transfer, the result holds until taken
   * - ``out_ff_right``, ``out_ff_left``
     - out
     - ``ch_iq_t`` [16]
     - filter taps f\ :sub:`q` of each half
   * - ``out_shift_right``, ``out_shift_left``
     - out
     - signed 7 bits
     - output shift s of each half
   * - ``out_b_right``, ``out_b_left``
     - out
     - ``taps_t``
     - shortened channels
   * - ``out_sigma2_right``, ``out_sigma2_left``, ``out_sigma2``
     - out
     - ``Sigma2W``
     - σ'\ :sup:`2` of each half and their mean

Job flow
--------

The input buffer has two banks of ``ZLen`` (180) entries in one 1R1W RAM, with a job store per bank. The sender fills the bank that ``sel_pre_free`` shows free and then transfers the job, which marks the bank full. Writes are registered with their bank, so a transfer in the cycle after the last write is safe. ``sel_pre_job_ready`` equals ``sel_pre_free``.

We take full banks in order, one job at a time. A burst job starts the solver, waits for ``pre_eq_free``, filters the right half and then the left half into the equalizer's buffer, and offers the job with ``b_right``, ``b_left`` and the mean σ'\ :sup:`2`. The input bank is released when that job is taken. A no-burst job (``sync_result_t.no_burst``) is offered at once with a zero ``pre_result_t`` and writes nothing. The solver runs while we wait for the equalizer's bank, because it needs no output space. Once ``pre_eq_free`` is high it stays high until our transfer, so the filter never waits in mid-half. The checker asserts that rule of the receiver.

The layout comes from the job's table bank. Field 2 is the training start t\ :sub:`0` and field 5 the burst length N (values above 148 are taken as 148). The split is m = min(t\ :sub:`0` + 13, N).

.. list-table:: y' in the equalizer's buffer (entry = symbol n + 16, only n = 0 to N − 1 are written)
   :header-rows: 1
   :widths: 22 30 48

   * - symbols
     - filter
     - y'[n]
   * - n = m to N − 1, written upward
     - right, f\ :sub:`q,R`, shift s\ :sub:`R`
     - Σ\ :sub:`l` conj(f\ :sub:`q,R`\ [l]) z[n + l], l = 0 to 15, and y'[n] ≈ Σ\ :sub:`k` b\ :sub:`R`\ [k] a[n − k]
   * - n = m − 1 down to 0
     - left, f\ :sub:`q,L`, shift s\ :sub:`L`
     - Σ\ :sub:`l` conj(f\ :sub:`q,L`\ [l]) z[n + L − 1 − l], and y'[n] ≈ Σ\ :sub:`k` b\ :sub:`L`\ [k] a[n + k]

This is the placement the equalizer reads. Both halves start from the midamble edges, and the midamble symbols below t\ :sub:`0` + 13 come from the left filter. Every written entry uses samples of entries 1 to 178 only.

The MMSE-DFE
------------

Let the direction's channel be c\ :sub:`d`\ [k] for k = 0 to 6, which is c[k] for the right half and c\ :sub:`rev`\ [k] = c[L − 1 − k] for the left, zero from L on. Symbols have unit energy. The filter output for symbol n uses z[n] to z[n + 15], and the decided symbol is a[n], so the decision delay is 15 symbols behind the newest sample in the filter (Δ = N\ :sub:`f` − 1). Every older symbol that reaches the filter, a[n − 1] to a[n − 6], is left to the feedback. We chose this delay because a channel that has been made minimum phase needs the longest possible look-ahead.

With h\ :sub:`p` the column of a[n + p] (c\ :sub:`d` shifted down by p rows) the 16 × 16 Hermitian system is

  R = Σ\ :sub:`p=0..15` h\ :sub:`p` h\ :sub:`p`\ :sup:`H` + s2 · I,  f = R\ :sup:`−1` h\ :sub:`0`,

which is the finite-length MMSE-DFE for a target with b[0] = 1. The generator checks it on every problem against the design from the whole 22-symbol problem, in which the error covariance of the target picks the feedback, and the two agree to 10\ :sup:`−9`. R has a lower bandwidth of 6, and its rows 0 to 5 lack the terms of symbols before a[n]. The filter's response to a[n − k] is g\ :sub:`k` = f\ :sup:`H` h\ :sub:`−k`. The optimal feedback cancels g\ :sub:`1` to g\ :sub:`6` exactly, and g\ :sub:`0` = h\ :sub:`0`\ :sup:`H` R\ :sup:`−1` h\ :sub:`0` is the biased main tap. The error against this response is the precursors plus the filtered noise, g\ :sub:`0` (1 − g\ :sub:`0`).

We hand the equalizer the response itself, b[k] = 4096 g\ :sub:`k`, so b[0] is 4096 g\ :sub:`0` and not a fixed 4096. The target weight of the decided symbol is 4096 (2\ :sup:`12` ``ch_iq_t`` steps), independent of the input level, and σ'\ :sup:`2` = 2\ :sup:`24` g\ :sub:`0` (1 − g\ :sub:`0`) is on the same scale. b is computed from the quantized filter, so it describes the filter that is applied.

Before the design we floor the noise at s2 = max(σ², ⌊P / 2\ :sup:`16`⌋, 1), where P = Σ |c\ :sub:`d`\ [k]|². This caps the design SNR at 48 dB, keeps R regular for a channel with a zero leading tap, and keeps a zero channel harmless.

Solver arithmetic
-----------------

The two directions run in two identical lanes. The left lane runs the same operation sequence one cycle behind the right lane, so the lanes share one ``pyr_rsqrt`` without ever using it in the same cycle. Each lane has one wide complex multiply-accumulate, issues one operation per cycle in a fixed order and stalls an operation until its operands have been written back. No divider is used. Every pivot goes through the reciprocal square root.

Every value is an integer. The formats are:

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - quantity
     - format
     - note
   * - normalization exponent e
     - 0 to 18
     - e = ⌈bitlen(E) / 2⌉, E = P + s2, so E / 4\ :sup:`e` lies in [1/4, 1)
   * - normalized taps cn
     - Q1.30, 32 bits
     - c\ :sub:`d` · 2\ :sup:`30 − e`, exact
   * - band of R, vector v, g\ :sub:`0`
     - Q2.44, kept in 48 bits
     - accumulator values, s2 enters as s2 · 2\ :sup:`44 − 2e`
   * - factor L, w
     - Q1.30, 32 bits
     - operands
   * - 1 / √pivot
     - mantissa M (Q1.23), exponent X
     - from ``pyr_rsqrt`` of max(pivot, 2\ :sup:`24`), value M · 2\ :sup:`−1 − X`
   * - filter F
     - Q10.21, 32 bits
     - below 2\ :sup:`9` in magnitude because of the floor
   * - filter taps f\ :sub:`q`
     - 16 bits with the block shift
     - symmetric saturation to ±32767
   * - accumulator
     - 52 bits
     - exact sums

A real product of two 32-bit operands is mul(a, b) = (a·b − a\ :sub:`lo` b\ :sub:`lo`) / 2\ :sup:`16`, where x\ :sub:`lo` = x mod 2\ :sup:`16`. It is an exact integer, and it is formed from three signed 16 × 16 products. A complex product uses four of them. With conj(b) it is (mul(a\ :sub:`r`, b\ :sub:`r`) + mul(a\ :sub:`i`, b\ :sub:`i`), mul(a\ :sub:`i`, b\ :sub:`r`) − mul(a\ :sub:`r`, b\ :sub:`i`)). Sums of products are exact, so the order of operations does not change any result. A shift by s > 0 rounds half up, ⌊(x + 2\ :sup:`s − 1`) / 2\ :sup:`s`⌋, and saturation is symmetric. rnd30(x) is an accumulator value rounded by 14 bits and saturated to ±(2\ :sup:`31` − 1).

The lane computes, in this order:

#. P exactly (seven products of a tap in the upper half by the tap sign-extended), then s2, E and e.
#. The band R[m + d][m] = s2n·[d = 0] + Σ\ :sub:`q ≤ min(m, 6 − d)` cn[d + q] conj(cn[q]) for m ≤ 6 − d as running sums. The last sum of each diagonal, R[6][6 − d], is the full row that every later column starts from. v starts as cn · 2\ :sup:`14`.
#. For k = 0 to 15, with t = min(6, 15 − k): (M, X) from the pivot R[k][k], the column l\ :sub:`a` = sat32(round(cmul(rnd30(R[k + a][k]), M·2\ :sup:`7`), X − 8)) for a = 1 to t, w\ :sub:`k` the same from v[k], then R[k + a][k + b] −= l\ :sub:`a` conj(l\ :sub:`b`), v[k + a] −= l\ :sub:`a` w\ :sub:`k` and G += w\ :sub:`k` conj(w\ :sub:`k`). The update with a = 1, b = 1 is the next pivot.
#. σ'\ :sup:`2` = clamp(round(G − mul(rnd30(G), rnd30(G)), 20), 0, 2\ :sup:`32` − 1).
#. For i = 15 down to 0, T is w\ :sub:`i` · 2\ :sup:`5` − Σ\ :sub:`a` F[i + a] conj(L[i + a][i]) rounded by 14 bits and saturated to 32 bits, and F[i] = sat32(round(cmul(T, M\ :sub:`i` 2\ :sup:`7`), X\ :sub:`i` − 8)).
#. The block shift q = bitlen(p) − 15, where p is the largest magnitude of any part of F, f\ :sub:`q` = sat16(round(F, q)), where q ≤ 0 shifts left, and the output shift s = e + 9 − q. Because of the floor, the norm of f is at most 2\ :sup:`e` in normalized units, which keeps s at 2 or more.
#. b[k] = sat16(round(Σ\ :sub:`l ≤ 6 − k` c\ :sub:`d`\ [l + k] conj(f\ :sub:`q`\ [l]), s)).

The mean of the two halves is ⌊(σ'\ :sup:`2`\ :sub:`R` + σ'\ :sup:`2`\ :sub:`L` + 1) / 2⌋. The filter forms y' with exact 16 × 16 products and the same rounding and 16-bit saturation with s. The reference model ``dv/unit/prefilter/pre_model.py`` follows these steps, including a bit-accurate copy of the reciprocal square root.

Pipeline
--------

.. list-table:: pyr_dfe_lane, from issue to write-back (12 cycles)
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - issue
     - operation on offer, RAM read, hazard check against the 11 operations in flight
   * - 1
     - operand fetch from the RAM and the register files
   * - 2
     - formats: rounding of accumulator values, taps into position, the normalizing shift
   * - S0 to S4
     - 16 × 16 partial products, their sums and the real products. The cross products run one cycle behind the direct ones, so that every operand register feeds one multiplier.
   * - A5
     - carry-save accumulation, with the carry-ins of negated terms and the rounding constant
   * - R6, R7
     - final add in two halves
   * - P8, P9
     - shift, saturation
   * - write-back
     - RAM, register files, the pivot to the square root

A column takes 40 cycles, which is the chain from one pivot to the next (the square root's 12 cycles and two trips through the 12-cycle pipeline, for the scaling and then the first update). The 35 operations of a full column fit in that time, and columns 11 to 14 take 37. The back substitution waits two trips per row.

.. list-table:: cycles
   :header-rows: 1
   :widths: 60 40

   * - step
     - cycles
   * - solve, both halves (fixed, the schedule does not depend on the data)
     - 1,120
   * - filter, per half
     - 26 plus 4 per symbol
   * - burst of N symbols, from the job's start to its offer
     - 1,177 + 4 N, so 1,769 for 148 (budget 4,000)
   * - no-burst job
     - offered two cycles after its transfer, if the stage is idle

The checker asserts the 4,000-cycle budget on every burst, less the cycles spent waiting for the equalizer.

Accuracy
--------

``pre_accuracy.py`` draws 4,000 channels (the team's profiles single, two_path, urban6 and weak_lead, random channels with exponential decay, and channels with a leading tap at −30 dB, L from 1 to 7, levels from −20 to +6 dB around the AGC target) and compares the bit-accurate model with the double-precision design, both halves. "loss" is the rise of the error power of the fixed-point filter against its own shortened channel, relative to the double-precision filter.

.. list-table:: worst case per SNR, 1,142 to 1,144 directions each
   :header-rows: 1
   :widths: 12 16 12 14 14 14

   * - SNR, dB
     - f, of its peak
     - b, LSB
     - σ'\ :sup:`2`, relative
     - b[0..1] energy
     - loss
   * - 0 to 12
     - 9.0·10\ :sup:`−5`
     - 0.81
     - 3·10\ :sup:`−6`
     - 3.3·10\ :sup:`−4`
     - 9.2·10\ :sup:`−5`
   * - 20
     - 2.1·10\ :sup:`−4`
     - 1.02
     - 1.2·10\ :sup:`−5`
     - 1.7·10\ :sup:`−4`
     - 1.2·10\ :sup:`−4`
   * - 30
     - 5.5·10\ :sup:`−4`
     - 2.29
     - 2.1·10\ :sup:`−4`
     - 2.5·10\ :sup:`−4`
     - 9.7·10\ :sup:`−5`
   * - 40
     - 1.8·10\ :sup:`−3`
     - 6.55
     - 1.9·10\ :sup:`−3`
     - 5.3·10\ :sup:`−4`
     - 2.0·10\ :sup:`−4`
   * - no noise (floor, 48 dB)
     - 4.8·10\ :sup:`−3`
     - 28.5
     - 6.1·10\ :sup:`−3`
     - 1.8·10\ :sup:`−3`
     - 7.5·10\ :sup:`−4`

The errors grow with the condition of R, and the Q1.30 operands set the limit. The loss stays below 0.004 dB everywhere. The tests hold each result to these bounds by effective SNR P / s2:

.. list-table:: bounds against double precision
   :header-rows: 1
   :widths: 22 20 16 22 20

   * - effective SNR
     - f, of its peak
     - b, LSB
     - σ'\ :sup:`2`, relative, plus 2 LSB
     - b[0..1] energy
   * - up to 32 dB
     - 10\ :sup:`−3`
     - 3
     - 5·10\ :sup:`−4`
     - 6·10\ :sup:`−4`
   * - up to 42 dB
     - 3·10\ :sup:`−3`
     - 8
     - 3·10\ :sup:`−3`
     - 10\ :sup:`−3`
   * - above
     - 10\ :sup:`−2`
     - 32
     - 1.5·10\ :sup:`−2`
     - 3·10\ :sup:`−3`

Minimum phase
~~~~~~~~~~~~~

The prefilter raises the energy of b[0] and b[1] from 0.39 of the channel on average to 0.88 at 0 dB and 0.75 at 40 dB. Up to 12 dB every shortened channel is minimum phase. Above that, a 16-tap filter cannot fully invert the zeros of long channels, and the double-precision design itself leaves a zero outside the unit circle in 7 % of the channels at 20 dB, 30 % at 30 dB and 45 % at 40 dB (the largest at 1.25). The fixed-point b classifies the same as double precision in every case where the largest root is more than 0.005 from the circle and b is not weaker than 256 LSB rms. We did not add a constraint for this, because the energy still sits in the leading taps and the equalizer feeds back the taps beyond b[1] per survivor. Raising the noise floor (``S2FloorShift``) would trade high-SNR performance for more minimum-phase results.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - memory
     - size
     - kind
   * - input burst buffer
     - 360 x 32 b
     - ``pyr_ram_1r1w``, 12 fakeregfile 32x46
   * - band of R and the factor, per lane
     - 128 x 96 b
     - ``pyr_ram_1r1w``, 2 fakeregfile 128x64, entry (column m, row offset d), d = 7 for v and w
   * - register files of a lane
     - about 3,800 b
     - flops: filter, taps, column, pivot inverses, full row of R
   * - filter window
     - 16 x 32 b
     - flops
   * - job store
     - 2 jobs
     - flops, one per bank

Resets
------

``rst_n`` and ``regs_dp_clear`` return every control register to idle: banks empty, job sequence, solver sequencers, issue and write-back pipes, square-root tags and the filter. ``sel_pre_free`` and ``sel_pre_job_ready`` are low during either and high in the first cycle after, and every valid output is low during ``rst_n``. Jobs in the banks are discarded. A square-root result still in flight across a clear is dropped by the tag pipe. Datapath registers and the RAMs are rewritten before they are read, so they need no reset.

Checkers
--------

``pyr_prefilter_chk`` covers both handshakes, the bank bookkeeping, writes only while ``pre_eq_free`` and never while the job is on offer, every burst symbol written once, empty no-burst jobs and the cycle budget. ``pyr_dfe_solver_chk`` covers the handshakes, the solve time (below 1,200 cycles), the one-cycle lane skew and the shared square root. ``pyr_dfe_lane_chk`` keeps its own record of the writes in flight and asserts that no operation reads a RAM word or register before its write-back, and it checks the pivot rules, the 48-bit range of stored values and the number of pivots. ``pyr_dfe_mac_chk`` and ``pyr_pre_fir_chk`` check latency, chained sums, address ranges and read and write counts.

Verification
------------

The generator ``gen_prefilter.py`` draws channels with the profiles and SNRs above, bursts of random 8PSK symbols through them with noise, and writes the expected values of ``pre_model.py``. It also checks the model against double precision within the bounds and stops if it is out of them. Payload words are random in the testbench, which compares them on the way through.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - test
     - content
     - result
   * - ``prefilter_solver``
     - 224 problems: 210 drawn channels at −3 to 40 dB, and the zero channel, σ² = 0, σ² at full range, one tap, L = 0, full-scale taps, tiny channels with and without a zero leading tap. Every output bit-exact, every output within the double-precision bounds, the leading-tap energy, and minimum phase by a step-down test in the testbench. Random gaps and output holds, a clear and a reset in mid-solve, a problem in the first cycle after reset.
     - pass, 33,801 checks, 1,120 cycles per solve
   * - ``prefilter_bursts``
     - 24 bursts on six channel kinds at 0 to 40 dB, L of 3 to 7, table bank 1 with the midamble at the start, back to back through both banks. Every y' entry bit-exact, b and σ'\ :sup:`2`, the payload, y' against the double-precision filters (error power below 1 % of σ'\ :sup:`2`), the cycle count.
     - pass, 3,552 samples, worst 1,770 cycles, y' error 0.2 % of σ'\ :sup:`2`
   * - ``prefilter_flow``
     - 31 jobs: no-burst jobs, table bank 1 with a 13-symbol right half, L from 1 to 7, gaps in the input writes, ``pre_eq_free`` held low for up to 6,000 cycles, ``pre_eq_job_ready`` at 45 %, three clears and three resets (in the solve, in the right filter, while waiting for the equalizer's bank and while the job is on offer), a buffer write in the first cycle after each
     - pass, 13 jobs checked (5 no-burst), 18 lost to the resets as intended
   * - ``prefilter_flow_4state``
     - the flow case in the four-state simulator, every register without reset starting at x
     - pass
   * - ``prefilter_saturate``
     - 18 bursts that take every reachable saturation to its rails. f\ :sub:`q` rounds onto ±32767 at a noise power found by search (a dominant late tap and a weak lead), b passes ±32767 in I and Q (six zeros just outside the unit circle, 51 dB), σ'\ :sup:`2` falls below zero before the clamp (one-LSB taps under σ² = 2\ :sup:`32` − 1), and full-scale bursts run through weak, full-scale, zero and late-tap channels. Every y' entry, b, σ'\ :sup:`2` and both solver halves (f\ :sub:`q`, s, σ'\ :sup:`2`, b) bit-exact. The testbench prints the model's hits per step and rail and fails on any reachable rail left unhit. The operand rounding, the factor, the back substitution, F and the upper clamp of σ'\ :sup:`2` cannot reach a rail from legal inputs.
     - pass, 7,454 checks, rails hit (high, low): f\ :sub:`q` 2, 2, b 3, 2, σ'\ :sup:`2` 0, 1, y' 703, 758

Run them with ``make test-prefilter_solver`` (and ``_bursts``, ``_flow``, ``_flow_4state``, ``_saturate``). The bound checkers are on in every test. We also applied eleven one-line faults by hand (product signs, band indices, the hazard window, filter addresses, the noise floor, soft reset of the input, the lane skew, the filter's done, rounding, no-burst handling), and a test failed on each.

What is not tested:

- The solver is not run inside the combiner.
- A layout with an empty right half (N ≤ t\ :sub:`0` + 13) is handled but not simulated, since the equalizer refuses it.
- The RAM models are the team's reading of the macros. Formal proofs and coverage were not run.

Synthesis
---------

At the slow corner and 2,778 ps the whole unit meets the clock by the layout estimate with 78 ps to spare, with 102,700 cells (19,900 registers) and 16 register-file macros. The solver alone, as the combiner will use it, meets with 97 ps (81,100 cells, 16,100 registers). The estimate is not a routed result. The worst paths are 16 × 16 products. Synthesis builds ripple adders, so we split every wide add. The accumulator works in carry-save form and resolves in two halves, the filter accumulates in two halves with a delayed carry, and rounding constants enter the sums instead of following the shifts.
