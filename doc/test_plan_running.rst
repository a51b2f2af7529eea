Running the checks
------------------

Every check starts from the Makefile at the repository root and writes only below ``build/``. The tools behind synthesis and the second simulator are described in ``tools/README.rst``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Results
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on each shipped build and each registered unit
     - ``build/lint/<name>/``
   * - ``make elab``
     - synthesis in lint mode on the same designs, refusing latches, logic loops, and undriven or multiply driven nets
     - ``build/elab/<name>/``
   * - ``make test``
     - every registered unit and top-level test, in parallel
     - ``build/tests/<test>/``
   * - ``make test-<test>``
     - one test, also one of ``make regress``
     - ``build/tests/<test>/``
   * - ``make regress``
     - the top-level runs of several frames, outside CI
     - ``build/tests/<test>/``
   * - ``make coverage``
     - merges the coverage of the Verilator tests that ran, counts the RTL's lines and branches and the test plan's cover points
     - ``build/coverage/``
   * - ``make formal``
     - the SymbiYosys proof and cover tasks, each under a time limit
     - ``build/formal/``
   * - ``make mutants``
     - the mutant rows of the active units
     - ``build/mutants/report.txt``
   * - ``make ci``
     - ``lint``, ``elab``, ``test``, ``coverage``, ``formal`` and ``mutants``, each run even if an earlier one fails
     - ``build/ci/``
   * - ``make synth``
     - synthesis of ``SYNTH_TOP`` from ``SYNTH_FLIST`` (MON1 by default) at the slow corner and 360 MHz
     - ``build/synth/``

CI runs ``.ci/run``. It installs its Debian packages, checks that every tool it needs is present, runs ``make ci`` with as many jobs as ``nproc`` gives and ends with one line ``N passed, N failed``, the sum over all six stages. It fails if any stage fails. Each stage prints its own count first, and the summary ends with the wall seconds of each stage. Tests named in ``dv/known_failures.txt`` are counted apart as known failures and do not fail the run, and every one of them is listed in the known issues.

We ran ``.ci/run`` on a clean clone of commit c5b1fd4 with an empty HOME on two cores (``taskset -c 0,1``, so ``nproc`` gave 2). Every other process on the machine was kept on other cores for the whole run, though they shared its memory bandwidth, and for most of it a ``make test`` with three jobs, ``make sync-rates`` and two long detection runs ran there. The stages took:

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Result
   * - lint
     - 26 s
     - 31 passed
   * - elab
     - 4 s
     - 31 passed
   * - test
     - 52 min 33 s
     - 189 passed, 0 failed, 8 known failures
   * - coverage
     - 4 s
     - lines 99.0 %, branches 98.1 %, every cover point hit
   * - formal
     - 1 min 44 s
     - 12 passed
   * - mutants
     - 5 min 56 s
     - 30 passed

The whole run took 60 minutes 53 seconds and counted 316 passed and 0 failed. The test stage grew by about 8 minutes over the run before, from the four new sync tests (``sync_late5_*``, ``sync_cochannel_target_*``), the two late5 top-level cases and the heavier load beside it. After commit c5b1fd4 only documents and ``dv/known_failures.txt`` changed (``mon4_detect``, which passes in that run, left the list).

The MON1 part of ``make test`` has since been cut. Its set-up commits every carrier before the input starts, instead of feeding some 235,000 cycles of zeros until the first frame decisions, every MON1 case of ``make test`` simulates at most 1.18 frames, and the three runs of several frames went to ``make regress``. We ran each MON1 case alone with ``make test-top_<name>`` (``SEED`` 1), first in Verilator and then in the four-state simulator, two runs at a time on the shared eight-core machine at a load of 8 to 30 (Verilator) and 9 to 14 (four-state). ``make times`` gave the Verilator processor seconds, and the four-state figures are the user and system seconds of the make call, compile included.

.. list-table::
   :header-rows: 1

   * - test
     - frames
     - simulated cycles
     - Verilator
     - four-state
     - result
   * - ``top_directed``
     - 0.5
     - 999,053
     - 168 s
     - 32 s
     - pass
   * - ``top_random``
     - 0.5
     - 1,002,232
     - 171 s
     - 29 s
     - pass
   * - ``top_bank``
     - 1.0
     - 1,829,977
     - 307 s
     - 38 s
     - pass
   * - ``top_reset``
     - 0.45, 0.4 and 0.25
     - 1,887,789
     - 321 s
     - 34 s
     - pass
   * - ``top_aligned``
     - 1.1
     - 2,000,170
     - 336 s
     - 45 s
     - pass
   * - ``top_corner``
     - 0.8
     - 1,497,610
     - 252 s
     - 29 s
     - pass
   * - ``top_gate``
     - 0.9
     - 1,663,675
     - 277 s
     - 43 s
     - pass
   * - ``top_stall``
     - 0.6
     - 1,212,082
     - 201 s
     - 44 s
     - pass
   * - ``top_disable``
     - 1.18
     - 2,128,997
     - 359 s
     - 70 s
     - pass
   * - ``top_window``
     - 0.55
     - 1,082,283
     - 184 s
     - 40 s
     - pass

The four-state column of ``top_directed`` is ``top_directed_4state``. In ``make test`` the Verilator build of ``tb_mon1`` (281 s from an empty compiler cache) and the Verilator run of ``top_directed`` remain beside the four-state runs, which adds up to about 14 processor minutes for the MON1 top level. In ``make regress``, ``top_agc`` (2,826,686 cycles) and ``top_geometry`` (2,660,742 cycles) passed in both simulators, in 491 s and 463 s of Verilator time and 64 s and 86 s of four-state time. ``top_enable`` (5,900,742 cycles, 89 s four-state) failed 7 checks on the first records after its two re-enables, as in the known issues. The two-core run of the whole ``.ci/run`` above includes this set.

Regression runs
~~~~~~~~~~~~~~~

``make regress`` runs the top-level tests that simulate more than about one TDMA frame after their set-up. They keep every check they had in ``make test``, and each feature they reach is also reached by a shorter test of ``make test``, as the test plan's table of top-level features shows. The runs are ``top_agc``, ``top_enable``, ``top_geometry``, ``mon4_aligned``, ``mon4_detect_long``, ``mon4_detect_random_long`` and ``mon4_ber``. The last whole ``make regress``, on commit f3db314, passed the five of them that existed then.

- A Verilator test registers itself for ``make regress`` with ``vl_test_regress``, which takes the arguments of ``vl_test``. The MON1 runs are named in ``TOP_REGRESS_TESTS`` and run in the four-state simulator like the other MON1 cases. ``make test-<test>`` still runs such a test alone, and ``make list`` names it under the regression tests.
- The results are counted as in ``make test``, and the known failures apply.
- ``make regress`` clears the results of the last ``make test``. ``make coverage`` never counts a regression run, so its figure is that of ``make test``.

Designs under lint and elab
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shipped builds are MON1 (``pyr_mon1_top``, ``rtl/mon1.f``) and MON4 (``pyr_mon4_top``, ``rtl/mon4.f``). A build is checked once its file list exists. Each unit also registers itself in its ``dv/unit/<unit>/unit.mk``::

   LINT_UNITS += nco:pyr_nco:rtl/common/common.f,rtl/nco/rtl.f,rtl/nco/chk.f

The fields are the name, the top module and the file lists, separated by commas. Lint reads all lists. Elab leaves out the checker lists (``chk.f``) and the simulation lists (``sim.f``) and takes every macro as a black box. Verilator waivers live in ``rtl/lint_waivers.vlt`` and the slang options in the Makefile, each with its reason. Lint fails on any warning.

Tests
~~~~~

A unit registers a test with ``vl_test`` and, for a four-state run from random start values, with ``fourstate_test``, which takes the same arguments and the name of the module under test.

- A test passes only if it builds, exits 0, prints a line starting ``TEST PASSED`` and reports no error.
- Every test runs from random initial state (``+verilator+rand+reset+2``) with assertions on. ``SEED`` (default 1) sets the seed for the whole run.
- Each run is stopped after ``TEST_TIMEOUT`` seconds (default 900) and then counts as failed.
- ``build/tests/<test>/outcome`` reads ``pass``, ``fail``, ``build`` or ``timeout``, and ``build/tests/<test>/times`` gives the wall and processor seconds of the test's build and run.
- A test listed in ``dv/known_failures.txt`` is counted as failed but does not fail the run. Every such line must also stand in the known-issues list with its reason.
- ``make test`` with no registered test fails and says so, as do ``make lint`` and ``make elab`` with nothing to check.

The tests of one testbench and set of file lists share one Verilator build, which ``dv/scripts/build_tb.sh`` makes as a target of its own, so that no job waits on a build that another test has started. The build is kept in ``build/exe/<testbench>-<key>``, where the key is a hash of the testbench, its file lists, the Verilator options and version, and the text of every ``.sv``, ``.svh``, ``.v``, ``.f`` and ``.vlt`` file under ``rtl/`` and ``dv/``. An edit to any source therefore rebuilds every testbench. A build that fails is marked, and the other tests of that testbench fail as ``build`` without building again. ``make test`` clears the marks when it starts.

The four-state runs of the proofs' properties (``regions_*_4state`` and ``eqbanks_flow_4state``) copy the case folders of the scheduler and equalizer tests that the generators write with the same arguments, instead of generating them again.

The top-level cases of both builds run in the four-state simulator, with the design started from random two-state values drawn from ``SEED``. There a case takes about a quarter of Verilator's processor time and needs no build of its own. ``top_directed`` and ``mon4_directed`` run in Verilator, because only Verilator counts line and branch coverage, and on a machine without the four-state simulator every case runs in Verilator. The MON1 testbench ends a case with a failure when it takes more cycles than its streams, input gaps and waits allow, so its wall-clock limit (``TOP_TEST_TIMEOUT``, 1,800 s, and ``TOP_REGRESS_TIMEOUT``, 3,600 s, in ``make regress``) only stops a simulator that hangs. Reaching either limit is a failure.

``make test`` lists the builds of the top-level testbenches first, then the top-level tests in the order of ``TEST_FIRST``, then the unit tests. Make starts the case generators and builds in that order and takes up the runs as their inputs are ready, so the two longest builds start at once and the top-level runs, which are the longest, start ahead of the unit runs instead of ending the stage alone on one core.

Mutants
~~~~~~~

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate one-line faults. They are applied only to copies of the tree, never to the product. Each row gives the id, unit, file, line, class (control or datapath), the old and new text of the line, the test that must catch it and an optional waiver.

- ``dv/mutants/shares.tsv`` gives each unit's share of the 30 rows.
- ``dv/mutants/draw.py UNIT TEST`` draws the unit's rows. It collects the lines of the unit's RTL that one of the fixed operators can change, shuffles them with ``shuf`` from a stream seeded by the unit name, so a draw repeats, and takes lines until half of the whole table is control logic. Each line gets one operator, chosen from its hash. In TEST, ``{name}`` stands for the file name without ``pyr_`` and ``.sv``, so ``common_{name}`` sends a fault in ``pyr_fifo.sv`` to ``common_fifo``. ``--dry-run`` prints the rows without writing them.
- The table is committed before any run. A row leaves only if it does not build or its line is gone, and later draws only add rows.
- A unit joins ``dv/mutants/active.txt`` in the landing where its own tests first pass.
- ``run.sh`` first runs each named test on the product. In CI it reuses the result of ``make test``. Each mutant is then applied to a fresh copy of the tree and its test is run there with a limit of ``MUTANT_TIMEOUT`` seconds (default 300).
- The copy takes the case folder of the product's passing run of that test instead of running the case generator again (``REUSE_CASES=1``), because no generator reads the RTL.
- The copies are built with the options of ``make test`` and share its compiler cache (``build/ccache``) when ccache is installed. The sources are named by paths relative to the tree, so only the C++ files that the mutant changes are compiled again. A mutant build takes seconds instead of one to two minutes.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counts as
   * - killed
     - the test failed, its own watchdog included
     - passed
   * - survived
     - the test passed
     - failed, unless waived
   * - timeout
     - the wall-clock limit was reached
     - failed, unless waived
   * - no-build
     - the copy did not build, so the row must leave
     - failed
   * - gone
     - the old text is no longer in the file, so the row must leave
     - failed

A survivor gets a new test or is proved equivalent. At most two rows may carry a waiver, each with its reason, and ``run.sh`` fails if there are more.

What was run
~~~~~~~~~~~~

We ran ``make lint``, ``make elab``, ``make test`` and ``make mutants`` on the tree before any unit was registered. The first three failed with "nothing was checked", and ``make mutants`` reported no active units. We then added a small pipelined unit with a macro model, a checker, a Verilator test and a four-state test to a scratch copy of the tree and ran ``.ci/run`` there with an empty HOME and a bare PATH. Lint, elab, both tests and six drawn mutants passed (five killed and one waived survivor). Planted faults were caught as expected: an unused signal failed lint, a latch and a logic loop failed elab, and a broken line and a stale row showed as no-build and gone. The scratch unit is not part of the project.
