Layout
======

MON1 synthesizes to about 640,000 cells and MON4 to 1.26 million, far beyond what the layout flow takes whole, so we lay out the design unit by unit. Every unit is synthesized on its own from its file lists, placed and routed on ASAP7 by the stock OpenROAD-flow-scripts with the settings in ``syn/pnr/config.mk``, timed after routing at the slow and the fast corner, and its routed netlist is proved equal to its RTL. All units share the one config and the one SDC (``syn/constraints.sdc``), so the clock (2,778 ps, 360 MHz) and the port budgets are those of the full design: maximum delays of 30% of the period on every input and output, minimum delays of 35 ps on inputs and -15 ps on outputs. The port delays count from a virtual clock that carries the clock tree's insertion delay at the corner being timed (see `Port budgets`_). Each unit is laid out at its default parameters, which are the MON4 sizes (``NumAnt = 4``) apart from ``pyr_selector``, which exists in MON1 only. Which tools run each step is in ``tools/README.rst``.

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

- Platform ``asap7`` with RVT cells. Every stage times both corners, each in a scene and a mode of its own (see `Port budgets`_), and every repair works on both. Each corner takes the platform's NLDM libraries of that corner and the Liberty files of the macros.
- The macros are the fakeram and fakeregfile macros that the RAM wrappers in ``rtl/common`` instantiate. The run finds them in the netlist and adds their LEF and Liberty files from the platform. Each has a single Liberty view, which both corners use.
- The macros are placed by ``syn/pnr/macro_place.tcl`` (see below), and rows and cells keep 5 µm off them.
- A unit whose ports need more perimeter than its area gives is sized by its pins, with a tenth spare. The register block (10,000 port bits, a die of 275 µm), the burst loader (7,567, 209 µm) and the selector (4,481, 126 µm) are sized this way.
- Square die, 2 µm core margin, hold repaired with a margin of 10 ps and 50 ps further on registered outputs (see `Port budgets`_), and setup repair going on until no endpoint misses (``TNS_END_PERCENT = 100``).
- A second hold repair after the clock tree (``syn/pnr/post_cts.tcl``) may add up to one buffer for every instance, for units whose wide input ports feed registers directly. It may also use the hold buffers HB1xp67 to HB4xp67, which the platform's ``DONT_USE_CELLS`` bars together with every other cell of fractional drive. The bar is lifted for that pass alone, in every unit (see `Earlier runs`_).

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

A unit laid out alone has ports that face registers of its neighbours, and those registers hang on the same clock tree. The port delays therefore count from the virtual clock ``clk_neighbour``, whose source latency is the insertion delay of a unit's tree at the corner being timed: 172 to 207 ps at the fast corner and 302 to 332 ps at the slow one, the ranges that the interface states. They are the earliest and latest arrivals at register clock pins of the loader, taken from its clock tree stage (``make pnr-loader``, RTL commit fb281f6).

The timer takes one latency range for all checks of a mode, the minimum for every early arrival and the maximum for every late one. One range for both corners leaves one of them wrong by up to 130 ps. With the fast range, input setup and output hold at the slow corner are optimistic, and with the slow range, output hold at the fast corner is pessimistic and input hold there optimistic. Each corner is therefore timed in a mode of its own:

- ``syn/constraints.sdc`` holds both ranges and takes the one that the Tcl variable ``neighbour_corner`` names (``WC`` or ``BC``). Without the variable it takes the slow range, which ``make synth`` uses, because synthesis times the slow corner alone.
- ``syn/pnr/scenes.tcl`` runs in every stage of the flow once the stage has read its constraints. The flow reads it as ``LAYER_PARASITICS_FILE``, and it reads the platform's wire values itself at its end. It reads ``constraints.sdc`` into mode ``WC`` with the slow range and into mode ``BC`` with the fast range, keeps the clocks propagated in both where the stage's constraints had them propagated, and defines scene ``WC`` (mode ``WC``, slow libraries) and scene ``BC`` (mode ``BC``, fast libraries).
- ``CORNERS`` stays unset while the libraries are read, so that the flow defines no scenes of its own and reads the libraries of both corners together, the slow ones first. A cell takes its arcs from the first library that has it, and the fast XOR and XNOR cells carry an arc that the slow ones lack, which the slow scene would otherwise time with fast tables. ``scenes.tcl`` sets ``CORNERS`` afterwards for the flow's reports.
- Every repair of the flow (setup, hold and the second hold repair) and the sign-off report work on both scenes, each with its own range. The clock tree stage marks the clocks propagated in both modes.
- Before the tree the unit's own registers take the corner's latest arrival (332 or 207 ps) as an ideal latency.

The latency is given with ``-source``, because the flow marks every clock propagated after the clock tree, which sets a virtual clock's network latency to zero. The post-route reports ``signoff_<corner>_ports.rpt`` show the worst paths from the inputs and to the outputs, and ``signoff_<corner>_latency.rpt`` the tree's own arrivals. In every unit of the results table the port paths at WC show the virtual clock at 302.0 ps (early edge) and 332.0 ps (late edge), and those at BC at 172.0 and 207.0 ps, and every stage log of the flow shows ``scenes.tcl`` read.

Against one fast range for both corners, input setup and output hold at WC are up to 125 ps tighter, input hold and output setup at WC up to 130 ps looser, and every check at BC is the same. In ten units the worst setup slack at WC starts at an input. The least is in the scheduler (19.5 ps, from ``regs_sched_commit_pending`` to ``u_frame.frame_next_q``) and in the combiner's recombination (54.6 ps, from ``job_chan`` to ``u_noise_db.x_s1``), paths that the fast range credited with 125 ps more.

Hold binds at BC on registered outputs, where the neighbour captures at 207 ps and the check holds the data until 237 ps (15 ps of uncertainty and 15 ps of hold time at the neighbour). A unit whose own tree reaches its registers before the neighbours' range pays for the difference with hold buffers on its outputs, and one whose tree reaches them later pays on its inputs. In the runs of the results table the loader's tree reached its registers at 150 to 167 ps at BC and 257 to 281 ps at WC, and the selector's at 76 to 171 ps and 120 to 307 ps. The loader took 17,289 hold buffers and grew from 19,045 cells to 44,753, of which 5,788 are HB cells, and the selector took 3,427 and grew from 10,595 to 18,058.

The repair works on wires estimated after global routing, and these put a unit's own tree later than the extracted one, at BC by 17 ps in the combiner's recombination and by 47 ps in the loader. Between registers the error falls on both ends of a path, but a registered output is held against the neighbours' fixed edge, and sign-off found such paths up to 50 ps faster than the repair had timed them. The hold repair therefore aims 50 ps further on registered outputs (``PORT_HOLD_MARGIN`` in ``syn/pnr/config.mk``). ``scenes.tcl`` adds the margin to the hold uncertainty from ``clk`` to ``clk_neighbour`` in both modes, and ``signoff.tcl`` takes it off before it times the unit, so that sign-off keeps to ``constraints.sdc``. The constraints that the flow writes after each stage (``6_final.sdc`` among them) still carry the margin.

Earlier runs
~~~~~~~~~~~~

These are the runs with the port delays counted from ``clk`` with no latency, in which the selector and the loader missed hold at 2,439 and 3,910 endpoints once the tree was built. Their trees reach the capturing registers 171 to 374 ps late in the selector and 325 to 330 ps late in the loader at the slow corner, and the first hold repair stopped at its limit of 20% of the instances with 300 ps still missing. We weighed a tree with less latency (the loader's die is sized by its 7,567 port bits, so any tree spans the die), the repair margins, and an RTL change (the selector and the loader must hold the job they took, and taking it a cycle later would only hide the port from the check). We chose the platform's hold buffers. HB4xp67 gives 34 ps at the fast corner and 67 ps at the slow one, against 13 and 24 ps for BUFx2, for 1.4 times the area. The platform's pattern bars every cell of fractional drive, so the second repair lifts the bar on them, runs with a cap of one buffer for every instance and puts the bar back. In the loader it added 14,728 buffers, most of them HB4xp67 (10,683 in the routed netlist), and the repair after global routing added 5,264 more. The selector took 4,603 in the second pass.

Equivalence
-----------

Each unit takes two proofs, each with a wall budget of ``PNR_EQUIV_BUDGET`` seconds:

- The RTL against the synthesized netlist, in mode ``replace`` with ``rst_n`` low for 2 cycles. The stages that synthesis writes guide the search.
- The synthesized netlist against the routed one, register by register. The router keeps every register and its name, so this proof needs no search.

Only a proof that ends equivalent passes. An answer of "no answer" fails the unit. ``PNR_LAYOUT=0`` stops a run after synthesis and the first proof, so a netlist and its proof take minutes instead of a layout.

Both proofs ended equivalent on every unit of the results table, within the budget of 3,600 s. Times are wall seconds on two cores of a shared, heavily loaded machine (four for the channel estimator) and are given in the table.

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

Units past 40,000 cells may be laid out by their submodules or at a reduced size. The NCO (55,259 cells), resampler, sync unit, scheduler, channel estimator (133,333), prefilter (102,742) and channelizer (118,642 at its default parameters) were laid out whole, each in under 20 minutes on two cores (four for the channel estimator). The combiner (498,399 cells, 40 register files of 64x64) is laid out by its submodules: the recursion ``comb_rls``, the reference unit ``comb_ref``, the prefilter's solver ``dfe_solver`` (which the combiner instantiates as the prefilter does), the dot product engine ``comb_dot``, the recursion sequencer ``comb_seq``, the recombination ``comb_recomb`` and the input power ``comb_power``. A reduced size by parameter is not possible, because ``NumAnt`` sizes only the input buffer and the operand words, while the recursion and the reference unit follow ``MaxStreams`` of the package. One run of the whole combiner was stopped in detailed placement, after global placement alone had taken 13.6 minutes and 4.4 GB. The logic in ``pyr_combiner`` itself (the two job banks, the arbiter and the operand selection, some 30,000 cells, and the input buffer with 32 of the 40 register files) therefore has no layout, because the flow cannot keep submodules as black boxes.

Results
-------

Figures are from ``build/pnr/<unit>/summary.txt``, and each row was measured with ``make pnr-<unit>`` on two cores (``PNR_CORES=2``) of a shared, heavily loaded machine, the chanest row on four (``PNR_CORES=4``), with the present constraints and settings and with both proofs. Cells are those of the synthesized netlist and of the routed one, and macros the memory macros that the netlist holds. Unrouted nets are signal nets left without wire. Slack is the worst slack in ps, and the total negative slack was 0 in every row. The equivalence column gives the wall time of the proof of the RTL against the synthesized netlist and of the synthesized netlist against the routed one. The RTL commit is the last commit that changed ``rtl/`` in the tree that was laid out.

.. list-table::
   :header-rows: 1
   :widths: 9 7 7 11 5 4 6 6 6 6 8 7 18

   * - unit
     - cells
     - routed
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
     - 16,046
     - 0
     - 0
     - 0
     - 776.9
     - 53.3
     - 897.7
     - 21.6
     - 5 s, 1 s
     - 1e24dbd
     - pass, ``make pnr-stream_out``
   * - demapper
     - 34,055
     - 38,076
     - 0
     - 0
     - 0
     - 722.3
     - 50.6
     - 869.9
     - 14.8
     - 34 s, 2 s
     - 1e24dbd
     - pass, ``make pnr-demapper``
   * - equalizer
     - 38,108
     - 49,329
     - 24 RF 64x64
     - 0
     - 0
     - 815.4
     - 49.5
     - 906.1
     - 9.6
     - 30 s, 3 s
     - 553a59a
     - pass, ``make pnr-equalizer``
   * - dma
     - 9,241
     - 13,238
     - 2 RF 64x64
     - 0
     - 0
     - 148.3
     - 43.4
     - 714.1
     - 12.0
     - 5 s, 1 s
     - 1e24dbd
     - pass, ``make pnr-dma``
   * - prefilter
     - 102,742
     - 120,456
     - 14 RF 64x64
     - 0
     - 0
     - 600.7
     - 46.4
     - 902.3
     - 9.9
     - 82 s, 3 s
     - 553a59a
     - pass, ``make pnr-prefilter``
   * - regs
     - 35,820
     - 65,420
     - 64 RF 64x64
     - 0
     - 0
     - 305.9
     - 61.0
     - 681.4
     - 19.9
     - 21 s, 2 s
     - 553a59a
     - pass, ``make pnr-regs``
   * - selector
     - 10,595
     - 18,058
     - 16 RF 64x64
     - 0
     - 0
     - 573.6
     - 49.1
     - 804.0
     - 20.3
     - 14 s, 1 s
     - 553a59a
     - pass, ``make pnr-selector``
   * - loader
     - 19,045
     - 44,753
     - 0
     - 0
     - 0
     - 712.0
     - 68.3
     - 862.0
     - 23.2
     - 10 s, 2 s
     - 553a59a
     - pass, ``make pnr-loader``
   * - resampler
     - 56,637
     - 62,584
     - 5 RF 64x64
     - 0
     - 0
     - 563.3
     - 57.0
     - 1,257.7
     - 15.2
     - 46 s, 5 s
     - 1e24dbd
     - pass, ``make pnr-resampler``
   * - nco
     - 55,259
     - 70,371
     - 0
     - 0
     - 0
     - 479.6
     - 53.4
     - 1,181.6
     - 19.0
     - 38 s, 6 s
     - 1e24dbd
     - pass, ``make pnr-nco``
   * - chanest
     - 133,333
     - 161,383
     - 0
     - 0
     - 0
     - 478.0
     - 45.3
     - 782.6
     - 9.7
     - 94 s, 3 s
     - 77d2091
     - pass, ``make pnr-chanest``
   * - sync
     - 59,031
     - 69,721
     - 16 RF 64x64
     - 0
     - 0
     - 367.3
     - 52.2
     - 780.6
     - 12.8
     - 73 s, 5 s
     - 95bf5ff
     - pass, ``make pnr-sync``
   * - scheduler
     - 78,462
     - 116,860
     - 42 RAM 2048x39, 9 RF 32x46
     - 0
     - 0
     - 19.5
     - 56.7
     - 590.9
     - 7.6
     - 44 s, 7 s
     - 1e24dbd
     - pass, ``make pnr-scheduler``
   * - channelizer
     - 118,642
     - 130,465
     - 13 RAM 256x32, 8 RF 64x64
     - 0
     - 0
     - 382.1
     - 51.8
     - 794.7
     - 14.3
     - 79 s, 5 s
     - 1e24dbd
     - pass, ``make pnr-channelizer``
   * - comb_ref
     - 90,893
     - 106,759
     - 0
     - 0
     - 0
     - 387.9
     - 47.8
     - 790.7
     - 13.5
     - 140 s, 8 s
     - 553a59a
     - pass, ``make pnr-comb_ref``
   * - comb_rls
     - 173,696
     - 195,774
     - 0
     - 0
     - 0
     - 268.1
     - 57.3
     - 914.3
     - 18.4
     - 183 s, 6 s
     - 1e24dbd
     - pass, ``make pnr-comb_rls``
   * - comb_seq
     - 27,329
     - 40,252
     - 0
     - 0
     - 0
     - 115.3
     - 55.3
     - 572.7
     - 9.7
     - 15 s, 2 s
     - 553a59a
     - pass, ``make pnr-comb_seq``
   * - comb_dot
     - 28,347
     - 31,375
     - 0
     - 0
     - 0
     - 227.5
     - 45.1
     - 1,488.4
     - 12.4
     - 19 s, 1 s
     - 1e24dbd
     - pass, ``make pnr-comb_dot``
   * - comb_recomb
     - 10,670
     - 18,658
     - 0
     - 0
     - 0
     - 54.6
     - 55.1
     - 565.6
     - 7.0
     - 17 s, 0 s
     - 553a59a
     - pass, ``make pnr-comb_recomb``
   * - comb_power
     - 1,429
     - 2,060
     - 0
     - 0
     - 0
     - 254.9
     - 36.0
     - 656.6
     - 24.4
     - 3 s, 0 s
     - 1e24dbd
     - pass, ``make pnr-comb_power``
   * - dfe_solver
     - 81,070
     - 100,611
     - 8 RF 64x64
     - 0
     - 0
     - 570.3
     - 45.9
     - 880.8
     - 10.3
     - 45 s, 3 s
     - 553a59a
     - pass, ``make pnr-dfe_solver``

Every unit of the table passes every check. The combiner as a whole is laid out by its seven submodule units (see `Glue and large units`_). The units laid out at 553a59a have the same RTL at 1e24dbd, whose changes touched only the NCO, resampler, scheduler and channelizer and the carrier word that they pass. Since 1e24dbd only the sync unit and the channel estimator have changed, together with the package constant of the candidate start count and the glue that passes the starts between them. The sync unit was laid out again at 95bf5ff and the channel estimator at 77d2091, whose RTL differs from 95bf5ff only in the estimator's search, so every row holds for the RTL at 77d2091. The sync unit's latest path at WC is in the far floor's product (``u_decide.far_factor_q[9]`` to ``far_product_high_q[39]``), and the channel estimator's in its adder tree (``u_sum.level2_im`` to ``u_sum.level3_im``). The sync run took 263 s, 179 s of it in the flow, and the channel estimator run 442 s, 331 s of it in the flow. Both ran side by side with the two build syntheses, on cores of their own.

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
- The port budgets take the insertion delay of the loader's tree, laid out alone. A unit whose own tree is shallower pays hold buffers on its registered outputs at BC (17,289 in the loader's routed netlist, for 19,045 cells of logic). In the block one tree would bring every unit's registers to one insertion delay, and the ranges must then be measured again on it.
- The hold repair works on estimated wires, which time a unit's own tree up to 47 ps later than the extracted one, and registered outputs pass only behind the margin of 50 ps that the repair adds to them.
- Neither build has been placed and routed whole.
