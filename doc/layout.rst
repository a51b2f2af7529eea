Layout
======

MON1 synthesizes to about 640,000 cells, far beyond what the layout flow takes whole, so we lay it out unit by unit. Every unit is synthesized on its own from its file lists, placed and routed on ASAP7 by the stock OpenROAD-flow-scripts with the settings in ``syn/pnr/config.mk``, timed after routing at the slow and the fast corner, and its routed netlist is proved equal to its RTL. All units share the one config and the one SDC (``syn/constraints.sdc``), so the clock (2,778 ps, 360 MHz) and the port budgets are those of the full design: maximum delays of 30% of the period on every input and output, minimum delays of 35 ps on inputs and -15 ps on outputs. Which tools run each step is in ``tools/README.rst``.

Running
-------

``make pnr`` runs every unit named in ``PNR_UNITS`` (``syn/pnr/units.mk``) one after the other, prints a table of their figures and counts the units that passed. ``make pnr-<unit>`` runs one unit. A run uses three cores (``PNR_CORES``). Results go to ``build/pnr/<unit>/`` and are never committed.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - file
     - contents
   * - ``summary.txt``
     - every figure of the run, one name and value a line, and the verdict with its reason
   * - ``synth/``
     - the netlist, the reference for the equivalence check, the synthesis log and reports
   * - ``flow/``
     - the flow's results, logs and reports under ``asap7/<unit>/base``
   * - ``flow/reports/asap7/<unit>/base/signoff_<corner>_<check>.rpt``
     - the worst setup or hold paths at one corner, sorted by slack
   * - ``eq/``
     - the job file, log and report of the equivalence check

A unit passes only when every step ran to its end and all of these hold:

- worst setup and hold slack of 0 ps or more at both corners (WC and BC), with propagated clocks and extracted parasitics,
- no violation left by the router after its last iteration,
- no signal net of two or more pins left without wire,
- the routed netlist proved equal to the RTL.

A step that stops, times out or leaves its figures unwritten fails the unit. The clock is never relaxed to pass a unit. A path that misses is reported to the designers and fixed in the RTL.

Settings
--------

Every unit uses the same settings apart from the die size and placement density, which follow the cell count and area of its netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - cells after synthesis
     - core utilization
     - placement density
     - units run
   * - under 20,000
     - 50%
     - 0.62
     - stream_out, dma
   * - 20,000 to 60,000
     - 45%
     - 0.58
     - demapper, equalizer, regs, nco
   * - 60,000 or more
     - 40%
     - 0.55
     - prefilter

The other settings are these:

- Platform ``asap7`` with RVT cells. Optimization times the slow corner (``CORNER = WC``), and ``CORNERS = WC BC`` times both. Each corner takes the platform's NLDM libraries of that corner and the Liberty files of the macros.
- The macros are the fakeram and fakeregfile macros that the RAM wrappers in ``rtl/common`` instantiate. The run finds them in the netlist and adds their LEF and Liberty files from the platform. Each has a single Liberty view, which both corners use.
- A macro halo of 10 µm. With 2 µm the equalizer ended routing with 2,045 violations at the pin edges of its register files, and with 10 µm it ended with 876.
- A unit whose ports need more perimeter than its area gives is sized by its pins, with a tenth spare. Only the register block is (9,998 port bits, a die of 275 µm).
- Square die, 2 µm core margin, hold repaired with a margin of 10 ps, and setup repair going on until no endpoint misses (``TNS_END_PERCENT = 100``).

Results
-------

Figures are from ``build/pnr/<unit>/summary.txt``. Cells are those of the synthesized netlist. Area is the placed area of the routed netlist without fill and tap cells, macros included. Slack is in ps. Run time is the wall time of the whole unit, with the cores used in brackets.

.. list-table::
   :header-rows: 1
   :widths: 10 8 7 7 7 7 7 6 7 10 10 14

   * - unit
     - cells
     - area, µm²
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted nets
     - equivalence
     - run time
     - result
   * - stream_out
     - 15,723
     - 2,590
     - 940.2
     - 56.5
     - 997.3
     - 15.4
     - 0
     - 0
     - proved
     - 1.3 min (3)
     - pass, ``make pnr-stream_out``
   * - dma
     - 9,704
     - 2,127
     - 156.7
     - 56.3
     - 733.4
     - 10.5
     - 0
     - 0
     - proved
     - 1.2 min (3)
     - pass, ``make pnr-dma``
   * - demapper
     - 33,276
     - 5,646
     - 683.0
     - 51.6
     - 872.0
     - 15.4
     - 0
     - 0
     - no answer
     - 12.9 min (3)
     - fail, ``make pnr-demapper``
   * - equalizer
     - 36,817
     - not timed
     - 
     - 
     - 
     - 
     - 2,045
     - 0
     - not run
     - 7.6 min (2)
     - fail, ``make pnr-equalizer``
   * - prefilter
     - 102,815
     - not timed
     - 
     - 
     - 
     - 
     - 807
     - 0
     - not run
     - 8.0 min (1)
     - fail, ``make pnr-prefilter``
   * - regs
     - 32,704
     - not timed
     - 
     - 
     - 
     - 
     - 2,842
     - 0
     - not run
     - 17.3 min (1)
     - fail, ``make pnr-regs``
   * - nco
     - 42,179
     - 8,461
     - 443.3
     - 58.5
     - 1,325.6
     - 19.1
     - 0
     - 0
     - no answer
     - 19.3 min (3)
     - fail, ``make pnr-nco``
   * - selector, resampler, chanest, sync, scheduler, channelizer
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - not run

The equalizer row is from a run with the earlier halo of 2 µm. A run of the same flow with the present halo of 10 µm, outside ``make pnr``, left 876 violations.

Every unit that reached the end of the flow met setup and hold at both corners, so no path has to be changed in the RTL yet. The smallest margins are the hold slack at the fast corner (10.5 ps in the DMA, 15 to 19 ps in the others), on the reset input to the removal checks of the registers, and the setup slack of the DMA at the slow corner (156.7 ps). Synthesis of the DMA met the clock with 16 ps to spare on its own estimate.

Open problems
-------------

- Units with 128x64 register files do not route clean. The router leaves its violations on M4 at the pin edges of those macros (metal spacing, end-of-line rules and shorts) and notes that the pins there are hemmed in by obstructions or supply wires. The M5 supply stripes run 0.4 µm from some of those edges, and the macro placer sets the macros within 1 µm of one another, back to back. The DMA, with two 64x64 register files, routes clean. Letting wires leave the tracks did not help the equalizer (937 violations). A floorplan that keeps the pin edges clear of the stripes is the next step.
- Where the router leaves shorts, extraction refuses the layout and the flow stops before the timing reports, so these units have no slack figures.
- The equivalence checks of the demapper and the NCO give no answer. Both layouts are clean and meet timing. The check of the demapper found no relation for 460 registers of the routed netlist in 49 minutes, and in 28 more with unreset registers left free after reset. It found no case in which the two netlists differ. The check of the NCO ran out of its 600 s budget in the same way. The stream output unit and the DMA were proved in seconds. Hints that pair those registers, or a proof of the synthesized netlist against the RTL followed by one of the routed netlist against the synthesized one, are the next steps.
