Common blocks
=============

The common blocks in ``rtl/common`` are small parameterized modules that every unit shares: the reset synchronizer, the RAM wrappers, a FIFO, a skid buffer, a sequential divider, a complex multiplier and three arithmetic pipelines (reciprocal square root, decibels and a vectoring CORDIC). None of them depends on ``pyr_pkg``. Every block runs on ``clk`` and, where it has control state, takes the synchronized ``rst_n`` as its asynchronous reset.

We follow a few rules in all of them:

- Control flops are reset, and datapath registers are not. Data registers load only with the valid of their stage.
- A ready output is low while ``rst_n`` is low and goes high in the first cycle after release. It is a register ANDed with ``rst_n``, which comes from a flop of the synchronizer.
- The arithmetic pipelines take one input per cycle, have no backpressure and a fixed latency, and drop what is in flight when ``rst_n`` falls.
- Each stage holds at most one 16x16 multiply (a few are 16x18) or two adds, and every multiplier has registers at its inputs and outputs.

The file lists are ``rtl/common/common.f`` (the package first, then the blocks), ``rtl/common/chk.f`` (the checkers) and ``rtl/common/sim.f`` (our simulation models of the memory macros, for testbenches only).

Reset synchronizer
------------------

``pyr_rst_sync`` asserts its output as soon as the input reset is asserted and releases it on the ``STAGES``-th rising edge of ``clk`` after the input is released. We use two stages. Three are allowed where more settling time is wanted, and elaboration refuses any other number.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - name
     - dir
     - meaning
   * - ``STAGES``
     - param
     - flops in the chain, 2 (default) or 3
   * - ``clk``
     - in
     - clock
   * - ``rst_async_n``
     - in
     - asynchronous reset, active low, from the pin
   * - ``rst_n``
     - out
     - reset for the design: asserted at once, released on the ``STAGES``-th edge after release

RAM wrappers
------------

Every memory of the design goes through ``pyr_ram_1p`` or ``pyr_ram_1r1w``. An array of 4,096 bits or fewer is built from flops. A larger one is tiled from the ASAP7 fakeram macros (single-port) or fakeregfile macros (one read and one write port). Both wrappers instantiate the macros in simulation and in synthesis. Synthesis takes the macros as black boxes from their LEF and Liberty files, and testbenches compile our models in ``rtl/common/sim``.

The wrapper picks the macro shape for ``DEPTH`` and ``WIDTH`` that needs the fewest macros, among the shapes whose tiling takes at most 1.5 times the Liberty area of the smallest tiling, and the smaller area when two shapes need as many macros. Every macro takes a halo and its own pin access in placement, so a few large macros place better than many small ones of slightly less area. Depth tiles share the low address bits, and the tile is selected by the bits above them. The read mux select is registered with the read address. Width tiles sit side by side, and the unused columns of the last one are written with zeros.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - wrapper
     - macro shapes (words x bits), in the order of the shape index
   * - ``pyr_ram_1p``
     - 0: 64x21, 1: 64x25, 2: 64x28, 3: 64x256, 4: 128x64, 5: 256x32, 6: 256x34, 7: 256x256, 8: 2048x39
   * - ``pyr_ram_1r1w``
     - 0: 32x46, 1: 64x64

For example the burst memory buffer (13,160 words of 96 bits) becomes 7 x 3 macros of 2048x39 with 70,400 µm², in place of 52 x 3 macros of 256x32 with 53,700 µm². In MON1 the buffer holds 24-bit words and becomes 52 macros of 256x32 (17,900 µm²) rather than 206 of 64x25 (13,800 µm²), and the 4,096 x 16 pseudo-inverse table becomes 64 register files of 64x64 rather than 128 of 32x46. The 128x64 register file is not offered, because its M4 supply rails end 0.024 µm past a third of its pins and the router cannot keep the end-of-line rule there (see the layout note). A unit that wants another shape must split its memory itself, because the wrapper has no parameter to force a shape.

The timing views of the macros give read data after the rising edge but say nothing about the output after a write or an idle cycle, or about a read of the word being written. The wrappers therefore promise only what holds for every shape:

- ``pyr_ram_1p``: read data is valid in the cycle after a read (``en`` high, ``we`` low) and only in that cycle. A write cycle returns no defined data. The flop version happens to hold the data, and the macro models drive X instead, so that a caller who relies on holding fails in simulation.
- ``pyr_ram_1r1w`` is write-first. A read of the address written in the same cycle returns the new word, through a bypass register in the wrapper. Read data is valid in the cycle after the read.
- The address must be below ``DEPTH`` whenever its enable is high. The checker asserts it.

.. list-table:: pyr_ram_1p
   :header-rows: 1
   :widths: 22 10 68

   * - name
     - dir
     - meaning
   * - ``DEPTH``, ``WIDTH``
     - param
     - words and bits per word (defaults 64 and 32), address width ``$clog2(DEPTH)``
   * - ``en``, ``we``
     - in
     - access this cycle, write when ``we`` is high
   * - ``addr``, ``wdata``
     - in
     - address and write data
   * - ``rdata``
     - out
     - read data, one cycle after the read

.. list-table:: pyr_ram_1r1w
   :header-rows: 1
   :widths: 22 10 68

   * - name
     - dir
     - meaning
   * - ``DEPTH``, ``WIDTH``
     - param
     - as for ``pyr_ram_1p``
   * - ``WRITE_DATA_KNOWN``
     - param
     - checker only: 1 (default) requires known data on every write over a known word, 0 leaves the data to the user's checker
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - in
     - write port
   * - ``rd_en``, ``rd_addr``
     - in
     - read port
   * - ``rd_data``
     - out
     - read data, one cycle after the read, write-first

The fakeregfile macros have a bit write mask. We drive it with all ones and treat a one as "write this bit" in the model. The models write on the rising edge when enabled, register the read data, and drive X where the timing view leaves the output open.

FIFO
----

``pyr_fifo`` is a valid/ready FIFO of exactly ``DEPTH`` words with a fill count. Up to 4,096 bits it keeps the words in flops and shows the oldest one directly from the array. Above that it writes them into ``pyr_ram_1r1w`` and reads ahead into a three-word output buffer in flops. The read-ahead decision uses registered state only, so ``out_ready`` has no path to the RAM.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - name
     - dir
     - meaning
   * - ``WIDTH``, ``DEPTH``
     - param
     - bits per word and capacity (defaults 32 and 4)
   * - ``clear``
     - in
     - synchronous clear, 0 when not connected
   * - ``in_valid`` / ``in_ready``, ``in_data``
     - in / out
     - write side, ``in_ready`` is high exactly when ``count`` is below ``DEPTH``, ``rst_n`` is high and ``clear`` is low
   * - ``out_valid`` / ``out_ready``, ``out_data``
     - out / in
     - read side, ``out_data`` holds while ``out_valid`` is high and ``out_ready`` low
   * - ``count``
     - out
     - words held, ``$clog2(DEPTH+1)`` bits, including the output buffer

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - flops
     - RAM
   * - cycles from a write to that word on offer
     - 1
     - 3
   * - throughput, ``DEPTH`` of 2 or more
     - one word per cycle
     - one word per cycle
   * - throughput, ``DEPTH`` of 1
     - one word every second cycle
     - does not occur

A full FIFO takes a new word in the cycle after a word leaves, because ``in_ready`` is registered. With ``DEPTH`` 1 this halves the rate.

``in_ready``, ``out_valid`` and ``count`` are gated by ``rst_n``, so they are low in reset even before a clock edge has applied it. A cycle with ``clear`` high transfers nothing: ``in_ready`` and ``out_valid`` are low in it, whatever the FIFO holds. At the end of that cycle the FIFO is empty, a RAM read still in flight is dropped, and ``in_ready`` is high again in the next cycle. Units that flush on the soft reset connect ``regs_dp_clear`` here. ``in_ready`` and ``out_valid`` then depend on ``clear`` through gates only, so ``clear`` should come from a flop. The read of the flop array is decoded over ``DEPTH`` entries, so a depth that is not a power of two leaves no pointer value undefined.

Skid buffer
-----------

``pyr_skid`` cuts the timing of a valid/ready path in both directions. It holds two words: the output register and the skid register. ``in_ready`` is the inverse of the skid register's valid, so it comes from a flop, and ``out_data`` comes from the output register. A word passes in one cycle, and a stream passes at full rate. The ports are those of ``pyr_fifo`` without ``count``, with ``WIDTH`` as the only parameter.

Sequential divider
------------------

``pyr_div_seq`` divides unsigned ``WIDTH``-bit numbers by restoring division, one quotient bit per cycle. It takes one request at a time. This block is for rare divisions (the parabolic fit in sync) and has no throughput requirement.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - name
     - dir
     - meaning
   * - ``WIDTH``
     - param
     - operand width (default 32)
   * - ``in_valid`` / ``in_ready``
     - in / out
     - request, ``in_ready`` is low while a division runs
   * - ``in_num``, ``in_den``
     - in
     - numerator and denominator
   * - ``out_valid``
     - out
     - one-cycle pulse, ``WIDTH`` + 1 cycles after the cycle that took the request
   * - ``out_quot``, ``out_rem``
     - out
     - quotient and remainder, held until the next request is taken
   * - ``out_div_zero``
     - out
     - the denominator was 0. The quotient is then all ones and the remainder the numerator.

``in_ready`` is high again in the cycle in which ``out_valid`` is high, so back-to-back requests take ``WIDTH`` + 1 cycles each.

Complex multiplier
------------------

``pyr_cmult`` forms (a_re + j a_im)(b_re + j b_im) with four real products and no rounding. Its output is ``A_W`` + ``B_W`` + 1 bits wide, because the imaginary part of two operands that are both most negative in each part is 2\ :sup:`A_W+B_W−1`. The stages are input registers, products and sums, so the latency is 3 cycles, one product per cycle, and ``out_valid`` is ``in_valid`` delayed by 3. One product fills a stage, so ``A_W`` and ``B_W`` should stay at 18 or below.

Reciprocal square root
----------------------

``pyr_rsqrt`` returns y = 1/√x for an unsigned ``IN_W``-bit x (default 48) as a mantissa and an exponent, y = ``out_mant`` · 2\ :sup:`−23` · 2\ :sup:`−out_exp`. The mantissa is Q1.23 in [0.5, 1], and ``out_exp`` is ⌊⌊log\ :sub:`2` x⌋ / 2⌋. A caller forms √x as x · y.

The input is normalized by its leading one to u = x / 4\ :sup:`e` in [1, 4), kept as Q2.22. A 64-entry table, indexed by the exponent parity and the five bits after the leading one, gives the seed y\ :sub:`0` (9 bits, relative error below 2\ :sup:`−7`) and y\ :sub:`0`\ :sup:`2`. The first Newton step, y\ :sub:`1` = y\ :sub:`0` (3 − u y\ :sub:`0`\ :sup:`2`) / 2, runs on 16 bits and leaves about 2\ :sup:`−13`. The second runs in correction form, y\ :sub:`2` = y\ :sub:`1` + y\ :sub:`1` e / 2 with e = 1 − u y\ :sub:`1`\ :sup:`2`. There u y\ :sub:`1` and (u y\ :sub:`1`) y\ :sub:`1` are each split into a 16x16 and an 8x16 product, and e, which stays below 2\ :sup:`−11`, needs only 16 bits.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - 1
     - input register
   * - 2
     - leading one
   * - 3
     - normalizing shift, u, seed table
   * - 4 to 6
     - first step: u y\ :sub:`0`\ :sup:`2`, then 3 − t, then y\ :sub:`0` (3 − t) / 2
   * - 7 to 10
     - second step: partial products of u y\ :sub:`1`, their sum, partial products of (u y\ :sub:`1`) y\ :sub:`1`, then e
   * - 11, 12
     - y\ :sub:`1` e, then y\ :sub:`2` rounded to 23 fraction bits

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - latency, throughput
     - 12 cycles, one result per cycle
   * - relative error, every x > 0
     - below 2\ :sup:`−21`
   * - x = 0
     - ``out_zero`` high, ``out_mant`` and ``out_exp`` 0

The bound covers the truncation of x to 24 significant bits (at most 2\ :sup:`−24` on y), of u to 22 fraction bits, and the final rounding. Note that the combiner's recursion has 20 cycles per update, so these 12 leave it 8.

Decibels
--------

``pyr_log2db`` returns 10·log\ :sub:`10`\ (x · 2\ :sup:`−IN_FRAC`) for an unsigned x as a signed fixed-point value in steps of 2\ :sup:`−OUT_FRAC` dB. The leading one p gives the octave term (p − ``IN_FRAC``) · 10·log\ :sub:`10` 2. A 64-interval table of 10·log\ :sub:`10`\ (1 + k/64), held in 2\ :sup:`−16` dB with the step to the next entry, is interpolated linearly with the 16 bits that follow the six index bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - parameter
     - meaning
   * - ``IN_W``
     - input width (default 48)
   * - ``IN_FRAC``
     - fraction bits of the input (default 0)
   * - ``OUT_W``, ``OUT_FRAC``
     - output width and fraction bits (defaults 16 and 6, so 1/64 dB), ``OUT_FRAC`` at most 10. Elaboration refuses an ``OUT_W`` that cannot hold the range.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - latency, throughput
     - 6 cycles, one result per cycle
   * - error, every x > 0
     - at most half a step plus 0.001 dB (0.0088 dB at the defaults)
   * - x = 0
     - ``out_zero`` high, ``out_db`` = −2\ :sup:`OUT_W−1`

The 0.001 dB holds the interpolation error (0.00015 dB), the rounding of the table and of 10·log\ :sub:`10` 2 to 2\ :sup:`−16` dB (at most 0.0005 dB over 64 octaves) and the truncation of the input.

CORDIC
------

``pyr_cordic_vec`` turns signed I/Q into the angle atan2(q, i) and the magnitude. A vector in the left half plane is first turned by a quarter turn, and then ``ITER`` micro-rotations drive q to zero, one per stage. The angle is a signed ``ANGLE_W``-bit fraction of a full turn (a full turn is 2\ :sup:`ANGLE_W`, so the range is one half turn either side of zero). The magnitude is unsigned, ``IN_W`` bits, and compensated for the CORDIC gain K = 1.64676 by a multiply with 1/K as an 18-bit constant, split in two 16x18 products. The datapath carries G = ⌈log\ :sub:`2` ITER⌉ + 2 guard bits on x, y and the angle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - parameter
     - meaning
   * - ``IN_W``
     - I/Q width, 2 to 24 (default 16)
   * - ``ANGLE_W``
     - angle width, 8 to 30 (default 16)
   * - ``ITER``
     - micro-rotations, 12 to 31 (default the larger of ``ANGLE_W`` and 12)

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - latency, throughput
     - ``ITER`` + 4 cycles (20 at the defaults), one result per cycle
   * - angle error, in steps of 2\ :sup:`−ANGLE_W` turn
     - at most 1 + B / \|z\|, with B = 2\ :sup:`ANGLE_W` √2 ``ITER`` / (2π 2\ :sup:`G`) and \|z\| in input steps. B is 3,687 at the defaults, so the error is at most 1.23 steps from \|z\| = 2\ :sup:`14` up.
   * - magnitude error, in input steps
     - at most 1 + 2\ :sup:`−18` \|z\|
   * - zero vector
     - magnitude 0, angle not defined

The fixed step covers the residual angle after the last micro-rotation, the rounding of the arctangent table and the output rounding. The B / \|z\| term is the truncation in the shifts, at most one guard-bit step per iteration.

Checkers
--------

Each block has a checker ``pyr_<block>_chk`` that is bound into every instance. The checkers cover:

- RAMs: the address is below ``DEPTH`` and the controls are known whenever an enable is high. ``pyr_ram_1p`` requires known write data on every write. ``pyr_ram_1r1w`` requires it on every write to an address that holds a known word, and lets an unknown word be written only over a word that is still unknown from power-up. The resampler writes the words of carriers out of use into its history in this way before the prototype is written (channelizer document, Unknown state), and the resampler's checker judges which of them must be known. Once an address has held a known word, an unknown write to it fails. The write data is not checked where ``WRITE_DATA_KNOWN`` is 0, which only the channelizer's reorder buffer uses.
- Reset synchronizer: the output is low whenever the input was low at an edge, rises exactly ``STAGES`` edges after a release, and never sooner.
- FIFO and skid buffer: ready and valid low in reset, the fill count against a count of transfers, no write when full and no valid when empty, ready exactly when there is room, output held while stalled, and the order of the data against a shadow queue. The FIFO checker compares the words with ``===``, so a word must leave exactly as it entered, unknown bits included. Whether a word may be unknown is for the checkers of the FIFO's producer and consumer to judge, because the resampler's queue carries unknown words of carriers out of use. For the FIFO also: no transfer offered during a clear, empty after it.
- Divider: ready and valid low in reset, the result exactly ``WIDTH`` + 1 cycles after the request, no request taken while busy, a one-cycle result, and quotient · denominator + remainder = numerator with the remainder below the denominator.
- Pipelines: valid low in reset, ``out_valid`` equal to ``in_valid`` delayed by the latency, known outputs. The complex multiplier's checker also recomputes the product, and the reciprocal square root's checks the zero flag and the mantissa range.

Verification
------------

Each block has a testbench in ``dv/unit/common``. A Python generator (``gen_cases.py``, fixed seeds) writes the stimulus and the expected values into the test folder when the test starts. The arithmetic blocks are checked against double-precision NumPy or Python integers, bit for bit where the result is exact and against the stated bound on every output elsewhere. The FIFO and the skid buffer are checked against a queue in the testbench. Every test also runs in the four-state simulator (``make test-common_<name>_4s``), where every register starts at X.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - test
     - stimulus
     - checks and result
   * - ``common_ram_1p``
     - flops 64x16, macros 600x40 (64x21, 10 x 2 tiles), 2048x39, 20x256 (64x28, 10 tiles), 500x34 (256x34), every word written, then 6,000 random reads, writes and idle cycles each, first access in the first cycle
     - every read against the model, macro choice against the generator's own choice, 13,441 checks
   * - ``common_ram_1r1w``
     - flops 32x16, macros 300x32, 128x64, 192x100 and 100x90 (64x64 in 5, 2, 6 and 4 tiles), 6,000 random cycles each, a fifth of them reading the word being written
     - every read (write-first), macro choice, 18,165 checks
   * - ``common_rst_sync``
     - 2 and 3 stages, power-on, 300 random assertions and releases at random points of the cycle, including pulses that fall between two edges
     - output low at once, release on exactly the 2nd or 3rd edge, 3,491 checks
   * - ``common_fifo``
     - 8x5 and 16x2 in flops, 4x1, 32x300 in RAM (32x46 macros); streaming, fill while stalled, drain, random backpressure, slow and bursty sides, 4 resets in mid-traffic per size, each followed by a write in the first cycle after release, clears of one and two cycles with the FIFO full and in random traffic, each followed by a write in the first cycle after it
     - data order, count, ready, valid, latency, full rate while streaming, ready and valid low during a clear, empty after it, 72,749 checks
   * - ``common_skid``
     - widths 8 and 37, the same traffic as the FIFO
     - data order, ready, valid, full rate while streaming, 19,104 checks
   * - ``common_div_seq``
     - every 8-bit pair, 32-bit edge values, 20,000 random 32-bit pairs of random lengths, requests held while busy, 6 resets in mid-division
     - quotient, remainder, flag, latency, no result from an aborted division, 85,580 checks
   * - ``common_cmult``
     - 16x16 and 12x18, 20,000 random operands with a tenth at the edges, all four parts most negative, 3 resets in mid-traffic
     - bit-exact against Python integers, latency, 59,982 checks
   * - ``common_rsqrt``
     - ``IN_W`` 48 and 20, 0, 1, every power of two and its neighbours, the maximum, every seed-table edge, 30,000 values of random length, 3 resets in mid-traffic
     - exponent exact, relative error below 2\ :sup:`−21` on every output (worst seen 2\ :sup:`−22.2`), latency, 99,465 checks
   * - ``common_log2db``
     - (48, 0) and (32, 16) for (``IN_W``, ``IN_FRAC``), the same kinds of values as for the square root
     - error within the bound on every output (worst seen 0.508 of a step, bound 0.564), latency, 90,417 checks
   * - ``common_cordic_vec``
     - (16, 16) and (24, 20) for (``IN_W``, ``ANGLE_W``), axes, corners, most negative values, circles at three radii, 30,000 points of random magnitude, 3 resets in mid-traffic
     - angle and magnitude within their bounds on every output (worst seen 0.78 and 0.59 of the bound), latency, 183,517 checks

We also applied 13 one-line faults by hand, one or two per block, to a copy of the sources. Each test failed on its fault.

What is not tested:

- The macro models are our reading of the timing views. The real behaviour of a macro after a write or on a same-address access is unknown, which is why the wrappers do not depend on it.
- No test configuration picks the 64x256 single-port shape. The 32x46 register file is run only inside the FIFO.
- The FIFO in RAM was run at one size only. The CORDIC was simulated at two sizes, the square root and the decibel conversion at two input widths each. Other parameter sets were linted only.
- Nothing here has a formal proof yet, and coverage has not been measured.

Synthesis
---------

We synthesized each block alone against the slow corner at 2,778 ps. The slack is the synthesis estimate of the layout, not a routed result.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - block and parameters
     - cells
     - registers
     - slack, ps
   * - ``pyr_rsqrt``, 48 bits
     - 4,897
     - 636
     - 213
   * - ``pyr_log2db``, defaults
     - 1,705
     - 282
     - 586
   * - ``pyr_cordic_vec``, 16 and 16
     - 5,606
     - 1,133
     - 656
   * - ``pyr_cordic_vec``, 24 and 20
     - 9,458
     - 1,909
     - 180
   * - ``pyr_cmult``, 16x16
     - 2,557
     - 261
     - 157
   * - ``pyr_div_seq``, 32 bits
     - 391
     - 105
     - 455
   * - ``pyr_fifo``, 32x4 in flops
     - 523
     - 137
     - 938
   * - ``pyr_fifo``, 32x300 in RAM
     - 852
     - 178
     - 931
   * - ``pyr_skid``, 32 bits
     - 208
     - 66
     - 932
   * - ``pyr_ram_1p``, 13,160x96 (21 macros)
     - 344
     - 3
     - 1,088

The worst paths are the 16x16 products of the square root and the complex multiplier.
