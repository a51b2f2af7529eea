Synthesis
=========

Both builds are synthesized flat against the ASAP7 slow corner (RVT, SS) at 2,778 ps with ``syn/constraints.sdc``. ``make synth`` takes MON1 (``pyr_mon1_top`` from ``rtl/mon1.f``) and writes the netlist and reports into ``build/synth/``. MON4 is taken by

.. code-block:: text

   make synth SYNTH_TOP=pyr_mon4_top SYNTH_FLIST=rtl/mon4.f SYNTH_DIR=build/synth_mon4

On four threads of a loaded machine a MON1 run took 150 to 190 s of CPU and 2.5 GB, and a MON4 run 290 to 320 s and 4.4 GB. Which tool runs the step and how it is set up is in ``tools/README.rst``.

We judge timing by the verdict that synthesis gives on its estimate of the layout (wires, clock tree and port buffers), which ``make synth`` appends to ``timing_summary.txt`` and on which it fails. The worst slack in ``results.rpt`` is taken with ideal clocks and unbuffered fan-out and is not the verdict (see the ideal-clock report below).

Present figures
---------------

The present tree (RTL 77d2091) was synthesized with the port delays of the slow corner's range (302 to 332 ps of insertion delay, interface document, Clock and resets). MON1 came to 678,905 cells, 156,675 registers and 167,402 µm² and met the clock with 106 ps to spare. Its latest path is in the sync unit's far floor (``u_sync.u_decide.far_factor_q`` to ``far_product_low_q``), and its worst input path is 801 ps clear. MON4 came to 1,175,899 cells, 221,266 registers and 358,602 µm² and met it with 57 ps to spare, its latest path inside the combiner's ``u_dot`` (``lane_q_s2`` to ``half_q_s3``) and its worst input path 544 ps clear. Both builds hold the same 237 macros as before. Each run took one thread, beside a layout and the other build's synthesis: MON1 132 s of CPU and 2.0 GB, MON4 214 s and 3.2 GB.

The MON4 report also times the kept module ``pyr_comb_ref_lane`` on its own and lists a path of −6.8 ps there (``acc_init`` to ``acc_q``, a 39-bit carry chain behind the module input). In the reference unit that input is a select of ``load_q`` or ``vec_y_q`` by the lane's address. The path has not been traced in the flat netlist and is open with the designers.

The tree before the estimator's last search change (RTL 95bf5ff) gave MON1 679,338 cells and 9 ps to spare on the same far-floor path, and MON4 1,176,039 cells and 64 ps (``u_rls.en_im_q`` to a partial product of ``u_rls.g_ge[7].u_ri``). Only the estimator's search differs between the two trees, so we put the 97 ps that the MON1 margin moved down to the draw of synthesis and not to the sync unit. The columns below are earlier trees with the fast corner's range.

Each column is one ``make synth`` run. "Before" is the tree before the reset change described below, "after" the tree with it and with the registered demapper clear. For MON4 the column "gain shift" adds the gain shift of the combiner's recursion summed a stage earlier (see below), the column "narrowed" the combiner's words narrowed to its error budget (`Word lengths from the error budget`_), and the last column the work store read of the combiner's reference unit with registered selects (`Work store read of the reference unit`_), which is the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 12 12 13 13 14

   * - figure
     - MON1 before
     - MON1 after
     - MON4 before
     - MON4 after
     - MON4 gain shift
     - MON4 narrowed
     - MON4 present
   * - cells
     - 649,965
     - 646,123
     - 1,204,361
     - 1,198,254
     - 1,203,493
     - 1,141,241
     - 1,140,461
   * - registers
     - 149,588
     - 149,613
     - 216,426
     - 216,427
     - 216,428
     - 211,636
     - 212,142
   * - area, µm²
     - 162,620
     - 162,485
     - 360,990
     - 360,549
     - 361,210
     - 352,986
     - 352,953
   * - memory macros
     - 237
     - 237
     - 237
     - 237
     - 237
     - 237
     - 237
   * - verdict at 2,778 ps
     - met with 25 ps to spare
     - met with 14 ps to spare
     - met with 53 ps to spare
     - missed by 195 ps
     - met with 48 ps to spare
     - missed by 221 ps
     - met with 78 ps to spare
   * - latest path
     - loader, ``g_derot[0].u_derotator.sample_q_s1`` to ``q_sin_s2``
     - channel estimator, ``job_taps_q`` to ``u_seq.base_q``
     - combiner, ``u_dot.half_i_s3`` to ``u_dot.out_sum``
     - combiner, ``u_rls.k_s18`` to ``u_rls.gain_re_s19``
     - combiner, ``u_rls.g_ge[1].u_ri.out_p`` to ``u_rls.w_im_q``
     - combiner reference, ``u_ref.u_seq.issue_ctl`` to ``g_lane[0].u_lane.u_mult.a_re_s1``
     - prefilter ``wr_bank_q`` to the combiner's ``u_recomb.u_noise_db.x_s1``
   * - latest path from ``rst_n``
     - 259 ps, to ``u_channelizer.u_history`` read data
     - none listed
     - 211 ps, to ``s_axis_ant3_tready``
     - none listed
     - none listed
     - none listed
     - none listed

The MON1 macros are 104 RAM 256x32, 9 RF 32x46 and 124 RF 64x64, and the MON4 macros 42 RAM 2048x39, 13 RAM 256x32, 9 RF 32x46 and 173 RF 64x64. The MON4 tree with the reset change alone gave 1,200,780 cells, 216,426 registers and 360,781 µm², and met the clock with 49 ps to spare (combiner, ``u_rls.share_a_im_q`` to a partial product of ``u_rls.g_bl[1].u_ii``).

The "after" MON4 miss was on a combiner path that neither change touched. It took 2,450 ps from the clock pin of ``k_s18``, but the estimate launched that register 444 ps after the edge, deep in its model of the clock tree. The latest paths of the other MON4 runs were launched 0 ps and 222 ps after the edge. Synthesis draws its cells anew on any change of the text, and which registers the estimate places late in the tree moves with that draw. The recursion now registers the sum ``k + 9`` at stage 18 instead of ``k`` itself, so the gain's rounding shift starts from a register and not from an adder. The MON4 margin of 48 ps therefore rests on the draw as much as on that change. The MON1 tree has not been synthesized again with it, because the recursion is not part of MON1.

Reset and clear paths
---------------------

The reset synchronizer used to AND the ``rst_n`` port into its output, so that assertion would reach the design without a clock edge also in simulation. The port, with its input delay of 833 ps, then drove the whole reset net and every ready term written as ``rst_n && ...``. Those terms sit in front of handshakes, so the port reached data registers: the channelizer's input count and history read data through the antenna handshake, the burst memory's read address through its read handshake, and the ready outputs of the antenna and register ports. In the runs that the known issues record they were the latest paths, with 1 ps (MON1) and 0 ps (MON4) to spare. In our "before" runs they had 259 ps (MON1) and 211 ps (MON4).

``pyr_rst_sync`` now takes its output from the last flop alone. Assertion is still asynchronous, through the clear of its flops, and release still comes on the second rising edge, so nothing changes at the ports and ``doc/interface.rst`` stands as it was. The port now drives the two synchronizer flops only, and the estimate lists no path that starts at it. The synchronized reset is a register output whose latest path (MON4, to ``s_axil_arready``) has 438 ps to spare. We did not replicate the synchronizer's last stage per unit, because a flop-driven reset net left that much margin.

The demapper registers ``regs_dp_clear`` in one flop, which then drives the 219 clear pins that the port used to drive. Each clear cycle takes effect in the demapper one cycle after the port. Its job and symbol readies are low in the two cycles after the two clear cycles, and a transfer taken in the first clear cycle is undone by the second. The output units do not accept records during the drain or the clear, and the equalizer is cleared in the same cycles, so nothing changes at the block's ports. Synthesized alone (``SYNTH_TOP=pyr_demapper`` on ``rtl/common/common.f`` and ``rtl/demapper/rtl.f``), the demapper now meets the clock with 408 ps to spare (33,850 cells, 7,114 registers), against 136 ps before. Its latest path is ``cfg_q`` to ``u_soft.half_one_s2``, and no path from ``regs_dp_clear`` is listed.

Earlier MON1 results
--------------------

The figures of this and the following sections were measured on an earlier tree, before the RAM wrapper was changed to tile register files from 32x46 and 64x64 only, and before the reset change. Both columns below were measured with ``make synth`` on that tree, before and after the RTL changes in `Paths fixed in the RTL`_.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - figure
     - before
     - after
   * - cells
     - 646,376
     - 640,789
   * - registers
     - 148,825
     - 148,918
   * - area, µm²
     - 146,377
     - 151,142
   * - memory macros
     - 652
     - 172
   * - verdict at 2,778 ps
     - missed by 91 ps
     - met with 16 ps to spare
   * - latest path
     - ``u_demapper.u_body``, ``rd_slot_q`` to ``pending_written_q``
     - ``u_scheduler``, ``u_window.win_agc_carrier_s7`` to ``u_agc.acc_q``

Sequential cells take 45,727 µm² (30%) of the final area. The area rose by 4,765 µm² in all: the memory macros grew by 5,678 µm², and the logic shrank by 913 µm².

Paths fixed in the RTL
----------------------

Each path below was the latest one of a run, or came within a few picoseconds. Every fix keeps the unit's results. The unit's tests, ``make lint-<unit>`` and ``make elab-<unit>`` were rerun after it, and synthesis after that.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - unit and path
     - slack found
     - cause
     - fix
   * - demapper, ``u_body.rd_slot_q`` to ``u_body.pending_written_q``
     - -41 ps (first run), -91 ps (the "before" run)
     - The written flag of the slot being read was picked by one compare per slot (116), which came out as a priority chain of about 75 cells.
     - The flags are padded to 128 and indexed by the read address, which gives a plain multiplexer.
   * - sync, ``u_decide.ambig_limit_q`` to itself
     - -11 ps
     - The ambiguity limit (46 bits) and the no-burst limit (44 bits) are shift-and-add products whose adds were built as single carry chains.
     - Each add is split in halves and the carry enters the upper half a cycle later. One more step absorbs the last carry. The limits are read after the peak-fit division, some 50 cycles later.
   * - sync, ``u_decide.span_q`` to ``stream_sum_q`` and ``scan_sum_q``
     - 19 ps, then -2 ps
     - The span decode, the span compare and the select of the leaving energy sat in front of a 38-bit sum of three operands.
     - The leaving energy is registered one lag ahead, already zero while the next lag is below the span. The sum now starts at a register.
   * - selector, ``work_bank`` to ``sq_i_s1`` and ``sq_q_s1``
     - 23 ps (unit built alone)
     - The tap select (bank, stream and tap) fed the squarers with no input register.
     - The tap is registered before the squarers. The energy pass takes one more cycle per burst.

The sync, demapper and selector tests give the same results as before. The selector hands each job on one cycle later, and the top-level tests show the same mismatches as without the changes, one cycle later (``top_reset`` has one fewer, in a soft-reset check whose timing moved).

Margins by unit
---------------

The flat run names only its latest path. To see the margin of every unit we ran the same synthesis once with each unit kept as its own module (no make target). The latest register-to-register path of each unit after the changes:

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - unit
     - path
     - slack, ps
   * - sync
     - ``u_decide.u_fit_div.den_q`` to ``rem_q`` (44-bit divider step)
     - 28
   * - scheduler
     - ``u_window.win_agc_carrier_s7`` to ``u_agc.acc_q``
     - 29
   * - nco
     - ``select_s1`` to ``phase_q`` (35-way read, add and write back)
     - 43
   * - chanest
     - ``u_cov.recip_s1`` to ``u_cov.mid_re_s2`` (16x16 product)
     - 74
   * - channelizer
     - ``u_fft.u_twiddle_1.tw_im_s1`` to ``prod_ii_s2`` (twiddle product)
     - 76
   * - prefilter
     - ``u_solver.g_lane[0].u_lane.u_mac.ii_s0`` to ``ii_s1``
     - 87
   * - resampler
     - ``u_hold.strobe_carrier_q2`` to ``u_hold.pend_valid_q``
     - 240
   * - selector
     - ``acc_last_tap_s3`` to ``energy_acc_s3``
     - 313
   * - demapper
     - ``u_meas.data_count_q`` to ``u_meas.b_low_q``
     - 338
   * - regs
     - ``rd_addr_held`` to ``plain_rd_data_s1``
     - 471
   * - equalizer
     - ``rd_bank_q`` to ``u_table.a_diff_q``
     - 501
   * - loader
     - derotator ``sample_i_s1`` to ``i_sin_s2``
     - 511

Note that synthesis spends any slack on area, so the latest paths of a run end within a few tens of picoseconds of the period whatever their depth. It builds an add as a carry chain where that chain just fits. The latest path of the flat run therefore changes between runs, and among the paths above the channelizer's partial sums (``u_mac.prod_q_s3`` to ``part_q_s4``, 3 ps in one flat run) and the scheduler's AGC update alternate at the top. A margin of tens of picoseconds is normal here, and layouts part from the estimate by up to 3%.

Scheduler paths
---------------

The scheduler was not changed. Its latest path is also the latest of the final flat run, at 16 ps: ``u_window.win_agc_carrier_s7`` selects one of 35 window accumulators, ``u_agc.acc_q`` adds the 34-bit window power to it and writes it back, all in one cycle. Decoding the carrier to a one-hot select a stage earlier, as the NCO does, would take the decode out of that cycle.

Memory macros
-------------

Every memory above 4,096 bits is tiled from ASAP7 fakeram or fakeregfile macros by ``pyr_ram_1p`` and ``pyr_ram_1r1w``. The wrappers used to take the shape that wastes the fewest bits, which gave 652 macros in MON1, 412 of them 64x25 RAMs only 6 µm tall for the two burst-memory buffers. They now take the shape that needs the fewest macros among those whose tiling takes at most 1.5 times the Liberty area of the smallest tiling. Every macro takes a halo and its own pin access in placement, so we trade a little area for far fewer macros.

.. list-table::
   :header-rows: 1
   :widths: 34 18 24 24

   * - memory
     - words x bits
     - before
     - after
   * - burst memory, two buffers
     - 13,160 x 24
     - 2 x 206 RAM 64x25
     - 2 x 52 RAM 256x32
   * - pseudo-inverse table (``u_regs``)
     - 4,096 x 16
     - 128 RF 32x46
     - 32 RF 128x64
   * - selector buffer
     - 1,024 x 32
     - 32 RF 32x46
     - 8 RF 128x64
   * - equalizer survivors and hypotheses
     - 148 x 179, 148 x 160
     - 20 + 20 RF 32x46
     - 6 + 6 RF 128x64
   * - prefilter and equalizer burst buffers
     - 360 x 32 each
     - 12 + 12 RF 32x46
     - 3 + 3 RF 128x64
   * - scheduler job context
     - 70 x 133
     - 9 RF 32x46
     - 3 RF 128x64
   * - sync region, solver lanes, channelizer reorder
     - 256 x 52, 2 x 128 x 96, 128 x 48
     - 2 + 4 + 1 RF 128x64
     - unchanged
   * - total
     -
     - 412 RAM 64x25, 233 RF 32x46, 7 RF 128x64 (652)
     - 104 RAM 256x32, 68 RF 128x64 (172)

RAM is a single-port fakeram7 macro and RF a fakeregfile macro. The macros take 48,809 µm² before and 54,487 µm² after. The register files have since been tiled from 32x46 and 64x64 only, and the present counts are under `Present figures`_. By the same rule the MON4 burst-memory buffers (13,160 x 96) become 21 macros of 2048x39 each, in place of 156 of 256x32. The wrapper tests pass with the generator's shape choice following the new rule.

Ideal-clock report
------------------

``results.rpt`` and ``paths.rpt`` time the netlist with ideal clocks and with fan-out left unbuffered. The final run shows a worst slack of -577 ps there, on register-block counters. In the first run the worst was -855 ps in the scheduler's context RAM bypass, where one full-adder cell drove 13 loads with a 2.7 ns slew. Such paths are buffered by the estimate and by layout, and we do not use this view as a verdict.

Open items
----------

- The thirteen history banks of the channelizer (64 x 32 each) stay in flops in MON1, about 26,600 registers and a tenth of the gates. Moving them into macros would need a wrapper limit below 4,096 bits.
- The channelizer's 64-bit input count is reached from the antenna ``tvalid`` ports through the input handshake (50 ps to spare in the MON1 "after" run).
- MON1 meets the clock with 22 ps to spare and MON4 with 61 ps at RTL 8ed2795 (`Present figures`_). Each margin rests on one run (see the draw of cells under `Present figures`_).
- ``doc/known_issues.rst`` still lists many small macros as an issue, and ``doc/units/prefilter.rst`` still gives 12 register files of 32x46 for the burst buffer.
- The 128x64 register file does not route clean in any floorplan we tried, because of the supply rails of its LEF view (see ``doc/layout.rst``). The wrapper no longer takes that shape, and the present builds hold none.

Synthesis of MON4
-----------------

The MON4 figures of the present tree are in `Present figures`_. An earlier tree, before the change of the RAM wrapper to 32x46 and 64x64 register files, gave 1,261,755 cells, 223,013 registers, 355,764 µm² and 55 macros, and met the clock with 14 ps to spare.

Combiner area by module
~~~~~~~~~~~~~~~~~~~~~~~

The combiner alone is ``pyr_combiner`` with its recursion, reference unit and the prefilter's solver. ``make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f SYNTH_DIR=build/synth_comb`` synthesizes it flat like the builds. The columns are the tree before the recursion's multipliers were shared, after the sharing, and after the change of their pieces (see the recursion's document). A repeated run on the shared tree gave its figures again to the cell.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - figure
     - unshared
     - shared
     - two pieces
   * - cells
     - 584,387
     - 504,594
     - 492,857
   * - registers
     - 75,631
     - 66,816
     - 65,232
   * - area, µm²
     - 87,740
     - 76,214
     - 74,620
   * - verdict at 2,778 ps
     - met with 45 ps to spare
     - met with 22 ps to spare
     - met with 16 ps to spare

The piece products used to be built on pieces sign-extended to 19 bits. Building each at its own width alone gave 503,595 cells and 58 ps to spare, so synthesis had already dropped most of the copied sign bits. Taking the 24-bit first operand as one piece then halved the piece products of every 24 x 24 product and saved 1,584 registers. Synthesis results move by up to about 2 % with the order in which gates are met, so the cell counts of the last two steps are near that noise. The register counts are not.

For the breakdown we ran the same synthesis once more on each tree with every module of about 2,000 gates or more kept as its own module (no make target). Nothing is optimized across the kept borders, so these runs come out 2 to 3 % larger than the flat ones and miss the clock by about 170 ps. Modules that were not changed differ by up to 2 % between the two runs. We use these runs for the shares only.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - module
     - cells before
     - cells after
     - registers before
   * - recursion ``u_rls``
     - 336,140
     - 247,653
     - 33,436
   * - of which its multipliers
     - 265,956
     - 180,219
     - 23,890
   * - reference ``u_ref``
     - 87,789
     - 89,261
     - 9,202
   * - prefilter solver ``u_solver``
     - 82,252
     - 82,200
     - 16,085
   * - stage logic (job banks, arbiter, operand selection)
     - 29,520
     - 29,998
     - 6,958
   * - recursion side ``u_seq`` with its slicer
     - 27,676
     - 27,129
     - 4,590
   * - dot product engine ``u_dot``
     - 27,499
     - 27,403
     - 3,133
   * - recombination side ``u_recomb``
     - 10,591
     - 10,521
     - 1,790
   * - input power ``u_power``
     - 1,640
     - 1,596
     - 254
   * - input buffer, two ``pyr_ram_1r1w``
     - 1,388
     - 1,389
     - 262
   * - total
     - 604,495
     - 517,150
     -

The AO32 cells are mostly not multiplexers of work stores. Of the 101,564 in the kept run, 34,435 sit inside the recursion's multipliers, 15,318 in the solver, 14,126 in the stage logic (the two banks of job descriptors, sync and channel results and their three read ports), 11,855 in the recursion outside its multipliers (three column reads of the factor) and 11,714 in the reference unit.

The breakdown above was not repeated for the two-piece tree. The change touches only the recursion's multipliers.

The recursion was 56 % of the combiner, and its multipliers 44 %. Three sets of its multipliers now take a second product in cycles that the factor loop leaves idle, which takes out 80 of 194 multiplier instances, bit for bit the same results, and 15 % of the combiner. The combiner is still 1.6 times the 300,000 cells we aim at. We also tried these steps, on copies of the tree and without a make target:

- Whole products in the first stage of every recursion multiplier, with only the sum of the two terms in the second. This gave 479,839 cells and 62,560 registers but missed the clock by 53 ps, so it was not kept. Its 24 x 24 products end in 48-bit carry chains with about 30 ps to spare by the estimate.
- The same synthesis without keeping the polarity of registers gave 503,333 cells against 503,595, so the inverters (about a fifth of all cells) are not caused by that rule.

Word lengths from the error budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The recursion's words now follow the error budget of the combiner and recursion documents: the factor, lead vector and gain are 20 bits (Q6.14), b and the normalized error 18 bits, and the weights 22 bits inside. Every product but r T now fits one piece, with the wider operand first, which takes the piece products from 268 to 154. The error's column sum takes one more stage off the loop, and the shifts of b and of the error are summed at init. Two paths outside the recursion were fixed on the way, with the same results. One run missed the clock by 7 ps in the slicer's rounding shift (``u_seq.u_slicer.shift_t1`` to ``y_t2_i``), which now shifts by one less and then adds one and halves. A MON4 run then missed by 123 ps from a lane address of the reference unit through its work store read and normalizing shift into the lane's b operand, and the b of a self product is now rounded from the raw entry (reference unit document). The columns below are ``make synth SYNTH_TOP=pyr_combiner SYNTH_FLIST=rtl/combiner/synth.f SYNTH_DIR=build/synth_comb`` on the tree before and after the change, and the same target with ``SYNTH_TOP=pyr_comb_rls`` for the recursion alone.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - before
     - after
   * - combiner, cells
     - 498,767
     - 443,841
   * - combiner, registers
     - 65,234
     - 60,442
   * - combiner, area, µm² (with 40 register files of 64x64)
     - 79,207
     - 71,597
   * - combiner, verdict at 2,778 ps
     - met with 9 ps to spare
     - met with 73 ps to spare
   * - combiner, latest path
     - ``u_rls.g_xl[0].u_im`` piece product to its sum
     - ``u_rls.share_a_im_q`` to a conj(b) L product
   * - recursion alone, cells
     - 231,756
     - 173,559
   * - recursion alone, registers
     - 23,105
     - 18,313
   * - recursion alone, area, µm²
     - 32,295
     - 24,366
   * - recursion alone, verdict
     - missed by 4 ps
     - met with 49 ps to spare

The "before" run of this tree gives 1.2 % more cells than the two-piece column above (492,857), within the spread that synthesis shows between runs. The flat runs name only the registers by module, so we give the registers of each module from the netlist and the cells of the recursion from its own run. The rest of the combiner, its cells less those of the recursion's own run, stayed at about 270,000 cells (267,011 before, 270,282 after).

.. list-table:: Registers by module in the flat combiner run
   :header-rows: 1
   :widths: 40 30 30

   * - module
     - before
     - after
   * - recursion ``u_rls``
     - 23,038
     - 18,245
   * - prefilter solver ``u_solver``
     - 16,013
     - 16,013
   * - reference ``u_ref``
     - 9,201
     - 9,201
   * - stage logic (job banks, arbiter, operand selection)
     - 7,227
     - 7,227
   * - recursion side ``u_seq`` with its slicer
     - 4,591
     - 4,591
   * - dot product engine ``u_dot``
     - 3,133
     - 3,133
   * - recombination side ``u_recomb``
     - 1,788
     - 1,788
   * - input power ``u_power``
     - 251
     - 251

The combiner is still 1.48 times the 300,000 cells we aim at. The steps left, largest first:

- The reference unit's work store (108 entries of 36 bits) is read through 108-to-1 multiplexers in front of its lane registers. While it builds the combiner, synthesis reports about half of its word-level gates in that array. Its reads follow a fixed program, so the store can move into RAM wrappers once the program spreads the five reads of a cycle (four lanes and the broadcast) over separate banks. This is the next step.
- The recursion's words can narrow further within the budget. With an 18-bit factor, 16-bit b and error and the weights kept at Q4.16 inside, the model's mean loss moved by at most 0.001 dB a cell and 0.010 dB on the worst burst (16 bursts a cell, λ = 1), which would take about 10 % of the recursion's multiplier bits. The recursion test's tolerance and the combiner's tests against the double-precision model would then need the same drift term as ``comb_rls``.
- The two banks of the job's channel result stay in flops, and the combiner keeps its own DFE solver. The combiner document (Solver and job banks) gives the cycle counts that keep both.
- The weight step k conj(e) runs once per update and shares no multipliers. Three products instead of four per weight would need k_re + k_im, one more add in the stage that rounds the gain, which has no time for it, or one more cycle in the decision-directed loop, which has none either.
- The reference unit runs in the first 393 cycles after a transfer. In a stream of jobs the previous job is then in its recursion, and its recombination and the recursion side keep the dot product engine busy, so neither has idle multipliers to lend. Only the first job into an empty stage finds them free.
- The combiner's copy of the prefilter's solver solves both halves at once in two lanes in 1,120 cycles, while the combiner needs the left half's filter only after the right half. One lane solving the halves in turn would take out a lane if the left solve fits in the right half's pass (about 1,100 cycles), but the solver's interface would change.

Work store read of the reference unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the narrowed words MON4 missed the clock by 221 ps from a lane address of the reference unit (``u_ref.u_seq.issue_ctl``) through the decode of the address, the 108-to-1 work store read and the normalizing shift into the lane's a operand. With ideal clocks that path had −1,395 ps, and about 1,900 ps of it went to the address decode and its buffered fan-out before the first data gate. The tree before the change to the self products missed by 123 ps on the same read into a b operand. The combiner alone met the clock with 73 ps to spare.

The sequencer now decodes every lane address and the broadcast address into a one-hot select in the cycle in which it issues the term, and registers it beside the term. The read is an AND-OR over the 108 entries with that select and still happens in the issue cycle, so neither its latency nor its rate changes and the cycle counts stay as they were. The reference unit's checker asserts that each select is the decode of its term's address.

We measured:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - figure
     - before
     - after
   * - reference unit alone, cells
     - 96,845
     - 89,776
   * - reference unit alone, registers
     - 9,188
     - 9,716
   * - reference unit alone, verdict
     - met with 44 ps to spare
     - met with 20 ps to spare
   * - MON4, cells
     - 1,141,241
     - 1,140,461
   * - MON4, registers
     - 211,636
     - 212,142
   * - MON4, verdict
     - missed by 221 ps
     - met with 78 ps to spare
   * - MON4, latest path
     - ``u_ref.u_seq.issue_ctl`` to ``g_lane[0].u_lane.u_mult.a_re_s1``
     - prefilter ``wr_bank_q`` to the combiner's ``u_recomb.u_noise_db.x_s1``
   * - MON4, worst slack with ideal clocks
     - −1,395 ps
     - −908 ps, in the combiner's recombination buffer bypass

The reference unit alone was run with ``make synth SYNTH_TOP=pyr_comb_ref SYNTH_FLIST=rtl/combiner/synth.f SYNTH_DIR=build/synth_ref`` and MON4 with the MON4 command above. Alone, the unit meets the clock in both trees because synthesis spends the spare time on area there. None of the 20 paths that the MON4 report lists is in the reference unit. The combiner alone has not been synthesized again with the change.

Cycle counts with the change, measured by the testbenches:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - figure
     - cycles
     - make target
   * - reference job, most over every test (L = 7)
     - 393
     - ``test-comb_ref_cycles``
   * - job in a stream, worst
     - 3,892
     - ``test-comb_stage``
   * - first job into an empty stage
     - 4,419 to 4,484
     - ``test-comb_stage``
   * - first job into an empty stage
     - 4,466
     - ``test-combiner_flow``

``test-combiner_flow`` still holds the first job to 4,000 cycles and fails on it, as before the change.
