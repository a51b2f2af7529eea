Layout
======

MON1 synthesizes to about 640,000 cells and MON4 to 1.26 million, far beyond what the layout flow takes whole, so we lay out the design unit by unit. Every unit is synthesized on its own from its file lists, placed and routed on ASAP7 by the stock OpenROAD-flow-scripts with the settings in ``syn/pnr/config.mk``, timed after routing at the slow and the fast corner, and its routed netlist is proved equal to its RTL. All units share the one config and the one SDC (``syn/constraints.sdc``), so the clock (2,778 ps, 360 MHz) and the port budgets are those of the full design: maximum delays of 30% of the period on every input and output, minimum delays of 35 ps on inputs and -15 ps on outputs. The port delays count from a virtual clock that carries the clock tree's insertion delay (see `Port budgets`_). Each unit is laid out at its default parameters, which are the MON4 sizes (``NumAnt = 4``) apart from ``pyr_selector``, which exists in MON1 only. Which tools run each step is in ``tools/README.rst``.

Running
-------

``make pnr`` runs every unit named in ``PNR_UNITS`` (``syn/pnr/units.mk``) one after the other, prints a table of their figures and counts the units that passed. ``make pnr-<unit>`` runs one unit. A run uses three cores (``PNR_CORES``). Results go to ``build/pnr/<unit>/`` and are never committed. ``PNR_EQUIV=0`` stops a run after the sign-off figures, which then fails as not proved, and ``PNR_REUSE=1`` takes the netlist and layout of the last run and redoes the figures and the proofs.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - file
     - contents
   * - ``summary.txt``
     - every figure of the run, one name and value a line, and the verdict with its reason
   * - ``synth/``
     - the netlist, the reference for the equivalence check, the stages of synthesis, the log and reports
   * - ``flow/``
     - the flow's results, logs and reports under ``asap7/<unit>/base``
   * - ``flow/reports/asap7/<unit>/base/signoff_<corner>_<check>.rpt``
     - the worst setup or hold paths at one corner, sorted by slack
   * - ``eq/rtl/``, ``eq/routed/``
     - job file, log and report of the two equivalence proofs

A unit passes only when every step ran to its end and all of these hold:

- worst setup and hold slack of 0 ps or more at both corners (WC and BC), with propagated clocks and extracted parasitics,
- no violation left by the router after its last iteration,
- no signal net of two or more pins left without wire,
- the synthesized netlist proved equal to the RTL, and the routed netlist proved equal to the synthesized one.

A step that stops, times out or leaves its figures unwritten fails the unit, and so does a proof that ends without an answer. The clock is never relaxed to pass a unit. A path that misses is reported to the designers and fixed in the RTL.

Settings
--------

Every unit uses the same settings apart from the die size and placement density, which follow the cell count and area of its netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - cells after synthesis
     - core utilization
     - placement density
   * - under 20,000
     - 50%
     - 0.62
   * - 20,000 to 60,000
     - 45%
     - 0.58
   * - 60,000 or more
     - 40%
     - 0.55

The other settings are these:

- Platform ``asap7`` with RVT cells. Optimization times the slow corner (``CORNER = WC``), and ``CORNERS = WC BC`` times both. Each corner takes the platform's NLDM libraries of that corner and the Liberty files of the macros.
- The macros are the fakeram and fakeregfile macros that the RAM wrappers in ``rtl/common`` instantiate. The run finds them in the netlist and adds their LEF and Liberty files from the platform. Each has a single Liberty view, which both corners use.
- The macros are placed by ``syn/pnr/macro_place.tcl`` (see below), and rows and cells keep 5 µm off them.
- A unit whose ports need more perimeter than its area gives is sized by its pins, with a tenth spare. The register block (10,000 port bits, a die of 275 µm), the burst loader (7,567, 209 µm) and the selector (4,481, 126 µm) are sized this way.
- Square die, 2 µm core margin, hold repaired with a margin of 10 ps, and setup repair going on until no endpoint misses (``TNS_END_PERCENT = 100``).
- A second hold repair after the clock tree (``syn/pnr/post_cts.tcl``) may add up to one buffer for every instance, for units whose wide input ports feed registers directly. It may also use the hold buffers HB1xp67 to HB4xp67, which the platform's ``DONT_USE_CELLS`` bars together with every other cell of fractional drive. The bar is lifted for that pass alone, in every unit (see `Port budgets`_). The demapper and the NCO were laid out before the second repair was added, and the resampler, the stream output unit, the DMA and the register block before it used the hold buffers.

Memory macros
-------------

The register files and RAMs have all their signal pins on M4 along one edge, one pin on every third track. The macro placer used to pack them back to back, and every unit with 128x64 register files ended routing with hundreds to thousands of violations at those edges. The macros are now placed by hand in columns of pairs. In each pair the left macro keeps its pins on the left (R0) and the right one is mirrored (MY), so every pin edge faces a channel of 24 µm. Each pin edge lies halfway between two M5 supply stripes, so that the via stacks of the stripes stay at least 2 µm from the pins. The pins sit on M4 tracks and halfway between two M5 tracks. Pairs stand 0.1 µm apart and stacked macros 0.2 µm apart, because the lower-layer obstructions and the wide M4 supply rails of neighbouring macros break the spacing rules when they abut.

In the register block this placement alone does not clear the 128x64 register files. Their LEF view runs the M4 supply rails from 0.048 µm inside the pin edge at a pitch of 0.384 µm, so a third of the pins lie beside a rail only 0.024 µm past the pin's end. A wire that ends on such a pin easily breaks the M4 end-of-line keep-out rule, and the router cannot move the rail out of the way. The 32x46 and 64x64 register files start their rails 0.096 µm in and place them twice as far apart, and they routed clean in the DMA and in the register-block run below. The fakeram7 RAMs have the same rail geometry as the 128x64 register file.

We measured this on the register block, which holds 32 register files of 128x64 for the pseudo-inverse table:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - register block
     - macros
     - router violations
     - where
   * - present RTL, macro placer (earlier run)
     - 32 of 128x64
     - 2,842
     - pin edges
   * - present RTL, macros in paired columns
     - 32 of 128x64
     - 1,587
     - pin edges, and corners of the macros in each pair
   * - wrapper without the 128x64 shape, paired columns, no stack gap
     - 64 of 64x64
     - 56
     - between stacked macros, none on signal wires
   * - present RTL, paired columns, 0.2 µm stack gap
     - 64 of 64x64
     - 0
     - none

The third run used a copy of the tree in which ``pyr_ram_1r1w`` offered only the 32x46 and 64x64 shapes. Its signal wires routed with no violation from the fifth iteration on, and the 56 violations left were M4 spacing between the supply rails of macros stacked with no gap. The wrapper now tiles every register file from those two shapes, and the last run, with the 0.2 µm stack gap, had no violation left from the fifth iteration on. The register block then takes 19,989 µm² instead of 14,067 µm² by the synthesis estimate. The selector, which held eight 128x64 register files, now holds sixteen of 64x64 and also routes clean.

Port budgets
------------

A unit laid out alone has ports that face registers of its neighbours, and those registers hang on the same clock tree. The port delays therefore count from the virtual clock ``clk_neighbour``, whose source latency is the insertion delay of a unit's tree: 172 ps at the earliest and 207 ps at the latest. These are the earliest and latest arrivals at register clock pins of the loader at the fast corner, taken from its clock tree stage (``make pnr-loader``, RTL commit fb281f6). At the slow corner the same tree reached its registers 302 to 332 ps after the clock port.

The latency is given with ``-source``. The flow marks every clock propagated after the clock tree, which sets a virtual clock's network latency to zero, while a source latency is kept. The post-route reports ``signoff_<corner>_ports.rpt`` show the worst paths from the inputs and to the outputs with the virtual clock at 172.0 ps for the early edge and 207.0 ps for the late one, at both corners, and ``signoff_<corner>_latency.rpt`` gives the tree's own arrivals.

One latency serves both corners, and the timer takes the minimum for every early arrival and the maximum for every late one. We checked this with separate values for each combination of ``-min``, ``-max``, ``-early`` and ``-late``: the capturing edge of a setup check took the ``-min -early`` value and that of a hold check the ``-max -late`` value, so only one range is used. We take the fast corner's range, because hold binds there and these figures time the inputs and the outputs exactly. At the slow corner the checks are then off by up to 130 ps:

- Input hold is pessimistic, and the hold repair buffers the input paths for it.
- Input setup is optimistic. The worst input setup slack at WC in the loader was 567.6 ps, so the check would also hold with the slow figures.
- Output setup is pessimistic and output hold optimistic. At WC the loader kept 454.7 ps of setup slack and 67.3 ps of hold slack over all paths.

Taking the slow corner's latest arrival (332 ps) as the maximum instead would make every output hold check at BC miss by about 130 ps. We timed the loader's layout after its clock tree stage with both versions of the constraints (no make target), and with 332 ps a registered output missed hold at BC by 129 ps.

Before, the delays counted from ``clk`` with no latency, so a register that takes an input straight into its D pin had to be held off by its whole tree latency at each corner. The selector and the loader, which capture whole job descriptors and channel results in this way, needed thousands of hold buffers (see the earlier runs below). The second hold repair with the hold buffers (``syn/pnr/post_cts.tcl``) stays, because the slow-corner input hold still needs it.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - figure
     - loader, before
     - loader, after
     - selector, before
     - selector, after
   * - cells after synthesis
     - 19,026
     - 19,024
     - 10,550
     - 10,559
   * - cells after routing
     - 53,677
     - 41,687
     - not recorded
     - 18,617
   * - hold buffers added (CTS, second pass, after global route)
     - at the limit, 14,728, 5,264
     - 6,372 (at the limit), 7,691, 310
     - 4,603 in the second pass
     - 3,321 (at the limit), 158, 480
   * - setup WC, ps
     - 191.8
     - 454.7
     - 299.9
     - 502.7
   * - hold WC, ps
     - 67.8
     - 67.3
     - 60.6
     - 41.4
   * - setup BC, ps
     - 729.4
     - 752.4
     - 701.7
     - 774.8
   * - hold BC, ps
     - 23.6
     - -0.3
     - 14.3
     - -1.7
   * - router violations, unrouted nets
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
   * - equivalence (RTL, routed)
     - 31 s, 6 s
     - 54 s, 12 s
     - 77 s, 3 s
     - 50 s, 5 s
   * - result
     - pass
     - fail, hold at BC
     - pass
     - fail, hold at BC

The "after" columns were measured with ``make pnr-loader`` and ``make pnr-selector`` on three cores of a heavily loaded machine. The selector was laid out at RTL commit f23a184, and the loader with the same RTL before that commit was made. The two units' logic is the same as at fb281f6, because that commit changed only the channelizer and a checker parameter of the RAM wrapper. The loader took 56 minutes and the selector 38. The loader's routed tree reached the registers at 175.6 to 195.0 ps at BC and 307.5 to 332.7 ps at WC, inside the ranges measured at its clock tree stage. The loader's cells fell by 11,990, and its setup slack at WC rose by 263 ps. Its 14,373 hold buffers were placed for the slow-corner input hold, where the capturing registers sit 307 to 333 ps down the tree against an early launch at 172 ps. The worst input hold slack is 81.8 ps at WC and 100.3 ps at BC.

The selector's die (126 µm) is far smaller than the loader's, and its tree reached the registers at 88.9 to 113.3 ps at BC and 159.0 to 192.5 ps at WC, well before the neighbour's edge of 172 to 207 ps. Its inputs then need little hold delay, but its registered outputs launch up to 118 ps before the neighbour's late edge at BC and need hold buffers instead. The selector took 3,959 hold buffers and grew from 10,559 to 18,617 cells. It missed hold at BC by 1.7 ps, from ``bank_full[0]`` to the output ``buf_load_job_ready``. A unit laid out alone with a tree shallower than the stated insertion delay therefore pays on its outputs what a deeper one pays on its inputs. In the block, one tree would bring every unit's registers to the same insertion delay.

The loader missed hold at BC by 0.3 ps (total -1.6 ps) on registered outputs (``load_buf_wr_addr``), whose registers the tree reaches at 178.7 ps against the neighbour's late edge at 207 ps. The old constraints could not show this check, because they captured every output at 0 ps. The repair aims 10 ps past every hold check, and the miss appeared only with the extracted wires after routing. Both proofs passed.

Earlier runs
~~~~~~~~~~~~

These are the runs with the old constraints, in which the selector and the loader missed hold at 2,439 and 3,910 endpoints once the tree was built. Their trees reach the capturing registers 171 to 374 ps late in the selector and 325 to 330 ps late in the loader at the slow corner, and the first hold repair stopped at its limit of 20% of the instances with 300 ps still missing. We weighed a tree with less latency (the loader's die is sized by its 7,567 port bits, so any tree spans the die), the repair margins, and an RTL change (the selector and the loader must hold the job they took, and taking it a cycle later would only hide the port from the check). We chose the platform's hold buffers. HB4xp67 gives 34 ps at the fast corner and 67 ps at the slow one, against 13 and 24 ps for BUFx2, for 1.4 times the area. The platform's pattern bars every cell of fractional drive, so the second repair lifts the bar on them, runs with a cap of one buffer for every instance and puts the bar back. In the loader it added 14,728 buffers, most of them HB4xp67 (10,683 in the routed netlist), and the repair after global routing added 5,264 more. The selector took 4,603 in the second pass.

Equivalence
-----------

Each unit takes two proofs, each with a wall budget of ``PNR_EQUIV_BUDGET`` seconds:

- The RTL against the synthesized netlist, in mode ``replace`` with ``rst_n`` low for 2 cycles. The stages that synthesis writes guide the search.
- The synthesized netlist against the routed one, register by register. The router keeps every register and its name, so this proof needs no search.

Only a proof that ends equivalent passes. An answer of "no answer" fails the unit. ``PNR_LAYOUT=0`` stops a run after synthesis and the first proof, so a netlist and its proof take minutes instead of a layout.

Both proofs end equivalent on every unit laid out at RTL commit deaa12d, with budgets of 900 to 3,600 s that no proof reached. The reference of every unit, written again from the RTL of that commit, matched the one of its run byte for byte. Times are wall seconds on two cores of a shared, heavily loaded machine and are given in the results table.

The whole combiner (498,399 cells) was also proved equal to its synthesized netlist at deaa12d, before the recursion change, in 1,850 s with a peak of 9.4 GB. Its layout had not finished, so its second proof has not been run. Its seven submodule units in the results table pass on their own.

Synthesis changes the product registers in ways the proof must follow. It removes the bits below the rounding point, which no logic reads (``u_recip.corr_s7[20:0]`` in the demapper and ``u_derot.i_sum_s7[13:0]`` in the NCO). It joins ``corr_s7[32]`` to ``corr_s7[31]``, because a 17 x 16 bit signed product of an unsigned 16-bit factor fits in 32 bits. The kept bits are taken from the inverting output of their cells. The register fates in the stages name every such change, and the proof checks each one.

What left the first proof without an answer in the earlier round was reads past the end of an array, not the multipliers. Where a read address can pass the last entry, the RTL leaves the value open, and the netlist must then agree with every value it could take. That holds only under the invariant that the address stays below the depth, which the search did not find. The RAM wrappers (``pyr_ram_1r1w`` and ``pyr_ram_1p``) now decode the flop read and the tile read mux over the real entries, so a read past the end gives 0 in both designs. The NCO and the resampler likewise decode their per-carrier reads over the 35 carriers, which removes the open read behind the NCO's ``word_b``. We reran the tree just before the wrapper change, which already held the NCO and resampler changes, with the present scripts:

- DMA: no answer after 860 s, with ``m_axi_awlen[7]`` and the bits of ``w_data_q`` open. With the wrapper change alone it passed in 17 s.
- Demapper: no answer after 900 s, with only the 18 read-data bits of ``u_body.u_slots`` open.
- Resampler: no answer after 900 s.

To check that the proofs can fail, we swapped one AND2 for an OR2 in a copy of the DMA netlist and in a copy of its routed netlist. Both proofs answered not equivalent and named the swapped cell, the first after about 180 s and the second after 8 s.

Glue and large units
--------------------

``pyr_rx_core`` holds no logic. It contains no process, and its continuous assignments only connect ports, split structures, tie unused outputs to constants or XOR unused inputs into signals that nothing reads. ``pyr_mon1_top`` and ``pyr_mon4_top`` are the same apart from the reset synchronizer (``pyr_rst_sync``, three flops), which is not laid out. Every port connection of the unit instances is a plain signal. We therefore lay out the units and not the glue.

Units past 40,000 cells may be laid out by their submodules or at a reduced size. The NCO (43,200 cells), resampler, sync unit, scheduler, channel estimator, prefilter (102,836) and channelizer (117,286 at its default parameters) were laid out whole, each in under 30 minutes on two cores. The combiner (498,399 cells, 40 register files of 64x64) is laid out by its submodules: the recursion ``comb_rls``, the reference unit ``comb_ref``, the prefilter's solver ``dfe_solver`` (which the combiner instantiates as the prefilter does), the dot product engine ``comb_dot``, the recursion sequencer ``comb_seq``, the recombination ``comb_recomb`` and the input power ``comb_power``. A reduced size by parameter is not possible, because ``NumAnt`` sizes only the input buffer and the operand words, while the recursion and the reference unit follow ``MaxStreams`` of the package. One run of the whole combiner was stopped in detailed placement, after global placement alone had taken 13.6 minutes and 4.4 GB. The logic in ``pyr_combiner`` itself (the two job banks, the arbiter and the operand selection, some 30,000 cells, and the input buffer with 32 of the 40 register files) therefore has no layout, because the flow cannot keep submodules as black boxes.

Results
-------

Figures are from ``build/pnr/<unit>/summary.txt``, and each row was measured with ``make pnr-<unit>`` on two cores. The DMA, stream output, demapper, NCO and resampler ran whole, and the DMA, demapper and combiner recursion ran whole again after their RTL changed. The other units were laid out with ``PNR_EQUIV=0`` and their proofs run afterwards on a copy of the folder with ``PNR_REUSE=1``. Cells are those of the synthesized netlist and macros the memory macros it holds. Unrouted nets are signal nets left without wire. Slack is the worst slack in ps, and the total negative slack was 0 in every row. The equivalence column gives the wall time of the proof of the RTL against the synthesized netlist and of the synthesized netlist against the routed one. The RTL commit is the last commit that changed ``rtl/`` in the tree that was laid out. Every row of this table was measured with the earlier port constraints, which counted the port delays from ``clk`` with no latency. Only the loader and the selector have been laid out with the present ones (see `Port budgets`_).

The second hold repair changed during these runs. The loader, sync unit, scheduler, channel estimator, DMA, demapper and combiner recursion ran with the present ``post_cts.tcl`` (hold buffers, one buffer per instance at most), the selector with the hold buffers and a cap of 60% of the instances, and every other unit without the hold buffers and with the 60% cap. The register block also met every check with the present script (setup 49.4 ps at WC, hold 21.9 ps at BC), but that run has no proof.

.. list-table::
   :header-rows: 1
   :widths: 10 7 12 6 5 7 7 7 7 10 8 14

   * - unit
     - cells
     - macros
     - unrouted nets
     - DRC
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - equivalence
     - RTL commit
     - result
   * - stream_out
     - 14,545
     - 0
     - 0
     - 0
     - 943.2
     - 64.0
     - 998.6
     - 21.3
     - 14 s, 2 s
     - deaa12d
     - pass, ``make pnr-stream_out``
   * - dma
     - 9,274
     - 2 RF 64x64
     - 0
     - 0
     - 112.3
     - 57.6
     - 740.5
     - 11.7
     - 7 s, 3 s
     - eebb507
     - pass, ``make pnr-dma``
   * - demapper
     - 33,850
     - 0
     - 0
     - 0
     - 732.5
     - 52.5
     - 889.1
     - 16.0
     - 32 s, 3 s
     - eebb507
     - pass, ``make pnr-demapper``
   * - nco
     - 43,200
     - 0
     - 0
     - 0
     - 451.7
     - 60.2
     - 1,343.6
     - 19.2
     - 133 s, 19 s
     - deaa12d
     - pass, ``make pnr-nco``
   * - resampler
     - 48,757
     - 5 RF 64x64
     - 0
     - 0
     - 572.3
     - 60.3
     - 1,340.6
     - 15.0
     - 172 s, 16 s
     - deaa12d
     - pass, ``make pnr-resampler``
   * - regs
     - 33,066
     - 64 RF 64x64
     - 0
     - 0
     - 143.7
     - 65.8
     - 625.3
     - 21.9
     - 63 s, 9 s
     - deaa12d
     - pass, ``make pnr-regs``
   * - selector
     - 10,550
     - 16 RF 64x64
     - 0
     - 0
     - 299.9
     - 60.6
     - 701.7
     - 14.3
     - 77 s, 3 s
     - deaa12d
     - pass, ``make pnr-selector``
   * - loader
     - 19,026
     - 0
     - 0
     - 0
     - 191.8
     - 67.8
     - 729.4
     - 23.6
     - 31 s, 6 s
     - deaa12d
     - pass, ``make pnr-loader``
   * - sync
     - 56,588
     - 16 RF 64x64
     - 0
     - 0
     - 310.6
     - 53.2
     - 713.0
     - 12.0
     - 73 s, 9 s
     - deaa12d
     - pass, ``make pnr-sync``
   * - scheduler
     - 78,386
     - 42 RAM 2048x39, 9 RF 32x46
     - 0
     - 0
     - 10.8
     - 24.2
     - 618.2
     - 6.1
     - 171 s, 33 s
     - deaa12d
     - pass, ``make pnr-scheduler``
   * - chanest
     - 123,216
     - 0
     - 0
     - 0
     - 287.0
     - 54.0
     - 688.1
     - 15.9
     - 463 s, 9 s
     - deaa12d
     - pass, ``make pnr-chanest``
   * - equalizer
     - 38,046
     - 24 RF 64x64
     - 0
     - 0
     - 265.8
     - 39.4
     - 670.1
     - 13.6
     - 73 s, 5 s
     - deaa12d
     - pass, ``make pnr-equalizer``
   * - prefilter
     - 102,836
     - 14 RF 64x64
     - 0
     - 0
     - 457.2
     - 47.5
     - 776.1
     - 9.2
     - 538 s, 20 s
     - deaa12d
     - pass, ``make pnr-prefilter``
   * - channelizer
     - 117,286
     - 13 RAM 256x32, 8 RF 64x64
     - 0
     - 0
     - 384.0
     - 47.8
     - 865.9
     - 6.9
     - 275 s, 22 s
     - deaa12d
     - pass, ``make pnr-channelizer``
   * - comb_ref
     - 97,496
     - 0
     - 0
     - 0
     - 214.4
     - 45.8
     - 695.3
     - 10.9
     - 531 s, 20 s
     - deaa12d
     - pass, ``make pnr-comb_ref``
   * - comb_rls
     - 231,756
     - 0
     - 0
     - 0
     - 166.5
     - 57.7
     - 982.3
     - 17.6
     - 196 s, 10 s
     - fb281f6
     - pass, ``make pnr-comb_rls``
   * - dfe_solver
     - 81,120
     - 8 RF 64x64
     - 0
     - 0
     - 469.0
     - 45.4
     - 784.7
     - 11.0
     - 131 s, 6 s
     - deaa12d
     - pass, ``make pnr-dfe_solver``
   * - comb_dot
     - 28,347
     - 0
     - 0
     - 0
     - 232.6
     - 43.3
     - 1,456.1
     - 10.9
     - 68 s, 4 s
     - deaa12d
     - pass, ``make pnr-comb_dot``
   * - comb_seq
     - 27,241
     - 0
     - 0
     - 0
     - 120.6
     - 37.9
     - 600.4
     - 20.0
     - 83 s, 6 s
     - deaa12d
     - pass, ``make pnr-comb_seq``
   * - comb_recomb
     - 10,824
     - 0
     - 0
     - 0
     - 51.6
     - 28.2
     - 592.9
     - 16.8
     - 26 s, 2 s
     - deaa12d
     - pass, ``make pnr-comb_recomb``
   * - comb_power
     - 1,412
     - 0
     - 0
     - 0
     - 99.5
     - 20.3
     - 700.5
     - 15.1
     - 4 s, 1 s
     - deaa12d
     - pass, ``make pnr-comb_power``

Every unit laid out passes every check, 21 units in all. The DMA (its W-channel last flags are now reset) and the demapper (its clear is registered) were laid out again at eebb507, and the combiner recursion (its gain shift is summed a stage earlier) at fb281f6, so every row covers the present RTL of its unit.

Gate-level simulation
---------------------

Neither build can be simulated whole as a netlist in the time we have (MON1 synthesizes to about 640,000 cells and MON4 to 1.2 million), so the largest units of each build run as synthesized netlists inside the RTL of that build. ``dv/top/gates.mk`` synthesizes each unit with the parameters it has in the build and takes every module that a netlist defines out of the build's file list, together with the checkers bound to it. It then adds the ASAP7 platform's cell models (``*RVT*.v`` and ``empty.v``), which run without their specify blocks. Every register starts at x, and the simulator runs in four states throughout.

A checker bound into the top (``dv/top/gates/``) counts the clock edges, from the second edge of reset on, on which a control output is unknown. It names the output and fails the run. The control outputs are ``irq`` and every VALID and READY, with ``m_axis_rec_tlast`` in MON1 and ``m_axi_wlast`` in MON4. A run in which the checker sees fewer than 2,000 edges fails too.

.. list-table:: Units run as netlists
   :header-rows: 1
   :widths: 24 22 18 18 18

   * - unit
     - parameters
     - cells
     - MON1
     - MON4
   * - channelizer
     - ``NumAnt = 1``
     - 197,794
     - netlist
     - RTL
   * - combiner
     - ``NumAnt = 4``
     - 498,399
     -
     - netlist
   * - prefilter
     -
     - 102,836
     - netlist
     - netlist
   * - equalizer
     -
     - 38,046
     - netlist
     - netlist
   * - demapper
     -
     - 33,903
     - netlist
     - netlist

The netlists hold 372,579 cells in MON1 and 673,184 in MON4. The MON1 channelizer is the largest because its history banks and reorder buffer are flops. It is also the busiest unit, and it took the MON1 run from 11 to 43 minutes. The MON4 channelizer (117,286 cells at ``NumAnt = 4``) stays RTL, because with it the MON4 run reached only cycle 500,000 in 100 minutes. The other units are RTL in both builds.

.. list-table:: Results, directed case, every register at x
   :header-rows: 1
   :widths: 28 44 14 14

   * - test
     - result
     - run time
     - verdict
   * - ``make test-top_directed_gates``
     - TEST PASSED (2,577 checks, 14 records), 1,414,481 edges with every control output known
     - 43 min
     - pass
   * - ``make test-mon4_directed_gates``
     - before the DMA fix: TEST PASSED (2,946 checks, 11 records), ``m_axi_wlast`` unknown on 292,577 of 1,165,618 edges, 2,048 errors of the reorder buffer's RAM checker. A rerun with the fix stopped at the test script's default limit of 900 s.
     - 44 min
     - fail
   * - ``make test-top_directed_xstart``, MON1 RTL
     - TEST PASSED (2,577 checks, 14 records), every control output known, 512 errors of the reorder buffer's RAM checker
     - 1.3 min
     - fail
   * - ``make test-mon4_directed_xstart``, MON4 RTL
     - TEST PASSED (2,946 checks, 11 records), every control output known on 1,165,618 edges, 2,048 errors of the reorder buffer's RAM checker
     - 1.3 min
     - fail

``make gates`` runs all four, and ``make gates-mon1`` and ``make gates-mon4`` run the tests of one build. The run times are wall-clock times on a shared machine, where each run got about half a core.

The prototype coefficients have no reset and are undefined after power-up until software writes them. Both benches offer samples from the first cycle after reset and load the prototype later, so the filter computes unknown bins for the first eight frames, and the FFT writes them into the reorder buffer. No carrier is enabled before the prototype is loaded, so none of these bins reaches a carrier word. The RAM checker of the reorder buffer refuses these writes (512 per antenna) wherever the channelizer is RTL. In MON1 the channelizer is a netlist, and that checker is not part of the run. The history banks are not the source. A bank that has not been written since reset reads as zero, and in the RTL run every tap was known while every coefficient was unknown.

The first MON4 runs also left ``m_axi_wlast`` unknown from reset until the first write beat, because the DMA kept the last flags of its write pipeline in registers without reset. Those flags are now reset, and the MON4 RTL run from x has every control output known.

Checkers bound inside a unit that runs as a netlist are not part of these runs, so the assertions of those units are checked only in their RTL runs. Neither build has been simulated whole as a netlist, and no unit has been simulated as a routed netlist.

Open problems
-------------

- The logic of ``pyr_combiner`` outside its submodules (job banks, arbiter, operand selection and the input buffer) has no layout, and the whole combiner has no second proof.
- The selector, the burst loader and the scheduler meet hold at their input ports only behind long chains of hold buffers (14,982 of them in the loader's routed netlist, for 19,026 cells of logic). Their clock trees are deep: the scheduler's has 17 buffer levels and reaches its registers 443 to 712 ps late at the slow corner, and it met hold at BC by 6.1 ps and setup at WC by 10.8 ps. The port budgets launch the inputs from a clock with no latency, while in the chip the neighbouring registers hang on the same tree. Whether the SDC should give the inputs that latency is for the designers to decide, because it would loosen the hold check as it stands. A tree with larger sink clusters has not been tried.
- Only seven units ran with the present second hold repair. The others have not been laid out again with it.
- Neither build has been placed and routed whole.
