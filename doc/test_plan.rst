Test plan
=========

We verify the receiver at two levels. Each unit has a self-checking testbench against an independent Python model of its own arithmetic, written from its note in ``doc/units``. The MON1 build has a top-level testbench driven by bus-functional models of the antenna stream, the register bus and the record sink, and checked against the double-precision reference model in ``dv/model``. Every test runs on fixed seeds from a random initial state with its bound checkers on, and passes only on a ``TEST PASSED`` line with a non-zero check count.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - unit
     - tests
     - what they cover
   * - common
     - ``common_<block>`` and ``common_<block>_4s`` for the RAM wrappers, reset synchronizer, FIFO, skid buffer, divider, complex multiplier, reciprocal square root, dB converter and CORDIC
     - bit-exact or bounded results on random and edge inputs, macro tiling, resets in mid-traffic
   * - regs
     - ``regs_mon1``, ``regs_mon4`` and their four-state runs, ``bfm_loopback``
     - reset values, every field, byte strobes, W1C and ``irq``, counters, commit take, bank SLVERR and idle status, DECERR, soft-reset sequence, resets in mid-access
   * - channelizer
     - ``channelizer_{tone,random,rate,burst,gain,reset}{4,1}`` and four-state runs
     - bit-exact frames, alias and image rejection, ``tready`` never low at the input rate (DR-10), gain strobes and clipping (DR-4), reset with antenna alignment (DR-7)
   * - nco
     - ``nco_tone``, ``nco_loop``, ``nco_gear``, ``nco_late``, ``nco_short``, ``nco_reset`` and one-antenna runs
     - bit-exact derotation and phase continuity, ±1 kHz pull-in, the estimate applied at the strobe that starts slot s + 2 and a late estimate counted (DR-3), two estimates of a carrier held at once with a short window (FRONT-R1 to FRONT-R3)
   * - resampler
     - ``resampler_farrow``, ``resampler_loop``, ``resampler_ramp``, ``resampler_late``, ``resampler_short``, ``resampler_reset`` and one-antenna runs
     - bit-exact interpolation, exactly 65 outputs per 48 inputs, loop convergence and the ramp bound in the guard period (DR-3), two estimates of a carrier held at once (FRONT-R1 to FRONT-R3), every output with the frame tag of its newest tap
   * - scheduler
     - ``scheduler_{frame,aligned,backlog,commit,agc,mon1,reset,release_fault}``, ``scheduler_chain``, ``scheduler_chain4``
     - quarter-symbol slot starts, all carriers aligned without a drop (DR-9), a backlog that drops exactly what it counts, releases of no-burst jobs (DR-5), commits and ±100 quarter-symbol moves (DR-6, R2-5), strobes at quarter symbol 616 and power between strobes (R2-2, R2-6), release faults caught by the checker, the timestamp of every window from the bank frame of its first sample with the front end at the full input rate and with gaps (FRONT-R9)
   * - sync
     - ``sync_derot``, ``sync_exact_{a4,a1}``, ``sync_corner_{a4,a1}``, ``sync_ratio_zero_a4``, ``sync_ratio_full_a1``, ``sync_rate_single_{a4,a1}``, ``sync_rate_multi_{a4,a1}``, ``sync_cochannel_{a4,a1}``, ``sync_target_{a4,a1}``, ``sync_cochannel_target_{a4,a1}``, ``sync_late5_{a4,a1}``, ``sync_urban6_{a4,a1}``, ``sync_reset_{a4,a1}``, ``sync_reset_a4_4state``, ``sync_cycles_a4``
     - bit-exact decisions, every TSC and modulation, ±8-symbol edges, a late burst with a weak leading tap (R2-4), the detection target after the channel estimator's presence decision (DR-1, SYNC-11), at most 1 % of empty windows reported as bursts, the same-midamble interferer flagged, clean bursts and the detection target on the project's and a random midamble set not flagged, the candidate LS window starts and ``mid_start`` of every job, the window that the channel estimator chooses holding both late5 paths and every urban6 path, cycle count
   * - chanest
     - ``chanest_{mon4,mon1,release1,freq4,freq1,cir1,range4,range1,reset4,reset1,budget4}``, ``chanest_search{4,1}``, ``chanest_searchreset{4,1}``, ``chanest_searchbudget4`` and a four-state run
     - bit-exact taps, noise, covariance mantissas and exponent from a few LSB to full scale (CHANEST-6), the presence decision one below, at and one above either threshold, releases of jobs found empty meeting sync releases (SYNC-10), SNR and C/I within stated bounds, frequency at ±1 and ±5 kHz for L = 5 and 7 with the mean error inside the spread, one-antenna C/I with and without an interferer, the placement search at every L and candidate count with the first, last, an odd and an even start chosen, exact ties of the residual, fetches across the end of the window buffer, saturated residuals, candidates on jobs that sync rejected or that are found empty, resets and soft resets inside the search (CHANEST-12 to CHANEST-21), cycle count against 4,000 with 14 candidates at L = 7
   * - selector
     - ``selector_{main,latency,reset,cycles,a4,free_anytime}`` and a four-state run
     - burst alignment and zeroing outside the guard strobes (R2-2), derotation, stream choice, release once per burst (DR-5), prefilter backpressure
   * - prefilter
     - ``prefilter_{solver,bursts,flow}`` and a four-state run
     - bit-exact solver and filter, accuracy against double precision, leading-tap energy, cycle count
   * - equalizer
     - ``equalizer_{gmsk,8psk,lopsided,stress,flow}`` and a four-state run
     - bit-exact metrics and decisions on profiles up to 5 symbols, the path-metric bound, metric 0 at every decision, cycles per 8PSK burst against 3,000, and against the unit document's bound for lopsided layouts
   * - demapper, stream_out
     - ``demapper_{gmsk,8psk,flow}``, ``stream_out_flow`` and four-state runs
     - every record byte against the model, sequence numbers, a soft reset in mid-record that still ends with ``tlast`` (DR-7)

Top-level tests
---------------

``dv/top`` holds the MON1 and MON4 testbenches, which share their record checks (``top_check_pkg``). Their tests and pass criteria are described in ``doc/test_top.rst``. They cover single GMSK and 8PSK bursts, random traffic with backpressure, empty and saturated slots (DR-4), a TSC table rewritten under traffic with a refused write, each reset alone in mid-traffic (DR-7), the settings-changed flag after a soft reset with no commit, aligned carriers on both builds (DR-3, DR-9), carriers disabled and enabled again, a window change under a short disable, input stalls, DMA rings and the corner cases of the requirements. The model runs the channelizer, AGC, NCO and resampler in their integer arithmetic, so the records' position, power and measurements are held to tolerances set by the back end's arithmetic. ``make mon4-front`` and ``make top-front-NAME`` compare the loaded bursts and every later stage with the model's, burst by burst, outside ``make test``.

Features in make test and make regress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CI runs ``make test``, so every feature of the interface must be reached there at least once, for each build. A top-level test in ``make test`` simulates at most about one TDMA frame after its set-up. Runs of several frames are kept in ``make regress`` with the same checks, and a test moves there only when a shorter test in ``make test`` reaches the same feature. The coverage figure counts the tests of ``make test`` only. Every MON1 case but ``top_directed`` runs in the four-state simulator, which counts no coverage, so ``top_directed`` runs in Verilator.

The set-up of every MON1 top-level test writes the registers and commits every carrier after the one antenna sample offered in the first cycle after ``rst_n``, before any other. No carrier word has been made then, so the commits of the disabled carriers are taken at once (interface document, section Where requests meet). The case starts once every ``COMMIT`` reads 0, which must happen within 5,000 cycles.

The decisions that a commit waits for come once a frame, and the first one after the start comes about one frame in. ``top_disable`` therefore runs 1.18 frames, so that the first records after its commits arrive. ``top_aligned`` runs 1.1 frames, the least that holds every slot of a frame on all 35 carriers.

.. list-table::
   :header-rows: 1
   :widths: 22 20 14 24 20

   * - feature
     - MON1, make test
     - MON1, make regress
     - MON4, make test
     - MON4, make regress
   * - capture and records against the model
     - ``top_directed`` and every other top-level test
     - 
     - ``mon4_directed`` and every other MON4 test
     - 
   * - both modulations
     - ``top_directed``, ``top_random``
     - 
     - ``mon4_directed``
     - 
   * - stream backpressure
     - ``top_random``, ``top_bank``, ``top_reset``
     - 
     - no stream output
     - 
   * - DMA rings
     - no DMA
     - 
     - ``mon4_rings``, ``mon4_directed``, ``mon4_aligned``
     - 
   * - ring overrun
     - no DMA
     - 
     - ``mon4_rings``, ``mon4_reset``
     - 
   * - register and table writes under traffic
     - ``top_bank`` (table bank), ``top_disable`` (carrier registers), ``top_window`` (``WINDOW``, ``CTRL``)
     - ``top_enable``, ``top_geometry``
     - ``mon4_rings`` (ring registers), ``mon4_disable`` (carrier registers), ``mon4_window`` (``WINDOW``, ``CTRL``)
     - 
   * - shadow commits
     - ``top_disable`` (a disable written and set back before its decision)
     - ``top_enable``
     - ``mon4_disable`` (a disable written and set back before its decision)
     - 
   * - soft reset and ``rst_n`` under traffic, with an access in the first cycle after each
     - ``top_reset``
     - 
     - ``mon4_reset``
     - 
   * - carrier enable and disable
     - ``top_disable``
     - ``top_enable``
     - ``mon4_disable``
     - 
   * - input stalls
     - ``top_stall``
     - 
     - ``mon4_stall``
     - 
   * - window geometry change
     - ``top_window``
     - ``top_geometry``
     - ``mon4_window``
     - 
   * - empty and saturated slots, AGC steps
     - ``top_disable``
     - ``top_agc``
     - ``mon4_disable``
     - 
   * - all 35 carriers aligned, every slot
     - ``top_aligned``
     - 
     - ``mon4_aligned``
     - 
   * - loop estimates of consecutive slots through a window that closes before the guard strobe, acquisition gear
     - ``top_shortwindow``
     - 
     - 
     - 
   * - input at the front end's full rate, timestamps across input gaps
     - ``top_shortwindow``, ``top_fastinput``
     - 
     - 
     - 
   * - co-channel interferer at C/I 0 and −6 dB, AGC at its target and off at a fixed gain
     - one antenna, no combiner
     - 
     - ``mon4_two_wave_agc``, ``mon4_two_wave_fixed``
     - 
   * - ambiguity flags on the detection target, default and random midamble sets
     - 
     - 
     - ``mon4_detect``, ``mon4_detect_random``
     - 
   * - 8PSK at Es/N0 30 dB against the sent bits, on a channel with a path 10 dB down 5 symbols ahead of the main one (the main path up to 8 symbols late) and on urban6 (the main path from 4 symbols early to 7.5 late)
     - ``top_late5``, ``top_urban6``
     - 
     - ``mon4_late5``, ``mon4_urban6``
     - 
   * - run from unknown state
     - ``top_directed_4state`` and every MON1 case but ``top_directed``, in the four-state simulator
     - ``top_agc``, ``top_enable``, ``top_geometry``
     - ``mon4_directed_4state``
     - 

The MON4 column gives the present test names. ``top_directed_xstart`` and ``mon4_directed_xstart``, which start every register at x, are in ``make test`` and in ``make gates``, and reach the run from unknown state for each build.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - target
     - measured by
   * - timing within half a sample of the true delay, with modulation and TSC right and the burst not flagged no-burst, on at least 99.5 % of bursts at Eb/N0 3 dB, with at most 1 % of empty windows reported as bursts. The requirements give no channel, so the target is judged on the static single path (delay within ±8 symbols, carrier offset up to ±1 kHz, every TSC, both modulations, one and four antennas). Multipath and co-channel figures are measured and reported beside it, and their tests keep the 99.5 % limits.
     - ``sync_rate_single_*`` in CI and ``make sync-rates`` (sync and channel estimator together, RTL and model), ``make top-rates`` and ``make top-rates-mon4`` (top level), ``sync_rate_multi_*`` and ``sync_cochannel_*`` beside it
   * - equal-power co-channel burst with the same midamble 8 symbols or more away flagged ambiguous on 99.5 % of bursts at Eb/N0 10 dB, bursts of the detection target flagged on at most 0.5 %
     - ``sync_cochannel_*``, ``sync_target_*`` (the project's midambles and a set drawn at random), ``sync_cochannel_target_*`` (pairs and target in one run), ``make sync-ambiguity-study`` (model), and ``mon4_detect`` and ``mon4_detect_random`` at the top level (at most 0.5 % of about 244 bursts, one flag)
   * - equalizer at most 3,000 cycles per 8PSK burst, for layouts whose longer half has at most 96 data symbols
     - ``equalizer_8psk``, ``equalizer_lopsided``
   * - every back-end stage at most 4,000 cycles per burst, and the combiner's first job into an empty stage at most 4,500
     - ``sync_cycles_a4``, ``chanest_budget4``, ``chanest_searchbudget4``, ``selector_cycles``, ``combiner_flow``, ``prefilter_bursts``, ``demapper_8psk``
   * - all 280 timeslots sustained with no dropped burst
     - ``scheduler_aligned`` (scheduler alone), ``top_aligned`` and ``mon4_aligned``
   * - raw BER within 0.3 dB of the double-precision model, combiner SINR within 0.5 dB of Wiener
     - not yet measured at the RTL level, see the known issues. ``mon4_two_wave_agc`` and ``mon4_two_wave_fixed`` hold the two-wave case at the top level to at most 1,000 bit errors per million on correctly detected bursts, which the target's SINR of about 26 dB meets with a wide margin

Formal proofs
-------------

``make formal`` proves these properties unbounded with SymbiYosys, each at the smallest size at which requests collide, and the same properties run as bound assertions in the unit tests. ``dv/formal/README.rst`` gives the harnesses, assumptions, engines and the deliberate test bugs that each proof catches.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - block
     - property
     - size
   * - scheduler regions
     - a region is busy exactly while its job is out, is captured only when free and freed only by its token, and every burst-memory write index is below 376 (DR-5)
     - 35 carriers
   * - scheduler dispatch
     - jobs leave in window-close order, buffer A first, none lost or repeated, so every region's token is returned exactly once (DR-5)
     - 2 carriers, queue of 4
   * - equalizer banks
     - jobs handed on in order, never into a full bank, and no write into the bank under read
     - full size
   * - DMA rings
     - no slot written that software has not freed, a descriptor only after every body burst returned OKAY, head and overrun count moved only by a descriptor's OKAY and kept over the soft reset (DR-8, R2-3)
     - 2 rings of 2 slots
   * - stream output
     - every record word leaves whole, once and in order under any ``tready``, and the soft reset never cuts a record on the port (DR-7)
     - full size

Planned
-------

These are written into the plan and not yet built:

- the MON4 combiner testbench on the documents' two-wave case at SNR 10 and 20 dB, with the reference channel taken from the whitened antenna channels (R2-1);
- the DMA tests: an error response on one ring while others run, a ring filling with writes in flight, and an error or soft reset between the writes of one record, after which the unfinished slot is reused and head and overrun count are kept (DR-8, R2-3);
- line and branch coverage and the MON4 top level.

Cover points
------------

The top-level and unit tests must each reach these at least once: a dropped window, a late loop estimate, a clipped window, a suppressed window, a commit taken, a bank switch with jobs in flight, an SLVERR and a DECERR response, a soft reset with a record in flight, a no-burst and an ambiguous record, both modulations and all eight TSCs.

Cover point counters
--------------------

``make coverage`` reports each row below as hit or not hit, from the counts of the named SVA ``cover property`` in the merged coverage of the tests that ran. A row that names several properties is hit only when every one of them is, and the report lists those that were missed. The record rows are counted on the header as the demapper writes it, and the modulation and TSC rows only on records that carry a burst.

Cover properties inside a generate loop are summed into one point in the coverage file, so a property is written out for each modulation and each TSC.

The two-frame state of the channelizer reorder buffer cannot be reached. Frames complete at least NumAnt x 64 cycles apart, one FFT output a cycle, and the scan of the 35 carriers frees the buffer 37 cycles after its frame completes, so at most one frame ever waits. The row and its property are kept, and an entry in ``dv/coverage/exclusions.txt`` marks the row as excluded. The coverage stage fails if the property is ever hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - cover property
   * - a dropped window
     - ``pyr_sched_window_chk.c_drop``
   * - a late loop estimate
     - ``pyr_nco_chk.c_late``, ``pyr_resampler_chk.c_late``
   * - a clipped window
     - ``pyr_chan_reorder_chk.c_clipped``
   * - a suppressed window
     - ``pyr_sched_window_chk.c_suppress``
   * - a commit taken
     - ``pyr_sched_frame_chk.c_commit_take``
   * - a bank switch with jobs in flight
     - ``pyr_regs_chk.c_bank_switch_busy``
   * - an SLVERR response
     - ``pyr_regs_chk.c_slverr``
   * - a DECERR response
     - ``pyr_regs_chk.c_decerr``
   * - a soft reset with a record in flight
     - ``pyr_stream_out_chk.c_drain_mid_record``, ``pyr_dma_chk.c_drain_mid_record``
   * - a no-burst record
     - ``pyr_demapper_chk.c_no_burst``
   * - an ambiguous record
     - ``pyr_demapper_chk.c_ambiguous``
   * - both modulations
     - ``pyr_demapper_chk.c_gmsk``, ``pyr_demapper_chk.c_8psk``
   * - all eight TSCs
     - ``pyr_demapper_chk.c_tsc0``, ``pyr_demapper_chk.c_tsc1``, ``pyr_demapper_chk.c_tsc2``, ``pyr_demapper_chk.c_tsc3``, ``pyr_demapper_chk.c_tsc4``, ``pyr_demapper_chk.c_tsc5``, ``pyr_demapper_chk.c_tsc6``, ``pyr_demapper_chk.c_tsc7``
   * - channelizer input FIFO full
     - ``pyr_chan_in_fifo_chk.c_full``
   * - two channelizer frames waiting for reorder
     - ``pyr_chan_reorder_chk.c_two_waiting`` (excluded, cannot be reached)
   * - a guard strobe on a frame boundary
     - ``pyr_chan_reorder_chk.c_boundary``
   * - a frame pending while the filter flushes
     - ``pyr_chan_seq_chk.c_back_to_back``
   * - antenna samples accepted in consecutive cycles
     - ``pyr_channelizer_chk.c_fire_back_to_back``
   * - the channelizer waiting for a late antenna
     - ``pyr_channelizer_chk.c_wait_for_antenna``
   * - a combiner job waiting for the prefilter
     - ``pyr_combiner_chk.c_pre_wait``
   * - a combiner weight update held back
     - ``pyr_combiner_chk.c_upd_wait``

Back-end bit error rate
-----------------------

The MON4 top runs too slowly in simulation for a bit error rate near 1e-2, so we measure it on the back-end chain alone. ``tb_ber`` in ``dv/ber`` connects the combiner, prefilter, equalizer and demapper as the core does, feeds them loaded bursts through the combiner testbench's loader model and writes every record. ``gen_ber.py`` draws the bursts with the model's stimulus, quantizes each window to 12 bits and takes the sync result and channel estimate from the model, using the combiner generator's functions. A window in which the model's sync misses the burst is drawn again, so sync losses are not counted. The block's bits are the signs of the record's soft values, which are never 0, which is the raw BER of the requirement for block and model alike. For each burst we also run the model's receiver on the same 12-bit window and keep its decisions and the signs of its own soft values.

``make ber`` runs every point on 4 cores and prints the table, the Eb/N0 at which each curve reaches 1e-2 (linear in log BER between the two points that bracket it) and the gap with a bootstrap spread over bursts. It fails when a record is missing, a curve does not cross 1e-2, a bracketing point has fewer than 100 errors, or the flat 8PSK curve of the model or the block exceeds its loss budget in the specification (section BER against theory). ``make ber-ladder`` measures that budget on the model alone, in 10 to 12 minutes on 2 cores. A missed gap is printed as missed and is not a failure, because the run is a measurement and stays outside ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - scene
     - bursts
   * - ``multipath``
     - profiles ``single``, ``two_path``, ``urban6`` and ``weak_lead`` in turn, static, angle within ±50°, timing within ±2 symbols, L = 7, λ at its reset value, no carrier offset
   * - ``flat``
     - ``single`` only, for the comparison with 8PSK AWGN theory plus the 6.02 dB gain of four antennas
   * - ``offset``
     - ``multipath`` with a carrier offset of ±1 kHz at the back-end input
   * - ``interferer``
     - 8PSK at Eb/N0 9 dB, single path at 0°, an equal-power interferer at −40° on another TSC, as in ``mon4_interferer``

Results of ``make ber`` (3,030 bursts, 8 minutes 13 seconds with ``BER_JOBS=2``). The scenes run the MON4 chain (four antennas), Eb/N0 is per antenna, and a crossing is read between the two points that bracket 1e-2.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - curve
     - block at 1e-2
     - model decisions
     - model soft signs
     - gap to decisions
     - gap to soft signs
     - target
   * - GMSK, multipath
     - 4.53 dB
     - 4.53 dB
     - 4.53 dB
     - +0.00 dB (±0.01)
     - +0.00 dB
     - met
   * - 8PSK, multipath
     - 9.55 dB
     - 9.60 dB
     - 9.60 dB
     - −0.05 dB (±0.06)
     - −0.05 dB
     - met
   * - 8PSK, flat
     - 4.90 dB
     - 4.89 dB
     - 4.89 dB
     - +0.01 dB (±0.01)
     - +0.01 dB
     - met
   * - 8PSK AWGN theory, 6.02 dB array gain
     - 1.27 dB
     -
     -
     - block 3.63 dB above
     -
     -

The equalizer's metrics are relative to its decision, and the demapper signs every soft value with the decided bit and never sends 0 (none in the 662,360 bits of the run), so the model's soft signs equal its decisions and the block follows the model within 0.05 dB on every curve. With ±1 kHz at the back-end input the BER is 0.26 (GMSK, 6.5 dB) and 0.41 (8PSK, 11.5 dB) for both block and model, because nothing behind the frequency loop corrects an offset inside the burst. The offset requirement therefore rests on the loop and is not measured here.

``make ber-interferer`` and ``make ber-interferer-drift`` (the same bursts with ±150 Hz left over) write every stage's output and compare it with the model's stage run on the same input: z and c, b and y', the equalizer's decisions, and the model's back end run on the RTL's z and on the RTL's y'. ``make ber-mon4-tap`` runs ``mon4_interferer`` with a bound tap on the core's back-end chain and compares each loaded burst in the same way.

We did not measure Rayleigh fading, L below 7, the second table bank, λ other than its reset value, or bursts that the model's sync misses.

.. include:: test_plan_running.rst
