Build and test flow
===================

The test flow builds each testbench once per build with Verilator, writes the vectors of each case from the bit-exact model and runs the cases against them. ``make lint test elab formal`` is the test command. ``.ci/run`` installs the Python packages and ccache, runs that command, and prints where the time went.

Test queue
----------

``scripts/run_list.sh GROUP`` runs one group of ``dv/tests.txt``, and with a second argument ``mutants`` also the rows of ``dv/mutants.tsv`` whose ``ci`` column is ``yes`` or ``eqy``. It runs ``JOBS`` jobs at a time. A job starts once the jobs that it needs have ended, and among the jobs that can start the queue takes them in this order:

#. One build job for each testbench and build, in the order of ``dv/tests.txt``, so the longest builds start first. The top-level mutant rows start right after the top-level build, because each of them builds the whole design on its own copy of ``rtl/``.
#. One vector job for each top-level case, which runs the bit-exact model while the top-level build compiles.
#. The rows proved by equivalence (``eqy``), which need no build.
#. The cases, each after its build and, at the top level, after its vector job. The top-level cases are listed first.
#. The other mutant rows, each after the build of its unit, whose C++ compiles it reuses.

No job waits for a lock while it holds a slot, so every slot works as long as a job can start. A build job writes no test result. Every case and mutant row gives its own verdict, and a case whose build failed retries the build and fails on it.

``make test`` runs the model's own tests (``pytest``) beside the queue, and ``scripts/mutants.py report`` sums up the mutant verdicts at the end.

Testbench builds
----------------

``scripts/run_test.sh DIR LANE_SAMPLES BLOCK_BEATS [CASE]`` builds the testbench of ``DIR`` once per build, in ``build/NAME/obj_LANES``, and every case of that build shares the binary. A lock on the build folder keeps two jobs from building it at once, and a case rebuilds only when a source is newer than the binary.

Verilator writes the C++ and the makefile first, and the build then runs make itself, so that a mutant build can take the precompiled headers of its unit in between (see below). The Verilator C++ is compiled at two levels. The run-once code (constructors, reset and initial code) is compiled at ``-O0``, and Verilator splits every function longer than 2,000 statements, because gcc slows down much faster than a function grows. The per-cycle code is compiled at ``-O1`` for the top level, rk_cpr and rk_sync, whose cases simulate long enough to repay the compile, and at ``-O0`` for the other units. Every build concatenates its C++ files into groups (4 for a unit, 12 for the top level), because each compile loads the precompiled header, which takes about 0.4 CPU-seconds for rk_mimo and about a second for the top level.

Each level normally has its own precompiled header. When both levels are ``-O0`` (every unit but rk_cpr and rk_sync, and a mutant build whose headers differ from its unit), the build precompiles the header once and copies it for the other level, because gcc accepts a header precompiled with the same options. This saves one header compile per build, about 7 CPU-seconds for rk_upd.

The top-level configuration ``dv/top/sim.vlt`` keeps one copy of each module that both polarizations use (rk_cpr_bps, rk_cpr_unwrap, rk_fft, rk_ingest_pol, rk_sync_corr). Verilator otherwise inlines such a module into every instance.

.. csv-table::
   :header: Variable, Default, Effect

   ``JOBS``, "one per core, at most one per 2.5 GB", jobs of the test queue
   ``VL_JOBS``, 2, compile jobs of a unit build
   ``VL_TOP_JOBS``, cores less two (all cores up to 4), compile jobs of the top-level build
   ``VL_OPT_FAST``, as above, level of the per-cycle code
   ``VL_CFLAGS``, none, overrides both levels (``VL_CFLAGS=-O0`` for a debug build)
   ``OBJCACHE``, none, ``ccache`` to cache the C++ compiles
   ``SIM_TIMEOUT``, 1200, wall-clock limit of one simulation in seconds
   ``SEED``, 1, Verilator random seed

Mutant builds and ccache
------------------------

A mutant row runs on a copy of ``rtl/`` in ``build/mutants/mID``. The Verilator builds name the RTL by relative paths, so the copy writes the same C++ as the original apart from its own change. gcc writes a different precompiled header on every run, and ccache hashes it into every compile that uses it, so a mutant build copies the precompiled headers of its unit's own build when every Verilator header is the same. It then recompiles only the groups whose files its change touches. A change usually shifts the split functions of most per-cycle files, so for the rk_mimo rows 3 and 27 the 4 per-cycle groups were recompiled while the 4 run-once groups came from the cache.

While the unit's own build is still running, the mutant build waits for its Verilator step and compares the headers. It waits for the compile as well only when the headers match. When they differ (a changed parameter or array size, as in the top-level row 32), nothing of the unit's compile can be reused, so the mutant compiles everything at once, with the per-cycle code at ``-O0``, because it runs one case.

Row 32 changes ``FLAG_RING_LOG2`` in rk_rx, the depth of the block flag ring (``u_flags``) and of the copy of the ring that rk_rx_chk keeps. Both exist only in rk_rx, so no unit testbench contains the fault, and it is killed by the top-level case ``awgn_qpsk``. Verilator places the ring arrays in the root class of the model, whose header every C++ file includes through the symbol table header, so the row recompiles every file of the top level and ccache reuses none of them. In the 2-core run of ``.ci/run`` it took 907 CPU-seconds, of 2,978 for all the mutant rows.

Vectors and model runs
----------------------

Each testbench folder holds ``gen.py``, which writes the vectors of a case from the bit-exact model, and usually ``check.py``, which compares the simulation's output files. Top-level cases whose channel and bring-up registers are the same share one run of the model. The first of them stores its vectors in ``build/model_runs``, under a hash of the channel settings, the registers and the model's sources, and the others copy them. In the ``ci`` group ``awgn_16qam``, ``rst_mid``, ``dprst_mid``, ``cd_swap`` and ``commit`` share one run, and ``mimo_swap`` and ``joint_swap`` another. A mutant row copies the vectors of its unit's own run of the same case.

Cases with the same channel settings but other registers share the generated channel instead. The first of them stores it in ``build/model_runs/channels`` under a hash of the settings and the model's sources, and the others wait for it and load it. A placed case whose placement leaves the channel unchanged (``dprst_detect``, ``freeze_take`` and ``freeze_refuse``) takes its placement run of the model as its main run, so it runs the model once.

The model run of ``awgn_qpsk`` (1,279 blocks) takes about 27 CPU-seconds, of which 7 in the channel generator and most of the rest in the bit-exact chain.

``scripts/run_test.sh`` runs the generators and checks with ``OPENBLAS_NUM_THREADS=1`` unless you set it. With one OpenBLAS thread per core the idle threads spin after every small product, and importing numpy and scipy alone then takes about 3 CPU-seconds instead of 1.5.

In the queue a vector job (``VECTORS_ONLY=1``) writes the vectors of a top-level case and a stamp of the queue. The case's own run then takes them without running the model again, and a run outside the queue always writes its own.

Lint and elaboration
--------------------

``make lint`` checks the generated headers and tables against their generators, runs slang on both builds whole, and runs Verilator ``-Wall`` on the whole reduced build and on every unit at full width. The full-width build whole needs more than the memory of the machine, so each unit is linted on its own. ``make elab`` reads the whole reduced build into Yosys and checks it for latches, combinational loops, undriven and multiply driven nets. ``make elab-full`` does the same for every unit at full width, outside CI.

When ``test`` is a goal of the same make, the Makefile runs lint, elaboration and the proofs one after the other beside the test queue, because they are a few long single-threaded processes, and ``make coverage`` waits for the queue to end. Each of these steps writes its wall and CPU seconds and its exit status to ``build/step_NAME.txt`` (``scripts/step.sh``), the output of lint, elaboration and the proofs goes to ``build/NAME.log``, and the step after it starts once that file is there, whatever the status. The make ends with an error when any step failed. Lint runs two Verilator processes at a time on more than four cores and one on four cores or fewer, so that on a small machine the test queue keeps its cores. They run one after the other, because Yosys needs more than 4 GB to read the whole reduced build. Note that in a 6-core run the two took 1,713 s of the 2,069 s in all, so on eight cores they come close to the length of the test queue. Starting elaboration beside lint would shorten that chain, but it would add Yosys to the two top-level Verilator steps (2.5 GB each), the lint of the whole reduced build (2.6 GB) and the model tests (4.6 GB) at the start of the run, on a machine where the model tests were already stopped once by the out-of-memory killer.

The two Verilator options tried for a cheaper lint change its verdict. ``--lint-only`` in this Verilator runs the whole optimization and scheduling flow, and with ``-O0`` or ``-fno-dfg`` the full-width rk_mimo lint reports ``UNOPTFLAT`` warnings that the default flow does not, so the verdict would change. The default run of rk_mimo at full width takes 115 CPU-seconds and 1.3 GB.

Time records
------------

``scripts/run_test.sh`` appends one line per test to ``build/times.txt``, with the label, the wall seconds of the vectors, the build and the run, and then the CPU seconds of the same three steps. A build job appears as ``NAME.build@LANES``, and its cases show a build of about a second. Each mutant row prints its CPU seconds, and ``python3 scripts/mutants.py report`` prints their sum. ``.ci/run`` prints the CPU seconds of lint, test and elab, the CPU of the vectors, builds and runs of the unit and top-level tests, and the longest steps.

On two cores the CI run is bound by CPU, so its wall time is close to half its CPU time. The table gives where the CPU went in the 2-core run of ``.ci/run`` (``taskset -c 0,1``) on the tree before the single precompiled header, which took 84 minutes and 9,936 CPU-seconds.

.. csv-table::
   :header: Part, CPU seconds, Share

   Unit testbench builds (16), "1,834", 18 %
   Top-level build, "1,334", 13 %
   Top-level cases, 947, 10 %
   Top-level vectors (model runs), 629, 6 %
   Unit cases (runs and vectors), 489, 5 %
   "Mutant rows run on a unit testbench (25)", "1,365", 14 %
   Mutant row 32 (whole top level), 907, 9 %
   Mutant rows proved equivalent (9), 706, 7 %
   Lint (``make lint``), "1,060", 11 %
   Elaboration (``make elab``), 464, 5 %
   "Model tests and the queue itself", 201, 2 %

The model tests (``python3 -m pytest -q dv/model/tests``) took 123 CPU-seconds when run on their own. The unit builds and the mutant rows are mostly C++ compiles, so ccache and the precompiled headers matter more than any single test.

The following table gives the CPU seconds behind the compile settings, each pair measured on the same RTL without ccache on the shared machine.

.. csv-table::
   :header: Build, Compared, Verilator and C++ compile, Simulation

   rk_mimo unit (``mimo``), "per-cycle code at ``-O1``, ``-O0``", "218, 163", "18, 22"
   rk_cpr unit (``cpr.nofalse``), "per-cycle code at ``-O1``, ``-O0``", "271, 184", "32, 81"
   Top level (``awgn_qpsk``), "shared modules inlined, kept out of line", "Verilator 317, 286 (320 MB and 242 MB of C++), then C++ 972, 958", "39, 22"
   "Top level, two of the 12 groups of per-cycle code", "``-O1``, ``-O0``", "C++ only: 39 and 45, 16 and 20", not run

The slip line of rk_cpr addressed by a pointer and the constant masks of the rk_sync correlation brought the top-level C++ from 454 MB to 320 MB before ``dv/top/sim.vlt``.

Coverage
--------

Line and branch coverage of the RTL is taken from the test runs themselves. When ``coverage`` is a goal of the same make as ``test``, or ``COVERAGE=1`` is set, ``make test`` builds every testbench of its queue with ``COVERAGE=1``, and ``make coverage`` then reads the data of those runs, so coverage needs no second suite:

.. code-block:: sh

   make test coverage

``COVERAGE=1`` also works on one test (``COVERAGE=1 scripts/run_test.sh dv/unit/cdiv 16 4``), and ``make coverage`` then reads every run that has a line in ``build/results.txt``. It makes ``scripts/run_test.sh`` build with Verilator ``--coverage-line --coverage-user``, and each run writes ``coverage.dat`` into its own output folder. The build folder records the setting, so a testbench built the other way is rebuilt. ``make unit-NAME`` and ``make top-CASE`` build without it.

The switch doubles the C++ of the top level and more than doubles the CPU of its compile. The table compares builds and runs with and without it on the same RTL, without ccache, on the 8-core machine while other builds and syntheses kept its load average at 11.8 (without) and 19.6 (with) during the two top-level builds, so the CPU seconds compare better than the wall seconds. The builds ran ``BUILD_ONLY=1 JOBS=2 VL_TOP_JOBS=2 scripts/run_test.sh DIR 16 4``. The case ran ``scripts/run_test.sh dv/top 16 4 mode_lock_gap`` (``make top-mode_lock_gap``) on each build, one after the other at a load average of about 11, with the vectors from the model cache, so its figures hold the simulation and the check.

.. csv-table::
   :header: Step, Without coverage, With coverage

   "Top-level build, wall and CPU seconds", "392, 537", "2,234, 1,247"
   "Top-level Verilator step, CPU seconds and C++ written", "185, 274 MB", "269, 556 MB"
   "Top-level build, peak memory", 2.8 GB, 4.1 GB
   "``top.mode_lock_gap`` simulation, CPU seconds and memory", "9.7, 29 MB", "20.3, 653 MB"
   "``top.mode_lock_gap`` simulation and check, wall and CPU seconds", "22, 21", "39, 37"
   "rk_mimo unit build, wall and CPU seconds (load average 9 to 10)", "76, 105", "145, 233"
   "rk_cpr unit build, CPU seconds", 124, 195
   "rk_ctl unit build, CPU seconds", 38, 40

Coverage is not part of the test command. The figures above add roughly 2,900 to 5,400 CPU seconds to the test queue, which on top of the 69 minutes that ``.ci/run`` took on 2 cores (README, CI time) puts it at roughly 93 to 114 minutes there, against the 100 minutes that CI must stay under. ``.ci/run`` has not been run with coverage.

The mutant rows of a unit inherit the switch, which keeps the precompiled headers and the ccache entries of their unit's build usable. The counters that the switch adds only count, so a row's verdict does not depend on it. The top-level row builds without coverage, because its headers differ from the top-level build anyway and it runs one case. The data of the mutant runs is not read.

``make coverage`` runs ``scripts/coverage.py``. It takes the data file of every test that has a line in ``build/results.txt``, merges them with ``verilator_coverage`` into ``build/coverage/merged.dat``, writes the annotated sources to ``build/coverage/annotated`` and lists the uncovered lines and branches of each unit in ``build/coverage/uncovered.txt``. It prints one row per unit and one per cover point, and replaces the ``coverage.*`` lines of ``build/results.txt``, so that ``scripts/summary.sh`` counts them with the tests.

Only the files in ``rtl/`` are counted. Testbench and checker code is left out. A line is covered when any instance executes it in any run of either build, and a branch is one arm of an ``if``, a ``case`` item or an operand of ``?:``. Each module counts towards its unit by its name (``rk_cpr_slip`` towards rk_cpr). The exceptions are listed below.

.. csv-table::
   :header: Module, Counted in

   "rk_recip", rk_cdiv
   "rk_tag_flags", rk_rx
   "rk_mul, rk_cmul, rk_rsat, rk_delay, rk_delay_ctl, rk_rebeat", shared

The target is 90 % of the lines and 90 % of the branches of every unit, the row ``shared`` included.

.. csv-table::
   :header: Result line, Fails when

   ``coverage.UNIT``, "the unit is under the target in lines or branches, or no run holds a point of it"
   ``coverage.cover.FILE.NAME``, "no run hit the cover point, or no run contains it"
   ``coverage.data.LABEL``, "the test of ``build/results.txt`` left no ``coverage.dat``"
   ``coverage.parse``, "a line of a data file cannot be read"
   ``coverage.exclusions``, "a line of the exclusion file names no lines or function, or gives no reason"

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.txt`` with its reason, either ``FILE LINES REASON`` or ``FILE function NAME REASON``. A point is dropped when all its lines fall in the excluded range. Only code that cannot run in a simulation of the product may be excluded, such as a constant function that sizes a localparam, a generate branch of the other build or code that only an assertion reads. A unit under the target gets tests instead. The file holds only the constant functions today.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in bound checkers of their own (``dv/checkers/*_cov.sv``), apart from the assertion checkers. They are compiled into the top level and into the unit tests of their unit, and ``make coverage`` names the runs that hit each one.

.. csv-table::
   :header: Point, Hit when

   ``rk_rx_cov.stuff_on_training``, "a timing stuff of rk_tr moves an interpolant that leaves rk_cpr as a training symbol (symbol 36 of the block, as in ``top.stuff_train``)"
   ``rk_rx_cov.slip_on_training``, "the same for a timing slip (as in ``top.slip_train``)"
   ``rk_ctl_cov.joint_swap``, "a CD swap and a weight swap take effect on one tag"
   ``rk_cdiv_cov.singular_engine0``, "engine 0 returns a result flagged singular (also ``singular_engine1``)"
   ``rk_ctl_cov.cd_data_write_in_swap``, "a ``CD_DATA`` write is performed while a CD swap is pending (also ``cd_data_read_in_swap``)"
   ``rk_ctl_cov.w_data_write_in_swap``, "a ``W_DATA`` write is performed while a weight swap is pending"
   ``rk_ctl_cov.w_data_read_at_swap``, "a weight swap is done while a ``W_DATA`` read is in flight"
   ``rk_ctl_cov.tap_read_at_swap``, "``TAP_STAT.MET`` rises"
   ``rk_ctl_cov.cmd_with_upd_swap``, "a ``CMD`` write meets ``upd_swap_req``"
   ``rk_ctl_cov.status_clear_at_set``, "a ``STATUS`` write of 1 meets the event that sets the same bit"
   ``rk_ctl_cov.count_clear_at_event``, "``CMD.CNT_CLEAR`` meets a block, frame loss or LLR block event"
   ``rk_sync_cov.crossed_detection``, "a training found on the crossed outputs is taken as the first detection"
   ``rk_sync_cov.unconfirmed_lock``, "frame lock is held before its confirmation"
   ``rk_sync_cov.withdrawn_lock``, "an unconfirmed lock is withdrawn, with ``det_drop`` and a counted frame loss"
   ``rk_upd_cov.cm_error_qpsk``, "rk_upd_err loads a DP-QPSK block for the constant-modulus error (also ``cm_error_qam16``)"
   ``rk_cpr_cov.slip_fixed_at_start``, "rk_cpr_line_fix changes the applied quadrant at the block where the slip started"
   ``rk_ctl_cov.hw_reset_in_traffic``, "the hardware reset is asserted after blocks have left rk_tr (also ``dp_reset_in_traffic`` for the datapath reset alone)"
   ``rk_ctl_cov.access_after_hw_reset``, "an AXI valid is high in the first cycle after the hardware reset (also ``access_after_dp_reset``)"

The constant-modulus error is the only error of rk_upd, so it is the only error mode with a point.

Deliberate test bugs
--------------------

``dv/mutants.tsv`` holds the deliberate test bugs: one-line faults drawn once across the units, each with its old and new text, its test and its verdict. A row is applied only on its own line of a copy of ``rtl/``. ``python3 scripts/mutants.py check`` fails for every row whose old text is not on that line and prints the lines that hold the text now, and ``make mutants`` and the mutants step of ``make test`` run it first. After an RTL edit that moves a line, you correct the row's line number in the table, or, where the line is gone, add a row that puts the same fault on the line that now does its job. Where the old text stands on more than one line of the file, you pick the line that does the job the row was drawn on.

A row marked ``eqy`` is proved equivalent with Yosys, at ``LANE_SAMPLES`` = 16. Where the fault changes a value that is never read, the proof relates the two sides (``RELATED`` in ``scripts/mutants.py``): every register stays equal except the named ones while their guard condition holds. A build or simulation ended by the out-of-memory killer gives no verdict and fails the step.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` and writes one result line per property, like a test. doc/formal.rst lists the properties, their modules, engines and assumptions.

Layout
------

``make pnr`` takes every line of ``syn/layout.txt`` through the OpenROAD flow scripts to the finished layout, with ``syn/config.mk`` and ``syn/constraints.sdc`` for every design. A line names a module and its parameters. Each design gets its own folder in ``build/synth/pnr``, and ``build/synth/pnr/results.txt`` collects the verdict of every listed design. The flow reads the RTL with slang, runs Yosys without the ABC passes of its generic synthesis, and maps the result to ASAP7 RVT cells. After the flow, ``syn/pnr_sta.tcl`` times the routed design at the slow (WC) and fast (BC) corners with the extracted parasitics and counts its cells and unrouted nets, and ``syn/pnr_summary.py`` prints one PASS or FAIL line with the figures. A design fails on a flow error, a negative slack, an unrouted net, a routing DRC violation, and on any report or count that is missing or cannot be read. ``make pnr`` fails when any listed design fails or gives no verdict.

By default two flows run at once with two cores each, or one where the machine has less than 16 GB. You change this with ``PNR_JOBS`` and ``PNR_CORES``, and you run a few lines with ``PNR_PICK``, an extended regular expression on the lines, for example ``PNR_PICK='^rk_ctl_' make pnr``. The parameters reach the flow through a small config in the design's folder that includes ``syn/config.mk``, because the flow hands its command line to a shell in single quotes and a based literal (``256'h...``) would break it.

The units of the chain are far past the 40,000 cells up to which a block is laid out whole, so ``syn/layout.txt`` lays them out unit by unit. A module that fits is laid out whole with its submodules inside it. A module whose own logic is past 40,000 cells is laid out at a reduced size, with one of its own size parameters (``SY``, ``COUNT``, ``SET_ELEMS``, ``SYMBOLS``) set smaller, so that it keeps every kind of its logic in fewer parallel copies. doc/timing.rst lists every design, its result, and the modules of each unit that are not laid out yet.

The designs are laid out alone, so most of their registers take their inputs straight from the block ports. The 20 ps minimum input delay does not cover the clock latency at those registers, and every such input needs a chain of hold buffers. ``syn/repair.tcl`` therefore lets the repair of the flow add buffers up to the whole cell count of the design (``REPAIR_BUFFER_PERCENT``), where the stock limit is a fifth, and repeats the repair from where it stopped, up to ``REPAIR_ROUNDS`` calls, for the few designs whose hold chains need more. A design whose ports do not fit the edge of its die at the default 45 percent utilization gets a lower ``CORE_UTILIZATION`` in ``syn/config.mk``, with its reason beside it. Neither setting changes a constraint or a check.

The flow refuses a memory of more than 4,096 bits, so ``syn/config.mk`` defines ``RK_RAM_MACRO``, and ``rk_ram`` then builds every larger store from the register-file macros of the platform (``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``). Each macro has one read and one write port. The wrapper picks the smallest macro depth that holds the store, places macros side by side for the width, and stacks banks of 128 words for a deeper store, with a registered bank select on the read side. The platform gives these macros no simulation model, so ``syn/models/fakeregfile.v`` holds read-first models for netlist runs. The define is never set in the testbenches or in ``make synth``, which keep the flip-flop array.

The flow needs about 1 GB plus 0.3 GB for every thousand cells, and a design of 25,000 cells took 53 minutes on two cores of a loaded machine. doc/timing.rst gives the figures of each run.

Checks outside CI
-----------------

The full-width Yosys elaboration of every unit takes about 20 minutes and rk_sync alone about 10 GB, so ``make elab`` reads only the whole reduced build and ``make elab-full`` reads every unit at full width. Verilator ``-Wall`` of every unit at full width stays in ``make lint``. The second build of rk_cdiv runs in ``make full``, because rk_cdiv uses neither ``LANE_SAMPLES`` nor ``BLOCK_BEATS`` and its vectors do not depend on them. rk_ctl, rk_demap, rk_ingest and rk_tr are tested in both builds in CI, because their logic or stimulus depends on the build.

Full-width runs
---------------

The full-width top level (``full_width`` in the ``full`` group) is built by the same flow as the reduced one, with the same ``dv/top/sim.vlt``. Its Verilator step needs about 7 GB, so you should give it a machine with that much free memory and build it alone. ``dv/top/check.py`` compares its LLRs with the reduced run of the same case when ``build/top.full_width/16`` exists, so ``make full`` runs ``full_width`` in the reduced build first and the full-width case waits for it.

.. csv-table::
   :header: Run, Result, Build, Case

   "Top level, ``full_width`` at 160", "262 LLR blocks equal to the model, every counter and status bit equal to the model or within its range, and 256 blocks equal to the reduced run", "86 minutes, 5,865 CPU-seconds, 7.1 GB peak", "29 s, 0.5 GB"
   "Top level, ``full_width`` at 160, a later RTL", "the same, with the largest read lag of the flag ring at 52 of 64 blocks", "55 minutes, 3,191 CPU-seconds", "28 s"
   "rk_cpr unit, the nine ``cpr`` lines at 160", "seven pass, and ``step`` and ``noslip`` fail as in the reduced build (known issue). Every block equals the model, and every symbol, phase, decision and counted slip equals the reduced build (``dv/unit/cpr/compare_builds.py``)", "17 minutes, 581 CPU-seconds, 1.4 GB peak", 12 to 70 s each
   "rk_cpr unit, the ten ``cpr`` lines at 160, with the slip offsets queued by block", "eight pass, and ``step`` and ``noslip`` fail as before. Every block equals the model and the reduced build, ``step_pair`` with its beats back to back", "18 minutes, 749 CPU-seconds", 4 to 70 s each

Both ran on the shared machine on the RTL before the second-order tracker, the training fit and the slip decision on turned pilots (rk_cpr at full width ran again after the slip decision, with the same verdicts and every case equal to the reduced build), each under a 9 GB address-space limit (``prlimit --as=9000000000``). Note that the top-level build in the table was made with the large units marked as hierarchical blocks (``hier_block`` with ``--hierarchical``). Verilator verilated and compiled the eight blocks, and then verilated the top level flat all the same (675 MB of C++ in 842 files, with no block in the model). The 7.1 GB peak is that of the flat step, and the time includes the unused blocks. A build without the blocks was not run, and the hierarchical configuration was not kept.

Unit timing
-----------

``make synth`` reads every line of ``syn/units.txt``, maps the unit alone to ASAP7 RVT cells with Yosys and times it at the slow corner with OpenSTA against 1.870 ns. You run a few lines with ``SYN_PICK``, an extended regular expression on the lines, and you name a run with ``SYN_RUN`` when two runs share the build folder. Each line writes its netlist, reports and ``result.txt`` into its own folder in ``build/synth``.

A line starts as soon as the lines of its models have finished, so ``make synth`` always builds a model before its parent reads it. Up to ``SYN_JOBS`` lines run at once (by default the number of cores), and at most ``SYN_BOX_JOBS`` of them have black boxes (by default the same number). Each line reserves the memory of its ``memory=`` word in gigabytes, or 3 GB (``SYN_LINE_MEMORY``) without one, and its Yosys and OpenSTA runs are capped at that address space, never above the 10 GB of ``SYN_MEMORY``. The lines that run at once never reserve more than the memory that was free when the run started (``SYN_MEMORY_TOTAL``). A line that needs more than all of it runs alone, capped at that figure. Waiting lines with the largest reservation start first, because they tend to be the longest. Note that the address space of Yosys is about 1 GB above its peak resident memory, so a line whose result shows a peak above about 1.5 GB needs a ``memory=`` word. A line that reaches its cap fails with the cap in its verdict, and you then raise its figure.

The plain ``make synth`` with these defaults was not run as a whole on this RTL. 86 lines measured in the first two runs of doc/timing.rst took 35,255 s of line time together (Yosys and OpenSTA), the longest 2,456 s (rk_upd_grad), so eight cores would need at least 74 minutes for them. The lines without a figure there come on top, so the run time of the plain command is not known.

A unit that is too large to map whole keeps its submodules as black boxes. Each of them is timed on its own line with ``model``, which writes a Liberty model of its ports, and the parent names that line in ``blackbox=``. A black box stands for every copy of its module unless the entry names an instance path, and ``syn/run.sh`` compares only the ports. A copy with other parameters but the same ports therefore needs its own model line and a path (``rk_sync_peak`` with ``FRAME=1`` in rk_sync_freq).

A unit built of many equal copies of one submodule maps one copy with ``share=``, and OpenSTA times every instance of it, as the full-width rk_sync_corr and rk_cpr_window_bank do. Logic of the parent between its ports and the copies is mapped by abc without the load of the copies, so a net that fans out to many of them gets no buffers. You keep such logic inside the shared module. rk_sync_corr holds its sign choice in ``rk_sync_corr_end`` for this reason, because an inverter of the parent driving 337 copies read -1022.1 ps at full width.

A RAM behind ``rk_ram`` is timed as a black box through the model of a four-word copy with the same ports (``DEPTH=4``). The flip-flop array of the wrapper is not timed, because a read-first memory macro replaces it in the product. Note that the model holds the clock-to-output time of a flip-flop, not the access time of a macro.

A unit whose only registers sit behind ``rk_ram`` has no register-to-register path of its own, so its line has no ``model`` and is judged through its ports with the standard delays (``rk_upd_gstore``). Its parent then names the model of the RAM instead.

A part-select whose index is computed into a wide vector (``h_re_reg[(entry*256+{group, 4'd0}+lane)*14+:14]``) is mapped by Yosys as a shifter across the whole vector, and a store of 14,336 bits then does not map within the memory cap. You write such a select as a list of constant slices and pick one of them with the small index alone (``low_re[rd_index[6:4]*14+:14]``), as ``rk_upd_hest_fwd`` and ``rk_fft_outer`` do.

A register marked ``(* keep *)`` in the RTL keeps its own flip-flops. Yosys keeps only the wire of such a register and would still merge its flip-flops with equal ones, so ``syn/synth.tcl`` sets ``keep`` on the flip-flops as well. rk_fft_cmul uses this for its twiddle registers, which would otherwise be merged across every element of the transform.
