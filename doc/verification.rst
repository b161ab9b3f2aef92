Perugia-GNN verification
========================

The block is verified at its ports against a reference model. A Python and NumPy model
of the program semantics gives every expected output word, status record, completion
entry and error-log record bit for bit. A SystemVerilog testbench drives the block
through its register port, serves its memory port from a sparse memory, checks both
protocols with concurrent assertions, and compares everything that the block writes with
the model. Both were written from the interface specification, the function
specification and the shared package, without reading the design's RTL.

Running the tests
-----------------

Every top-level test runs on one testbench, ``tb_top``, and is named by the case that it
runs. ``make test`` runs each of them once in Verilator, most of them on the reduced top
(see `Reduced top`_), and ``make test-top-vl`` runs every one at the shipped size.
``make test-top-sim`` runs every one in the simulator, and ``make perf-gin`` the GIN
batch of the performance targets.
Neither is part of ``make test``, because the simulator's runs took about 16,700 of the
slot-seconds of the last whole run (the GIN batch 2,736 s alone). You run one test in
both simulators with


   make test-unit T=gcn_single

or in one of them with ``make run/vl/gcn_single`` or ``make run/sim/gcn_single``. At
start-up the testbench calls the case generator, ``dv/model/gen_case.py``, which writes
the memory image and the expected results of its case into ``build/top/vl/<case>`` or
``build/top/sim/<case>``. The generator is seeded by the test's seed (``+seed``, 1
unless the Makefile says otherwise), so a run can be repeated exactly. Every run prints
its progress and ends with ``RESULT: PASS`` or ``RESULT: FAIL (<n> errors)``.
``make test`` ends with the line ``test: N passed, M failed`` and fails when a run
fails that ``dv/known_failing.txt`` does not list with its reason. ``make lint`` runs
Verilator with ``-Wall`` and slang on the shipped file lists, and ``make elab`` runs the
chip-rule lint of synthesis on the whole top. Both check the shipped size and two
engines of two MPUs.

All top-level cases at the shipped size share one Verilator build of ``tb_top`` in
``build/vl/tb_top``, and all cases on the reduced top share one in
``build/vl/tb_top_2x2``. ``make test`` builds each as a target of its own
(``vl-build/gcn_single`` and ``vl-build/small_gcn_single``, logged in
``build/vl-build/``). The shipped model's build starts first and compiles with
``TOP_BUILD_JOBS`` jobs, every job of ``JOBS`` but the two (``TOP_SMALL_BUILD_JOBS``) of
the reduced model's build, and the unit testbenches run while both build. The Verilator
runs of the top-level cases wait for their model's target, and each of them then calls
the build under a lock and finds it up to date. A failed build leaves a ``.failed``
mark in the build folder, and every later run fails at once until a source changes or
you delete the mark. Each model's runs start with its longest cases (``TOP_LONGEST``
and ``TOP_SMALL_LONGEST`` in ``dv/top/top.mk``), so the runs that finish last are
short. Make starts every other run before it comes back to the Verilator runs that
waited for a build.

Both simulators start the design from a random state drawn from the test's seed, which
also seeds the case generator. ``SIM_START`` and ``VL_START`` give the start state a seed
of its own, so that you can run the same case from other start states, and
``SIM_START=x`` runs the design in the simulator in four states from X. ``make test``
runs ``gcn_single`` once more in Verilator as ``gcn_single_start``, from start-state
seed 7 (``START_STATE_SEED`` in ``dv/top/top.mk``) and in a work folder of its own.

The reset cases (``reset_power_silent``, ``reset_after_jobs`` and ``reset_mid_traffic``)
depend on the start state most, so each of them also runs as ``<case>_start<n>`` from
start state *n*, and as ``small_<case>_start<n>`` on the reduced top, each in a work
folder of its own. ``make test`` runs ``reset_power_silent`` from start states 1 to 7 on
the reduced top (``RESET_TEST_STARTS``), the other two from the test's seed.
``make test-reset`` runs every reset case from start states 1 to 7 (``RESET_STARTS``)
at both sizes in Verilator, and ``make test-reset-sim`` does the same in the simulator,
where the shipped-size runs need the most memory. The testbench holds the design's
checkers off over edges 0 to 3 of the first reset only, because no unit is reset before
edge 3 when the synchronizer starts unknown.

The four ALU slots of each MPU (``pgn_mpu_slots``) are verilated once as a hierarchical
block (``dv/top/tb_top.vlt``), because a flat build emits the code of each of the 256
slots apart. Verilator 5.052 built the GEMM adder trees, the GEMM rounding stage and the
MPU function stage as hierarchical blocks too, but kept them flat in the top because
they have parameters or a bound checker, so they are not listed. A hierarchical build
is verilated with one job and then compiled with ``VL_BUILD_JOBS`` jobs
(``dv/scripts/vl_build_hier.sh``). Verilator's own makefile for the blocks names a
block's wrapper and its makefile in one rule, so make with several jobs verilated the
block twice at once, and the second run could rewrite the block's files while the
block's library was compiled from them. A build, including the
wait for the lock, may take ``TB_BUILD_TIMEOUT`` seconds (3,600). The run that follows
has a limit of its own, ``TOP_VL_TIMEOUT`` (5,400 s) for every top-level case in
Verilator, and in the simulator ``TB_TIMEOUT`` (900 s) unless ``TB_TIMEOUT_<test>`` sets
one.

Reduced top
~~~~~~~~~~~

``tb_top`` takes the top's size as parameters (``ENGINES`` and ``MPUS``), and
``TOP_ENGINES`` and ``TOP_MPUS`` set them for every top-level case in both simulators
(``make run/sim/gcn_single TOP_ENGINES=2 TOP_MPUS=2``). At a size other than the shipped
one, Verilator builds the top in ``build/vl/tb_top_<engines>x<MPUs>`` and the testbench
writes its case files into ``build/top/vl_<engines>x<MPUs>/<case>`` or the simulator's
counterpart, so the two sizes never share a model or a case folder. The testbench passes
its size to the case generator and reads ``CONFIG`` once the run has drained, which must
report that size. The counter checks use the engine count that ``CONFIG`` gives. The read
comes at the end and not after reset, because a read after reset would move the host's
timing against the memory model's random stream and with it the expiries that some cases
aim at cycles measured at the shipped size.

The reference model has no notion of engines. It gives every graph's output bytes and
status record from the program and the graph alone, and the testbench checks each graph
by its own record and output slot, in whatever order the graphs complete, so the
expected results are the same at every size. Cases whose checks rely on the shipped size
(expiries aimed at measured cycles, a wave on every engine, and the GIN batch of the
performance targets) are listed in ``SHIPPED_SIZE_CASES`` in ``dv/model/gen_case.py``.
At another size the generator refuses them with a message that names the size they
need, and the run fails. The list was drawn from what the cases check. Every other case
passed on two engines of two MPUs in Verilator at seed 1, so none was added to it.

``MPUS`` takes 2, 4 or 8, not every count from 2 to 8, because the scatter picks a
node's MPU from the low bits of the node's number. The top stops elaboration with a
message for any other count.

``make test`` runs every case that the list leaves out on the reduced top, as
``small_<case>`` (``TOP_SMALL_VL_TESTS``), with the case's own arguments but the
default work folder. It runs the cases of ``SHIPPED_SIZE_CASES`` on the shipped model,
and beside them ``mixed_models`` (a GCN, a GAT and a PNA job on the same graphs),
``fault_bus_fill`` (failed table fills) and ``gcn_single_start``, so that
the shipped size also sees every kind of job and a memory error (``TOP_SHIPPED_CHOSEN``
in ``dv/top/top.mk``). The shipped-size cases themselves run GCN and GIN jobs.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Status
   * - ``small_<case>``
     - Every top-level case outside ``SHIPPED_SIZE_CASES`` and ``TOP_SHIPPED_CHOSEN``
       (64 cases) on two engines of two MPUs in Verilator, each against the model as at
       the shipped size. The malformed run checks every code that the specification
       gives.
     - pass, 64 of 64 (``run/vl``, seed 1). The malformed run took 356,614 cycles,
       with 270 of 270 valid graphs bit-identical to its clean run and 30 of 30
       malformed graphs with their codes
   * - ``size_compare``
     - ``gcn_window`` (24 graphs of one job, no memory errors) at the shipped size in the
       simulator and on two engines of two MPUs in Verilator. Each run must pass against
       the model, and then every byte that the two runs wrote (outputs, status records
       and the completion entry) must be equal.
     - passes (``run/py``, seed 1)

A job with a memory error is not compared across sizes, because which graphs wait on a
failed fill or are already draining at an image error depends on timing.

The model of two engines of two MPUs with line and user coverage
(``make vl-build/small_gcn_single``) took 11 min 10 s to build with two compile jobs on
a machine that other work loaded about 20 times over, and its build folder holds 635 MB.
The 64 cases ran three at a time on the same machine. The CPU seconds are those that
Verilator reports for each run, start-up included, and the shipped size's are the run
times of the same cases in the last whole run, which ran every case on the shipped model
with coverage on an otherwise idle machine.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Runs (seed 1, Verilator, with coverage)
     - Cycles
     - CPU seconds, two engines of two MPUs
     - Seconds at the shipped size
   * - The 64 cases in all
     - 6.17 million
     - 2,602
     - 26,828
   * - ``small_lead_identical_gat``, the longest
     - 578,811
     - 228
     - 1,057
   * - ``small_gat_hub``
     - 445,726
     - 172
     - 943
   * - ``small_fault_malformed``
     - 356,614
     - 163
     - 1,988
   * - ``small_lead_identical_gin``
     - 335,403
     - 145
     - 1,505
   * - ``small_gcn_window``
     - 58,603
     - 28
     - 394
   * - ``small_gcn_single``
     - 16,334
     - 6.5
     - 84

The reduced top ran the 64 cases in a tenth of the time, case by case from 4.0 times as
fast (``gat_molecules``) to 21.9 times (``fault_job_checks``). ``gat_molecules``,
``lead_identical_gat`` and ``gat_hub`` gained least, 4.0 to 5.5 times.

The shipped model ran ``gcn_window`` at 201 cycles per CPU second in the profile below.
The cycles are those of ``PERF_CYCLES`` and the CPU seconds those that Verilator reports
for the run, start-up included. The same ``gcn_window`` job took 41,204 cycles at the
shipped size (``make run/sim/size_shipped_gcn_window``), and ``size_compare`` found the
61,328 bytes that both runs wrote (977 write beats each, in 959 words) identical.
The reduced top ran the same job at 2,050 cycles per CPU second
(``make run/vl/size_small_gcn_window``).

In the simulator, ``make run/sim/gcn_single TOP_ENGINES=2 TOP_MPUS=2`` passed at seed 1
(15,398 cycles in 35 s of wall time). After the change to the testbench, ``gcn_single``,
``gat_molecules`` and ``fault_malformed`` passed at the shipped size in the simulator at
seed 1, the malformed run in 332,611 cycles against 356,614 on two engines of two MPUs.
``top_regs``, which checks the reset value of ``CONFIG`` among the others, passed at the
shipped size in the simulator and on two engines of two MPUs in Verilator
(``make run/vl/top_regs TOP_ENGINES=2 TOP_MPUS=2``), both at seed 1.

The reduced top is built with line and user coverage, like the shipped one. With the
coverage counters in, Verilator took the record unit's request vector
(``pgn_cmd_record``) for circular logic through the arbiter's pick and stopped, so
``dv/top/tb_top.vlt`` waives that warning (``UNOPTFLAT``) for the file. No bit of the
vector depends on itself, and lint at the same size without coverage is clean.

Verilator speed
~~~~~~~~~~~~~~~

Verilator 5.052 emits the code of every instance of a module apart, unless the code of
the instances comes out identical, in which case they share one copy. The top's model
therefore holds 275 MB of C++, 28% of it start-up code. The code of two instances
differs for three reasons, each seen in the model's C++:

* Verilator reads the inputs of a module that it keeps whole straight from the signals
  that drive them, and these differ from instance to instance.
* A bound checker puts its instance's name into each assertion message and samples the
  signals that it checks into variables named for that instance.
* Every call of a function is inlined with temporaries numbered apart.

The four ALU slots of each MPU (``pgn_mpu_slots``) are therefore verilated once as a
hierarchical block, a library that the top calls 64 times a cycle
(``dv/top/tb_top.vlt``).

Keeping every signal of a module public (a ``public -module NAME -var "*"`` line in a
Verilator configuration file) gives each instance inputs of its own, and the instances
then share most of their code. It cut the fast C++ of the slot library from 6.6 MB to
2.0 MB, and with each GEMM reduction tree kept a module of its own (``no_inline``) that
of the GEMM unit testbench from 4.5 MB to 2.7 MB. The runs became slower, though. With
the ALU slot public, the MPU unit testbench took 54 and 58 CPU seconds against 18 and 18 (two runs
each, side by side), and with the trees public and kept apart, the GEMM unit testbench
took 6.1 to 6.8 against 4.1 to 5.0 (three runs each). The setting is therefore not used.

A profile of ``gcn_window`` (``perf record`` at 499 samples a second, seed 1) on the
model that ``make test`` builds splits the run's time as the table shows. The run took
215 CPU seconds for 43,238 cycles (201 cycles per CPU second) on a machine that other
work loaded about six times over.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Part of the model
     - Share of the run
   * - Engine logic other than the MPUs and gathers, eight copies (mostly the GEMM
       trees, the scatter, the edge processor and the sequencer)
     - 27.0%
   * - MPUs, without their ALU slots and function stage
     - 18.1%
   * - ALU slots, their logic in the library
     - 11.0%
   * - ALU slots, the library's evaluation and its check of every input for a change
     - 5.6%
   * - ALU slots, the calls from the top, which copy the ports in four-state form
     - 2.6%
   * - MPU function stages
     - 7.8%
   * - Gathers
     - 6.3%
   * - Gather finish stages
     - 4.6%
   * - Assertion control checks
     - 4.6%
   * - Sampling for assertions
     - 4.4%
   * - Top-level units (command processor, cache, memory engine, host interface)
     - 3.1%
   * - Verilator's runtime library, the C library and the rest
     - 2.9%

The wrapper that Verilator writes for the slot library calls it at every change of the
clock, and it writes the library's output again at the falling edge, so the MPUs'
logic that follows the slots runs at both edges. The "assertion control checks" above
are queries that Verilator emits for the checkers' multi-cycle properties, whether or
not the testbench uses ``$assertoff`` (see below).

The table compares earlier models on ``gcn_window`` (44,300 cycles, seed 1), run side
by side with the command that ``make run/vl/gcn_window`` runs, on a machine that other
work loaded four to five times over. The CPU time of a run is its own, as Verilator
reports it, and excludes the case generator. The CPU time of a build is that of the
command that ``make run/vl/gcn_single`` runs with four jobs, the kernel's share
included. Its wall time (545 s, 1,067 s and 3,377 s) grew mostly with the load of the
machine, which rose from about 10 to about 35 over the three builds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Model
     - Build, CPU
     - Run, CPU
     - Cycles per CPU second
   * - Each ALU slot a block, ``-O1``
     - 1,225 s
     - 211 s
     - 210
   * - Four slots a block, ``-O1``
     - 1,361 s
     - 173 s
     - 256
   * - Four slots a block, ``-O2`` (``-O0`` for the start-up code)
     - 2,490 s
     - 215 s, against 227 s for ``-O1`` run beside it
     - 206, against 195

The model stays at ``-O1``, because ``-O2`` saved 5% of a run for 83% more build time,
and its start-up code is compiled at ``-O0``. Several copies of a run share the machine
in ``make test``, so a model with more than one thread (``--threads``) would not
shorten it. A flat build of the slots did not finish in an earlier attempt, where it
wrote 687 MB of C++, and a flat build of 16 slots wrote 41 MB.

The top's model carries line and user coverage. The table compares it with the model
without coverage, built from the same sources, on ``gcn_window`` (43,238 cycles, seed
1). Both runs were started together with the command that ``make run/vl/gcn_window``
runs, on a machine that other work loaded 30 to 45 times over, so the CPU times are
about 1.7 times that of the same run in the last ``.ci/run`` (141.7 s without
coverage). Both models were built by ``make vl-build/gcn_single VL_BUILD_JOBS=4``, and
the memory is the one that Verilator reports as allocated.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - Without coverage
     - With line and user coverage
     - Change
   * - C++ of the model
     - 281 MB in 478 files
     - 366 MB in 612 files
     - +30%
   * - Verilation, CPU and memory
     - 152 s, 2.1 GB
     - 192 s, 2.9 GB
     - +26%, +38%
   * - Whole build with four jobs
     - not measured
     - 2,558 CPU seconds, 51 minutes
     - not measured
   * - ``gcn_window``, CPU time of the run
     - 240 s
     - 327 s
     - +36%
   * - Cycles per CPU second
     - 180
     - 132
     - -27%

The coverage file of a top-level run holds about 1 MB, and merging the 20 unit files
with one top-level file took 4 seconds.

The other costs were measured on unit testbenches, with each pair of runs side by side,
and only a gain in a top-level run would have changed the top's build.

* The wrapper that Verilator writes for the slot library calls it at both clock edges.
  A copy of the wrapper that calls it at the rising edge only ran the MPU testbench,
  built with the slots as a hierarchical block, in 29.9 and 30.0 CPU seconds against
  33.3 and 29.7 for the wrapper as written (two runs each). That is no measurable gain,
  so the wrapper is left as Verilator writes it.
* The assertion control checks of the profile do not come from ``$assertoff``. The
  engine testbench, which holds its checkers off with ``$assertoff`` like ``tb_top``,
  was built once more without it. Its C++ still holds all 939 calls that query the
  assertion control (814 of them check whether a multi-cycle property was killed), and
  only the two calls of ``$assertoff`` and ``$asserton`` are gone. Verilator emits
  these queries for the checkers' multi-cycle properties, so an enable on the checkers'
  side in place of ``$assertoff`` would not remove them. The copy without
  ``$assertoff`` stopped at cycle 5 on ``a_slots_in_range`` of the GEMM tile checker,
  whose flops had not yet been reset, which is why the testbenches hold the checkers
  off.
* With line coverage off for the engine's files (``coverage_off -file "rtl/engine/*"``
  in a configuration file of its own), the engine testbench ran in 4.35 CPU seconds
  against 5.58 with it, the medians of 12 runs each, and faster in 10 of the 12 pairs.
  The top holds eight engines, whose files carry most of its coverage counters, and
  the unit testbenches already measure them at 96.5% to 100% of their lines, so the
  same line in ``dv/top/tb_top.vlt`` should win back most of the 36% that coverage
  costs a top-level run. It has not been built into the top, so it is not used.
* A build of the routed testbench at ``-O2`` was stopped twice, once when its two
  compile jobs took 2.4 and 2.2 GB on a machine with 1.6 GB left, and once with one job
  after a single file (11 MB of C++) had compiled for 35 minutes and reached 4.3 GB.
  At ``-O1`` the whole build took 892 CPU seconds with two jobs, and its run 42.7 CPU
  seconds. The run time at ``-O2`` is therefore not known, and the earlier measurement
  on the top stands.

Time of make test
~~~~~~~~~~~~~~~~~

The last ``.ci/run`` on 8 cores of an otherwise idle machine ran every top-level case on
the shipped model with coverage. Its two builds of the top took about 16 minutes and its
top-level runs about 70, and the longest of those runs were the ones that the reduced top
now takes over.

``make test`` runs 83 runs on the reduced top (the cases and the start states of the
reset cases) and nine on the shipped model. The table gives the CPU seconds of each
group, measured when it ran 64 cases on the reduced top, and where they come from.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Runs
     - Seconds
     - Source
   * - 64 cases on the reduced top
     - 2,602
     - measured, CPU seconds that Verilator reported (see `Reduced top`_)
   * - Nine cases on the shipped model, with coverage (as last measured; now without)
     - 6,374
     - run times in the last whole run, 5,517 of them for the six shipped-size cases
       and 1,321 for the longest, ``lead_mid_job``
   * - Unit testbenches in both simulators, their builds and the Python checks
     - 3,276
     - run times in the last whole run

A schedule of these runs on 8 job slots, in the order that ``make test`` starts them,
with 16 minutes for the shipped model's build and 10 for the reduced one's while the
unit testbenches run, ends after about 38 minutes. The last run is ``lead_mid_job``,
which can only start when the shipped model is built, so that build and the longest
shipped-size case set the time. The unit testbenches end after about 16 minutes and the
reduced top's runs after about 26. Without coverage on the shipped model, whose runs are
then 36% faster, the same schedule ends after about 29 minutes, with its build taken as
12.5 minutes because the model without coverage has 30% less C++ (see `Verilator
speed`_). Both figures are computed from the run times above, not measured, because
``make test`` had not run whole in this shape on an idle machine. ``program_cover`` now
puts ``LOG``, ``RECIP`` and ``SQRT`` into a message sequence, which only two shipped-size
cases did before, so the shipped model is built without coverage and coverage comes
from the reduced model's runs and the unit testbenches alone. The lines that only the
shipped-size cases reach count as missed (see `Coverage`_).

The last ``.ci/run``, on a clean clone with an empty HOME on 8 cores, passed in 2,885 s
(48 minutes), against its aim of about 30 minutes, while layout runs shared the same
cores. ``make test`` gave 140 passed, 0 failed and 0 known failing, and the shipped
model's ``wdog_in_place`` (1,340 s) and ``lead_mid_job`` (1,393 s) ended last. ``make
coverage`` gave the figures of `Coverage`_, ``make formal`` proved its 19 tasks, and
``make mutants`` killed 28 of its 30 rows with 2 waived and none surviving (see
`Mutants`_). The run before it, on an otherwise idle machine, took 1,981 s, and one
before that 1,393 s (23 minutes), of which ``make test`` took 18 minutes.

On a machine shared with other work, three runs at a time, the 64 reduced-top runs
(``make run/vl/small_<case>``) took 30 minutes of wall time and 2,699 CPU seconds, and
the unit testbenches and the Python checks 41 minutes and 3,610 CPU seconds.

A shorter ``make test`` needs the shipped-size cases shortened or moved to the reduced
top. Their watchdog expiries and the barrier comparisons of ``lead_mid_job`` are set by
the case generator, and their checks of timing do not allow the reduced top today. Most
of a shipped-size run goes to the eight engines' logic (see `Verilator speed`_).

The idle phases of the cases (interrupt timers, watchdog expiries) are set by the case
generator and were left as they are, so every case checks what it checked before.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Test
     - Clock cycles
     - CPU time
     - Result in Verilator
   * - ``irq_coal_mask``
     - 12,600
     - 61 s
     - passes
   * - ``irq_coal_count``
     - 14,800
     - 67 s
     - passes
   * - ``irq_coal_timer``
     - 17,000
     - 79 s
     - passes
   * - ``irq_coal_both``
     - 19,100
     - 91 s
     - passes
   * - ``gcn_edge_saturate``
     - 23,600
     - 114 s
     - passes
   * - ``fault_bus_load``
     - 28,900
     - 135 s
     - passes
   * - ``gcn_widths``
     - 29,200
     - 130 s
     - passes
   * - ``irq_coal_service``
     - 38,200
     - 158 s
     - passes
   * - ``fault_bus_job``
     - 39,500
     - 118 s
     - passes
   * - ``fault_graph_checks``
     - 44,800
     - 195 s
     - passes
   * - ``gcn_wave_queue``
     - 43,300
     - 157 s
     - passes
   * - ``gcn_window``
     - 44,300
     - 173 s
     - passes
   * - ``gcn_job_errors``
     - 41,900
     - 182 s
     - passes
   * - ``fault_bus_fill``
     - 54,300
     - 319 s
     - passes
   * - ``gcn_cache_groups``
     - 93,100
     - 316 s
     - passes
   * - ``pna_hub``
     - 105,900
     - 602 s
     - passes
   * - ``gcn_malformed``
     - 218,500
     - 1,156 s
     - passes
   * - ``fault_bus_weight``
     - 61,700
     - 227 s
     - passes on the corrected design (see `Fault tests`_)
   * - ``fault_wdog_load``
     - 55,500
     - about 250 s
     - fails, listed in ``dv/known_failing.txt``

The CPU times were taken on a machine with a varying load, which is why they range from
170 to 335 cycles a second. The table shows the earlier models, without coverage. The
row of ``fault_bus_weight`` is from the last ``.ci/run``, and the failure it had before
came from a rule of the design that made the number of records depend on memory
latency (see `Fault tests`_), not from a difference between the simulators. On an
earlier design ``fault_wdog_load`` reported the detail words ``80000402`` and ``80000000`` in two
``WATCHDOG`` records, which the case's phase mask refuses. The memory model draws its
latencies from ``$urandom``, whose stream differs between the two simulators, so a
Verilator run sees other timing than the simulator's.

On the model with coverage, at seed 1 and with the command of ``run/vl/<case>``, these
cases ran in Verilator, two at a time on a machine loaded 20 to 30 times over. Only
``mpu_ops`` had run there since the slots were grouped.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Test
     - Clock cycles
     - CPU time
     - Result in Verilator
   * - ``mpu_ops``
     - 27,117
     - 214 s
     - passes
   * - ``fault_wdog_load``
     - 55,379
     - 412 s
     - passes
   * - ``wdog_compute_mid_chunk``
     - 106,843
     - not reported
     - fails, listed in ``dv/known_failing.txt``
   * - ``wdog_flush_contention``
     - 108,428
     - not reported
     - fails, listed in ``dv/known_failing.txt``
   * - ``gcn_tables``
     - 23,119
     - 176 s
     - passes
   * - ``gin_empty_pair``
     - 38,037
     - 291 s
     - passes
   * - ``gcn_desc_bus``
     - 18,468
     - 132 s
     - passes
   * - ``gcn_graph_errors``
     - 47,118
     - 290 s
     - passes
   * - ``pna_star_layer``
     - 25,476
     - 160 s
     - passes

Both failures came from release gaps that were measured in the simulator (see `Aimed
watchdog cases`_), and both cases have passed in Verilator since. A run that fails stops
before Verilator reports its CPU time. The other cases that had not run in Verilator
before (``make test`` ran 28 short ones there) were not run in it then. These runs took
127 to 165 cycles per CPU second, against 132 for ``gcn_window`` beside the model
without coverage.

The float64 check and the model check are Python tests. ``make run/py/gcn_float`` and
``make run/py/model_check`` run them, and ``make test`` runs them too.

``+nogen`` runs the case files already in the work folder (``+workdir``) without calling
the generator, so that you can rerun a case that you have edited by hand.

Reference model
---------------

``dv/model/pgn_model.py`` runs a job as the specification describes it: descriptor
reads and every limit with its error code, the program and table checks, the graph
checks in the specified order, node encoding with exact group sums and one saturation,
edge slots, the GEMM and route stages of every pass kind, sum and mean pooling, graph
vector input, every element-wise op, the scalar values and their writes, every
aggregator, the overflow flag, the output slot, the status record and the error log.
Because a graph's result never depends on its partner, engine, wave or dispatch order,
the model works graph by graph. A job of 64 graphs or more is modelled in worker
processes, one for each processor that the generator may use unless
``PGN_MODEL_WORKERS`` gives their number (1 runs every graph in the generator's own
process), and the case files are the same either way. The table functions follow the
arithmetic of the function specification exactly. Over all 65,536 inputs they reproduce
its accuracy table (for example 176 low, 15 high and 65,345 exact results for EXP).

Where the specification leaves an outcome open, the model either lists every outcome it
allows or raises ``Ambiguous``, and the generator never builds such a case. The graphs
of a layer-image error may finish normally or carry ``WEIGHT_BUS`` without output. A
graph of such a job that faults on its own, or whose descriptor read fails, may carry
``WEIGHT_BUS`` instead of its own code. The neighbours of a failed descriptor read may
carry ``DESC_BUS``, and the partner of a graph that hits its watchdog may carry
``WATCHDOG``. The cases below are avoided.

* Several job-level violations at once, whose order the model does not rank.
* A column index that is both out of range and out of order.
* An edge sum that saturates outside every layer's window.
* A region read beyond the chunks last written there, a region or graph vector read
  before it is written, and a bypass update that writes its own input region.
* A graph-vector or pooling GEMM pass whose input and output region fields are equal,
  because such a pass writes no region.
* ``SCW`` in a message sequence, and an update sequence on a graph-vector GEMM pass.

The model applies these rules of the specification, which the tests below exercise. A
graph descriptor's limits are checked in their specified order, and the
detail word holds the offending count, the low 32 bits of the misaligned address or the
output size in bytes. The detail word of a job-level error is not checked. In an update
sequence ``SRC`` is the destination's chunk, ``SSC`` reads the destination's scalar
values like ``DSC``, ``EDGE`` is 0, and both scalar operands read the values as they
were when the sequence started. In a pooling update ``SRC``, ``DST`` and ``GVEC`` are the
pooled chunk, the scalar values are 0 and ``SCW`` does nothing, and a pooling pass with
``route_en`` writes the pooled vector and then runs a routed stage. A saturation in an
element-wise op or an aggregator sets the overflow flag in every lane, while one in
the GEMM stage counts only below ``out_width``. A GEMM stage reads its input as zero
from ``in_width`` upward.

``dv/model/pgn_asm.py`` assembles microcode from text (one statement a line, see the
file's docstring). ``dv/model/pgn_gcn.py``, ``pgn_gin.py``, ``pgn_gat.py`` and
``pgn_pna.py`` hold the GCN, GIN and GIN-VN, GAT and PNA programs, their parameters and
their float64 layers, and ``pgn_bounded.py`` carries a float64 value together with the
bound of the fixed-point result.

GCN program
-----------

The GCN program has six passes in three layer images, two GCN layers and a readout,
so that all four pass kinds run.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Pass
     - Kind
     - Work
   * - 0
     - GEMM, routed
     - Projects the node encodings by W0. The message is ReLU(SRC + EDGE) times the
       source's s0, summed. The update is AGG times the destination's s0 plus
       ReLU(DST + C0) times s1, then C1 times that plus C2, and ReLU.
   * - 1
     - GEMM, bypass
     - Projects layer 0's result by W1.
   * - 2
     - bypass, routed
     - The message, sum and update of pass 0 on that projection.
   * - 3
     - bypass, bypass
     - The batch-norm affine C1, C2 and ReLU.
   * - 4
     - GEMM, bypass
     - Mean pooling of a projection, plus a bias and ReLU, into the graph vector.
   * - 5
     - GEMM, bypass
     - The final linear layer on the graph vector.

Features are Q7.8, weights and batch-norm scales Q3.12 and scalar values Q1.14. The
node-level variant stops after pass 3 and writes every node.

GIN programs
------------

The GIN and GIN-VN programs run five layers of equation 6 of the appendix of "GN-Drive:
Accelerating GNN Inference for Graph Prediction over Numerous Small Graphs" at width 128.
At that width a region takes 256 words, so the footprint rule leaves two regions. A
layer reads node features *h* from one region, its home, and leaves its output in the
other, so the two regions swap roles from layer to layer (region 0 is the home of layer
0). A layer runs these passes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Pass
     - Kind
     - Work
   * - virtual node (GIN-VN)
     - GEMM with sum or mean pooling, bypass
     - Pools *h* times W\ :sub:`v1` into the graph vector, and the pooling update applies
       the batch-norm affine C1, C2 and ReLU.
   * - virtual node MLP (GIN-VN)
     - GEMM on the graph vector
     - W\ :sub:`v2` times the graph vector, written back to the graph vector.
   * - aggregation
     - bypass, routed
     - The message is ReLU(SRC + EDGE), summed. The update is C0 x DST + AGG, with C0
       holding 1 + eps. With a virtual node, GVEC is added to SRC and to DST first.
       Home region to the other region.
   * - first linear layer and batch norm
     - GEMM, in place
     - W\ :sub:`1` from the other region into the home region, where the update applies
       C1 x DST + C2 and ReLU to the GEMM results before they are written.
   * - second linear layer (feedback pass)
     - GEMM, bypass
     - W\ :sub:`2`, home region to the other region. This is the back-to-back GEMM of
       the MLP, whose input is the previous GEMM's output after the batch norm, with the
       route stage bypassed.

The second linear layer is the feedback pass of the interface specification, a GEMM pass
with ``route_en`` = 0 that reads the region the pass before it wrote. The graph-level
variant ends with one pass of mean pooling of *h* times W\ :sub:`r` into the graph
vector, and the node-level variant writes the last layer's output region. GIN takes 16
passes and GIN-VN 26. Every pass but the aggregation runs the GEMM. Each GIN layer
image holds W\ :sub:`1`, W\ :sub:`2` and one constant tile (65 tiles), and a GIN-VN
image adds W\ :sub:`v1`, W\ :sub:`v2` and a second constant tile (130 tiles). The last
layer's image also holds W\ :sub:`r`.

The generator draws the weights, tables, eps (from -0.2 to 0.4) and the Q formats per
seed: 7 or 8 fraction bits for features and edge vectors, 11 to 13 for weights, 12 to 14
for 1 + eps and 11 to 13 for batch-norm scales. A sum-pooled vector is held with *s*
fewer fraction bits than the features (``gemm_shift`` is the weight bits plus *s*, with
*s* from 2 to 4), and the batch-norm multiply shifts by *s* less to return to the
feature format.

The batch norm rides in the first linear layer's pass as an in-place pass, whose GEMM
results reach only its update. Written as an ordinary bypass update, it would have to
write the pass's own GEMM input region, because only two regions fit, and the
specification refuses that with ``PROGRAM_FORMAT``. ``gin_fused_bn`` checks the refusal.

GAT program
-----------

The GAT program runs five layers of four heads of 16 features, which is a hidden width
of 64. Each head is one chunk, so the scalar values of chunk *h* belong to head *h*. A
layer takes five passes.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Pass
     - Kind
     - Work
   * - 0
     - GEMM, bypass
     - Projects the layer input by W into z (region 1).
   * - 1
     - GEMM, bypass
     - Projects z by the attention matrix into the score region, whose lane 0 of chunk
       *h* is head *h*'s source score and lane 1 its destination score. The update
       writes the source score to s0 with ``SCW``.
   * - 2
     - bypass, routed
     - The logit is LeakyReLU of the destination score (``BCAST`` of lane 1 of
       ``DST``) plus the source's s0. The maximum goes to s3.
   * - 3
     - bypass, routed
     - The mean of exp(logit - s3) is taken, raised to at least s1 (1/d) so that a node
       without incoming edges gets 1 instead of 0, and its reciprocal times s1 gives
       1 / sum, written to s2.
   * - 4
     - bypass, routed
     - The message is z of the source times exp(logit - s3) times s2, summed, and ReLU.

The degree value s1 is never overwritten, so every layer finds 1/d there. Features are
Q7.8, scores and logits Q4.11, exp and the weights alpha Q1.14, and 1 / sum Q1.14. The
reciprocal is taken of the mean in Q1.14 read as Q7.8, which returns 1 / mean in Q7.8
for a mean between 1/64 and 1. The weight and attention formats (Q.11 or Q.12 and Q.12
or Q.13), the node width (24, 40 or 64) and the LeakyReLU slope (0.1, 0.2 or 0.25) are
drawn per seed. The attention vectors are scaled on each batch so that the largest
score is 2.5, or 7 for large logits, which keeps every logit and every logit minus its
row maximum inside Q4.11.

PNA program
-----------

The PNA program runs two layers at width 64 in six regions of two words per node. Its
update transformation U is a dense matrix over the node's features and its twelve
scaled aggregates (832 inputs), drawn in full at random and split into thirteen
K-pieces of 64 inputs, one region each. Each piece is a GEMM pass that accumulates into
one running-sum region, so the sum is rounded once per piece, in the order of the table
below. A layer takes fifteen passes, 30 in all, one below the limit of 31.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Pass
     - Kind
     - Work
   * - 0
     - GEMM, in place
     - Starts the running sum with the features piece and adds the bias. In layer 0
       the update also sets s0 to the amplification ln(d + 1) / delta (Q.12) and s1 to
       the attenuation delta / ln(d' + 1) with d' = max(d, 1) (Q.13). It clamps
       ln(d + 1) to ln 2 before the reciprocal, so no valid graph overflows there.
   * - 1
     - GEMM
     - Projects the input by the source matrix W_s.
   * - 2
     - GEMM, routed
     - Projects the input by the destination matrix W_d, and the routed stage writes
       the mean of the messages W_d h_v + W_s h_u + e_uv.
   * - 3
     - accumulating GEMM, bypass
     - Adds the piece of the mean, and the update writes the mean times s0.
   * - 4
     - accumulating GEMM, bypass
     - Adds the piece of the amplified mean, and the update writes the mean times s1
       into the layer input's region, which no later pass of the layer reads as input.
   * - 5 to 13
     - accumulating GEMM, routed, then as 3 and 4
     - The same for the maximum, the minimum and the standard deviation, each routed
       stage riding on the pass that adds the attenuated piece of the aggregator before.
   * - 14
     - accumulating GEMM, bypass
     - Adds the last piece and writes ReLU of the sum to the next layer's input region.

A node without incoming edges gets zero from every aggregator, so the scalers need no
mask there. Features are Q7.8, the standard deviation Q.12 (the variance shifted right
by 6 before the square root, and the pieces of the standard deviation shifted by 4 more),
the weights Q.11 to Q.13 and delta from 1.0 to 1.6, drawn per seed.

Float64 check
-------------

``dv/model/test_gcn_float.py`` runs the GCN program on the bit-exact model and
compares it with a float64 implementation of equation 4 of the appendix of "GN-Drive:
Accelerating GNN Inference for Graph Prediction over Numerous Small Graphs",

   h_v' = ReLU(W h_v + e_root) / d_v + sum over u of ReLU(W h_u + e_uv) / sqrt(d_u d_v),

followed by the batch-norm affine and ReLU, with d the in-degree clamped to at least 1
(the appendix's layer in text form).
Both use the same quantized parameters, so the difference comes only from rounding.
The bound is carried through the layer element by element: each rounding to a Q format
adds half an LSB of it, a sum adds its terms' bounds, a product x y adds
``|x| e_y + |y| e_x + e_x e_y``, ReLU keeps its argument's bound, a GEMM adds the bounds
weighted by ``|W|``, and the scalar values add their own half LSB of Q1.14. Every output
element must lie within its bound, and no graph may set its overflow flag. The test runs
on three seeds of 24 graphs each, in the node-level and the graph-level variant, with
one node, no edges, isolated nodes, a 64-node star and 64 nodes with 1,024 edges among
them. The largest error seen is about 3 LSB at node level, at about 0.18 of the bound.

``dv/model/test_gat_pna_float.py`` does the same for the GAT program against equations
8 and 10 of that appendix and for the PNA program against equation 12, each written in
float64 as the appendix writes the layer, with the parameters that the program uses.
The bound is carried pass by pass along the program's own arithmetic, with the rules
above and these.

* A maximum or minimum over incoming edges takes the largest bound among its inputs.
* The gather's inv(*d*) lies within 2^-15 of 1/*d*, so a mean takes the product rule
  with that bound and then half an LSB of its own format.
* LeakyReLU with a slope below 1 keeps its argument's bound, plus half an LSB for the
  rounding of the negative branch.
* A table function lies within one LSB of the correctly rounded result, which lies
  within half an LSB of the exact one, so each adds 1.5 LSB of its output format
  (Q1.14 for EXP, Q7.8 or Q4.11 as the program reads the RECIP and SQRT outputs) to
  the bound carried through the function itself.
* EXP is applied to the logit minus its row maximum, which is at most 0 in the program
  and in float64, so it carries ``exp(min(0, t + e_t)) e_t``.
* RECIP of x carries ``e_x / (x (x - e_x))``, which requires ``e_x < x``.
* SQRT of a variance v carries the smaller of ``sqrt(e_v)`` and ``e_v / sqrt(v)``.
* LOG enters through s2 only, which is RNE(2^11 ln(*d* + 1)) and so within half an
  LSB of Q4.11. The constants delta (Q.12) and 1/delta (Q.14) add half an LSB of their
  formats.

Each layer is checked from its input as the bit-exact model holds it, which the test
records as the model runs, so the input is exact. Carried through every layer, the
bound exceeds the values after the second layer (an error in a GAT score is multiplied
by exp, and a PNA layer sums thirteen K-pieces of U), so the output of the whole program
is compared with the float64 model for information only. A PNA K-piece adds the bound
of its GEMM and half an LSB of Q7.8 to the running sum, because the sum is rounded once
per piece. The test also requires the float64 value computed pass by pass to equal the
layer as the appendix writes it within 10^-9 (relative), which checks the mapping
itself: the factored softmax, and the K-pieces of U. It runs on three seeds of 16
graphs each, for GAT at a largest score of 2.5 and of 7 and for PNA, with one node, no
edges, isolated nodes, a 64-node star, and 64 nodes with 1,024 edges of which node 17
receives one from every node. A node can
receive at most 64 edges, one from each node, because the column indices of a row
strictly increase. The largest error seen in a layer is about 28 LSB for GAT, at 0.78
of the bound, and 9.4 LSB for PNA, at 0.07 of the bound. The top-level cases run the same
check on their own graphs when they are generated, and the closest any layer came to
its bound there was 0.91 (GAT in ``mixed_models``).
GIN float64 check
~~~~~~~~~~~~~~~~~

``dv/model/test_gin_float.py`` compares the GIN and GIN-VN programs on the bit-exact
model with a float64 implementation of equation 6 of the appendix,

   h_v' = W2 ReLU(c1 (W1 x_v) + c2) with x_v = (1 + eps) h_v + sum over u of ReLU(h_u + e_uv),

where products with c1 are per channel. With a virtual node, h is replaced by h + vn in
every term, with vn = W_v2 ReLU(c_v1 P + c_v2) and P the sum or the mean over the
graph's nodes of W_v1 h. The readout is the mean over the nodes of W_r h.

The bound follows the rules of the GCN check, with two additions. A ReLU whose argument
plus its bound is at or below 0 contributes no error, because both results are 0. A mean
over *n* nodes adds ``|S| |inv(n) / 2^14 - 1/n|`` for the exact sum *S*, because the
design scales by the rounded reciprocal. Carried through the whole program, the bound
grows by the row sum of ``|W|`` (about 9 at width 128) at each of the ten GEMMs, to about
10^9 LSB, so it would check nothing. The check is therefore made layer by layer. Programs
cut after each layer (node-level output) and after each layer's virtual-node passes
(graph-vector output) give the model's own fixed-point input to every layer, and the
float64 layer starts from that input with no error. With *h* half an LSB of the feature
format, the bound of a GIN layer is built as follows:

* The messages and the sum aggregate are exact, and the multiply by 1 + eps adds *h*.
* W\ :sub:`1` gives ``e1[k] = sum over m of |W1[k][m]| h + h`` for channel *k*.
* The batch norm gives ``e2[k] = |c1[k]| e1[k] + h``, or 0 where its ReLU is surely 0.
* W\ :sub:`2` gives ``sum over k of |W2[j][k]| e2[k] + h`` for output *j*.

The virtual node's bound is the pooling's own rounding (half an LSB of the pooled format,
plus the reciprocal term for mean pooling), then the batch norm and W\ :sub:`v2` as above.
A layer with a virtual node takes the model's graph vector as exact too. The readout's
bound is *h* plus the reciprocal term.
Every output element must lie within its bound, and no graph may set its overflow flag.
The test runs on three seeds, for GIN, GIN-VN with sum pooling and GIN-VN with mean
pooling, each on eight graphs (one node, no edges, isolated nodes, a 64-node star, and
molecules of 2 to 64 nodes). It prints the error of the whole program as well, which is
not checked. Graphs with in-degrees above about six saturate within five layers, because
the sum aggregator and the fixed batch-norm constants let the features grow, so they run
only in the bit-exact tests, where the overflow flag is compared.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Function
   * - host model (``tb_top``)
     - Writes the ring, completion-ring and interrupt registers, copies job descriptors
       into the rings, rings the doorbells, waits when a ring is full, services the
       interrupt, reads the completion ring and pops the error log.
   * - memory model (``tb_axi_memory``)
     - Sparse memory loaded from the generator's image. Read latency drawn up to 400
       cycles, responses reordered across IDs and, in the random tests, interleaved
       beat by beat. Random backpressure on AW, W and AR, random gaps on R and B.
       SLVERR and DECERR by address range, a write error range that first lets a set
       number of bursts pass, withheld reads that never return, the first read bursts
       of a range held until a set cycle, for ever, or a set number of cycles after
       the first read of another range, or until the watchdog probe releases them, the
       first write bursts of a range
       left without a response, reads answered and write bursts of a range given their
       response a set number of cycles late (``slow``, ``slowb``), and a fixed latency
       with every ready high and no gap between beats when the case sets
       ``latency_min`` and ``latency_max`` equal and the ready and valid chances to
       100. It also counts the read beats of the port while a rate window's range is
       read (``rate``), and the read bursts that touch a range (``reads``). A host
       step can end a range between jobs. The cycle of the first read of a watched
       range is noted, for a host step that waits for it and for the check of graphs
       that start after an expiry.
   * - watchdog probe (``tb_wdog_probe``)
     - Bound into each engine. It follows the engine's computing wave by the compute
       sequencer's state and the node count of the wave's pass context, counts the
       wave's compute cycles outside the layer barrier, as the watchdog counts them for
       a wave alone on its engine, and times each pass. It releases an aimed hold once
       a wave of the aim's node count has counted the aim's cycles, and keeps the pass
       lengths of the first other wave of that node count as the reference.
       ``+wdog_probe_trace`` prints every state change.
   * - protocol checks (``tb_protocol_checker``)
     - Concurrent assertions on both ports, listed below.
   * - scoreboard (``tb_top_pkg``)
     - Checks every written byte and the invariants, listed below.
   * - watchdog
     - Fails the run at a cycle limit per case, and after 300,000 cycles (``idle_limit``)
       in which a job is outstanding and no status record or completion entry is
       written.

Bus transfers and register polling do not count as progress for the watchdog, so a
block that stays busy without finishing anything also fails on cycles. On an idle machine
the simulator runs about 2,000 cycles a second, so a stall fails after about 150 s, well
inside the 900 s limit of a run. On a machine loaded several times over the wall-clock
limit can still come first, and the run then fails with ``timed out``.

The protocol checks are these.

* Every ready output is low from edge 3 after ``rst_n`` is sampled low, and every valid
  output and ``irq`` from edge 4, until the reset has passed the same stages after
  ``rst_n`` rises (the edges of the interface specification, section Reset).
* ``m_axi_rready`` and ``m_axi_bready`` are high from edge 4 after ``rst_n`` rises, and
  the handshake and register-port rules hold from that edge.
* After a reset, with no ring programmed, no AR, AW or W valid and no ``irq`` from edge
  3 after ``rst_n`` rises (the reset cases).
* AW, W and AR hold their payload until accepted.
* Every burst is INCR, 64 bytes a beat, ``cache`` 4'b0011, ``prot`` 0, at most 16 beats,
  64-byte aligned and inside one 4 KiB page. ``wlast`` marks the last beat.
* No read ID and no write ID is reused while a burst with it is outstanding.
* The register port accepts one read and one write at a time, answers only accepted
  accesses, and holds each response until it is taken.

The scoreboard checks these.

* Every output byte equals the model's, and every expected output word is written.
* No byte is written outside a graph's output, a status record or a completion entry,
  and a graph whose outcome writes nothing writes no output.
* Exactly one status record per graph of a job that reaches its graphs, and none for a
  job that fails before. Its index, job ID, code, overflow flag and valid word match.
* A graph's output writes are all answered before its status record is written, and no
  output is written after it.
* A job's status records are all answered before its completion entry is written.
* Completion entries follow ring order within each ring. Code and ``graphs_faulted``
  match, and the entry in memory is the one written.
* ``CQ_PROD`` never shows an entry whose write is unanswered.
* ``irq`` is high whenever ``IRQ_STATUS`` and ``IRQ_MASK`` share a bit.
* The performance counters after a reset count from that reset: ``GRAPHS`` and ``JOBS``
  the records and entries written since, ``CYCLES`` no more than the cycles since, and
  ``MAC`` and ``CONV_MAC`` exactly the counts that the model gives for the jobs since
  (rows x ``in_width`` x ``out_width`` of every GEMM pass).
* A graph carries ``DESC_BUS`` exactly when its descriptor lay in a read burst that
  returned SLVERR or DECERR on any beat. Such a graph may carry ``WEIGHT_BUS`` instead
  when its job's layer image fails.
* Every error-log record is explained by a status record, a job-level code or a
  written-record error, with its source and, where the specification fixes it, its
  detail word. Records missing from the log are allowed only up to
  ``ERRLOG_OVERFLOW``. A graph of a job whose image fails may also log its own fault
  when its status record carries ``WEIGHT_BUS``.
* Graphs that a case names as a pair (a graph of a clean run and the same graph in a
  malformed run) have equal outputs in memory, word for word.
* A detail word that the case gives with a mask in its upper half is compared under
  that mask only, so a ``WATCHDOG`` record is checked for its phase bits. A record may
  carry any one of several detail words that the model lists (``logor``).
* The code and detail of a graph's ``WRITE_SLVERR`` or ``WRITE_DECERR`` record name the
  write burst of its output whose error response the memory model returned first: the
  code that burst's response gives and bits [37:6] of its first address. The model
  cannot know how the block cuts its bursts, so the testbench takes both from the
  bursts it answered.
* In a rate window the port's read beats from the first beat of the window's range to
  its last, divided by the cycles between them, reach the case's least rate. The
  testbench prints the rate.
* No more read bursts touch a range than the case allows (``reads``).
* A performance counter that the case gives a range for (``counter`` in the case file)
  ends inside it, and a job for which the case gives a minimum (``optional``) has at
  least that many graphs that took an alternative outcome.
* A counter's growth between two snapshots that the host took (``snap`` steps) exceeds
  the share that the case gives (``above``) of its growth between two other snapshots.
* A graph that the case marks (``late``) must not carry ``WATCHDOG`` when the first read
  of its arrays came after the first ``WATCHDOG`` status record of the run, and at least
  the number of marked graphs that the case gives (``latemin``) must have started
  after that record.
* A graph that the case marks (``early``) must not carry ``WATCHDOG`` when the first
  read of a watched range, whose error should record it, came more than a given number
  of cycles before the first ``WATCHDOG`` record.
* An aimed hold (``aim``) must be released, and its wave must then stop in the aim's
  pass, after at least one cycle of it and before the length that the reference wave
  ran that pass to. The testbench prints both margins.
* A triggered release that the case places after a graph's status record (``meet``,
  kind 0) must come after it, and one that it places in a graph's load (kind 1) must
  come after the first read of the graph's arrays and before its status record. A
  sweep of releases (kind 2) prints for each graph whether its record came before or
  after the release, and at least one graph of the sweep must fall on each side.
* The last completion entry must be written by the cycle that the case gives
  (``limit``). The testbench prints that cycle beside the watchdog bound that the case
  computed.
* After the last job, ``STATUS`` is idle, ``TAIL`` equals ``HEAD``, ``CQ_PROD`` equals
  ``CQ_CONS``, the error log is empty and ``GENERATION`` is the last job's.

Tests
-----

Every test runs in Verilator and in the simulator, from a random initial state of the
design, with assertions on. ``make run/sim/<test>`` and ``make run/vl/<test>`` run one
test in one simulator, and every top-level case shares one Verilator build of
``tb_top``.

The unit testbench ``host_if`` (``make test-unit T=host_if``) checks the performance
counters of the host interface through their register reads over nine wraps of a low
half. Counter 4 adds 65,535 and counter 5 adds 65,534 in every cycle. Each read of
``PERF_LO`` and ``PERF_HI`` is compared with a 64-bit reference count at the edge that
accepts the ``PERF_LO`` read, and a read of counter 4 is aimed at the cycle before, at
and after each wrap, so the carry that the high half takes a cycle late is read while it
is pending.
Before the counters it checks ``BARRIER_LEAD``: its reset value, every lead from 1 to
15 read back and driven to the command processor, a written 0 held as 1, bits [31:4]
dropped, and writes under partial byte strobes.

The command processor testbench (``make test-unit T=cmd_proc``) follows the layer
barrier with a model of its own, which gives every request its round by the rules of
the interface specification and checks each grant against the lead of the grant's job.
After its other phases it runs two five-layer jobs of 40 graphs at each of the leads 1,
2, 3, 4 and 15, and fails unless every lead above 1 granted some request more than one
position ahead of the slowest active engine. In the last run (seed 1, in the
simulator) the largest distance at a grant was 1, 2, 3, 3 and 5 positions at these
leads.

The testbench's engine models end the waves of a failed program slot. A wave that is
queued or still loading ends once the slot's bit of ``slot_failed`` is set, and a wave
that is granted a failed layer at the barrier ends after its ``layer_done``. Either way,
each of its graphs that has not reported is reported with ``WEIGHT_BUS``, detail 0. In
one phase, three jobs of 40 graphs keep their waves loading until the first layer image
fails. In each job the first graph to run sends a fault of its own (``COL_RANGE``) one
cycle before, in, or one cycle after the cycle in which the command processor sets the
slot's failed flag. To send it a cycle early, the model watches the last beat of the
failed load in the weight buffer, which the testbench instantiates. The testbench fails
unless the fault went out at its planned offset, at least two other engines reported
``WEIGHT_BUS`` for the job's waves, the faulted graph's record carries its own code,
every other graph of the job carries ``WEIGHT_BUS``, and the run ended some queued and
some loading waves this way. In every job, the error-log detail of a ``WEIGHT_BUS``
entry must be the failed image's first address, and an engine's own fault must keep the
detail that its engine sent. In the last run of ``make test-unit T=cmd_proc`` (seed 1,
both simulators) the three faults went out at -1, 0 and 1 cycles, with ``WEIGHT_BUS``
from the 7 other engines in each job, and 10, 9 and 9 graphs of the jobs were never
dispatched and were recorded by the front end. The models ended 32 queued and 24 loading
waves.

The MPU testbench (``make test-unit T=mpu``) runs one MPU and its gather unit through
240 random and directed passes against the testbench's reference. It then measures the
rate of lane-uniform table ops in three passes of one chunk, each a stream of 48
multicasts to all eight local nodes. Every message runs four ALU ops and an
exponential on a lane-uniform operand, placed at op 4 (as in GAT's mean pass), op 1
and op 0. The testbench counts the cycles in which the input queue holds a message and
the messages taken in them, prints the rate, and fails below one item a cycle. It also
fails unless the function stage evaluated exactly one exponential per message. Four
mixed passes follow, with the lane-uniform exponential in the messages and a 16-lane
reciprocal in the update sequence. Every result is compared bit for bit, and a mixed
pass fails unless both the function stage and the side queue were used. At seed 1 each
rate pass took 321 messages in 321 cycles (1.000 items a cycle) in both simulators.

The routed testbench (``make test-unit T=routed``) runs the same mix through all eight
MPUs on the star and on a graph of 48 to 64 nodes, each result checked against its
reference. On the 40-node molecule it runs GAT's mean pass (five message ops, the
exponential at op 4, and a 16-lane reciprocal in the update) and GAT's weighted pass
(seven message ops, the exponential at op 4, and a ReLU update), and prints their
cycles per chunk and whether the exponential's operand was taken as lane-uniform. It
runs each pass in three forms. The GAT program broadcasts the leaky ReLU's slope from
lane 0 of constant vector 0 into a temporary (one more ALU op), so the logit and its
exponential are lane-uniform and the exponential runs in the function stage. Taken
straight from constant vector 0, which is not lane-uniform, the slope makes the
exponential a 16-lane op in the side queue, as the program was written before. The
third form takes the slope from a scalar word. The figures below are from seed 1 in the
simulator.

=====================================================  ============  ================
Pass on the 40-node molecule                           Exponential   Cycles per chunk
=====================================================  ============  ================
GIN-like pass without table ops (cost molecule)        none          86.0
GAT mean pass, slope broadcast (the GAT program)       lane-uniform  169.1
GAT mean pass, slope in constant vector 0              16 lanes      291.0
GAT mean pass, slope in a scalar word                  lane-uniform  159.6
GAT weighted pass, slope broadcast (the GAT program)   lane-uniform  118.8
GAT weighted pass, slope in constant vector 0          16 lanes      209.4
GAT weighted pass, slope in a scalar word              lane-uniform  117.1
=====================================================  ============  ================

The mean pass stays above the others, because its 16-lane reciprocal and the mean's
finish run one lane a cycle for every node. The weighted pass has more ALU ops than one
trip round the ring takes, so each message makes two trips, each 9 cycles longer with
the stage. In Verilator, which draws other random pass settings from the same seed, the
weighted pass with the slope broadcast took 117.9 cycles per chunk, the two passes with
the slope in constant vector 0 took 291.4 and 210.4, and the others the figures above.
At the top, with the slope broadcast, ``gat_molecules`` at two engines of two MPUs ran
in 107,235 cycles in Verilator and 107,272 in the simulator, against 222,738 and
222,651 with the program as it was written before, and ``gat_hub`` in 108,102 cycles
against 445,726 (Verilator, seed 1, ``make run/vl/small_<case>``). Every GAT case kept
bit-identical to the model with the slope broadcast.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Status
   * - ``top_regs``
     - Every register's reset value, access type and byte strobes, low address bits,
       read-only registers under writes, unmapped reads and writes (SLVERR, data 0),
       a read and a write of one register together, an access held from the second
       cycle after ``rst_n`` rises that must wait one cycle and be taken in the first
       accepting cycle, after a reset of six cycles and of one cycle (registers written
       before it must read their reset values), ``IRQ_STATUS`` write-1-to-clear and
       masking, ring 0 before ring 1, error-log overflow, pop and clear, counter clear,
       a reset during a 24-graph job with a read taken at the last accepting edge and
       refused at every later edge, followed by the first-cycle access, reset values and
       a new job, and a full completion ring. ``BARRIER_LEAD`` must hold a written 0 as
       1, drop the bits above [3:0], honour its byte strobes, and return to its reset
       value after the reset in traffic.
     - passes (``run/vl``, two engines of two MPUs, in the last ``.ci/run``). Before
       the design had ``BARRIER_LEAD``, a run at seed 1 gave 24 errors, all on 0x094
   * - ``reset_power_silent``
     - Power-up from a random state with ``rst_n`` low for one sampled edge and no
       register access. The memory port and ``irq`` must stay quiet for 2,000 cycles
       from edge 3 after the release, every register must then read its reset value,
       and a four-graph GCN job must be bit-exact with exact ``MAC`` and ``CONV_MAC``.
     - passes from start states 1 to 7 at two engines of two MPUs in both simulators
       and at the shipped size in both, seed 1
   * - ``reset_after_jobs``
     - Two jobs to their end, then ``rst_n`` low for one edge, with a read and a write
       held from the cycle before edge 3 that must be taken at edge 3 and answered, a
       quiet memory port for 500 cycles, every register at its reset value (``EPOCH`` 0,
       counters 0), every node table rewritten under the same generation, and a job
       that must see the new rows (reset clears the encoding cache), end with
       ``EPOCH`` 1 and count its own MACs only.
     - passes from start states 1 to 7 at two engines of two MPUs in both simulators
       and from start state 1 at the shipped size in both, seed 1
   * - ``reset_mid_traffic``
     - A 24-graph job with two status records written and reads and writes outstanding,
       then ``rst_n`` low for one edge with the same checks as ``reset_after_jobs``. The
       memory model abandons every outstanding transfer, nothing may be written for the
       job that was cut short, and the next job must be bit-exact with its own counts.
     - passes from start states 1 to 7 at two engines of two MPUs in both simulators
       and at the shipped size from start states 1 and 3 in the simulator and 1 in
       Verilator, seed 1
   * - ``gcn_single``
     - One graph with a graph-level and a node-level output.
     - passes (``run/sim``)
   * - ``gcn_window``
     - 24 graphs of 6 to 32 nodes in one job, more than the look-ahead window, in
       sizes that pair. Every fourth graph saturates a node encoding, so the overflow
       flag must reach the right graph of a pair.
     - passes (``run/sim``)
   * - ``gcn_empty``
     - One node, 13 and 64 nodes without edges, isolated nodes, and one edge, with the
       overflow flag required clear.
     - passes (``run/sim``)
   * - ``gcn_star``
     - Stars of 64, 33 and 9 nodes, every edge into one node.
     - passes (``run/sim``)
   * - ``gcn_full``
     - Two graphs of 64 nodes with 1,024 edges and 32 slots, and one with a single slot.
     - passes (``run/sim``)
   * - ``gcn_widths``
     - Widths that end inside a chunk or leave whole chunks of a region unwritten
       (node width 35 and 17, hidden width 47 and 33, output width 40 and 5), with
       weights beyond ``in_width`` that are not zero.
     - see Results
   * - ``gcn_order``
     - Three graphs alone, six together on ring 1, and the six in reverse order, all
       bit-identical to the model.
     - passes (``run/sim``)
   * - ``gcn_tables``
     - Every embedding-table row rewritten between two jobs while the cache is warm,
       with a new generation, then the same graphs again. Every result must change to
       the new tables.
     - passes (``run/sim``)
   * - ``gcn_cache_groups``
     - Four jobs of one generation on the same tables whose node groups differ (the
       GCN groups, the same with attributes of equal vocabulary swapped between
       groups, four merged groups, the GCN groups again). Every job must equal a cold
       run, so no job may hit an entry of the previous one.
     - passes (``run/sim``)
   * - ``gcn_graph_errors``
     - Every graph-level error code (descriptor limits with their detail words, row
       pointer, column index, attribute code, slot overflow, load, fill and write
       errors, descriptor read error) between valid graphs, then the valid graphs
       alone.
     - passes (``run/sim``)
   * - ``gcn_desc_bus``
     - A job of 32 graphs whose 18th descriptor read returns SLVERR. Exactly the
       graphs of the failed burst carry ``DESC_BUS``, the job goes on and every other
       graph is bit-identical to the model.
     - passes (``run/sim``)
   * - ``gcn_job_errors``
     - Every job-level code, ``PROGRAM_FORMAT`` for each of its rules (``out_kind``,
       header and pass region fields, ``msg_len``, ``upd_len``, aggregator, pool mode
       3, a GEMM pass writing its input region, routed passes writing their source or
       destination region, ``gemm_acc`` without a GEMM stage, with pooling, with a
       graph-vector input or with a shift of 24, a routed stage writing
       ``gemm_out_region``, and an in-place pass with ``gemm_acc``), a job without
       graphs, a layer-image error whose graphs write no output, a status-record write
       error and a completion-entry write error, between valid jobs.
     - passes (``run/sim``) before the accumulating and in-place rules, which have not
       yet run
   * - ``gcn_edge_saturate``
     - An edge combination whose sum saturates in layer 0's window, used by one graph
       of a job and then by one graph of the next job, which finds it in the cache.
       Both, and no other graph, report overflow.
     - passes (``run/sim``)
   * - ``gcn_watchdog``
     - One graph's row-pointer read never answered while the engines load and drain 23
       other graphs. The graph faults with ``WATCHDOG``, at most one partner with it,
       and every other graph is bit-identical. The case sets ``WDOG_MEM_TERM`` to 1,024
       so that the expiry comes early.
     - passes (``run/sim``)
   * - ``gcn_wave_queue``
     - Eight graphs of 64 nodes and 400 edges, then 16 graphs of one to three nodes
       queued behind them on the same engines, under slow memory. No graph may time
       out.
     - passes (``run/sim``)
   * - ``gcn_malformed``
     - 40 random graphs with a tenth malformed, then the valid ones again on ring 1.
     - passes (``run/sim``)
   * - ``irq_coal_count``
     - ``IRQ_COAL_COUNT`` = 3 with the timer off and ``COMPLETION`` masked. After each
       of three jobs the test polls ``CQ_PROD`` and reads ``IRQ_STATUS``, which must show
       ``COMPLETION`` after the third entry only, with ``irq`` low throughout.
     - passes (``run/sim``)
   * - ``irq_coal_timer``
     - ``IRQ_COAL_TIMER`` = 3,000 with a count that is never reached. ``COMPLETION`` must
       be clear 2,800 cycles after the entry and set 3,200 cycles after it. Then the
       count is lowered to the two entries waiting, which sets the bit at once.
     - passes (``run/sim``)
   * - ``irq_coal_both``
     - Count 2 with a long timer ends the first batch at its second entry, and a
       6,000-cycle timer ends the next batch of one entry.
     - passes (``run/sim``)
   * - ``irq_coal_mask``
     - ``COMPLETION`` is set while masked and ``irq`` stays low, and unmasking it
       raises ``irq`` and lets the host drain the ring.
     - passes (``run/sim``)
   * - ``irq_coal_service``
     - Ten jobs with count 4 and a 4,000-cycle timer, serviced by the host model on
       every interrupt. Every entry must be consumed.
     - passes (``run/sim``)
   * - ``mpu_ops``
     - Every element-wise op, the min, max, mean and standard-deviation aggregators,
       sum pooling, the graph vector operand and a scalar write.
     - passes (``run/sim``)
   * - ``mpu_operands``
     - ``SRC``, ``SSC`` and ``EDGE`` in routed and bypass update sequences, ``DSC``
       read after an ``SCW`` of the same value in one sequence, the immediate used as
       both scalar index and shift, a pooling update with ``SRC``, ``GVEC``, ``DSC``
       and ``SCW``, and a mean-pooling pass with a routed stage that reads the pooled
       vector.
     - passes (``run/sim``)
   * - ``gcn_random1``, ``gcn_random2``
     - Three jobs of random graphs (molecules and random sparse graphs of 1 to 64
       nodes) and random widths, on both rings, with random backpressure, latency,
       R-beat interleaving and B delay.
     - pass (``run/sim``)
   * - ``gat_molecules``
     - The GAT program on 15 graphs of 1 to 64 nodes (molecules, small ones that pair on
       an engine, and a random graph of 40 nodes), with every layer within its float64
       bound and no overflow.
     - see Results
   * - ``gat_hub``
     - GAT on stars of 64 nodes into node 0 and into node 63, on 64 nodes with 1,024
       edges of which node 17 receives one from every node, and on a small star.
     - see Results
   * - ``gat_large_logits``
     - GAT with the scores scaled to 7, so that logits reach about 10 while exp in
       Q1.14 saturates above 0.69, against the float64 layer.
     - see Results
   * - ``pna_molecules``
     - The PNA program on ten molecules of 1 to 40 nodes and a random graph of 40 nodes
       and 300 edges, within the float64 bound, then a two-node and a five-node
       molecule alone, bit-identical to their paired runs.
     - see Results
   * - ``pna_empty``
     - Graphs without edges (one node, 20 and 64 nodes) and with isolated nodes beside
       normal partners under PNA, where ln(*d* + 1) is 0, with the overflow flag
       required clear and every layer within its bound.
     - see Results
   * - ``pna_hub``
     - PNA on a 64-node star into node 63, 48 nodes with 400 edges of which node 17
       receives one from every node, and a small star.
     - see Results
   * - ``pna_star_layer``
     - One PNA layer on a 64-node star.
     - see Results
   * - ``mixed_models``
     - One job each of GCN, GAT and PNA on the same six molecules, the GAT job on ring 1.
       A GIN job is to be added beside them.
     - see Results
   * - ``wdog_write_response``
     - The response of one output write of a graph never comes, so its wave expires in
       write-back. The graph gets ``WATCHDOG`` with any correct part of its output
       written, at most one partner with it, and a second job of 16 graphs on every
       engine is bit-identical.
     - passes (``run/sim``)
   * - ``wdog_late_fill``
     - The first read of the table row of a node attribute code that only one graph
       uses is answered at cycle 50,000, after the graph's wave has expired in its load. The graph faults
       with ``WATCHDOG``, and a second job of the same generation that holds the graph
       twice is bit-identical.
     - passes (``run/sim``)
   * - ``wdog_lost_fill``
     - As ``wdog_late_fill``, but the first read of the row never returns, so its MSHR
       is orphaned and the second job's lookups of the same combination read the row
       again. A later fill takes the way that the orphan gave up.
     - passes (``run/sim``)
   * - ``wdog_compute_mid_chunk``
     - Four stars of six to nine nodes, each alone in its wave and with every edge into
       node 0, run a two-layer program at width 32 whose second layer projects and
       routes in one pass, with five 16-lane table ops in the message sequence and nine
       in the update. One edge-table row of each star is held when the star fetches its
       layer 1 slot vectors. The watchdog probe releases the rows of the stars of six,
       seven and eight nodes once each has counted its compute bound less 300, 650 and
       1,000 cycles, and the fourth row is never answered. ``WDOG_MEM_TERM`` is 512, so
       the compute bounds are 97,024 to 104,704 cycles. A first job runs a reference
       star for each released star, a copy whose held edge takes a code that is never
       held, and the probe takes the length of each pass from it. Every star must carry ``WATCHDOG``, the three released
       ones with detail 0x40000101 (compute, pass 1, layer 1) and the fourth with the
       compute bit, and each released star must stop inside pass 1 before its
       reference's length of that pass (``aim``). Eight molecules of 12 to 20 nodes
       share the stars' job, so no other wave has a star's node count, and a third job
       of 16 graphs that pair with none is submitted at once, so every engine takes a
       wave after the expiry, some of them loaded during the stall. Every other graph
       must be bit-exact. ``MAC`` and ``CONV_MAC`` must count part of each released
       star's layer 1 GEMM and none of the fourth star's.
     - passes (``run/sim``), see Results
   * - ``wdog_flush_contention``
     - The program of ``wdog_compute_mid_chunk`` on four stars of six to nine nodes,
       each alone in its wave and with one edge on an edge-table row of its own. The
       probe releases each row once its star has counted its compute bound less 300,
       500, 700 and 900 cycles, so that the star expires inside its projecting and
       routing pass while its GEMM rows, source pieces and destination pieces contend
       for the feature memory. A first job runs a reference copy of each star. A
       third job of 24 graphs is loaded during the stall and must be bit-exact. Four
       rows are held.
       Every star must carry ``WATCHDOG`` with detail 0x40000101 and stop inside pass
       1 before its reference's length of that pass, and ``MAC`` must count part of
       every star's layer 1 GEMM.
     - passes (``run/sim``), see Results
   * - ``wdog_in_place``
     - A projecting layer without edge vectors, then one GIN layer at width 32 (the
       routed pass, the in-place pass of the first linear layer with its batch norm,
       and the second linear layer), on four stars of six to nine nodes, each alone in
       its wave and with one edge on an edge-table row of its own. The projecting layer
       is there because the probe knows a wave by the node count of its pass context,
       which the wave loads with its first pass. ``WDOG_MEM_TERM`` is 512, so the
       compute bounds are 193,024 to 208,384 cycles. A first job runs a reference
       star for each star, a copy whose held edge takes a code that is never held. Each
       row is held from its first read, when the star fetches its layer 1 slot vectors,
       until the star has counted its bound less a lead that the probe takes from the
       reference in the same run: the routed pass, half the in-place pass and 61
       cycles. The 61 cycles are the counted cycles from a release to the routed pass
       (the slot vectors and a pass switch, 65 at seed 1 in the simulator) less the 4
       that the probe counts past the bound. The in-place pass lasts 72 to 84 cycles
       for these stars. The memory answers every burst after 100 cycles and never
       stalls a handshake, so that the cycles from a release to the pass do not depend
       on its random stream. A third job of 24 graphs is loaded during the stall and
       must be bit-exact, so every engine's next waves are checked. Every star must carry
       ``WATCHDOG`` with detail 0x40000201 (compute, pass 2, layer 1) and stop inside
       pass 2 before its reference's length of that pass. The pass index moves on only
       when a pass ends, so an expiry in the routed pass or in the second linear layer
       fails the case on the detail word as well.
     - passes in both simulators, see Results
   * - ``wdog_late_fill_same_slot``
     - GCN with ``WDOG_MEM_TERM`` at 1,024, in five jobs. A graph alone in its job
       expires in its load while its node 0 waits for a node-table row of group 0,
       which returns 1,000 cycles after the next job's first read of its own held row.
       The next job puts a graph on every engine (eight
       graphs of 33 to 40 nodes that declare all 32 slots), each with node 0's group 0
       answered and its group 3 waiting for that row, which returns 4,000 cycles after the
       late fill, so the expired wave's engine is loading a new wave when the late data
       arrives. The sequence is repeated with a job of eight small graphs between the
       expiry and the loads, so that a wave context
       reused lowest first has been loaded twice since the expiry and its load bit
       matches the expired wave's again. Both expired graphs carry ``WATCHDOG`` with the
       load bit, and every other graph must be bit-exact. Each expired graph must have
       its status record before its late fill is released, and every graph of the
       loading job must have had its arrays read and have no status record at that
       cycle (``meet``), so the case fails when the late fill misses the loading waves.
       Which engine and wave context each wave takes is not checked.
     - see Results
   * - ``gin_pairs``
     - Five-layer GIN at width 128 on ten graphs (eight molecules of 1 to 30 nodes that
       pair on the engines, one of 31 to 64 nodes, and a dense graph of 20 nodes and
       200 edges that saturates) with graph-level output on ring 0, six of them with
       node-level output on ring 1, then two of the graphs alone. Paired and solo results must both be
       bit-identical to the model, which gives the same words for both.
     - passes (``run/sim``)
   * - ``gin_vn_sum``, ``gin_vn_mean``
     - The same for GIN-VN with sum and with mean pooling.
     - pass (``run/sim``)
   * - ``gin_tables``
     - A GCN job, then every node and edge table row rewritten in place with GIN tables
       (node width 128, 20 edge words a row) under a new generation and a new table
       configuration while the cache holds the GCN entries, then two GIN jobs.
     - passes (``run/sim``)
   * - ``gin_fused_bn``
     - Six molecules through GIN, then the program with the batch norm as the bypass
       update of the first linear layer's pass, which writes that pass's GEMM input
       region and must be refused with ``PROGRAM_FORMAT``, then the six molecules again.
     - passes (``run/sim``)
   * - ``gin_early_start``
     - Two GIN layers at width 128 on graphs of 48 to 64 nodes (random graphs of 600
       and 200 edges and two molecules), so that the in-place pass starts its GEMM
       under the route-only pass before it and the second linear layer starts under
       the in-place pass. Every node must be bit-exact.
     - passes (``run/sim``)
   * - ``gin_empty_pair``
     - Two GIN layers on a 64-node graph and a one-node graph without edges, each
       beside a molecule, then each molecule alone, bit-identical.
     - passes (``run/sim``)
   * - ``program_random``
     - Two jobs of random programs over random widths in six regions, each with an
       accumulating pass with and without its own update, an accumulating pass under a
       routed stage, in-place passes, an in-place pass right after a route-only pass
       and a GEMM-only pass right after an in-place pass, on molecules of 1 to 64 nodes
       and a random graph of 48 nodes and 400 edges.
     - passes (``run/sim``)
   * - ``program_cover``
     - One layer of a GEMM pass at width 48 and three routed passes with the min,
       standard deviation and max aggregators. The message sequences hold ``NOP``,
       ``SHL`` and ``MIN``, and the ops that read ``SSC`` or ``DSC`` take each of the
       four scalar values under min and under standard deviation, and the log-degree and
       degree values under max. The graphs are molecules of 9 and 22 nodes, six nodes
       without edges, a star of 40 nodes whose centre receives 39 edges, and a random
       graph of 24 nodes and 120 edges. Every node must be bit-exact.
     - passes (``run/sim``, and ``run/vl`` at two engines of two MPUs), see Cover
       points measured
   * - ``program_uniform``
     - Three jobs of random programs over GCN tables, at most three chunks wide, whose
       passes alternate between having a table op on a lane-uniform operand and having
       none. The first job opens with a pass whose message sequence has a lane-uniform
       table op and whose update sequence has a 16-lane one, followed by a pass without
       table ops, a standard-deviation pass with lane-uniform message ops, a pass with
       16-lane table ops only, a pass with a decoy, another pass without table ops and
       a pass with lane-uniform ops in both sequences. The third job has two layers.
       Each job runs a star whose centre receives every edge (64 nodes in the first
       job, 24 to 40 in the others), a molecule of 16 to 32 nodes, a graph without
       edges, a small molecule and a star centred on node 0. Every node must be
       bit-exact.
     - passes (``run/sim`` and ``run/vl`` at two engines of two MPUs, seeds 1 and 2),
       see Lane-uniform table ops
   * - ``lead_zero``
     - ``BARRIER_LEAD`` written 0, 0x1F, 0x10, 0xFFFFFFF7 and 0 must read 1, 15, 1, 7
       and 1. A GCN job with a graph-level output (three layers) then runs at the lead
       held for 0 on 16 graphs (two large molecules, a random graph of 48 nodes and 600
       edges, and molecules of 1 to 40 nodes), so the slowest engine must be granted at
       every layer. The register is read again while the job runs and after it. Every
       graph must be bit-exact.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``lead_slot_wait``
     - Three node-level GCN jobs submitted at once. The first has layer images of 512
       and 300 tiles and 12 molecules, and the second images of 300 and 100 tiles and
       8 molecules, so the second cannot enter its program slot beside the first and
       must wait for it. The third has images of a few tiles and six molecules, and fits beside
       the second.
       The unused tiles of each image hold zeros. Every graph of the three jobs must be
       bit-exact, so an image loaded over one that a running job still reads fails the
       case.
     - passes (``run/sim``)
   * - ``lead_identical_gin``
     - Five-layer GIN with a graph-level output on molecules of 64, 52 and 1 to 40
       nodes and a dense graph of 20 nodes and 200 edges, run at the reset value of
       ``BARRIER_LEAD``, then at 1, then at 15, each job after the one before has
       completed. Every graph must be bit-exact in each run and equal, word for word,
       to its first run. The counters are read after each job, so that the run prints
       the barrier idle time at each lead.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``lead_identical_gat``
     - The same for GAT on molecules of 1 to 64 nodes and a random graph of 40 nodes
       and 300 edges.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``lead_mid_job``
     - The same GIN job four times, each with a new generation so that each starts
       with a cold cache, on two molecules of 64 nodes and 26 of one to three nodes.
       The lead is 1 for the first job, is written 15 once the first job's graph
       arrays are read (so the job has entered its program slot), and is written 1
       again in the same way in the third job. The first and fourth jobs must
       therefore run at 1 and the second and third at 15. ``BARRIER_IDLE`` over each
       of the first and fourth jobs must exceed twice its count over each of the
       second and third, see below.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``lead_faults``
     - At lead 15, a two-node graph that declares every slot runs the two-layer
       program of ``fault_wdog_compute``, and the first read of its layer 1 edge row
       never returns, so its wave stays in compute until it expires (a bound of about
       88,000 cycles with ``WDOG_MEM_TERM`` at 1,024). One hundred molecules of 3 to 12
       nodes share the job, so the other engines run up to the lead past the stalled
       wave and then wait at the barrier until it expires and leaves it. One molecule
       has a column index beyond its node count and one a row pointer whose last entry
       is not its edge count. The held graph must carry ``WATCHDOG`` with the compute
       bit, the malformed ones ``COL_RANGE`` and ``ROWPTR_END``, at most one other graph
       (a partner of the held graph) may expire, and every other graph must be
       bit-exact.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``wave_end_fetch``
     - A graph of two nodes and two edges runs the program of ``fault_wdog_compute``.
       Its first edge takes slot 0 with an edge row whose first read never returns,
       and its second takes slot 1 with a row that answers SLVERR 2,000 cycles after
       the held row's read. Its layer 1 slot fetch therefore has both reads
       outstanding, the failed fill records the graph with ``FILL_SLVERR``, and its
       wave ends with every graph recorded while the held read is still outstanding.
       A fetch that waits for the held row before it asks for the other one lets the
       wave expire instead, so ``WATCHDOG`` is accepted for the graph and for one
       partner, but for the graph only while the failing row has not been read. Once
       it has, more than 10,000 cycles before the first ``WATCHDOG`` record, the graph
       must carry ``FILL_SLVERR``. Fifteen molecules share its job and a second job of 24 molecules
       follows at once, so every engine takes new waves. Every graph of the second
       job must be bit-exact and none may carry ``WATCHDOG``.
     - passes in both simulators, see below
   * - ``mshr_held_fill``
     - Node 0 of each of 64 molecules of 4 to 40 nodes, and no other node, takes one
       code of node attribute 0, and the first read of that table row never returns.
       ``WDOG_MEM_TERM`` is 1,024, so the waves that merge into the held fill expire in
       their load at about 25,000 to 70,000 cycles, each bound apart. Any graph may
       carry ``WATCHDOG`` and at least one must. A graph whose first array read comes
       after the first ``WATCHDOG`` record, which follows the first expiry, must not
       carry it, and at least eight graphs must start that late. Every graph without
       ``WATCHDOG`` must be bit-exact.
     - passes, see `Barrier lead, slot fetch and held fill cases`_
   * - ``gcn_float``
     - The float64 check above.
     - passes
   * - ``gat_pna_float``
     - The GAT and PNA float64 check above.
     - passes
   * - ``gin_float``
     - The GIN float64 check above.
     - passes
   * - ``model_check``
     - The table functions against the function specification's accuracy table, the
       degree scalars' ranges, rounding examples, the pass word against ``pass_t`` in
       the shared package, four aggregators on a graph worked out by hand, an
       accumulating pass and two in-place passes worked out by hand, and the program
       checks of accumulating and in-place passes.
     - passes

Each run also prints, for every job with records, how many of its graphs were
bit-exact, how many faulted with an expected code, and how many did neither. Every
error-log record is printed with the cycle at which the host popped it.

Lane-uniform table ops
~~~~~~~~~~~~~~~~~~~~~~

An operand is lane-uniform when the interface specification gives all 16 lanes the
same value: ``SSC``, ``DSC``, ``ZERO``, a temporary that no op of the item has written,
the result of ``BCAST``, and the result of an op whose operands are all lane-uniform.
``program_uniform`` (``make run/vl/small_program_uniform``) builds the input of each
lane-uniform table op from these alone, and the input of each 16-lane table op from
``SRC``, ``DST``, ``EDGE`` or ``AGG``. Each pass reads the region that the pass before it
wrote, and the job writes back the region of its last pass, so that every pass can reach
the output. The case draws these passes:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pass
     - Table ops
   * - mixed
     - One or two lane-uniform message ops, sometimes beside a 16-lane one, and one or
       two 16-lane update ops.
   * - uniform
     - The same, with plain ALU updates one time in five.
   * - uniform_std
     - Lane-uniform message ops under the standard-deviation aggregator, whose square
       root takes the side queue.
   * - uniform_gemm
     - Lane-uniform message ops in a routed pass under a GEMM stage.
   * - uniform_update
     - A 16-lane message op, and an update with a lane-uniform op.
   * - uniform_both
     - Lane-uniform ops in both sequences, often at different program counters.
   * - uniform_bypass
     - A bypass update with a lane-uniform op, sometimes beside a 16-lane one.
   * - uniform_decoy
     - A lane-uniform message op beside a decoy.
   * - lanes, lanes_std, lanes_bypass
     - 16-lane ops only, with the standard-deviation aggregator in lanes_std.
   * - decoy
     - A decoy alone.
   * - plain, gemm
     - No table op.

A decoy starts its operand with ``BCAST`` and then mixes in a 16-lane value (``ADD``
with a constant vector, ``MAX`` or ``SUB`` with a 16-lane operand, or ``LRELU`` with a
constant vector as its slope), so a design that takes it for lane-uniform computes one
lane for all 16. Message sequences of more than four ALU ops or with two table ops make
their items loop. Ops in front of most table ops keep the input inside the function's
domain and range. A shift comes before ``EXP``, and ``LOG``, ``SQRT`` and ``RECIP``
take their input offset by s0 and then clamped to a scalar value or by ``RELU``. One
table op in ten is left without them, so domain errors and saturated results are drawn
too.

With the MPU's function stage, at seed 1 the case ran 77,151 cycles in 20.0 CPU seconds
of Verilator at two engines of two MPUs (``make run/vl/small_program_uniform``), and
75,806 cycles in the simulator (``make run/sim/program_uniform TOP_ENGINES=2
TOP_MPUS=2``). Both passed, and so did both at seed 2, both from start-state seeds 11
and 23 with the same counter lines, and the simulator's run from X. An earlier form of
the case, before its routed updates always started from the aggregate, passed in both
simulators on the design without the function stage.

The overflow flag is set in most graphs of the case, so it checks the flag little. Not
every table op reaches the output either, because a later ``MAX``, ``MIN``, saturation
or ``RELU`` can hide it. This was measured by modelling the case once for each table op
with that op's result negated, and once for each of lanes 0, 7 and 13 with the op's
result taken from that lane for all 16, which is what a design does when it takes a
16-lane operand for lane-uniform. The probe that did this is not part of the suite. At
seed 1, 26 of the 33 table ops changed some output word when negated, and 9 of the 19
whose input differs between lanes changed some word when taken from one lane. At seeds
2 to 4 the figures were 32 of 32 and 15 of 17, 36 of 36 and 14 of 17, and 34 of 35 and
22 of 23.

Barrier lead, slot fetch and held fill cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lead changes only which barrier requests are granted and when, so no output, record
or code can show it. ``lead_mid_job`` observes it through ``BARRIER_IDLE``. Its job
holds two waves of a 64-node molecule and about 13 waves of one to three nodes. At lead
1 the engines with small waves wait at the barrier for most of each large wave's five
layers, and at lead 15 they can run three rounds ahead and finish the small waves
without waiting. The host reads every counter after each job (``snap`` steps), and the
barrier idle count of each job at lead 1 must exceed twice that of each job at lead 15.
A write that took effect at once would run nearly all of the first job at 15 and nearly
all of the third at 1, which brings the two pairs together. The write is made once the
job's graph arrays are first read, because a wave's watchdog bound is computed from the
program when the wave is dispatched, so no graph is loaded before its job has entered
its program slot. The factor of two is a property of this workload and was chosen by
reasoning, because the design on which the case was written has no lead to measure.

Every job of ``lead_identical_gin``, ``lead_identical_gat`` and ``lead_mid_job`` is
submitted after the job before it has completed, so it enters its program slot after
the last write of the register. A job submitted while another runs can enter its slot
before that job completes, and a write made after the completion then reaches only the
job after it.

In ``wave_end_fetch`` the wave is meant to end because its only graph is recorded, not
because it expires: the graph's first edge takes a row whose read fails with SLVERR,
and its second edge a row whose read is held for good. The fetch asks for the failing
row first, and its answer is held until the held row has been read, so the held read is
outstanding when the error comes back. The held read keeps its AXI ID and its MSHR, so
the later graphs avoid both combinations. Which engine and wave context the graph takes
is not specified, so the case keeps every engine busy with new waves after it.

In ``mshr_held_fill`` the first expiry is not seen at the ports, but its status record
follows it, so a graph whose arrays are first read after the first ``WATCHDOG`` record
looks up the held combination after the first expiry and must find a new fill. A graph
that started earlier may have merged into the held fill and may expire. The case follows
the rule of the interface specification (section Watchdog) that an MSHR closes to new
lookups as soon as one wave that waits on it has expired.

The table gives the results of an earlier ``.ci/run``, at seed 1 in the simulator, whose
``make test`` still ran the top-level cases there. Each case also passed in Verilator at
seed 1 from the default start state (``make run/vl/<case>``). ``make test`` now runs
``lead_mid_job`` and ``mshr_held_fill`` on the shipped model and the others on the
reduced top, in Verilator only, and ``make test-top-sim`` runs all of them in the
simulator. From start-state seeds 11 and 23 in Verilator, the five ``lead_*`` cases
outside ``SHIPPED_SIZE_CASES`` passed at two engines of two MPUs, and ``lead_mid_job``
and ``mshr_held_fill`` at the shipped size (see `Initial state`_).

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Case
     - Time
     - Result
   * - ``lead_zero``
     - 105 s
     - Passes. A written 0 reads back 1, and the job is bit-exact.
   * - ``lead_slot_wait``
     - 426 s
     - Passes. The job that does not fit beside the draining one enters its slot after
       it, and every graph is bit-exact.
   * - ``lead_identical_gin``
     - 284 s
     - Passes. The same GIN job at the reset lead of 2, at 1 and at 15 gives the same
       outputs and records.
   * - ``lead_identical_gat``
     - 246 s
     - Passes, the same for GAT.
   * - ``lead_mid_job``
     - 276 s
     - Passes. Each job at lead 1 has more than twice the barrier idle count of each
       job at lead 15, so the writes made while a job ran took effect at the next job.
   * - ``lead_faults``
     - 334 s
     - Passes. An expiry and a malformed graph at lead 15, every other graph
       bit-exact.
   * - ``mshr_held_fill``
     - 312 s
     - Passes. Every graph that started after the first expiry is bit-exact.
   * - ``wave_end_fetch``
     - 309 s on the previous design
     - Passes. The failing row's SLVERR reaches the edge processor while the held row
       is still outstanding, and the graph is recorded with ``FILL_SLVERR`` two cycles
       later (cycle 7,890 in the simulator, 7,748 in Verilator, seed 1), as the
       interface specification's section Memory errors now requires. The run ends at
       cycle 22,401 in the simulator. On the previous design, which kept a fetch's fill
       errors until every lookup of the fetch was answered, the graph expired with
       ``WATCHDOG`` (detail 0x40000101) at cycle 94,008 instead. The other 39 graphs
       are bit-exact.

Fault tests
~~~~~~~~~~~

The tests below cover the checks, bus errors and watchdog expiries beyond the
``gcn_*`` error tests above. They run the GCN program (``fault_wdog_compute`` runs a
two-layer program of its own).

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Status
   * - ``fault_graph_checks``
     - A misaligned row pointer, node-attribute and edge-attribute array, a column
       index equal to the node count, a decreasing and a repeated column, node codes
       out of range on the last attribute and on node 0, an edge code equal to its
       vocabulary, no slot declared for a graph with edges, a row pointer that decreases
       at node 1 or ends one short. Graphs that break two rules report the first in the
       specified order (node and edge count, edge and slot count, slot count and
       alignment, two misaligned arrays, alignment and output size, descriptor and
       array, row pointer and column, column and node code, node and edge code, edge code
       and slot overflow in both orders). Valid graphs beside them include an output
       that fills its stride exactly, codes beyond the attribute counts, and addresses
       with bits [63:48] set. Every detail word that the specification fixes is checked.
     - passes (``run/sim``)
   * - ``fault_job_checks``
     - ``JOB_ALIGN`` for each of the six addresses. ``PROGRAM_FORMAT`` for the version,
       pass counts 0 and 32, one region, layer counts 0 and 9, a missing layer mark, an
       unmarked last pass, and each pass region field at or above the region count, also
       in a pass that does not use it. ``WIDTH`` for header and pass widths of 0, 129 and
       200 and a node width over 32 x ``region_wpn``. ``IMAGE_SIZE`` for three images of
       400 tiles. ``TABLE_CONFIG`` for 17 node attributes, group counts 0 and 9, 21 edge
       row words and groups of zero and five attributes. ``PROGRAM_BUS`` on the header
       word, ``TABLE_BUS`` on the last table word, and a valid job whose addresses have
       bits [63:48] set.
     - passes (``run/sim``)
   * - ``fault_bus_load``
     - SLVERR and DECERR on each of the four graph arrays (the last word of the row
       pointer and column indices, the first of the attribute arrays), between valid
       graphs. Each record's detail word names the failed word.
     - passes (``run/sim``)
   * - ``fault_bus_write``
     - Write errors on the first, a middle and the last word of a node-level output
       and on a graph-level output. The rest of the output is written and answered
       before the record, and the detail word names the failed burst.
     - passes (``run/sim``)
   * - ``fault_bus_fill``
     - Four table rows (two node attributes, one of them in a group of two, and two edge
       attributes) fail with SLVERR or DECERR, each used by three graphs, which all fault
       and log the failed row's address.
       The rows are then repaired and the same graphs run again in the same cache epoch,
       where every graph must match the model, so no failed fill installed an entry.
     - passes (``run/sim``)
   * - ``fault_bus_desc``
     - Descriptor read errors on the first and the last descriptor of a job, and on two
       descriptors of one job of 40.
     - passes (``run/sim``)
   * - ``fault_bus_weight``
     - Layer-image errors on the last and on the first image, beside graphs rejected by
       their descriptor and graphs faulted by the edge processor, and a third error
       answered 20,000 cycles late, so that the graphs wait for it at the barrier.
       Exactly one record per graph, no output from a ``WEIGHT_BUS`` graph, and a clean
       job on the same weights afterwards.

       The case failed in Verilator alone, where the second job (0x102, whose first
       image fails) completed without any status record. The design then followed a
       rule that the specification does not have: a job whose image load failed before
       any record or dispatch of the job wrote no records. That rule was the only way
       for an accepted job to complete without records, because its count of records to
       come otherwise falls by one per record. The memory model draws its latencies
       from another random stream in Verilator, and there the image error came back
       before any descriptor of the job had been checked and recorded (graphs 3 and 7,
       which their descriptors reject, had no record either), so nothing had been
       recorded or dispatched. In the simulator the descriptor checks came first. A
       copy of the case whose descriptor reads of that job were answered 5,000 cycles
       late failed the same way in the simulator, and passed there once the front end
       recorded every graph of such a job with ``WEIGHT_BUS``, as it now does. On the
       corrected design the case passes in both simulators (in Verilator in 254.8 s, in
       the last ``.ci/run``).
     - passes in both simulators
   * - ``fault_weight_before_dispatch``
     - The first burst of the first layer image of a job of 1,024 graphs fails with
       SLVERR, and no graph descriptor is answered until 3,000 cycles, so the error
       returns before any wave of the job can form. Every graph must get exactly one
       record, with ``WEIGHT_BUS`` and no output, the completion entry carries
       ``WEIGHT_BUS``, and a clean job of 12 graphs follows.
     - passes in both simulators on the corrected design (the last ``.ci/run``). On the
       design before it, with the descriptors held until cycle 6,000, the completion
       entry was written at cycle 6,051 with no status record (design review CR-3)
   * - ``fault_weight_after_dispatch``
     - The same on a job of 256 graphs, with the failed burst answered at cycle 16,000,
       after the job's first waves have waited for the image at the barrier
       (``BARRIER_IDLE`` must reach 20,000 engine cycles). Every graph gets exactly one
       ``WEIGHT_BUS`` record.
     - passes in both simulators (``run/sim``: 25,448 cycles, ``BARRIER_IDLE`` 57,164,
       the failed job complete at 18,550)
   * - ``fault_weight_loading``
     - Job A's first image burst fails 300 cycles after the read of a node-table row
       that only A's first graph uses in A. That read is never answered, so the graph's
       wave is still loading and waits on the lookup when the image error returns.
       Job B, submitted 4,000 cycles after that read with the same tables and
       generation, has 16 graphs whose node 0 looks up the same row. Every graph of A
       must get one ``WEIGHT_BUS`` record, every graph of B must be bit-exact, and the
       last completion entry must come by cycle 100,000. The load watchdog bound of
       the held wave is at least 890,880 cycles at the reset memory term (its graph
       alone), and the testbench prints it beside the end.
     - fails in both simulators: the encoding cache's checker ``a_delivered_once``
       (``pgn_enc_cache_proof_checker``) fires when the engine ends the held wave, at
       cycle 2,328 in the simulator (35 cycles after the image error) and at 2,054 in
       Verilator, which stops there. In the simulator the scoreboard passes, with the
       last completion entry at cycle 42,774 and B bit-exact. On the design
       before the engine ended loading waves of a failed job, no job completed by cycle
       100,000. A copy of the case with the limit raised to 3,000,000 cycles showed the
       held wave expiring in its load at cycle 1,517,109 (``WATCHDOG`` for A's graphs 0
       and 6) and two graphs of B whose waves merged into its fill expiring at 1,932,262
   * - ``fault_weight_record_meet``
     - 25 jobs of four graphs whose first graph, the same in each, has a row pointer
       that runs backward, and whose first image burst fails 0 to 1,200 cycles (in
       steps of 50) after that graph's row-pointer read, with memory latency of 20 to
       40 cycles. The malformed graph may carry ``ROWPTR_ORDER`` or ``WEIGHT_BUS``, the
       others ``WEIGHT_BUS``, each graph exactly one record, all answered before the
       completion entry. At least one malformed graph must be recorded before the
       image error returns and one after it. A clean job follows.
     - fails in both simulators: the encoding cache's checkers fire (in the simulator
       ``a_delivered_once`` at cycles 1,542, 2,774 and 3,449 and ``a_response_requested``
       at 3,455, in Verilator ``a_delivered_once`` at 1,648). In the simulator the
       scoreboard passes. The 7 malformed graphs recorded before the image error
       carried ``ROWPTR_ORDER`` and the 18 recorded after it ``WEIGHT_BUS``. On the
       design before the engine ended loading waves of a failed job every malformed
       graph kept ``ROWPTR_ORDER``, even when recorded 1,435 cycles after the image
       error
   * - ``fault_weight_desc_meet``
     - 17 jobs, alternately of 6 graphs with descriptor 2 failing and of 24 with
       descriptor 20 failing (SLVERR or DECERR). The failing descriptor burst returns
       300 cycles after its read, and the first image burst fails from 200 cycles
       before it to 200 after it (in steps of 25). A graph of the failed burst may
       carry ``DESC_BUS`` or ``WEIGHT_BUS``, every other graph ``WEIGHT_BUS``, each
       exactly one record, and at least one failed-burst graph must be recorded on
       each side of the image error. A clean job follows.
     - fails at seed 1 in both simulators (``a_delivered_once`` at cycles 4,062 and 7,122
       in the simulator and 2,624 in Verilator) and passes at seed 2 in the simulator.
       The failed-burst graph carried ``WEIGHT_BUS`` when the image error was released
       at the same cycle as the descriptor error or earlier, and ``DESC_BUS`` when it
       was released 25 cycles later or more. The case passed in both simulators on the
       design before the engine ended loading waves, where the failed-burst graph
       carried ``DESC_BUS`` from the same cycle on
   * - ``fault_bus_job``
     - ``JOB_BUS`` on ring 0 (DECERR) and ring 1 (SLVERR), with job ID 0 and the ring
       entry consumed, DECERR on status records 4 to 7 of a job, and SLVERR on the last
       completion entry, each logged with source 0.
     - passes (``run/sim``)
   * - ``fault_malformed``
     - 300 graphs run clean, then again on ring 1 with 30 of them malformed, each of the
       15 kinds twice (node count 0 and 65, edge count, slot count, a misaligned array,
       output size, row pointer start, order and end, column range, a decreasing and a
       repeated column, node code, edge code, slot overflow). Valid graphs declare five
       slots more than they use and a malformed graph declares 2 or 16, so that it is
       paired before its partner in one wave and after it in another. Every valid graph
       must equal its clean run word for word, and every malformed graph must carry its
       code.
     - passes (``run/sim``)
   * - ``fault_wdog_load``
     - ``WDOG_MEM_TERM`` at 1,024 and latency up to 200 cycles. The column indices of
       one graph and the edge attributes of another are never answered. Both expire in
       their load (detail bit 31), at most one partner each with them, every other
       graph is bit-exact, and a second job runs normally.
     - passes (``run/sim``)
   * - ``fault_wdog_compute``
     - A two-layer program whose first layer uses no edge vectors, so the edge-table row
       that only the held graph uses, which never answers, is needed during compute.
       The held graph has two nodes and declares all 32 slots, so it runs alone and its
       compute bound is about 89,000 cycles. It expires in compute (detail bit 30), the
       other 11 graphs are bit-exact, and the job completes.
     - passes (``run/sim``)
   * - ``fault_wdog_compute_pair``
     - The same with the held graph paired, so that its compute bound is about 160,000
       cycles. The held lookup waits longer than the encoding-cache checker allows a
       port to go unanswered (100,000 cycles), which the checker accepts only while the
       lookup waits on a table read.
     - passes (``run/sim``)
   * - ``fault_wdog_writeback``
     - The write response of one graph's first output burst never returns, for a
       node-level and a graph-level output. The graph expires in its write-back (detail
       bit 29) with part of its output written, and a third job runs normally.
     - passes (``run/sim``)

Bus-error details, image read rate and lost fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model gives the detail word of every ``LOAD_*`` and ``FILL_*`` record as bits
[37:6] of the first failing beat of a failed read. It cannot know which failed read
reaches a graph first, so it lists one detail for each failed read of the graph's
arrays or of the table rows that its lookups read, and the record may carry any of
them. Within a read it takes the first failing word, and the first failing word after
each point where a burst must end (a 4 KiB boundary, or 16 beats). A waiter that
merged into a failed fill has the same list. ``WRITE_*`` details are checked by the
testbench as given under `Testbench`_.

You run one of these cases with ``make run/vl/small_<case>`` on the reduced top,
``make run/sim/<case> TOP_ENGINES=2 TOP_MPUS=2`` in the simulator, and
``make run/vl/<case>`` or ``make run/sim/<case>`` at the shipped size. The shipped-size
runs in Verilator have not been made. Runs of one case at two sizes in the simulator
share the folder ``build/sim/<case>``, so run them one after the other.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Status
   * - ``fault_fill_detail``
     - Two graphs read node table 2, every row of which answers SLVERR, and both look
       up the same row from node 0. In a second job on other tables, one edge-table row
       answers DECERR 10,000 cycles late and six graphs use it in the same edge
       combination. A wave that waits on the failed fill holds its engine, so only
       lookups from another engine or from the same wave can merge into it, and fewer
       read bursts than users must touch the row. Six valid graphs run beside them.
       Every faulted graph logs a failed row's address.
     - passes at seed 1 in both simulators on two engines of two MPUs and in the
       simulator at the shipped size. The edge-fill graphs logged 0xad4, and 4 read
       bursts (2 at the shipped size) touched the failed row. In Verilator at seeds 1
       to 5 it passed with 3 or 4 reads
   * - ``fault_write_detail``
     - Five jobs of one graph of 48 to 64 nodes with 128 output features
       (``region_wpn`` 4), whose slot is 192 to 256 lines. Line 20 answers DECERR in
       every job and line 180 SLVERR in jobs 2 to 5. Job 2 gives line 20's burst its
       response 3,000 cycles late, job 3 line 180's, and jobs 4 and 5 leave the order
       to the memory model. The rest of each output is written, and code and detail name
       the burst whose error response returned first.
     - passes at seed 1 in both simulators on two engines of two MPUs and in the
       simulator at the shipped size. In every run line 180's burst returned first in
       job 2 and line 20's in the others
   * - ``weight_rate_unaligned``
     - One graph whose single layer image has 512 tiles at a ``weight_base`` 0x3c0
       past a 4 KiB page, read at a fixed latency of 200 cycles with every ready high
       and no gap between beats. From the image's first beat to its last the read port
       must carry at least 0.990 beats a cycle. The requirements size the memory engine
       for full rate at that latency, and the slack covers the ramp at either end of
       the image and nothing more.
     - passes at seed 1 in both simulators on two engines of two MPUs and in the
       simulator at the shipped size, at 0.999 beats a cycle in each
   * - ``weight_rate_aligned``
     - The same with ``weight_base`` on a 4 KiB page.
     - passes at seed 1 in both simulators on two engines of two MPUs and in the
       simulator at the shipped size, at 1.000 beats a cycle in each
   * - ``lost_fills``
     - Nine single-graph jobs in turn at ``WDOG_MEM_TERM`` 40 and latency of 20 to 60
       cycles, each needing one new node-table row whose read is never answered, so
       each graph expires in its load. Then a job of 12 graphs on fresh tables at
       ``WDOG_MEM_TERM`` 400, which must complete bit-exact.
     - passes at seed 1 in both simulators on two engines of two MPUs and in the
       simulator at the shipped size

Slot fetch of a wave that ended early
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the encoding cache's fill and row request retimed, ``fault_bus_weight`` stopped
at seed 1 on the slot fetch checker's ``a_response_active`` at cycle 46,260. Engine 4's
slot fetch took cache responses for slots that were no longer present. The fetch
belonged to a wave whose graphs had all been reported with ``WEIGHT_BUS`` at the
barrier (cycle 45,438). Such a wave finishes at once and frees its routing-table buffer
and its context, while the fetch of its next layer still waits for lookups. The edge
processor dropped late deliveries only after a watchdog flush, so the fetch went on
after the next wave was loaded into the freed table buffer (cycle 46,255), and it took
responses and issued lookups against that wave's slots. The retiming changed only the
timing. It left the fetch waiting on refused lookups long enough for the load to come
first. A load into the freed context instead would have changed the lookup wave under
the fetch, which would then never have ended, and the fetch's fill errors could have
been charged to the next wave's graphs.

The edge processor now aborts such a fetch when a load takes its table buffer or its
context, and kills the fetch's lookup wave in the cache again once its last lookup has
been taken (microarchitecture guide, section Fault containment). The edge processor
checker asserts that a fetch which takes responses never shares its table buffer or
context with a load (``a_fetch_apart_from_load``), and that the wave of an aborted
fetch is killed within eight cycles of its end (``a_fetch_killed``).

The last two steps of the edge processor testbench cover it. Each starts a slot fetch
whose lookups are answered 300 to 600 cycles late, and then a load into the fetch's
table buffer or into its context. The fetch must end within 100 cycles, report no flag,
and have its lookup wave killed after its last lookup was taken. Before the fix the
first step failed on ``a_response_active`` and the second because the fetch did not
end (``make run/sim/edge_proc``, seed 1).

With the fix and the retimed cache, ``fault_bus_weight`` passed at seeds 1 and 2 in
the simulator, and ``wdog_late_fill``, ``fault_bus_fill`` and ``gcn_cache_groups`` at
seed 1. The edge processor testbench passed at seeds 1 and 3 in the simulator and
at seed 1 in Verilator, and the encoding cache testbench at seed 1 in both and at seed
2 in the simulator. The engine testbench, whose cache is a model, passed at seed 1 in the
simulator. At seed 2 the edge processor testbench stops on the node encoder checker's
``a_no_underflow`` (slot 11, at 4,292,285 ns) in a step that flushes the loading wave,
before it reaches the new steps, and the design without the fix stops there in the
same way. The other top-level cases that use the cache and the watchdog were not
completed on the shared machine: ``wdog_late_fill_same_slot`` ran out of its 1,800 s at
seed 1 after two of its five jobs had completed correctly, ``wdog_lost_fill`` and
``fault_wdog_compute_pair`` were stopped by the machine running out of memory, and
``gin_pairs`` and every seed 2 run but ``fault_bus_weight`` did not finish in the time
given.

Wave end and closed cache fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two faults follow from a table read that never returns. The slot fetch of a wave that
ended with every graph reported went on waiting for the read, so the next wave on the
engine could not fetch its slots and expired. An MSHR whose read never returned kept
taking merges from the waves of other engines while any of its waiters lived, so it was
never orphaned and every later wave that needed its combination expired. The sequencer
now tells the edge processor on ``wave_end`` when a wave ends, and the edge processor
ends that wave's slot fetch and kills its lookup wave in the cache. The cache closes an
MSHR to lookups as soon as one of its waiters is dropped (microarchitecture guide,
sections Fault containment and Closed and orphaned fills).

The edge processor testbench ends with a slot fetch whose first edge lookup the cache
model never answers. Once every other lookup of the fetch has been answered and the
fetch has waited 200 more cycles, the testbench sets the fetch's bit of ``wave_end``.
The fetch must report done within 100 cycles with no flag, its lookup wave must be
killed after its last lookup was taken, and a fetch of the next wave from the same
tables must then return every piece. The encoding cache testbench ends with a phase in
which the one table row of a key is held for good while ports 0 and 1 wait on its fill.
Port 0's wave is killed, and then every port looks up the same key in four rounds, each
with a new wave. Every one of the 32 lookups must be answered, none may merge into the
held MSHR, the row must be read again, and the held MSHR must still hold port 1's
waiter. When port 1's wave is killed too, the MSHR must be orphaned and freed. Further
phases lose nine fills in turn and then need a new fill and eight clean fills at once,
answer a freed fill's read while its MSHR fills again under another token (the new fill
must be exact), fail a row from its second beat with eight waiters (one allocating,
seven merged), each of which must get that beat's address and code, and reset the cache
for one cycle in mid-traffic with every checker bound.
The engine sequencer testbench counts the pulses of ``wave_end`` and checks that each
wave ends once, with every graph reported.

The edge processor checker asserts that the fetch of an ended wave takes no further
response (``a_ended_fetch_stops``). The encoding cache checker asserts that an orphan is
closed (``a_orphan_closed``) and, from its own record of kills, that no lookup merges
into an MSHR after one of its waiters' waves was killed (``a_killed_no_merge``). The
unique-key rule now exempts closed MSHRs.

On a copy of the previous design, with the ``wave_end`` port added to the edge
processor but left unused, the edge processor testbench failed with "the slot fetch did
not end with its wave", and the cache testbench failed with 7 lookups merged into the
held MSHR after a waiter expired and no round of lookups answered (seed 1, in the
simulator only).

With the change, ``make test-unit`` passed at seed 1 for ``edge_proc``, ``enc_cache`` and
``engine_seq`` in both simulators. The engine testbench passed in the simulator
(``make run/sim/engine``), but its Verilator build was stopped by the kernel for lack of
memory on the shared machine, so ``engine`` has not passed in Verilator. The engine
sequencer and engine testbenches ran again after the sequencer was split and passed
unchanged, the engine sequencer's in both simulators and the engine's in the simulator.

In the simulator at seed 1, ``wdog_late_fill``, ``wdog_lost_fill``, ``fault_bus_fill``,
``fault_wdog_compute``, ``fault_bus_weight``, ``fault_wdog_load``, ``gcn_window`` and
``gcn_cache_groups`` passed on the split design, on a machine loaded about eight times
over. ``fault_bus_weight`` and ``fault_wdog_load`` first ran out of the usual 900 s, and
passed with ``TB_TIMEOUT=2700`` in 1,493 s and 740 s. ``fault_wdog_compute`` took 1,103 s
and ``gcn_cache_groups`` 1,165 s under the same limit. ``gcn_window`` passed on a second
run, after the kernel had stopped the first for lack of memory.
``wdog_late_fill_same_slot`` was not run. The top-level cases ``wave_end_fetch`` and
``mshr_held_fill`` are written from the specification separately and were not part of
these runs. The failing runs on the previous design were not repeated in Verilator.

Epoch wrap and two installs of one key
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache tags its entries and fills with the 4-bit epoch, which comes round again
after 16 epoch starts. A fill allocated before an epoch start is stale and never
installs, but an MSHR used to match any lookup with an equal key, epoch included. A fill
that stayed open across 16 epoch starts therefore took merges of lookups of the new
table generation with the same codes, and answered them with the old table's sum. The
MSHR now closes a stale fill to lookups as soon as its epoch is current again. The fill
still answers its own waiters, and a lookup of the new generation takes an MSHR and a
way of its own.

What bounds an open fill at the top was worked out from the RTL. A fill stays open to
lookups until one of its waiters is killed. The edge processor kills a wave's lookups
when the wave expires, and those of its slot fetch when the wave ends. A job's program
slot stays busy until the engines have reported every graph dispatched to them, even
where the command processor has already recorded the graph after a layer-image error,
and an engine kills a wave's outstanding lookups within a few cycles of reporting its
last graph. A job enters a program slot only when the slot's last job has left every
engine, and it reads its program and tables before its epoch starts, so at most one
epoch starts while a fill is open, and the wrap cannot happen at the top. The change
keeps the cache correct on its own.

The cache testbench's epoch-wrap phase holds the one table row that a key of port 0
reads, starts 16 epochs in the other program slot with a new table configuration at
each, and then looks up the same codes from port 1 under the last table, whose epoch
equals the held fill's. Port 1 must be answered while the fill is held, without a merge
into the held MSHR. When the row is released, port 0 must get the old table's sum, the
held MSHR must go idle, and every port must then hit the new table's entry with its sum.
On the previous design the phase failed in both simulators (seed 1). Port 1 merged into
the held fill, waited on it, and got the old table's words.

A fill closed by an expired or ended wave that still had another waiter used to install
beside the new fill of the same key, so the key was held in two ways of one set. Both
ways held the same sum, but a hit encoder that ORs the numbers of the matching ways
would read a third way. A closed fill now answers its own waiters and makes no entry
valid, even when it closes in the last cycle of its install (design review R1-2). The
cache checker asserts that no key, epoch included, is valid in two ways of one set
(``a_key_one_way``) and that a fill whose waiter's wave was killed makes no entry valid
(``a_killed_no_install``). The proof checker and the formal harness assert the second
from their own model of closed fills (``a_closed_no_install``).

Three phases of the cache testbench show it. The two-ways phase fills ways 0 to 2 of the
key's set with three other keys in a new epoch, lets ports 0 and 1 wait on the key's held
fill, which takes way 3, and kills port 0's wave. Port 2 then misses and its fill
installs in another way. After the release the closed fill must answer port 1 and leave
way 3 invalid, exactly one way must hold the key, and all 8 lookups that follow must hit
the new fill's way with the table's sum. The killed-wave phase follows the failed job of
the review. The waves of two jobs that share a table generation wait on one held fill
from ports 0 and 1, and port 0's wave is killed by its tag. Two cycles later the fill
must be closed with port 1 alone waiting. Port 1's next wave must then take a new fill
while the old one is held, with no merge and no refusal, and after the release the
closed fill must answer port 1's first lookup and install nothing. The install-kill phase
releases such a fill and kills port 0's wave 0 to 11 cycles after the install starts,
while ports 2 and 3 look up the key one cycle before the kill and in its cycle. In both
simulators the kills at 0 to 4 cycles closed the fill before its install ended and those
at 5 to 11 cycles came after it, the kill at 4 cycles fell in the install's last cycle
(a testbench cover point), and every round ended with the key in one way.

``make test-unit T=enc_cache`` passed in both simulators at seeds 1 and 2, with hit
rates of 97.7% in the simulator and 96.9% in Verilator at seed 1 and 97.2% in both at
seed 2. ``make formal/enc_cache`` and ``make formal/enc_cache_answer`` proved their
tasks. On a copy of the tree with the previous install rule, the testbench failed in the
simulator at seed 1 in the two-ways phase, on ``a_killed_no_install``,
``a_closed_no_install`` and ``a_key_one_way`` and on its own checks of way 3 and of the
number of ways. On a second copy, which let a fill install unless it had closed before
the last cycle of its install, the earlier phases passed and the same three assertions
failed in the install-kill phase at the kill 4 cycles into the install. ``make
formal/enc_cache`` failed on ``a_closed_no_install`` on both copies, and a bounded run of
14 cycles on each, with the lemmas kept, failed that property at cycle 6. In Verilator
the first copy failed at seed 1 on ``a_killed_no_install`` in the two-ways phase, where
the run stops at its first failed assertion. The second copy was not run in Verilator.
At two engines of two MPUs the top-level cases ``wdog_late_fill``, ``wdog_lost_fill``,
``gcn_cache_groups`` and ``gin_tables`` passed in Verilator at seed 1 on the changed
cache (``make run/vl/small_<case>``). ``mshr_held_fill``, which holds a closed fill at
the top and runs at the shipped size only, and the simulator's top-level runs were not
made on it.

The cache's proof checker and the formal harness close a stale fill in their model when
its epoch is current, and assert that a lookup of the current epoch merges only into a
fill of the current generation (``a_merge_current``). With the change, ``make test-unit
T=enc_cache`` passed in both simulators at seeds 1 and 2, with the hit rate of seed 1
unchanged (97.7% in the simulator, 96.9% in Verilator), and ``make formal/enc_cache``
proved the task. On a copy with the change removed, the testbench failed in the simulator on
``a_closed_no_match``, ``a_closed_no_merge`` and ``a_merge_current``. The harness failed
its induction step on ``l_fill_copy``, and a bounded run of it without its lemmas and
without the new rule in its model failed ``a_merge_current`` at step 5. The top-level
cases ``gcn_tables`` and ``gin_tables``, which rewrite the tables while the cache is
warm, passed in the simulator at seed 1 on the changed cache (``make run/sim/gcn_tables``
and ``make run/sim/gin_tables``), both before and after the edge processor change of
the next section. They were not run in Verilator.

Reading of the slot fetch's end, wave_end and the flush drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four mechanisms built after the review of the revision for closure were read against
the interface specification: the edge processor's end of an ended wave's slot fetch and
its drop of a failed graph's lookups (``pgn_edge_proc`` and ``pgn_edge_slot_fetch``),
the sequencer's ``wave_end`` (its pulse in ``pgn_engine_seq``, the slot buffers and
fetch issue of ``pgn_seq_compute`` and the fault reports of ``pgn_seq_context``), and
the feature memory's drop of a flushed unit's requests (``pgn_feature_buf``, its queue
and the flush stages of ``pgn_engine``). The design review lists each case worked
through as BR-3 to BR-7.

Two faults were found, and the first is fixed. An expired wave's lookup wave is killed
in the cache with the flush, but the slot fetch of a wave that ended by ``wave_end``
had its lookup wave killed only after the fetch reported done. In that time a fill that the fetch waited
on stayed open, and a lookup of another engine that merged into it waited for a read
that might never return, and its wave then expired. The edge processor now kills the
ended fetch's lookup wave in the cycle of ``wave_end``, as the flush does, and kills it
again after done as before, for a request held at the cache port meanwhile. The edge
processor testbench's wave-end case checks that the first kill of the lookup wave comes
in the cycle after ``wave_end`` is driven. On the previous design it came 4 cycles after
and the case failed in the simulator (seed 1). The edge processor checker asserts the
kill in the cycle of the end (``a_ended_fetch_kill``). With the change, ``make test-unit
T=edge_proc`` passed in both simulators at seed 1. In the simulator at seed 1,
``wave_end_fetch`` (its graph logged with ``FILL_SLVERR`` at cycle 7,890, as before),
``mshr_held_fill`` (first ``WATCHDOG`` record at cycle 48,383, as before),
``fault_bus_fill``, ``wdog_late_fill`` and ``wdog_lost_fill`` passed, and so did the
engine testbench (``make run/sim/engine``). The early kill was first taken from every
abort of the fetch and then narrowed to ``wave_end``. ``wave_end_fetch``,
``mshr_held_fill`` and the engine testbench passed on both forms, ``fault_bus_fill`` on
the first only, and ``wdog_late_fill`` and ``wdog_lost_fill`` on the second only. None
of them was run in Verilator.

No case of wrong data or hang was found in the rest. A late answer to a graph whose
lookups were dropped, arriving during the next layer's fetch of the same wave, which
uses the same lookup wave, is held off by the dropped flags, which stay until the table
buffer is loaded again. The edge processor testbench's case of a failed lookup beside a
held one of the same graph now answers the held lookup 10 cycles into the next fetch of
the tables. The fetch must still end, make lookups for graph 1's slots only and return
them in full. It passed in both simulators at seed 1. On a copy without the dropped
flags' filter the testbench fails in the simulator on the slot fetch checker's
``a_no_underflow`` and ``a_response_active``, already in its earlier fill-error steps.
The aborted fetch of a queued wave leaves its slot buffer ready until the wave reaches
compute and finishes, and the computing wave fetches one layer at a time meanwhile,
which costs time only.

A second fault was found and is not fixed. A wave of a job whose layer image fails gets
its records from the command processor, but the engine learns of the failure only when
the wave asks the barrier for a layer, so ``wave_end`` never comes for a wave that is
still loading. A load that waits on a node lookup that is never answered then holds the
engine's load path until its load watchdog expires, and its lookup wave stays live in
the cache, so the fill keeps taking lookups of other engines, whose waves then expire.
No engine port carries the job's failure to a loading wave, so no unit testbench can
show it, and no top-level case meets a layer-image error with a table read that never
returns. It is fixed since (see Failed jobs end their loading waves).

Failed jobs end their loading waves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The command processor now broadcasts a failed bit per program slot on ``job``
(``slot_failed``), and the sequencer ends every wave of a failed slot that is loading or
queued for compute (microarchitecture guide, section Engine sequencer). Each of its live
graphs gets a ``WEIGHT_BUS`` completion with detail 0 and overflow 0, ``wave_end``
follows, and the edge processor cancels the wave's load as after an expiry and kills its
lookup wave in the same cycle.

The engine sequencer testbench runs a last phase after its 48 graphs. A slot 1 wave
whose load the edge processor stand-in holds until ``wave_end`` is ended by raising
``slot_failed[1]``, a slot 1 pair is dispatched under the raised bit, and a slot 0 wave
then runs to completion beside them. Last, a slot 0 pair with one graph faulted at load
(``COL_RANGE``) waits in the compute queue behind a slot 1 wave held at the barrier, and
both bits rise. Each ended wave must pulse ``wave_end`` within 4 cycles of the bit or 6
cycles of its dispatch, every graph must get exactly one completion, the ended graphs
``WEIGHT_BUS`` with detail 0 and overflow 0 (one of them had a load overflow) and no
output write, the faulted graph its own code, and the wave at the barrier must not be
ended. The queued pair's completion must not leave before its wave has left the compute
queue. The edge processor testbench ends with a load whose first node lookup the cache
model never answers. After 100 more cycles the testbench sets the load's bit of
``wave_end``. The load must go idle without ``load_done``, its lookup wave must be
killed in the cycle of the end and again after its last lookup, and the next load into the
same buffer must give every table in full.

The sequencer checker asserts that a wave of a failed slot has no live graph more than 2
cycles after the bit (``a_failed_wave_ends``), that an ended wave takes no load result
(``a_ended_no_load``), and that each graph of a context sends exactly one completion
(``a_done_once``, ``a_done_every_graph``). The edge processor checker asserts that an
ended load is cancelled in the next cycle with a kill in the cycle of the end
(``a_ended_load_stops``) and that nothing of it reaches the feature memory or the scalar
table once the load path is idle (``a_ended_load_quiet``).

With the change, ``make test-unit`` passed at seed 1 for ``engine_seq`` and
``edge_proc`` in both simulators. In both, the loading wave ended 3 cycles after the
bit, the wave dispatched under it 2 cycles after its dispatch and the queued wave 3
cycles after the bit. In the edge processor testbench the ended load was idle 8 cycles
after its end in the simulator and 5 in Verilator, and its lookup wave was killed in the
cycle of the end. The two testbenches also passed in the simulator at seeds 2 and 3.
On a copy of the
previous design with the new testbenches, ``engine_seq`` failed in the simulator with 14
errors, among them graph 48 recorded with ``WATCHDOG`` in its load and no wave end for
any of the three waves, and ``edge_proc`` failed with "the load stayed busy" (seed 1).
The engine and encoding cache testbenches passed in both simulators at seed 1 with the
failed bits held at 0.

On the reduced top in Verilator at seed 1, ``small_gcn_single``,
``small_fault_weight_before_dispatch``, ``small_fault_weight_after_dispatch``,
``small_fault_malformed``, ``small_wdog_lost_fill`` and ``small_fault_wdog_load`` passed.
``small_fault_bus_weight`` failed at cycle 24,845 on the cache's
``a_delivered_once`` (MSHR 5, port 0), and passed at seeds 2 and 3. The same case on the
previous design passed at seed 1 in Verilator. In the simulator at the reduced size,
``fault_weight_after_dispatch`` passed at seed 1. ``fault_bus_weight`` failed at
seeds 1 and 2 on the same ``a_delivered_once`` assertion (the testbench printed its
own ``RESULT: PASS``, and the simulator's exit status failed the run).

The failure is a fault of the cache that the new kills expose. A trace of MSHR 5 at
seed 1 in the simulator, on a copy with a monitor bound into the cache, shows it: the
MSHR's only waiter (port 0) is dropped by a kill as the MSHR leaves its complete phase,
the MSHR still installs, enters its deliver phase with no waiter, and a delivery is
granted in that cycle to port 0 with the dropped waiter's tag. The engine drops that
delivery by its wave tag, so no result changed. The cache now asks for a delivery only
while a waiter waits, so a fill whose last waiter is dropped during its install goes
idle without one. With that change ``fault_bus_weight`` passed at seed 1 at the reduced
size in both simulators (``make run/vl/small_fault_bus_weight`` and
``make run/sim/fault_bus_weight TOP_ENGINES=2 TOP_MPUS=2``), with no assertion failure
in either log, ``make test-unit T=enc_cache`` passed in both simulators, and
``make formal/enc_cache`` and ``make formal/enc_cache_answer`` proved their tasks.

Performance run
~~~~~~~~~~~~~~~

``gin_batch`` is the five-layer GIN batch on which the utilization, barrier-idle and
cache-hit targets are specified: 1,024 molecule-like graphs of 10 to 40 nodes, with the
node and edge attributes of the encoding-cache workload of the interface specification,
each drawing one value with probability 0.95 and the others uniformly, and a
graph-level output. Its results are checked against the model like those of every other
case. ``make perf-gin`` runs it on seed 1, clears the counters before the job, reads
every counter after it, and prints the figures with ``dv/scripts/perf_report.py``
by the formulas of the interface specification. A figure whose counters read 0 is
reported as not measured. ``make perf-gin-128`` runs ``gin_batch_128``, the first 128
graphs of the same workload. Both runs bind a probe (``tb_gemm_probe``) into every
engine, which sorts each cycle of a layer into MAC issue, weight-tile wait, full output
queue, feature read wait, GEMM setup, GEMM drain, routed pass, update-only pass, pass
switch and barrier, and prints the counts at the end. It also counts useful against
issued MACs and the cycles outside layers.

Both targets run at the reset value of ``BARRIER_LEAD`` unless you give ``LEAD=N``,
which writes the lead before the job (``make perf-gin-128 LEAD=1``). ``PERF_EVERY=N``
prints the running barrier idle and utilization every N cycles, and ``BUILD=DIR`` keeps
a run and its case files in a build folder of its own, so that runs at several leads can
go side by side. ``gin_batch`` takes about 45 minutes in the simulator (2,736 s in the
last whole run). A Verilator run would need hours, so the batch has no Verilator run and
is not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - GEMM MAC utilization
     - Barrier idle
     - Encoding-cache hits
   * - ``gin_batch`` at the reset lead of 2, in-place program (``make perf-gin``, the
       run in the last ``make test`` that still held the batch)
     - 69.3%
     - 11.4%
     - 98.0%
   * - ``gin_batch`` at lead 1, run before the lead was built, on the lock-step
       barrier that lead 1 keeps
     - 65.4%
     - 16.3%
     - 98.0%
   * - The same with a batch-norm pass of its own
     - 62.2%
     - 11.9%
     - 98.0%
   * - ``gin_batch_128`` at lead 1 (``make perf-gin-128 LEAD=1``)
     - 68.5%
     - 12.3%
     - 97.7%
   * - ``gin_batch_128`` at lead 2 (``make perf-gin-128 LEAD=2``)
     - 71.1%
     - 9.0%
     - 97.7%

The targets are at least 65% utilization, under 15% barrier idle and at least 95% hits
on the whole batch. The reset lead of 2 is the smallest that meets them, because lead 1
left 16.3% barrier idle. Leads 3 and above were not measured on the whole batch.

Formal proofs
-------------

``make formal`` proves the stream cells and the units' own protocols at small sizes,
with SymbiYosys and Yosys ``read_slang``. Each harness in ``dv/formal`` instantiates one
cell or unit (the dispatch harness two units), and its properties are clocked assertions
of one expression. The cells' harnesses also run in the simulator (``make test-unit
T=props`` drives each with random stimulus that keeps to the proofs' assumptions), and
the units' properties are written again as concurrent assertions in bound checkers,
which the unit testbenches run. The encoding cache's harness holds two units, its lookup
and its MSHRs. A stream or unit harness marks one entry or request chosen by the solver
and follows it, so a proof covers order, data, loss and duplication of every one.

A unit whose sizes come from the package is proved with a resized copy of it.
``dv/formal/resize_pkg.py`` writes the copy in the proof's work folder, and it stops
the proof when a constant it is told to set is not declared exactly once. Where PDR
does not finish, the harness adds lemmas about the unit's internal state (named
``l_*``) and the proof is closed by k-induction. A lemma is an assertion like any
other, so a wrong lemma fails the proof. Every task is a full proof, and none is bounded
to a depth.

The layer barrier's harness is not in ``make test-unit T=props``, because its
assumptions read the barrier's own state. The barrier's bound checker asserts the same
grant rule, the position sum, the next round's base and the grant of the slowest engine
at full size in every simulation that holds the command processor, with the progress
properties in the form that holds at any number of engines (a waiting engine within the
lead whose image is resident is granted in the cycle after one in which no engine made
a new request).

.. list-table::
   :header-rows: 1
   :widths: 18 30 40 12

   * - Task
     - Cell or unit and size
     - Properties
     - Proof
   * - ``fifo_flops``
     - ``pgn_fifo``, 4 entries of 4 bits
     - The marked entry leaves after those ahead of it with its own data, nothing is
       offered that was not written, the count equals the entries held, ready whenever
       there is room, never ready in reset, an entry is offered in the cycle after it
       is written.
     - PDR
   * - ``fifo_pass_through``
     - ``pgn_fifo`` with ``PASS_THROUGH``, 3 entries
     - The same.
     - PDR
   * - ``fifo_ram``
     - ``pgn_fifo`` in its RAM form, 33 entries of 1 bit
     - The same, with an entry offered within 3 cycles.
     - k-induction, depth 12
   * - ``skid``
     - ``pgn_skid``, 4 bits
     - The stream properties, with an entry offered within one cycle.
     - PDR
   * - ``arb``
     - ``pgn_rr_arb``, 4 requesters
     - One grant at most, only to a requester, a grant whenever a request waits and
       nothing is held, a held grant stays, the index names the grant, and a requester
       that keeps asking is granted within 3 other grants.
     - PDR
   * - ``credit``
     - ``pgn_credit``, 5 credits
     - Credits held and credits out add up to the total, and ``available`` follows the
       count.
     - PDR
   * - ``fbuf_queue``
     - ``pgn_feature_buf_queue``, 4 bits
     - The marked request reaches the head after those ahead of it with its own data,
       the valid places match the requests held, never more than two, ready with room,
       and a clear drops every request, the one taken in its cycle included.
     - PDR
   * - ``fbuf``
     - ``pgn_feature_buf``, 2 ports, 4 words in 2 banks
     - A marked read returns the data of the marked write in every half that no later
       write covered, where later means accepted in a later cycle (writes accepted in
       the same cycle as either are left out, and so is a write whose port is flushed
       before its grant). Every port's reads are answered in order, never more
       than 4 await an answer, no answer comes without a read, and a read is answered
       within 4 x ports\ :sup:`2` + 3 = 19 cycles unless its port is flushed. Data is
       followed on the lowest and highest bit of each half, at the full word width.
       The lemmas hold every queued request younger than half the stamp range (8
       cycles) and tie the marked read's wait to its stamp, so the proof also bounds
       the answer at 8 cycles.
     - k-induction, depth 8
   * - ``mem_read``
     - ``pgn_mem_read``, 3 clients, 4 IDs, bursts of up to 2 beats, requests of up to
       4 beats, 3-bit tags, 16-bit addresses
     - A memory model answers each burst by its ID in any order across IDs, interleaves
       their beats, keeps each ID's beats in order and returns each beat's own address
       as data. An ID is reused only after its last beat, so never more bursts are open
       than IDs. Every answer with the marked request's tag reaches its client with its
       wave, a beat place inside the request and the data of that place's address, the
       marked beat arrives no more than once, and exactly once when everything has
       drained. Clients number their requests and ask only with a tag that none of
       their requests with beats still to come holds. The read path carries tags and
       never compares them, so this labelling leaves out no behaviour of the unit.
     - k-induction, depth 2, with the Bitwuzla solver
   * - ``watchdog_bounds``
     - ``pgn_watchdog``, 2 contexts, package resized to 2 nodes, 2 edges, 1 pass and
       2 layers, inputs up to 1 and *M* up to 15
     - The load and compute bounds that reach a context 4 cycles after its arm are
       those of the formula in the interface specification (section Watchdog) for
       the inputs of that arm.
     - k-induction, depth 8
   * - ``watchdog_count``
     - ``pgn_watchdog``, 2 contexts, full-size package, bounds left free
     - A wave that runs one cycle past the bound of its current phase expires, and no
       wave expires sooner, for every bound value. The bound registers are cut, so
       the solver may give them any value. The model takes the design's order when
       several phase events meet in one cycle (disarm, arm, compute, write-back, run),
       which the interface specification does not state.
     - k-induction, depth 12
   * - ``barrier``
     - ``pgn_cmd_barrier``, 2 engines, jobs of 2 layers, positions of 4 bits (8 rounds
       before they wrap), any lead from 0 to 15
     - No grant is more than the job's lead ahead of an active engine of the job, a
       grant needs the image, a waiting engine whose image is resident and which is
       within the lead waits at most 2 cycles without a grant, the slowest active
       engine likewise, a position is its round's base plus its layer, every base is a
       whole number of rounds, and the next round's base is one round past the open
       round's. The environment ends only granted layers, lets a job enter only a slot
       that no engine uses or asks for, keeps images while their slot is used, and asks
       only for the two layers.
     - PDR
   * - ``mem_write``
     - ``pgn_mem_write``, 2 clients, 2 IDs, bursts of up to 2 beats, requests of up to
       4 beats, 3-bit tags, 16-bit addresses
     - A subordinate model takes each burst's data after its address, answers a burst
       only after its last data beat, and answers the IDs in any order and after any
       delay. A client asks with a tag that none of its requests in flight holds. An ID
       is issued only when no burst of it is open, so never more bursts are open than
       IDs. A burst has at most 2 beats, stays inside its 4 KiB page, and its last data
       beat is the one its length names.
     - PDR
   * - ``mem_write_done``
     - The same harness and size
     - The top address bit marks one request, chosen by the solver. Its bursts cover
       its beats in address order, and its completion reaches its client with its tag
       and wave only after every one of its bursts is answered, with the first error
       response to return and that burst's first beat, no more than once, and exactly
       once when nothing has been requested, open or in flight for 7 cycles. Its first
       error is reported three cycles after its response, with its wave, response and
       beat (``a_error_report``).
     - k-induction, depth 10
   * - ``writeback``
     - ``pgn_writeback``, package resized to 8 nodes, requests of up to 4 beats and
       16-bit addresses, read answers, write completions, stops and flushes left free
     - Every write request belongs to a live graph of the wave being written, follows
       the graph's earlier requests and ends inside the graph's slot (its output
       address plus the node count times ceil(``out_width`` / 32) words, or one row
       for a graph-level output). Slot ends are compared one bit wider, so a slot at
       the top of memory does not wrap.
     - k-induction, depth 6
   * - ``cmd_record``
     - ``pgn_cmd_record``, 2 engines, 2 job contexts, 2 write tags, jobs of up to 3
       graphs, status bases and the completion ring below 256 beats, graph indices
       below 4,096
     - The record of one marked graph (the only index with bit 11 set) is written
       once, at its job's status base plus the index divided by 4, and exactly once
       when nothing is offered, staged or in flight. Its job's completion entry is
       pushed only after that write's response. Records come only for live jobs
       that still expect one, and write responses only for writes in flight. An
       engine's record may carry ``WEIGHT_BUS`` while its program slot's failed flag
       is set (set by an image failure, cleared when the slot's next job is pushed).
     - k-induction, depth 6
   * - ``cmd_dispatch``
     - ``pgn_cmd_window`` with its ``pgn_cmd_pair`` and ``pgn_cmd_record``, 2 engines,
       a window of 4 graphs, 2 job contexts, 2 write tags, jobs of up to 7 graphs,
       graph sizes up to 3 against limits of 4 nodes, edges and slots
     - A model of the graph front end offers each accepted job's graphs in index order
       to the window, or as a record of their own when a descriptor fails. On a job
       failure it holds the window, takes the window's graphs back as records and
       records the graphs not yet offered. Engine models take one wave each and return
       each of its graphs once, after any delay, with ``WEIGHT_BUS`` allowed while the
       slot's failed flag is set, as in ``cmd_record``. The fetch pushes a job only into
       a free context while the front end is idle, and a job takes a program slot only
       when no graph of the slot awaits its record. The marked graph (one index of one
       job, chosen by the solver) is dispatched at most once and is then never taken
       back or recorded by the front end. Its status record is written once, at its
       job's status base plus its index divided by 4, only after its dispatch or its
       record by the front end, and exactly once when the front end, the window, the
       engines and the record unit are idle.
     - k-induction, depth 8
   * - ``enc_cache``
     - ``pgn_enc_cache_lookup`` and ``pgn_enc_cache_mshr``, 2 ports, 2 MSHRs, 2 sets of
       2 ways, 2-bit codes and epochs, hit and refusal queues of 2
     - A hit returns a way installed in the current table generation (since the last
       epoch start, by a fill whose key carried the epoch then current) with the
       lookup's own key. A waiter joins only a free place, keeps its MSHR busy and its
       waiting bit set until it is answered or dropped, and is answered at most once,
       by its data or an error, with its own tag. A fill whose waiter was dropped, or
       which lost every waiter while reading, takes no merge and matches no lookup
       until it is allocated again, and neither does a stale fill whose epoch is
       current again. Such a fill makes no entry valid, even when it closes in the
       cycle its install ends. A lookup of the current epoch merges only into a fill of
       the current generation. Inputs stand in for the fill, sequencer and response units
       and keep to their rules (beats only for a fill that expects them, one install
       at a time, answers only to waiting ports), and the expired waves and the epoch
       of each start are left free.
     - k-induction, depth 5
   * - ``enc_cache_answer``
     - The same units and sizes, with fills of up to 2 beats
     - The properties of ``enc_cache``, and every waiter that an MSHR takes is answered
       or dropped no later than 11 cycles after the cycle it joined, counted by one
       counter per MSHR and port. A waiter is dropped only in a cycle in which its port marks the
       wave of its tag as expired or ended (interface specification, section
       Watchdog). Together with ``a_held`` and the answered-at-most-once properties,
       every waiter is therefore answered exactly once, by its data or an error, or
       dropped. The inputs keep to a bounded-response environment: the memory ends
       every fill, with data or an error, no later than 5 cycles after its allocation,
       and the sequencer, the hit queue and the error answers act in the cycle their
       work appears (an install starts when a fill is ready and no install
       runs, ends in the next cycle, and every offered delivery, error answer and
       queued hit is taken).
     - k-induction, depth 16

The harnesses take their rules from the documents: the feature memory's order of
accesses to one word from the architecture description (section Feature memory and graph
vector store), the watchdog's phase bounds and expiry cycle from the interface
specification (section Watchdog), the output slot from the interface specification
(section Output slot), and the status record's place and the completion entry's order
after the records' responses from the interface specification (sections Job descriptor
and Ordering). The last ``make formal JOBS=2`` proved all 19 tasks in 228 s on a machine
shared with other jobs (a load of 17 to 21 on 8 cores). The longest tasks were
``mem_write`` (90 s), ``mem_read`` (82 s), ``fbuf`` (70 s), ``cmd_dispatch`` (67 s),
``enc_cache_answer`` (34 s), ``mem_write_done`` (29 s), ``cmd_record`` (11 s),
``fifo_ram`` (10 s), ``barrier`` (10 s) and ``watchdog_count`` (7 s), and the others
took 4 s or less each. With 8 jobs the wall time is about that of the longest task,
and no run of ``make formal`` on an idle
machine was made. On a machine shared with other jobs, PDR did not finish on the feature
memory (2 ports with 4 words in 2 banks, and with 2 words in one bank, also with 16-bit
words) or on the memory engine's read path (3 clients with 4 IDs, and 2 clients with 2
IDs, also with its lemmas) within 2 to 15 minutes, and on the dispatch harness it
reached frame 18 in 2 minutes without closing, so those proofs add lemmas and close by
k-induction. At a window of 2 graphs and jobs of up to 3, a bounded run of the dispatch
harness took 253 s to 18 cycles on the shared machine. The dispatch harness carries two
cover statements, and the cache harness carries more for ``enc_cache_answer``, which
``make formal`` does not run. A cover run of the answer harness to 20 cycles reached an
error answer on every MSHR and port by cycle 8, and on both MSHRs a delivery to the
last port 11 cycles after the cycle it joined. The bounded-response environment
therefore allows both kinds of answer, and the bound of 11 cycles cannot be lowered.
A cover run of the dispatch harness at the proof's size reached a graph taken back and written with every unit idle at cycle 9 and
a dispatched graph written with every unit idle at cycle 18, and one at a window of 2
graphs, before the lemmas were added, reached the status write of a dispatched graph at
cycle 15. A bounded run of the watchdog with its multipliers in reached only 21 cycles
in 10 minutes, so its proof is split into the bound arithmetic and the counting. PDR
left open the write path's completions after 11 minutes, the write-back's slot bound
after 8 minutes, four of the record unit's five properties after 5 minutes, and two to
six of the cache's properties in runs of 5 and 6 minutes, so those proofs add lemmas and
close by k-induction. A bounded run of the record unit's first harness, with 32-bit
indices and bases, reached 11 cycles in two minutes, and its inputs were then narrowed
and widened with zeros.

The read path is proved at 3 clients and 4 IDs, and the feature memory at 2 ports and 4
words in 2 banks at full word width. Their client, ID, word and bank counts and the tag
width set how many copies of the same logic a proof holds, not which logic, so the rules
proved at these sizes are those that the full sizes repeat (an argument from the code,
not a proof at full size). The feature memory's stamp width and wait bound grow with its
port count, so that a request stays younger than half the stamp range is proved at 2
ports only, and not at the 6 ports of an engine. A run at 3 ports passed its base case
of 12 cycles, but its induction step did not close at that depth in 6 to 9 minutes. The
data property requires a marked read, because at 3 ports the harness's port index can
name no port. The dispatch proof holds a window of 4 graphs, so the ranking of a full
window of 16 is not proved.

Each proof fails when a one-line fault is planted in a copy of its cell or unit:

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Task
     - Planted fault
     - Failure
   * - ``fifo_ram``
     - A RAM read issues with the prefetch buffer full
     - ``l_prefetch_room``, cycle 7
   * - ``fifo_ram``
     - The RAM count rises on a write that is read in the same cycle
     - ``l_split``, ``l_ram_pointers``
   * - ``fbuf_queue``
     - The head refills from the input instead of the second place
     - ``a_order_and_data``, cycle 5
   * - ``fbuf``
     - A head no longer waits for an older request to the same word
     - ``l_read`` and ``l_write`` in the base case at cycle 6, ``a_read_data``, cycle 7
   * - ``fbuf``
     - A flushed port's read in flight is still answered
     - ``l_queues`` and ``a_no_invented_answer`` in the base case at cycle 5,
       ``a_no_invented_answer``, cycle 5
   * - ``fbuf``
     - The rotation stays put, so port 0's head always wins a shared half
     - ``l_queues`` in the induction step, ``a_read_data``, cycle 13
   * - ``mem_read``
     - A beat's place leaves out the beats its ID has already returned
     - ``l_marked_held`` in the induction step, ``a_answer_matches``, cycle 8
   * - ``mem_read``
     - A splitter goes idle after a request's first burst
     - ``l_counts`` in the induction step, ``a_beat_answered``, cycle 9
   * - ``mem_read``
     - The ID pool does not take the IDs it issues
     - ``l_id_use`` in the induction step, ``a_id_free``, cycle 5
   * - ``watchdog_bounds``
     - The load bound counts two round trips instead of four
     - ``a_load_bound``, cycle 6
   * - ``watchdog_count``
     - A phase expires when one cycle is left instead of none
     - ``a_fault_in_bound``, cycle 8
   * - ``mem_write``
     - The order queue holds a burst's beat count instead of its last beat's index
     - ``a_last_beat``, cycle 6
   * - ``mem_write``
     - The ID pool does not take the IDs it issues
     - ``a_id_free``, cycle 6
   * - ``mem_write_done``
     - A request completes on a burst's response while it still has bursts to issue
     - ``l_id_use`` in the induction step, ``a_done_matches``, cycle 12
   * - ``mem_write_done``
     - A request's completion is never sent
     - ``l_id_use`` in the induction step, ``a_done_given``, cycle 15
   * - ``writeback``
     - A request's address lies one beat past its place
     - ``l_request`` in the induction step, ``a_request_in_slot``, cycle 7
   * - ``writeback``
     - A graph that is not live is written
     - ``l_request_live`` in the induction step, ``a_request_live``, cycle 7
   * - ``cmd_record``
     - A job's completion no longer waits for its outstanding record writes
     - ``l_completing`` in the induction step, ``a_completion_after_record``, cycle 9
   * - ``cmd_record``
     - The record queue never pops, so its head is written again
     - ``l_job`` in the induction step, ``a_write_once``, cycle 8
   * - ``cmd_dispatch``
     - A formed wave leaves its second graph in the window, which is dispatched again
     - ``l_window`` and ``l_counts`` in the induction step, ``a_dispatch_once``,
       cycle 14
   * - ``cmd_dispatch``
     - The flush of a two-graph wave ends after its first graph, so the second is lost
     - ``l_window`` and ``l_counts`` in the induction step. A bounded run of 17 cycles
       without the lemmas, at a window of 2 graphs and jobs of up to 3, found no
       failure of the task's own properties, and one at the proof's size was stopped
       after 14 cycles.
   * - ``enc_cache``
     - A closed fill still matches lookups
     - ``a_closed_no_match``, cycle 6
   * - ``enc_cache``
     - A stale fill's install makes its way valid
     - ``a_hit_current``, cycle 7
   * - ``enc_cache``
     - A lookup joins a fill that its port already waits on
     - ``a_merge_free``, cycle 5
   * - ``enc_cache``
     - A delivery leaves its waiter waiting
     - ``a_held`` in the induction step, ``a_held``, cycle 8
   * - ``enc_cache``
     - A stale fill whose epoch is current again still matches lookups
     - ``l_fill_copy`` in the induction step, ``a_merge_current``, cycle 5
   * - ``enc_cache_answer``
     - A delivering MSHR is never offered to the sequencer, so its waiters wait for
       good
     - ``a_answered`` in the induction step, ``a_answered``, cycle 16
   * - ``enc_cache_answer``
     - An error answer leaves its waiter waiting, so the waiter is answered again
     - ``a_held`` and ``a_errored_once`` in the base case, cycle 8

The cells of the earlier proofs failed in the same way (a read pointer that stays, a
priority that does not move, a credit returned twice, a skid register that drops its
word).

A task closed by k-induction fails its base case or its induction step on every planted
copy above, which ``make formal`` counts as a failure. Its cycle in the table comes from
a bounded run of the same harness on the copy with the lemmas removed, so that the
failing property is the task's own and not a lemma.
The two deliberate test bugs of ``enc_cache_answer`` were run with their lemmas kept,
because no lemma failed on them. The first passes the task's base case of 16 cycles and
fails its induction step, and a bounded run of 24 cycles on the copy gives its cycle.
The same copy passes ``enc_cache``, whose properties bound answers only from above. The
second fails the task's own base case.

The bound checkers ``pgn_feature_buf_queue_checker``, ``pgn_feature_buf_order_checker``,
``pgn_watchdog_bound_checker`` and ``pgn_mem_read_route_checker`` carry the units'
properties into simulation. The queue is checked against a model in acceptance order.
The order checker follows one write at a time and the next read of its word from a
later cycle, and checks the read's data in every half that no other write covered. The
watchdog's bounds are checked against the formula and its expiry cycle against a count
of each phase, and every read beat is checked against the beats its client asked for
by tag, wave and place. With the planted faults above, each new checker fails its
testbench in the simulator: the order checker in the feature memory testbench
(53 failures), the route checker in the memory engine testbench and the watchdog bound
checker in the sequencer testbench. The memory engine's
address-as-data check has no bound checker. In simulation, the memory engine
testbench's read clients compare each beat's data with the word at its address.

The weight buffer's checker (``pgn_weight_buf_checker``) asserts that a granted tile
read never reaches the banks in the cycle of a bank write, since both use one port of
each macro. With the grant no longer held off by the write stage, it fails the command
processor testbench, which instantiates the weight buffer, in both simulators.

The bound checkers ``pgn_mem_write_proof_checker``, ``pgn_writeback_slot_checker``,
``pgn_cmd_record_proof_checker`` and ``pgn_enc_cache_proof_checker`` carry the later
proofs' properties into simulation at full size, in the testbenches of the memory
engine, the sequencer (and the engine), the command processor and the encoding cache.
The write checker follows every request by client, wave and tag. It gives each burst to
the client whose data it carries and to that client's oldest request with beats left,
checks each error report against the oldest error response not yet reported, and
checks each completion's wave, first error and its beat after the last of the request's
bursts is answered, and that the completion comes within 8 cycles of that answer. The
slot checker checks every write request against its graph's slot as the proof does. The
record checker expects one status write for each record taken, at the job's status base
plus the graph index divided by 4, and checks that a completion entry is written and
pushed only once every record of its job is written and answered. The dispatch checker
(``pgn_cmd_dispatch_checker``, bound to the command processor) carries the dispatch
proof's rule: a graph is dispatched once and is never also recorded by the front end, an
engine's record is for a dispatched graph of its job, no graph's record is taken twice,
and a job's completion entry is pushed only after every graph that the job dispatched
has its record taken. The record unit's own checker (``pgn_cmd_record_checker``) also
checks that no status write names a graph of its job twice or an index past the job's
graph count, that a completion entry is written only once its job has a status write
for every graph, and that an engine offers ``WEIGHT_BUS`` only for a job whose image
failed. With these properties bound, ``small_fault_bus_weight``,
``small_fault_weight_before_dispatch``, ``small_fault_weight_after_dispatch`` and
``small_gcn_job_errors`` passed in the simulator (``make run/sim/small_<case>``, seed
1). No other top-level case and no Verilator run of the top has run with them. The
cache checker runs the cache harness's model of waiters, closed fills and current ways
beside the whole cache, with the real fill, sequencer and response units.
The testbenches of the memory engine, the sequencer, the command processor and the
encoding cache pass with them in both simulators (``make test-unit``).
Seven top-level cases passed in the simulator with the four checkers bound
(``gcn_single``, ``fault_bus_write``, ``fault_wdog_writeback``, ``mshr_held_fill``,
``gcn_job_errors``, ``fault_bus_fill`` and ``wdog_late_fill``). The engine testbench,
which also binds the slot checker, passed in the simulator and was not run in Verilator.
The other top-level cases and the top in Verilator were not run with them. With the
planted faults of ``mem_write_done``, ``writeback``, ``cmd_record`` and the first of
``enc_cache`` in a copy of the tree, each testbench fails in the simulator on its new
checker: the memory engine's on ``a_done_expected``, the sequencer's on
``a_request_in_slot`` (4 times, beside the write-back's own refusals of the overflowing
requests), the command processor's on ``a_write_expected`` and the cache's on
``a_closed_no_match``. The same copies were not run in Verilator. The command
processor's testbench passes with the dispatch checker in both simulators (``make
test-unit T=cmd_proc``), and no top-level case has run with it. With the first planted
fault of ``cmd_dispatch`` in a copy of the tree, the testbench fails in the simulator on
its own record checks and on the dispatch checker's ``a_record_once`` and
``a_dispatch_once``. That copy was not run in Verilator. Five more planted faults, each
in a copy of the tree and run in the simulator only, fail the command processor's
testbench. A front-end sweep that starts one index early fails on ``a_record_once``, and
a completion allowed with one record still to come fails on ``a_completion_count`` (and
on ``a_write_expected`` and ``a_completion_last``). An engine model that reports
``WEIGHT_BUS`` for a queued wave at the failed load's last beat fails on
``a_weight_bus_failed``. A record unit that turns an engine's own fault into
``WEIGHT_BUS`` fails the code check on the faults sent in and after the failure's cycle,
but not on the one sent a cycle before, which passed the record stage before the job's
failed flag reached it. A record unit that keeps the engine's detail of a ``WEIGHT_BUS``
record fails the error-log detail check.

These are not proved. In the write path's proofs, the subordinate model takes a burst's
data only after its address, so data taken ahead of its address is not covered. The
dispatch proof starts at the window's input, with models in place of the graph front end
and the engines, so the front end's descriptor checks and its order of records on a
failure are not proved, nor is an engine's return of each graph it takes, nor are the
error log's entries. Its fetch pushes a job only while the front end is idle, so a job
waiting in the fetch behind a running one is not covered. A job takes a program slot
only when no graph of the slot awaits its record, which the proof assumes in place of
the command processor's slot counts (``pgn_cmd_slots``). The write-back proof leaves
stops and flushes free and checks where writes go, not what they carry. The cache proof covers the lookup and MSHR units.
The data that a delivery returns, the fill's sums and the response ports are not proved.
That every waiter is answered is proved only within the bounded-response environment of
``enc_cache_answer``. A fill whose read never returns is outside it, and there a waiter
leaves only when its wave expires, which the watchdog proofs bound. A sequencer, hit
queue or error port that stalls is outside it too. With one stall cycle allowed at each,
a bounded run found a waiter still waiting 15 cycles after the cycle it joined. A bound
of 24 held in a bounded run of 26 cycles, but the induction step at depth 26 failed on
the lemma ``l_hit_count``, so no bound is proved for that environment. The answer bound
is not in the cache's bound checker. At full size the waiters of a fill held for good
are dropped only when their waves expire, after a watchdog bound that the job sets, so
a fixed bound would fire on legal top-level behaviour (``mshr_held_fill`` and
``wdog_late_fill`` hold such fills), and those cases were not run with it. A hit is
proved to return a way of the current generation, a merge of a lookup of the current
epoch to join a fill of the current generation, and a closed fill to make no entry
valid (see Epoch wrap and two installs of one key). That no key is valid in two ways of
a set is checked in simulation only. A lookup of an older epoch may still merge into
a stale fill of its own epoch, which is what it asked for. The units' older checkers
were not compared with this list property by property.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/table.tsv``, a deliberate one-line
fault, to a copy of the tree and runs the unit testbench that the row names against it
(``dv/mutants/README.rst``). The table holds 30 rows. Rows M01, M25 and M26 left it when
their lines were gone, and a later draw added M31 to M33. The last ``.ci/run`` killed 28
rows, with 2 waived and none surviving.

M04 and M10 are waived as equivalent by reasoning from the code, not by an equivalence
proof. M33 lets an early GEMM's upstream count reach the last chunk before its pass's
route stage starts. It survived the engine sequencer testbench and ``gin_early_start``,
because in every case run the route stage starts sooner than the GEMM's pipeline emits a
row. The compute sequencer checker's property of that hold
(``a_early_emit_waits_route``) kills it, not a functional failure, so the hazard itself
has no test.

Coverage
--------

Every unit testbench and the top's model are built in Verilator with line and user
coverage, and each run writes its own coverage file. ``make coverage`` merges the files
that the last ``make test`` left, from the unit testbenches and every top-level run,
and reports line and branch coverage of the RTL per unit folder and in all, against the
target of 90%. Checkers, the memory macro models and the packages are left out of the
figures, each with its reason in ``dv/scripts/coverage_report.py``. Verilator counts
procedural code only, so a design file that holds nothing but continuous assignments
and instances has no lines to count. The report lists such files apart
(``pgn_mem_engine``, ``pgn_mpu_slots`` and the two macro wrappers), and a file with
procedural code that no run measured makes both figures a MISS. A run that fails stops
at ``$stop`` and writes no coverage file, so the top-level cases listed in
``dv/known_failing.txt`` add nothing to the figures or the cover points.

Only the reduced top's model of ``make test`` carries coverage. Its runs do not reach
everything that the shipped size reached. ``make coverage`` over the unit testbenches
and the 64 reduced-top runs, before ``program_cover`` drew its table ops, gave the
figures below, beside the whole run before it with every case on the shipped model.
The ``.ci/run`` after ``program_cover`` drew them gave the same line and branch figures
(98.5% and 98.4%) and no bin missed. The last ``.ci/run``, with the three layer-image
cases, ``program_uniform``, the MPU's function stage and the end of a failed job's
loading waves, gave 7,419 of 7,538 lines (98.4%) and 8,626 of 8,782 branches (98.2%),
and 199 of the 201 cover-point bins hit with 2 excluded and none missed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Reduced-top runs and unit testbenches
     - Last whole run, every case at the shipped size
   * - Lines of every measured design file
     - 7,252 of 7,360 (98.5%)
     - 7,260 of 7,360 (98.6%)
   * - Branches
     - 8,439 of 8,580 (98.4%)
     - 8,480 of 8,609 (98.5%)
   * - Engine sequencer (``rtl/engine/seq``), lines and branches
     - 1,020 of 1,040, 1,215 of 1,251
     - 1,028 of 1,040, 1,227 of 1,251
   * - Cover-point bins missed
     - 18 of 200
     - 15 of 200

Every other unit folder gave the same figures at both sizes, and ``pgn_top`` counts 8
branches at two engines against 37 at eight. The three bins more are the ``LOG``,
``RECIP`` and ``SQRT`` ops in message sequences, which only the program of
``wdog_compute_mid_chunk`` and ``wdog_flush_contention`` holds, and both run on the
shipped model only. The eight lines of the engine sequencer that only the shipped size
reached are among the 20 that the reduced runs missed there: the compute sequencer's
leave state (``pgn_seq_compute``, ``COMPUTE_LEAVE``) and early finish, a context's
retire (``pgn_seq_context``), the write-back's step to its next graph
(``pgn_writeback``) and the default arms of five state machines. Which eight they are,
and whether the nine shipped-model runs of ``make test`` reach them, was not measured,
because the shipped model could not be built in the time available on a machine shared
with other work. ``program_cover`` now hits the three bins on the reduced model, so the
shipped model is built without coverage, which takes about 9 minutes off ``make test``
by the schedule in `Time of make test`_. Those eight lines and twelve branches, and
whatever else only the shipped-size cases reach, count as missed in ``make coverage``.
Give ``TOP_SHIPPED_VL_COVERAGE='$(VL_COVERAGE)'`` to build the shipped model with
coverage and count them too.

The top's model counts no lines in the ALU slots' library (``dv/top/tb_top.vlt``). In
the first top-level run with coverage the library's counters did not start from zero:
every line of ``pgn_mpu_alu`` was reported about 2 x 10\ :sup:`11` times in 43,238
cycles, where the MPU testbench, which builds the slots flat, counts at most
6.8 x 10\ :sup:`7`. The MPU and routed testbenches count the slots instead. The
configuration line that turns the library's coverage off was tried on a small
hierarchical build, not on a build of the whole top.

The earlier coverage build of the top failed in the C++ compile of the slots' library,
whose symbol table named the testbench package's classes without their definitions.
Verilator 5.052's makefile verilates a hierarchical block twice at once when make runs
it with several jobs, and both runs write the block's files with truncation while the
library may already be compiled, which is the likely cause. Three builds of the block
alone with two concurrent verilations compiled without error, so the failure was not
reproduced. The top's model is now verilated with one job and compiled afterwards
(see `Running the tests`_), and it built and ran with coverage.

The unit testbenches' coverage files of the last ``.ci/run`` merged with those of eight
passing top-level runs (``gcn_window``, ``mpu_ops``, ``fault_wdog_load``,
``gcn_tables``, ``gin_empty_pair``, ``gcn_desc_bus``, ``gcn_graph_errors`` and
``pna_star_layer``, seed 1, the ALU slots' lines left out as the configuration now
does) give the figures below, which ``dv/scripts/coverage_report.py`` printed. A whole ``make test`` with the top's coverage
has not run, so ``make coverage`` has not yet counted every top-level case.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Files
     - Lines
     - Branches
   * - Every measured design file
     - 7,173 of 7,319 (98.0%)
     - 8,343 of 8,534 (97.8%)
   * - Host interface (``rtl/host``)
     - 177 of 219 (80.8%), against 53.9% from the unit testbench alone
     - 206 of 260 (79.2%)
   * - Common cells (``rtl/common``)
     - 121 of 181 (66.9%)
     - 154 of 216 (71.3%)
   * - ``pgn_top``
     - 33 of 33
     - 8 of 8

Cover points
------------

The cover points are covergroups in ``dv/cover``. The port monitor
(``tb_cover_ports``) is placed in ``tb_top`` and samples what the ports show: status
records and completion entries as the block writes them (each alone in its beat under
16 strobes, told apart by their valid words), register writes, and resets with the
traffic in flight when they begin and the register accesses taken at the first
accepting edge after they end. The other modules are bound into the units whose
internal state a point needs, and the bindings are listed only in ``dv/cover/cover.f``
and in the file lists of the unit testbenches that carry them. Every bin is a plain
coverpoint value or a plain cross, because Verilator 5.052 ignores ``binsof``.

``make coverage`` merges the coverage files of the last ``make test`` into one file
(``build/coverage/merged.dat``) and ``dv/scripts/cover_points.py`` prints every bin with
its hits. It fails when a bin is never hit, and when a covergroup declared under
``dv/cover`` or in a unit testbench is in no coverage file, because no run compiled it.
A bin that no test can reach is excluded in the script with its reason:

* ``cg_op`` ``scw`` in a message sequence, which the specification allows only in an
  update sequence and the case generator never writes.
* ``cg_pairing`` a wave formed from the only graph of a full window, because a full
  window holds 16 graphs.

The simulator runs the same covergroups but writes no coverage file. With
``+cover_report`` (for example ``make run/sim/gcn_single
TB_ARGS_gcn_single="+case=gcn_single +cover_report"``) a run prints the share of bins
hit for each point at its end, once for every bound instance.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Covergroup
     - Bins
     - Tests meant to hit them
   * - ``cg_pass``, each pass as the engine sequencer sets it up
     - The four pass kinds (GEMM or bypass, routed or bypass), pooling none, sum and
       mean, a plain, accumulating, graph-vector-input or in-place pass, and a GEMM
       started under the pass before.
     - Every GCN test (kinds), ``gin_vn_sum``, ``gin_vn_mean`` (pooling, graph vector),
       ``program_random`` (accumulating, in-place), ``gin_early_start``
   * - ``cg_op``, the ops within ``msg_len`` and ``upd_len`` of each pass
     - Every opcode, crossed with the message and update sequence.
     - ``mpu_ops``, ``mpu_operands``, ``gat_molecules``, ``pna_molecules``,
       ``program_random``, ``program_cover`` (``NOP``, ``SHL`` and ``MIN`` in a
       message sequence)
   * - ``cg_scaler``, ops of a routed pass that read ``SSC`` or ``DSC``
     - The pass's aggregator crossed with the scalar value read (s0 to s3).
     - ``pna_molecules``, ``pna_empty``, ``gcn_single``, ``gat_molecules``,
       ``program_cover`` (min and standard deviation with every value, max with s2
       and s3)
   * - ``cg_aggregator``, each aggregate that a gather unit returns
     - Sum, min, max, mean and standard deviation.
     - ``mpu_ops``, ``pna_molecules``, the MPU testbench
   * - ``cg_softmax_max``, each aggregate of a max pass
     - A row maximum inside the EXP range, and one at or above ``EXP_OVERFLOW_MIN``,
       which would saturate EXP without the subtraction of the maximum.
     - ``gat_molecules``, ``gat_large_logits``
   * - ``cg_graph_corner``, graph sizes at the start of a load, in-degrees as the
       scalar values are set, row-pointer faults at the end of a load
     - One node, no edges, an isolated node in a graph with edges, one node receiving
       every edge of its graph (two or more), a row pointer that runs backward
       (``ROWPTR_ORDER``), and a last row pointer that is not the edge count
       (``ROWPTR_END``).
     - ``gcn_empty``, ``pna_empty``, ``gcn_star``, ``gat_hub``, ``gcn_graph_errors``,
       ``fault_graph_checks``, the edge processor's testbench
   * - ``cg_cache_lookup``
     - Hit, miss, merge into a fill in flight, and a lookup refused while every MSHR
       is busy.
     - The encoding cache's testbench, every GCN test
   * - ``cg_cache_fill``, each fill as it ends
     - Installed, closed (a waiter's wave was killed before the install ended, so it
       answers its other waiters without becoming valid), stale (the epoch changed while
       it was in flight, so it is installed without becoming valid) and orphaned (every
       waiter expired).
     - The encoding cache's testbench, ``wdog_late_fill``
   * - ``cg_cache_epoch``, each start of an epoch
     - Cold cache, warm cache (tables rewritten while entries are valid), and fills in
       flight.
     - ``gcn_tables``, ``gin_tables``, the encoding cache's testbench
   * - ``cg_cache_orphan``
     - An MSHR orphaned, and its way taken by a later fill while its read is still
       out.
     - ``wdog_lost_fill``, the encoding cache's testbench
   * - ``cg_pairing``, each wave as the window forms it
     - Paired with the largest graph first or the partner first, alone because no
       graph fits beside it, or alone as the only graph left, crossed with a full window
       and the end of a job.
     - ``gcn_window``, ``gin_pairs``, ``gcn_random1``, the command processor's testbench
   * - ``cg_irq_coalescing``, each batch that sets ``COMPLETION``
     - Ended by the count, by the timer, or by both at once (the reset values).
     - ``irq_coal_count``, ``irq_coal_timer``, ``irq_coal_both``, every other test
   * - ``cg_rings``
     - A job taken from ring 0, from ring 1, and a full completion ring.
     - ``gcn_order``, ``mixed_models``, ``top_regs``
   * - ``cg_status_record``, each status record written
     - Success and every graph-level code (0x01 to 0x06, 0x10 to 0x17, 0x20 to 0x26,
       0x30), and the overflow flag clear and set.
     - ``gcn_graph_errors``, ``gcn_desc_bus``, ``gcn_watchdog``, ``gcn_window``, the
       ``fault_*`` tests
   * - ``cg_completion``, each completion entry written
     - Success, ``WEIGHT_BUS`` and every job-level code (0x40 to 0x48), and
       ``graphs_faulted`` zero and not zero.
     - ``gcn_job_errors``, ``fault_job_checks``, ``fault_bus_job``,
       ``fault_bus_weight``, ``gcn_graph_errors``
   * - ``cg_register_write``
     - A write to every writable register.
     - ``top_regs``
   * - ``cg_reset``, each reset after the first
     - Begun with no traffic or with bursts or register accesses in flight, and one
       cycle or several cycles long.
     - ``top_regs``
   * - ``cg_first_access``
     - A register read and a register write accepted at the first accepting edge
       after a reset, edge 3 of the interface specification's section Reset.
     - ``top_regs``

Cover points measured
~~~~~~~~~~~~~~~~~~~~~

The covergroups were counted in Verilator by the six unit testbenches that carry them
(``make test-unit T=NAME``, seed 1), and the bins hit are those that ``make coverage``
printed from their coverage files. The top-level cases ran in the simulator with
``+cover_report``, which gives only the share of bins per bound instance, so the table
gives the largest share that one instance reached in ``gcn_single``, ``top_regs``,
``irq_coal_timer``, ``gcn_star`` and ``gcn_graph_errors`` (seed 1, each passing). The
top's Verilator model now counts the covergroups. Merged with the eight top-level runs
in Verilator of the section Coverage, the unit testbenches' files give all 18
covergroups measured and 53 of their 200 bins missed, because most cases meant for
those bins were not run. The table below shows those earlier runs.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Covergroup
     - Unit testbench in Verilator
     - Top-level cases in the simulator
   * - ``cg_cache_lookup``, ``cg_cache_epoch``, ``cg_cache_orphan``
     - every bin (``enc_cache``)
     - ``cg_cache_lookup`` every bin (``top_regs``)
   * - ``cg_cache_fill``
     - installed, closed and stale, orphaned never (``enc_cache``, whose lost fill
       never returns)
     - not hit yet, ``wdog_late_fill`` should hit it
   * - ``cg_pairing``
     - every bin (``cmd_proc``)
     - 75% of outcomes (``top_regs``)
   * - ``cg_aggregator``, ``cg_softmax_max``
     - every bin (``mpu``)
     - 40% of aggregators (``top_regs``)
   * - ``cg_graph_corner``
     - every bin but one node receiving every edge (``edge_proc``, whose random
       graphs hold no star)
     - 2 of 6 bins in ``gcn_star``, whose stars of 64, 33 and 9 nodes can reach only
       an isolated node and one node receiving every edge, none in ``top_regs`` and
       ``gcn_single``
   * - ``cg_pass``
     - every bin but accumulating, graph-vector input, bypass and routed, and mean
       pooling (``engine_seq``)
     - every pass kind (``gcn_single``, ``top_regs``)
   * - ``cg_op``, ``cg_scaler``
     - NOP in an update sequence only (``engine_seq``, whose passes carry no ops)
     - 3 of 16 opcodes and 2 of 20 aggregator and scaler pairs (``top_regs``)
   * - ``cg_irq_coalescing``, ``cg_rings``
     - none (``host_if`` tests the counters only)
     - every ring bin and one coalescing reason (``top_regs``), two of the three
       coalescing reasons (``irq_coal_timer``)
   * - ``cg_reset``, ``cg_first_access``
     - no unit testbench
     - every bin (``top_regs``)
   * - ``cg_register_write``
     - no unit testbench
     - 18 of 19 registers (``top_regs``). No top-level test writes ``BARRIER_LEAD``.
   * - ``cg_status_record``, ``cg_completion``
     - no unit testbench
     - success with ``graphs_faulted`` zero and not zero (``top_regs``), and 21 of the
       23 record codes, all but ``WEIGHT_BUS`` and ``WATCHDOG``
       (``gcn_graph_errors``)

The bin for a row maximum above the EXP range counts every max aggregate, not only a
GAT logit, so the MPU testbench hits it with its random messages.

The bind of the cache's cover points connected their orphan flags to a name that the
cache does not declare. In the cache testbench in Verilator at seed 1, before the
closed-fill change, both bins of ``cg_cache_orphan`` and the orphaned bin of
``cg_cache_fill`` therefore counted nothing, although the testbench orphans two MSHRs.
The flags now come from the MSHRs, and the same run hits both bins of
``cg_cache_orphan`` and the installed (5,821), closed (7) and stale (666) bins of
``cg_cache_fill``, and not the orphaned one. The runs that the table above and the
whole ``make test`` count were made with the unconnected flags.

The last whole ``make test``, with every top-level case in Verilator at the shipped
size, left 15 of the 200 bins never hit. They are ``MIN``, ``NOP`` and ``SHL`` in a
message sequence, the min and standard deviation aggregators of ``cg_scaler`` alone and
crossed with each of the four scalar values, and max crossed with s2 and s3. The
specification allows each of them in a routed pass, so none is excluded, and
``program_cover`` was written for them. Its run in Verilator at two engines of two MPUs
(``make TOP_ENGINES=2 TOP_MPUS=2 run/vl/program_cover``, seed 1, 15,198 cycles,
passing) hits all 15, as ``dv/scripts/cover_points.py`` printed from its own coverage
file, and so do its runs at seeds 2 to 4. Its run in the simulator at the shipped size
(``make run/sim/program_cover`` with ``+cover_report``, seed 1, 13,999 cycles) passes,
and each of the three engines that ran a wave reports 9 of the 32 op and sequence
pairs and 10 of the 20 aggregator and scaler pairs, which are the pairs that its
program holds.

The last ``.ci/run``, with ``program_cover`` in ``make test``, hit every bin but the two
excluded above. ``MIN``, ``NOP``, ``SHL``, ``SQRT``, ``LOG`` and ``RECIP`` in a message
sequence, the min and standard deviation aggregators with each scalar value, and max
with s2 and s3 come from ``program_cover`` alone, so a change to that case's program can
leave them missed. The shipped model carries no coverage, so the cover points of the
shipped-size cases are not counted.

The runs also count these cases themselves, outside the covergroups.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Test
     - Status
   * - all four pass kinds
     - every GCN test
     - hit in the simulator
   * - every error code that GCN can reach
     - ``gcn_graph_errors``, ``gcn_job_errors``, ``gcn_watchdog``, ``gcn_desc_bus``,
       the ``fault_*`` tests
     - hit in the simulator, every code seen
   * - SLVERR and DECERR on every kind of traffic
     - ``fault_bus_*``
     - hit in the simulator
   * - read data reordered across IDs
     - every test, counted in the run's last lines
     - hit, over 400 reordered bursts in every run
   * - read data interleaved across IDs
     - ``gcn_random1``, ``gcn_random2``
     - hit
   * - ring full, completion ring full
     - ``top_regs``
     - completion ring full hit, ring full not yet forced
   * - sum and mean pooling with an update sequence, graph-vector GEMM, ``GVEC`` in
       message and update sequences, two-region programs at width 128
     - ``gin_vn_sum``, ``gin_vn_mean``
     - hit in the simulator
   * - an orphaned fill's way taken by another fill (``c_orphan_way_taken`` in the
       encoding-cache checker)
     - ``wdog_lost_fill``
     - hit in the simulator, seen once by probing the checker's signal, because the run
       does not report cover points
   * - error-log overflow
     - ``top_regs``
     - hit, 4 records dropped
   * - reset during traffic, reset of one cycle
     - ``top_regs``
     - hit
   * - scalar values written by ``SCW`` in an in-place pass's update and in a routed
       update, read by later passes and layers
     - ``gat_molecules``, ``pna_molecules``, ``pna_empty``
     - hit in the simulator (``pna_empty``)
   * - logits above the EXP range, softmax by its row maximum
     - ``gat_large_logits``
     - hit, logits up to 9.8
   * - every aggregator with every degree scaler, node without incoming edges under PNA
     - ``pna_molecules``, ``pna_empty``
     - hit in the simulator (``pna_empty``)
   * - accumulating GEMM pass alone, with its own update reading the accumulated
       results, and under a routed stage, K-pieces of one product in program order
     - ``program_random``, ``pna_molecules``, ``pna_empty``, ``pna_hub``
     - hit in the simulator (``pna_empty``, ``program_random``)
   * - in-place pass, in-place pass right after a route-only pass, GEMM-only pass right
       after an in-place pass, in-place program with a graph without edges in a pair
     - ``gin_early_start``, ``gin_empty_pair``, ``program_random``, GIN cases
     - hit in the simulator (``gin_early_start``, ``gin_empty_pair``, ``program_random``)
   * - three models in one batch
     - ``mixed_models``
     - hit
   * - every side-queue credit of an MPU taken while a looping item and a new
       message compete for the entry
     - MPU testbench, star passes with 16-lane table ops
     - hit in 50,609 cycles (seed 1, counted by the testbench)
   * - back-to-back messages to one gather entry
     - MPU testbench, one-node passes
     - hit, 8,618 pairs
   * - messages of both chunk parities in one MPU
     - MPU testbench
     - hit in 23,816 cycles

Results
-------

On the integrated design every top-level test, every unit testbench and every Python
check was run once in the simulator at seed 1 (``make run/sim/<test>`` and
``make run/py/<test>``, eight at a time on an otherwise idle machine of 8 cores). All
of them passed except ``fault_wdog_compute_pair``, a listed known failure, and the
command processor testbench, whose own program broke the new rule against a pass
writing its own GEMM input region and was corrected. The whole set took 16 minutes of
wall time. In Verilator every unit testbench passed except ``engine_seq`` (a listed
known failure), and ``gcn_single`` passed on the top after a build of about 17 minutes
with six jobs on a loaded machine.

Both listed failures were fixed later. ``engine_seq`` failed in both simulators on most
seeds, not in Verilator alone, because the two simulators draw different random
stimulus from one seed. Its testbench gave the watchdog fewer compute cycles than its
own unit stand-ins need, its stand-ins went on writing after a flush and missed the
next pass, its barrier model granted a withdrawn request, and it expected a write
fault's detail from the first write instead of the first error returned. The sequencer
checker also rejected the barrier withdrawal one cycle too early. After the fixes
``engine_seq`` passed in the simulator at seeds 1 to 32 and in Verilator at seeds 1 to
24. The encoding-cache checker now holds a lookup that waits on a table read to twice
the longest phase bound that the watchdog can give, and ``fault_wdog_compute_pair``,
``fault_wdog_load``, ``fault_wdog_compute``, ``fault_wdog_writeback``,
``wdog_late_fill``, ``wdog_lost_fill``, ``wdog_write_response`` and ``gcn_watchdog``
then passed in the simulator at seed 1.

The tables below were taken earlier on the separate pieces of work, with
seed 1 in the simulator on a machine shared with synthesis and other builds, so their
times are long by a factor of two to eight.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Test
     - Time
     - Outcome
   * - ``top_regs``
     - 278 s
     - Every check passes, including both first-cycle accesses.
   * - ``gcn_single``
     - 39 s
     - Matches.
   * - ``gcn_window``
     - 82 s
     - Matches, including the overflow flags of paired graphs.
   * - ``gcn_empty``
     - 52 s
     - Matches, with no overflow on isolated nodes.
   * - ``gcn_star``
     - 109 s
     - Matches.
   * - ``gcn_full``
     - 117 s
     - Matches.
   * - ``gcn_widths``
     - 117 s
     - Matches.
   * - ``gcn_order``
     - 82 s
     - Matches alone, together and reversed.
   * - ``gcn_tables``
     - 35 s
     - Matches before and after the tables are rewritten.
   * - ``gcn_cache_groups``
     - 145 s
     - Matches, with a new epoch for every change of groups.
   * - ``gcn_graph_errors``
     - 86 s
     - Every code and detail word is right.
   * - ``gcn_desc_bus``
     - 106 s
     - The failed burst covered graphs 16 to 31, which alone carry ``DESC_BUS``.
   * - ``gcn_job_errors``
     - 686 s
     - Every code is right, and no graph of the layer-image error writes output. The time was taken with the machine loaded about four times over.
   * - ``gcn_edge_saturate``
     - 126 s
     - Both graphs that use the combination, and no other, report overflow.
   * - ``gcn_watchdog``
     - 226 s
     - The held graph and its partner fault in their load, and every other graph matches.
   * - ``gcn_wave_queue``
     - 147 s
     - Matches, no graph times out.
   * - ``gcn_malformed``
     - 332 s
     - Codes, detail words and data match.
   * - ``mpu_ops``
     - 76 s
     - Matches.
   * - ``mpu_operands``
     - 32 s
     - Matches.
   * - ``gcn_random1``, ``gcn_random2``
     - 188 s, 231 s
     - Match.
   * - ``gat_molecules``
     - 345 s
     - Matches, 101,619 cycles. Largest error in a layer 3.4 LSB, at 0.65 of the bound.
   * - ``gat_hub``
     - 1,306 s
     - Matches, 191,706 cycles.
   * - ``gat_large_logits``
     - 145 s
     - Matches, 63,546 cycles, with logits up to 9.8.
   * - ``pna_molecules``
     - 1,088 s, with the machine loaded about ten times over
     - Matches, 52,985 cycles, paired and alone, with the accumulating PNA program. An
       earlier version that ran a 64-node molecule alone as its third job timed out at
       its 2,400 s limit after its first two jobs matched at 57,881 cycles, because jobs
       run one after another.
   * - ``pna_empty``
     - 1,201 s, with the machine loaded about ten times over
     - Matches, 47,815 cycles, with the accumulating PNA program.
   * - ``pna_hub``
     - 1,215 s, with the machine loaded about ten times over
     - Matches, 46,461 cycles, with the accumulating PNA program.
   * - ``pna_star_layer``
     - not yet run
     - Passed with the earlier PNA program of four layers at width 80, and has not run
       with the accumulating program.
   * - ``mixed_models``
     - 585 s
     - Matches, 118,409 cycles. An earlier run was stopped when the machine ran out of
       memory.
   * - ``wdog_write_response``
     - 757 s, with the machine loaded about seven times over
     - The held graph faults in its write-back. The first job completes at 69,646 cycles
       and the second at 95,590 cycles, and both match.
   * - ``wdog_late_fill``
     - 231 s
     - The held graph faults in its load. The first job completes at 45,803 cycles and
       the second, with two copies of the graph, at 61,086 cycles, and both match.
   * - ``wdog_lost_fill``
     - 804 s, with the machine loaded about seven times over
     - The held graph faults in its load, and the second job, with two copies of the
       graph, completes at 62,606 cycles and matches.
   * - ``wdog_compute_mid_chunk``
     - 543 s, 358 s and 418 s at seeds 1, 2 and 3, on a machine loaded 25 to 30 times
       over, and 675 s in Verilator
     - Passes at seeds 1, 2 and 3 in the simulator (``make run/sim/wdog_compute_mid_chunk
       SEED=N``). All four stars expire with ``WATCHDOG``, the released ones with detail
       0x40000101, and stop 270, 619 and 970 cycles after the start of pass 1 and 1,017,
       902 and 705 cycles before its end at seed 1, within two cycles of that at the
       other seeds. The run at seed 2 was made while the reference stars were still
       drawn afresh instead of copied from their stars. ``MAC`` reads 1,543,168 and
       1,559,552 at seeds 1 and 3, inside its range. The jobs complete by 118,145
       cycles, and every other graph matches. In Verilator at seed 1
       (``make run/vl/wdog_compute_mid_chunk``) the case passes, with the released stars
       stopped 269, 621 and 971 cycles after the start of pass 1 and 1,018, 900 and 704
       before its end.
   * - ``wdog_flush_contention``
     - 134 s, 129 s and 159 s at seeds 1, 2 and 3, and 613 s in Verilator
     - Passes at seeds 1, 2 and 3 in the simulator (``make run/sim/wdog_flush_contention
       SEED=N``). All four stars expire with detail 0x40000101 and stop 269, 470, 670
       and 869 cycles after the start of pass 1 and 1,005 cycles or more before its end,
       within two cycles of that at every seed. ``MAC`` reads 1,753,088, 1,693,696 and
       1,654,784, each inside its range. The jobs complete by 117,711 cycles, and the
       24 graphs of the third job match. In Verilator at seed 1
       (``make run/vl/wdog_flush_contention``) the case passes, with the stars stopped
       271, 470, 670 and 870 cycles after the start of pass 1 and 1,005 or more before
       its end.
   * - ``wdog_in_place``
     - 263 s, 185 s and 1,470 s at seeds 1, 2 and 3 in the simulator, on a machine
       loaded about 30 times over, 68 to 134 s at seeds 4 to 7, and 2,308 s in
       Verilator
     - Passes at seeds 1 to 7 in the simulator (``make run/sim/wdog_in_place
       SEED=N``). All four stars expire with detail 0x40000201 (compute, pass 2, layer
       1). The leads that the probe took from the references ranged from 193 to 232
       cycles, and at seeds 1 to 6 the stars of six to nine nodes stopped 36, 50, 40 and
       42 cycles after the start of the in-place pass and 36, 26, 40 and 42 cycles
       before its end. At seed 7 the star of eight nodes stopped 30 cycles after the
       start and 50 before the end. The least margin is therefore 26 cycles. The references' routed pass
       took 96 to 129 cycles, and the expiries did not move with it. The jobs complete
       by 218,238 cycles, and the 24 graphs of the third job match. On a copy of the
       case at seed 1 whose first star's offset is 0 (released 61 cycles late) and
       second star's 150 (89 cycles early), the run fails with 12 errors. The first
       star expires 74 cycles into the routed pass, with detail 0x40000101, and the
       second finishes its program, records code 0 and writes its output, which the
       probe shows as a wave that left compute in pass 3. In Verilator at seed 1
       (``make run/vl/wdog_in_place``, 2,308 s of wall time on a loaded machine) the
       case passes, with every expiry one cycle later in its pass than in the
       simulator (37, 51, 41 and 43 cycles after the start, 35, 25, 39 and 41 before
       the end).
   * - ``wdog_late_fill_same_slot``
     - 136 s, 200 s and 74 s at seeds 1, 2 and 3
     - Passes at seeds 1, 2 and 3 in the simulator
       (``make run/sim/wdog_late_fill_same_slot SEED=N``). The two expired graphs log
       ``WATCHDOG`` with detail 0x80000000, 2,496 cycles or more before their late fills
       are released. Every graph of each loading job had read its arrays 1,255 to 1,450
       cycles before the release, and wrote its record 15,430 cycles or more after it.
       The five jobs complete by 128,204 cycles,
       and all 24 other graphs match. On a copy of the
       case at seed 1 whose first late fill is released 40,000 cycles after the loading
       job's read instead of 1,000, the run fails with 8 errors, one for each graph of
       the loading job, whose records came at 57,232 to 57,969 cycles, before the
       release at 79,426.
   * - ``gcn_float``
     - 61 s
     - Passes.
   * - ``gat_pna_float``
     - 1,123 s, with the machine loaded about ten times over
     - Passes, 144 graphs, with the accumulating PNA program. The largest PNA layer
       error is 9.4 LSB, at 0.072 of its bound.
   * - ``model_check``
     - 731 s, with the machine loaded about ten times over
     - Passes, 70 checks.
   * - ``gin_pairs``
     - 147 s
     - Matches, paired and alone, including the overflow flag of the dense graph.
   * - ``gin_vn_sum``, ``gin_vn_mean``
     - 109 s, 207 s
     - Match, paired and alone, at both output kinds.
   * - ``gin_tables``
     - 313 s
     - Matches, the GCN job before the tables are rewritten and both GIN jobs after.
   * - ``gin_fused_bn``
     - 303 s
     - The fused program is refused with ``PROGRAM_FORMAT``, and the jobs before and
       after it match.
   * - ``gin_early_start``
     - 1,492 s, with the machine loaded about ten times over
     - Matches, 49,292 cycles, all four graphs bit-exact.
   * - ``gin_empty_pair``
     - 1,092 s, with the machine loaded about ten times over
     - Matches, 37,621 cycles, paired and alone.
   * - ``program_random``
     - 550 s, with the machine loaded about eight times over
     - Matches, 65,382 cycles, both jobs bit-exact.
   * - ``gin_float``
     - 1,207 s
     - Passes on three seeds. The largest error of a layer is 1.7 LSB, at 0.12 of its
       bound, of a virtual-node vector 3.5 LSB at 0.39, and of the readout 0.7 LSB at up
       to 0.997, where the reciprocal term dominates. The whole program differs from
       float64 by up to 7.4 LSB, unchecked.
   * - ``gin_batch`` (``make perf-gin``)
     - 3,234 s, on a machine loaded two to three times over, before the barrier lead
     - Passes on the in-place program with the lock-step barrier that lead 1 keeps.
       65.4% utilization, 16.3% barrier idle (over its target of 15%) and a 98.0% hit
       rate in 1,838,379 busy cycles. The program with a
       batch-norm pass of its own gave 62.2%, 11.9% and 98.0% in 1,851,829 busy cycles,
       and before the early GEMM start and the four edge-piece registers 59.0%, 8.0% and
       98.0%.
       At the reset lead of 2, and at lead 1 on the current design, not run to its end:
       both runs (``make perf-gin LEAD=2 PERF_EVERY=50000`` and ``LEAD=1``) had reached
       fewer than 50,000 cycles after 30 minutes on a machine loaded about six times
       over, and were stopped. The batch was later run to its end at the reset lead
       inside ``make test``, while that target still held it (see `Performance run`_).
       The reference model generates this case in about 9 s of CPU on its own
       (``PGN_MODEL_WORKERS=1 python3 -B dv/model/gen_case.py gin_batch --seed 1``) and
       in about 18 s of wall time with its worker processes, on a loaded machine.
   * - ``gin_batch_128`` (``make perf-gin-128``)
     - 1,753 s at lead 1, on a machine loaded about six times over
     - Passes on the in-place program at leads 1 and 2, bit-exact. At lead 1, 68.5%
       utilization, 12.3% barrier idle and a 97.7% hit rate in 241,642 busy cycles
       (``LEAD=1``). At lead 2, 71.1%, 9.0% and 97.7% in 243,797 busy cycles
       (``LEAD=2``, figures taken from the counters in its log by the formulas of
       ``perf_report.py``, because make stopped before the report). A run at the reset
       value without ``LEAD`` (``make perf-gin-128``) was stopped by the kernel for lack
       of memory after 50 minutes on a shared machine. The program with a batch-norm
       pass of its own gave 64.6%, 8.5% and 97.8% before the lead.

``gin_float`` was run before the testbench checked the performance counters at the end
of every case and before the design refused a pass that writes its own GEMM input
region, and the other GIN tests after both.

The fault tests below ran on a machine loaded about eight times over and short of
memory, so their times are long by a large factor. Two runs killed for lack of memory
were repeated.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Test
     - Time
     - Outcome
   * - ``fault_graph_checks``
     - 124 s
     - 19 valid graphs match, 24 faults carry their codes and detail words.
   * - ``fault_job_checks``
     - 213 s
     - Every job-level code is right, and the three valid jobs match.
   * - ``fault_bus_load``
     - 122 s
     - 8 load errors carry their codes, 12 valid graphs match.
   * - ``fault_bus_write``
     - 236 s
     - 6 write errors carry their codes with the rest of the output written.
   * - ``fault_bus_fill``
     - 347 s
     - 12 graphs fault on the failed rows, and all 20 match after the repair.
   * - ``fault_bus_desc``
     - 252 s
     - Exactly the graphs of the failed bursts carry ``DESC_BUS``.
   * - ``fault_bus_weight``
     - 475 s
     - Every graph of the three failed jobs has one record and writes no output, also
       with the error 20,000 cycles late. The clean job afterwards matches.
   * - ``fault_bus_job``
     - 163 s
     - Both ``JOB_BUS`` entries, four status-record and one completion-entry error are
       logged with source 0.
   * - ``fault_malformed``
     - 852 s
     - 334,471 cycles. All 300 graphs of the clean run match. In the malformed run 270
       of 270 valid graphs are bit-identical to their clean run and 30 of 30 malformed
       graphs carry their code.
   * - ``fault_wdog_*``
     - see text
     - The design has no ``WDOG_MEM_TERM`` yet. Against a design with the register and
       the per-phase bound, ``fault_wdog_load`` passed in 717 s (both held graphs and
       their partners expired in their load, every other graph matched),
       ``fault_wdog_compute`` passed in 207 s (the job completed at 90,945 cycles, the
       held graph alone faulted), ``fault_wdog_writeback`` passed in 1,511 s (94,635
       cycles, the held graph alone faulted in each job, the third job matched), and
       ``fault_wdog_compute_pair`` stopped at about 104,700 cycles on the encoding-cache
       checker's assertion that a lookup is answered within 100,000 cycles. That limit
       no longer applies to a lookup that waits on a table read, and the case then
       passed (the job completed at 149,651 cycles, the held graph and its partner
       faulted).

The GAT and PNA runs shared the machine at a load average of about 50 on eight cores,
so their times are long by more than that, and their cases have a limit of 2,400 s.
The three PNA failures have one cause. The routed stage of the pass that projects the
source features writes region 0, the GEMM stage's input, and it writes chunk 0 before
the GEMM's last column group (features 64 to 79) has read it. A one-layer program cut
after that pass returns exactly the GEMM of an input whose chunk 0 holds the routed
result. The routed stage only gets that far ahead when most nodes have no incoming
edges, so PNA on molecules matches. The specification now refuses a pass whose route
stage writes its own GEMM input region (``PROGRAM_FORMAT``), and the PNA program gives
its source projection a pass of its own, so the three cases have passed in every run
since and are no longer listed in ``dv/known_failing.txt``.

Tests that take longer than about three minutes on an idle machine are ``gcn_watchdog``,
whose watchdog bound is about 2.2 million cycles, and probably ``gcn_job_errors``,
``gcn_malformed`` and the five-layer GIN cases, which the Makefile allows an hour each.

Node encoder lookup count after a cancel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The edge processor testbench at seed 2 (``make run/sim/edge_proc SEED=2``) stopped on
the node encoder checker's ``a_no_underflow`` (slot 11, at 4,292,285 ns) in a step that
flushes the loading wave, and then on ``a_free_when_idle`` in every cycle. A cache
response was taken for slot 11 in the cycle in which the load was cancelled. In the next
cycle the cancel freed every waiting slot and cleared its count of outstanding lookups,
while the response was still in the encoder's second stage, and when it ended in the
third stage it counted down from zero. The count wrapped to 15 on a free slot, and
because taking a new node into a slot does not reset the count, the next node placed
there would never have completed, so its load would have stalled. A top-level
watchdog case with eight held edge rows stopped on the same pair of assertions (engine 4,
slot 0, cycle 39,365), which is taken to be the same fault with the watchdog's cancel
but was not run again.

A lookup that ends now counts down only on a slot that is still busy. A slot freed in
the normal way has no lookups left, so the gate drops only responses that end after a
cancel has freed their slot. The testbench passes at seeds 1, 2 and 3 in the simulator
and at seed 1 in Verilator.

Initial state
~~~~~~~~~~~~~

Control state is reset, and no result may depend on initial values. Every top-level
case must pass from X in the simulator (``SIM_START=x``), from start-state seeds 11 and
23 in both simulators (``SIM_START`` and ``VL_START``), and from start-state seed 7 in
Verilator (``gcn_single_start`` in ``make test``). The testbench's random stream
depends only on the case's seed, so within one simulator a case must also end with the
same counter line (cycles, MACs, lookups and beats) from every start state. The two
simulators draw different streams, so their lines differ. You sweep the cases from X
with, for example,


   make -k -j3 SIM_START=x BUILD=build/x $(addprefix run/sim/,gcn_single gcn_window)

and from a seed with ``SIM_START=11`` and a build folder of its own. Every run of a case
writes its case files into the same work folder (``build/top/sim/<case>`` or
``build/top/vl<size>/<case>``) unless you give it ``+workdir``, so two runs of one case
may only overlap with work folders of their own. The Verilator runs from other seeds use
the model of ``make test`` with ``VL_START`` on the command line of ``run/vl/<case>``.

The first runs from X found two faults, both fixed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``irq_coal_mask``, ``SIM_START=x``
     - Failed first: both graphs were bit-exact, but the bound assertion
       ``a_read_addr_in_range`` of the node-operand store
       (``u_routed.g_mpu[*].u_mpu.u_node_operands``) failed in all 64 MPUs in every cycle
       from cycle 15. The store's read enable was tied high, so its address came every
       cycle from the heads of the input and aggregate queues, whose storage is not
       reset. The read is now enabled only when an item may enter, and the case passes
       from X. The function unit's three ``unique case`` statements still warn once at
       time zero, before the first clock, on selects that are data registers loaded only
       with an input.
   * - ``top_regs``, ``SIM_START=x``
     - Failed first on the same assertion, and on ``a_handshake_known`` of the GEMM
       output queue and its prefetch stage (``u_gemm.u_out_queue``) from cycle 5,580. In
       a staged pass the queue's head took the staging buffer's ready even when the
       queue was empty, and that ready compares the head's column group, which was
       unknown before the first entry. The head now takes the ready only with a write
       request. The GEMM testbench runs a staged pass first and compares the group in
       four states, so it fails without the fix. The case passes from X.
   * - unit testbenches of the MPU, function unit, GEMM unit, engine and routed block,
       ``SIM_START=x``
     - pass

The latest sweep ran the cases at the sizes at which ``make test`` is to run them, on
the design of this revision. In Verilator, every case of ``TOP_TESTS`` outside
``SHIPPED_SIZE_CASES`` (``dv/model/gen_case.py``) ran at two engines of two MPUs, and
the cases of ``SHIPPED_SIZE_CASES`` other than the two GIN batches at the shipped size,
each from start-state seeds 11 and 23. In the simulator, the four cases that the earlier
sweep left without a current result ran from X at the shipped size. Each start state
had a build folder and work folders of its own, and every Verilator run of one size used
one model through a link ``vl/tb_top_2x2`` or ``vl/tb_top`` in that build folder:

.. code-block:: sh

   make BUILD=build/s11 VL_START=11 TOP_ENGINES=2 TOP_MPUS=2 \
     'TB_ARGS_gcn_single=+case=gcn_single +workdir=build/s11/top/gcn_single' \
     run/vl/gcn_single
   make SIM_START=x BUILD=build/x TB_TIMEOUT=3600 TB_TIMEOUT_wdog_write_response=3600 \
     run/sim/wdog_write_response

The reduced model was built with the options of ``make test``, line and user coverage
included (``make BUILD=build vl-build/small_gcn_single``, two compile jobs, 35 min of
wall time). The shipped model was built without coverage to run faster
(``make BUILD=build vl-build/gcn_single VL_BUILD_JOBS=3 VL_COVERAGE=``, 53 min). Other
work loaded the machine two to five times over throughout (a load average of 15 to 37 on
8 cores), so a Verilator run took 1.2 to 7.5 times its CPU time, as Verilator reports both. Three runs went at
a time, the reduced cases shortest first.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Start state
     - Outcome
   * - X, simulator, shipped size
     - ``wdog_write_response``, ``fault_wdog_writeback``, ``fault_wdog_compute_pair``
       and ``wave_end_fetch`` pass (340, 1,620, 236 and 163 s of wall time, 2.4, 3.6,
       2.3 and 2.2 GB at their peak). Each printed the function unit's 192 warnings at
       time zero and no other warning or assertion. ``wave_end_fetch`` logs its graph's
       fill error as ``FILL_SLVERR`` (0x24) at cycle 7,890, so its earlier failure
       from X does not recur on this design.
   * - seeds 11 and 23, Verilator, two engines of two MPUs
     - All 66 cases pass from both seeds (132 runs of 17 to 307 s of wall time each). No
       run was made at this size from the default start state (seed 1).
       ``program_cover``, added later, passes from both seeds on the current design,
       with the same lines as its seed-1 run in the last ``.ci/run``, and from X in the
       simulator at the shipped size.
   * - seeds 11 and 23, Verilator, shipped size
     - ``wdog_compute_mid_chunk`` and ``wdog_flush_contention`` pass from both seeds (589
       to 693 CPU seconds and 824 to 1,252 s of wall time each). ``wdog_in_place``,
       ``wdog_late_fill_same_slot``, ``mshr_held_fill`` and ``lead_mid_job`` then passed
       from both seeds too (444 to 1,002 CPU seconds each, on the same model).

These runs, but for ``program_cover``, used models built before the encoding cache
closed a stale fill whose epoch comes round again and before the edge processor killed
an ended fetch's lookup wave in the cycle of ``wave_end`` (design review BR-1 and
BR-3), and were not made again after those changes. No run of this sweep failed, and
every case printed the same testbench lines from seeds 11 and 23 (counter line, completion and error-log cycles, burst counts and the result of
every job). The cycles of ``gcn_single``, ``gat_large_logits``, ``gcn_window`` and
``fault_malformed`` also equal those of the seed-1 runs of the reduced top given above.
The four cases run from X printed the same testbench lines as from the simulator's
default two-state start (seed 1, ``make BUILD=build/sim1 run/sim/<case>``, 93 to 108 s
of wall time each). The table gives the cycles of the reduced cases in the
order in which they ran.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case (two engines of two MPUs)
     - Cycles
     - Seed 11
     - Seed 23
   * - ``irq_coal_mask``
     - 11,713
     - passes
     - passes
   * - ``fault_weight_before_dispatch``
     - 15,075
     - passes
     - passes
   * - ``irq_coal_count``
     - 14,483
     - passes
     - passes
   * - ``gcn_single``
     - 16,334
     - passes
     - passes
   * - ``irq_coal_timer``
     - 15,820
     - passes
     - passes
   * - ``irq_coal_both``
     - 18,790
     - passes
     - passes
   * - ``gcn_desc_bus``
     - 29,061
     - passes
     - passes
   * - ``gcn_edge_saturate``
     - 24,185
     - passes
     - passes
   * - ``mpu_operands``
     - 22,748
     - passes
     - passes
   * - ``gcn_tables``
     - 34,020
     - passes
     - passes
   * - ``fault_weight_after_dispatch``
     - 25,664
     - passes
     - passes
   * - ``pna_star_layer``
     - 29,909
     - passes
     - passes
   * - ``gcn_order``
     - 41,954
     - passes
     - passes
   * - ``mpu_ops``
     - 36,007
     - passes
     - passes
   * - ``gcn_widths``
     - 28,776
     - passes
     - passes
   * - ``fault_bus_load``
     - 40,638
     - passes
     - passes
   * - ``gcn_empty``
     - 35,561
     - passes
     - passes
   * - ``irq_coal_service``
     - 37,328
     - passes
     - passes
   * - ``fault_job_checks``
     - 37,978
     - passes
     - passes
   * - ``gat_large_logits``
     - 78,901
     - passes
     - passes
   * - ``gin_empty_pair``
     - 39,287
     - passes
     - passes
   * - ``fault_bus_job``
     - 44,558
     - passes
     - passes
   * - ``gcn_window``
     - 58,603
     - passes
     - passes
   * - ``gcn_job_errors``
     - 43,987
     - passes
     - passes
   * - ``gcn_wave_queue``
     - 57,478
     - passes
     - passes
   * - ``lead_zero``
     - 51,784
     - passes
     - passes
   * - ``pna_empty``
     - 75,743
     - passes
     - passes
   * - ``fault_graph_checks``
     - 57,264
     - passes
     - passes
   * - ``pna_hub``
     - 53,847
     - passes
     - passes
   * - ``gcn_graph_errors``
     - 60,624
     - passes
     - passes
   * - ``gin_early_start``
     - 46,775
     - passes
     - passes
   * - ``fault_bus_fill``
     - 67,369
     - passes
     - passes
   * - ``pna_molecules``
     - 90,835
     - passes
     - passes
   * - ``gcn_watchdog``
     - 75,987
     - passes
     - passes
   * - ``fault_wdog_load``
     - 81,297
     - passes
     - passes
   * - ``wdog_late_fill``
     - 68,406
     - passes
     - passes
   * - ``wdog_lost_fill``
     - 79,368
     - passes
     - passes
   * - ``gcn_star``
     - 67,461
     - passes
     - passes
   * - ``gat_molecules``
     - 222,738
     - passes
     - passes
   * - ``gin_fused_bn``
     - 106,871
     - passes
     - passes
   * - ``fault_bus_weight``
     - 50,110
     - passes
     - passes
   * - ``program_random``
     - 68,719
     - passes
     - passes
   * - ``top_regs``
     - none printed
     - passes
     - passes
   * - ``gcn_full``
     - 79,023
     - passes
     - passes
   * - ``fault_bus_desc``
     - 86,924
     - passes
     - passes
   * - ``gin_tables``
     - 117,979
     - passes
     - passes
   * - ``fault_bus_write``
     - 88,686
     - passes
     - passes
   * - ``gin_pairs``
     - 107,286
     - passes
     - passes
   * - ``mixed_models``
     - 146,729
     - passes
     - passes
   * - ``wdog_write_response``
     - 112,290
     - passes
     - passes
   * - ``fault_wdog_compute``
     - 95,354
     - passes
     - passes
   * - ``gcn_cache_groups``
     - 105,658
     - passes
     - passes
   * - ``fault_wdog_writeback``
     - 93,158
     - passes
     - passes
   * - ``wave_end_fetch``
     - 29,384
     - passes
     - passes
   * - ``lead_slot_wait``
     - 139,383
     - passes
     - passes
   * - ``gcn_random1``
     - 165,391
     - passes
     - passes
   * - ``lead_faults``
     - 132,962
     - passes
     - passes
   * - ``gin_vn_mean``
     - 185,404
     - passes
     - passes
   * - ``gcn_random2``
     - 190,780
     - passes
     - passes
   * - ``gin_vn_sum``
     - 218,617
     - passes
     - passes
   * - ``fault_wdog_compute_pair``
     - 151,474
     - passes
     - passes
   * - ``gat_hub``
     - 445,726
     - passes
     - passes
   * - ``lead_identical_gat``
     - 578,811
     - passes
     - passes
   * - ``gcn_malformed``
     - 261,076
     - passes
     - passes
   * - ``lead_identical_gin``
     - 335,403
     - passes
     - passes
   * - ``fault_malformed``
     - 356,614
     - passes
     - passes

An earlier sweep, on the design of that time and at the shipped size throughout, ran in
two parts, both on a machine shared with other work. The first ran three runs at a
time, while the load average stood at 40 to 78 on 8
cores and memory was short. The second ran the cases not yet passed from X two at a
time, shortest first by their times in the last whole run, while the load average stood
at 10 to 41, so many cases took several times as long as there (``gcn_full`` 1,267 s
against 134 s). Its wall-clock limit was 1,800 s for its first 15 cases and 3,600 s
after that, in place of the limits of the make files (for example ``make -k -j2
SIM_START=x BUILD=build/x TB_TIMEOUT=3600 run/sim/gcn_full``). A run from X held 1.9 to
4.0 GB of memory at its peak (the peak resident size of the simulator's process,
measured with GNU time). The make runs of ``program_random`` and ``gin_early_start``
were stopped to raise the limit while their simulations went on, so their verdicts were
read from their logs (``RESULT: PASS`` and exit status 0). That sweep was not complete. A
run that the kernel or the simulator stopped for lack of memory, that passed its
wall-clock limit, or that was still running when the sweep ended has no result and is
listed as not run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Start state
     - Outcome
   * - X, simulator
     - 68 cases pass: ``fault_bus_desc``, ``fault_bus_fill``, ``fault_bus_job``,
       ``fault_bus_load``, ``fault_bus_weight``, ``fault_bus_write``,
       ``fault_graph_checks``, ``fault_job_checks``, ``fault_malformed``,
       ``fault_wdog_compute``, ``fault_wdog_load``, ``fault_weight_after_dispatch``,
       ``fault_weight_before_dispatch``, ``gat_hub``, ``gat_large_logits``,
       ``gat_molecules``, ``gcn_cache_groups``, ``gcn_desc_bus``,
       ``gcn_edge_saturate``, ``gcn_empty``, ``gcn_full``, ``gcn_graph_errors``,
       ``gcn_job_errors``, ``gcn_malformed``, ``gcn_order``, ``gcn_random1``,
       ``gcn_random2``, ``gcn_single``, ``gcn_star``, ``gcn_tables``, ``gcn_watchdog``,
       ``gcn_wave_queue``, ``gcn_widths``, ``gcn_window``, ``gin_early_start``,
       ``gin_empty_pair``, ``gin_fused_bn``, ``gin_pairs``, ``gin_tables``,
       ``gin_vn_mean``, ``gin_vn_sum``, ``irq_coal_both``, ``irq_coal_count``,
       ``irq_coal_mask``, ``irq_coal_service``, ``irq_coal_timer``, ``lead_faults``,
       ``lead_identical_gat``, ``lead_identical_gin``, ``lead_mid_job``,
       ``lead_slot_wait``, ``lead_zero``, ``mixed_models``, ``mpu_operands``,
       ``mpu_ops``, ``mshr_held_fill``, ``pna_empty``, ``pna_hub``, ``pna_molecules``,
       ``pna_star_layer``, ``program_random``, ``top_regs``,
       ``wdog_compute_mid_chunk``, ``wdog_flush_contention``, ``wdog_in_place``,
       ``wdog_late_fill``, ``wdog_late_fill_same_slot`` and ``wdog_lost_fill``. The
       first part passed 24 of them and the second part 44. ``wave_end_fetch`` fails
       from X for its known reason, with the same testbench lines as in the last whole
       run (its graph's error-log record, read at cycle 94,024, gives ``WATCHDOG``
       instead of ``FILL_SLVERR``). ``gcn_random1`` and ``mixed_models`` ran alone,
       with 2.2 and 2.3 GB at their peak, and their lines equal those of a run of this
       part from start-state seed 1. ``fault_wdog_compute_pair``,
       ``fault_wdog_writeback`` and ``wdog_write_response`` were not run again, because
       the second part did not reach them before its end. In the first part the first
       two passed the wall-clock limit of 900 s (the first at cycle 100,000 of its
       run), and the simulator ran out of memory in ``wdog_write_response``.
   * - seed 11, simulator
     - ``fault_wdog_compute``, ``gcn_single``, ``gcn_tables`` and ``irq_coal_count``
       pass, ``gcn_single`` in the first part and the others in the second, with the
       same lines as from X. No other case was run, because the runs from X took most
       of the second part's time.
   * - seed 23, simulator
     - ``gcn_single``, ``gcn_tables`` and ``irq_coal_count`` pass, ``gcn_single`` in
       the first part and the others in the second, with the same lines as from X. No
       other case was run, because the runs from X took most of the second part's time.
   * - seed 11, Verilator
     - 8 cases pass: ``fault_weight_before_dispatch``, ``gcn_desc_bus``,
       ``gcn_edge_saturate``, ``gcn_single``, ``irq_coal_both``, ``irq_coal_count``,
       ``irq_coal_mask`` and ``irq_coal_timer``. The other 64 cases were not run, for lack
       of time on the shared machine.
   * - seed 23, Verilator
     - 8 cases pass: ``fault_weight_before_dispatch``, ``gcn_desc_bus``,
       ``gcn_edge_saturate``, ``gcn_single``, ``irq_coal_both``, ``irq_coal_count``,
       ``irq_coal_mask`` and ``irq_coal_timer``. The other 64 cases were not run, for lack
       of time on the shared machine.
   * - seed 7, Verilator
     - ``gcn_single_start`` passes in the last ``.ci/run``.

No run of the earlier sweep failed on a check but ``wave_end_fetch`` from X, which
failed for its known reason on the design before the fill-error change, and no case gave
different counter lines from two start states in one simulator. The counter lines of
``gcn_single`` agree from X and from seeds 11 and 23 in the simulator. In Verilator every
case that ran from seed 11 or 23 printed the same log as from its default start state,
counter line and completion cycles included, and ``gcn_single_start`` (seed 7) the same
counter line as ``gcn_single``. The Verilator runs
used the command of ``run/vl/<case>`` with ``VL_START`` on a model of the same design
built with the options of ``make test``. Every run from X prints the function unit's
192 warnings at time zero (three statements in each of 64 MPUs) and no other warning or
assertion.

Every top-level case is to run in Verilator in ``make test``, from the default start
state, whose seed is the case's own (seed 1). The cases that ``make test`` does not run
in Verilator yet were run as far as time allowed, three at a time, with the command of
``make test``,


   make -k -j3 BUILD=build $(addprefix run/vl/,lead_zero lead_slot_wait lead_faults)

on a model built with ``make BUILD=build vl-build/gcn_single VL_BUILD_JOBS=4`` (1,111 s
of wall time on the loaded machine). The runs from seeds 11 and 23 used the same model
from build folders of their own, each holding a link ``vl/tb_top`` to
``build/vl/tb_top`` so that the run finds the model up to date:


   make BUILD=build/s11 VL_START=11 run/vl/irq_coal_mask

Other work loaded the machine three to five times over while they ran (a load average of
about 20 to 44 on 8 cores), so a run took 1.1 to 2.6 times its CPU time, and a CPU
second simulated 160 to 240 cycles, against 270 to 340 in the last ``.ci/run``. The
table lists every case in order of its cycles, and gives no figures for a case that was
not run. The CPU time is the model's own, as Verilator reports it at the end of the run,
and the wall time is that of ``run/vl/<case>``, case generator included. The other 27
top-level cases are given from the Verilator runs of the last ``.ci/run``
(``make test`` on an otherwise idle machine, with the same RTL and testbench), and were
not run again.

.. list-table::
   :header-rows: 1
   :widths: 32 12 14 14 14 14

   * - Case
     - Result
     - Cycles
     - CPU (s)
     - Wall (s)
     - Run
   * - ``irq_coal_mask``
     - passes
     - 11,524
     - 35
     - 36
     - ``make test``
   * - ``fault_weight_before_dispatch``
     - passes
     - 12,475
     - 44
     - 48
     - ``make test``
   * - ``irq_coal_count``
     - passes
     - 14,675
     - 43
     - 44
     - ``make test``
   * - ``irq_coal_timer``
     - passes
     - 15,823
     - 48
     - 49
     - ``make test``
   * - ``gcn_single``
     - passes
     - 16,136
     - 57
     - 64
     - ``make test``
   * - ``gcn_desc_bus``
     - passes
     - 18,468
     - 104
     - 271
     - ``run/vl``
   * - ``irq_coal_both``
     - passes
     - 18,538
     - 56
     - 56
     - ``make test``
   * - ``gcn_edge_saturate``
     - passes
     - 22,026
     - 67
     - 68
     - ``make test``
   * - ``mpu_operands``
     - passes
     - 22,755
     - 68
     - 68
     - ``make test``
   * - ``gcn_tables``
     - passes
     - 23,119
     - 135
     - 269
     - ``run/vl``
   * - ``fault_weight_after_dispatch``
     - passes
     - 24,457
     - 91
     - 93
     - ``make test``
   * - ``pna_star_layer``
     - passes
     - 25,476
     - 157
     - 319
     - ``run/vl``
   * - ``mpu_ops``
     - passes
     - 27,117
     - 84
     - 85
     - ``make test``
   * - ``fault_bus_load``
     - passes
     - 27,431
     - 89
     - 91
     - ``make test``
   * - ``gcn_widths``
     - passes
     - 28,509
     - 96
     - 97
     - ``make test``
   * - ``gcn_order``
     - passes
     - 32,208
     - 110
     - 112
     - ``make test``
   * - ``gcn_empty``
     - passes
     - 34,814
     - 117
     - 118
     - ``make test``
   * - ``fault_job_checks``
     - passes
     - 36,100
     - 120
     - 122
     - ``make test``
   * - ``irq_coal_service``
     - passes
     - 36,789
     - 117
     - 118
     - ``make test``
   * - ``gat_large_logits``
     - passes
     - 37,038
     - 123
     - 125
     - ``make test``
   * - ``gin_empty_pair``
     - passes
     - 38,037
     - 229
     - 446
     - ``run/vl``
   * - ``gcn_job_errors``
     - passes
     - 39,170
     - 119
     - 120
     - ``make test``
   * - ``fault_bus_job``
     - passes
     - 39,909
     - 144
     - 145
     - ``make test``
   * - ``gcn_wave_queue``
     - passes
     - 40,075
     - 131
     - 133
     - ``make test``
   * - ``lead_zero``
     - passes
     - 42,814
     - 191
     - 462
     - ``run/vl``
   * - ``gcn_window``
     - passes
     - 43,238
     - 142
     - 144
     - ``make test``
   * - ``pna_hub``
     - passes
     - 44,978
     - 271
     - 558
     - ``run/vl``
   * - ``pna_empty``
     - passes
     - 46,302
     - 287
     - 579
     - ``run/vl``
   * - ``fault_graph_checks``
     - passes
     - 46,654
     - 150
     - 153
     - ``make test``
   * - ``gcn_graph_errors``
     - passes
     - 47,118
     - 284
     - 565
     - ``run/vl``
   * - ``gin_early_start``
     - passes
     - 48,761
     - 288
     - 507
     - ``run/vl``
   * - ``gcn_watchdog``
     - passes
     - 51,409
     - 301
     - 562
     - ``run/vl``
   * - ``fault_bus_fill``
     - passes
     - 51,883
     - 181
     - 183
     - ``make test``
   * - ``pna_molecules``
     - passes
     - 53,593
     - 324
     - 592
     - ``run/vl``
   * - ``fault_wdog_load``
     - passes
     - 55,379
     - 328
     - 626
     - ``run/vl``
   * - ``wdog_late_fill``
     - passes
     - 58,001
     - 324
     - 611
     - ``run/vl``
   * - ``wdog_lost_fill``
     - passes
     - 59,277
     - 334
     - 593
     - ``run/vl``
   * - ``gcn_star``
     - passes
     - 60,794
     - 199
     - 200
     - ``make test``
   * - ``gat_molecules``
     - passes
     - 61,430
     - 348
     - 608
     - ``run/vl``
   * - ``fault_bus_weight``
     - passes
     - 61,947
     - 227
     - 230
     - ``make test``
   * - ``program_random``
     - passes
     - 65,206
     - 304
     - 499
     - ``run/vl``
   * - ``gin_fused_bn``
     - passes
     - 65,320
     - 354
     - 616
     - ``run/vl``
   * - ``gcn_full``
     - passes
     - 67,463
     - 280
     - 363
     - ``run/vl``
   * - ``top_regs``
     - passes
     - no counter line
     - 286
     - 335
     - ``run/vl``
   * - ``gin_tables``
     - passes
     - 73,362
     - 316
     - 348
     - ``run/vl``
   * - ``fault_bus_desc``
     - passes
     - 74,178
     - 262
     - 264
     - ``make test``
   * - ``fault_bus_write``
     - passes
     - 77,860
     - 269
     - 270
     - ``make test``
   * - ``gin_pairs``
     - passes
     - 79,813
     - 354
     - 376
     - ``run/vl``
   * - ``mixed_models``
     - not run
     -
     -
     -
     -
   * - ``wdog_write_response``
     - not run
     -
     -
     -
     -
   * - ``fault_wdog_compute``
     - not run
     -
     -
     -
     -
   * - ``gcn_cache_groups``
     - not run
     -
     -
     -
     -
   * - ``fault_wdog_writeback``
     - not run
     -
     -
     -
     -
   * - ``wave_end_fetch``
     - not run
     -
     -
     -
     -
   * - ``lead_slot_wait``
     - passes
     - 103,198
     - 465
     - 1,111
     - ``run/vl``
   * - ``wdog_compute_mid_chunk``
     - not run
     -
     -
     -
     -
   * - ``wdog_flush_contention``
     - not run
     -
     -
     -
     -
   * - ``gcn_random1``
     - not run
     -
     -
     -
     -
   * - ``lead_faults``
     - passes
     - 123,022
     - 547
     - 1,205
     - ``run/vl``
   * - ``wdog_late_fill_same_slot``
     - not run
     -
     -
     -
     -
   * - ``gin_vn_mean``
     - not run
     -
     -
     -
     -
   * - ``gcn_random2``
     - not run
     -
     -
     -
     -
   * - ``gin_vn_sum``
     - not run
     -
     -
     -
     -
   * - ``fault_wdog_compute_pair``
     - not run
     -
     -
     -
     -
   * - ``wdog_in_place``
     - not run
     -
     -
     -
     -
   * - ``mshr_held_fill``
     - passes
     - 153,825
     - 682
     - 1,153
     - ``run/vl``
   * - ``gat_hub``
     - not run
     -
     -
     -
     -
   * - ``lead_identical_gat``
     - passes
     - 179,470
     - 1,027
     - 2,515
     - ``run/vl``
   * - ``lead_mid_job``
     - passes
     - 221,566
     - 1,253
     - 3,011
     - ``run/vl``
   * - ``gcn_malformed``
     - not run
     -
     -
     -
     -
   * - ``lead_identical_gin``
     - passes
     - 249,100
     - 1,466
     - 3,417
     - ``run/vl``
   * - ``fault_malformed``
     - not run
     -
     -
     -
     -

The 27 cases run here simulated 2.06 million cycles in 187 CPU minutes, and the 27 of
``make test`` 0.95 million in 53 CPU minutes. The 18 cases that were not run in
Verilator, for lack of time on the shared machine, ran 2.42 million cycles in the
simulator's last ``.ci/run``.

In the second part of the sweep, every case that passed from X ended with the same
counter line as in the last whole run (``make test``, start-state seed 1, on the same
RTL and testbench) or, for ``gcn_random1`` and ``mixed_models``, as in a run of this
part from seed 1, and printed the same testbench lines with the same cycles
(completions, error-log records and burst counts).


Known issues in detail
----------------------

Function stage cost
~~~~~~~~~~~~~~~~~~~

Before the revision for 1.0, an MPU item whose sequence had a table op held one of the 4
side-queue credits from its entry to its exit, so a message sequence with one table op
on a lane-uniform operand (GAT's exp per edge) ran at 0.070 items a cycle on a star
graph. A first function stage of 16 function units reached 1.000 items a cycle but
added 48,156 cells and 10,603 registers to each MPU and was taken out again.

The MPU now has a function stage with one function unit of its own (see the MPU
testbench's rate case above), which runs at 1.000 items a cycle. It adds 53,610 cells
and 15,597 registers to each MPU (``make synth-unit U=pgn_mpu``), about 3.4 M cells over
the top's 64 MPUs, more than the first stage, because the stage holds nine whole items
of about 1,700 bits beside its function unit so that one item a cycle can pass through
its 9 extra cycles. A stage of eight items whose result merges without a register of
its own would save about 1,700 registers but put a multiplexer in front of the next
slot's operand select, and it was not tried. The GAT program broadcasts its leaky ReLU
slope so that its exponential runs in the stage. PNA's reciprocal clamps its operand
with a constant vector (``MAX`` with ``C2``), which is not lane-uniform, so it stays a
16-lane op in the side queue, once for each node and chunk.

Routed stage cost
~~~~~~~~~~~~~~~~~

The routed stage takes 86.0 cycles per chunk on the 40-node molecule
(``make test-unit T=routed``, see the microarchitecture guide, section Route stage
cost). This meets the review's cost bound of 115 cycles, but not the early estimate of
about 1.5 *N* plus a small overhead, about 80 cycles for this graph.

Slot-fetch fill errors
~~~~~~~~~~~~~~~~~~~~~~

A graph whose slot-fetch lookup fails is faulted two cycles after the failed answer
reaches the edge processor's cache port, and the sequencer records the fault in that
cycle, whether or not other lookups of the fetch are outstanding. The edge processor
then drops the graph's other lookups for the rest of its wave and kills the fetch's
lookup wave before the fetch reports done, so a late answer reaches no later fetch.

The edge processor testbench (``make test-unit T=edge_proc``, seed 1) ends a fetch by
its wave with one lookup held. It ends a fetch with one lookup of graph 0 failed and
another held while graph 1 gets its slots in full, and it checks graph 0's error while a
lookup of graph 1 is held. It passes in both simulators, and the second of these cases
failed on the previous design. ``wave_end_fetch`` logs its graph with ``FILL_SLVERR`` 40
cycles after the memory model releases the failed row in the simulator, and 42 cycles
after it in Verilator (seed 1).

A failed lookup of a node encoding still faults its graph only when the load ends. A
load that also waits on a lookup that never returns therefore expires with
``WATCHDOG``, as the interface specification (section Memory errors) states. No
top-level case fails one graph's slot-fetch lookup while its partner still fetches.

Aimed watchdog cases
~~~~~~~~~~~~~~~~~~~~

``wdog_compute_mid_chunk``, ``wdog_flush_contention`` and ``wdog_in_place`` place their
expiries inside a pass. Each holds an edge row of a star until the watchdog probe has
seen the star count its compute bound less a lead. No port can stall a wave inside a
chunk, and the compute bound keeps a pass that is not stalled far from expiring. The
release follows the star's own count, so it does not depend on the memory's random
stream. Each released star must stop inside its pass, before the length that a
reference copy of the star ran that pass to, and must carry its pass and layer in the
detail word.

The probe follows the compute sequencer's state encodings and the node count of its
pass context, which are internal to the RTL. A change to either leaves the aims
unreleased, and the cases then fail. The probe's count leaves out only the barrier's
cycles, which is exact for a star alone on its engine. At every expiry seen, the wave
left its pass when the probe's count stood 4 cycles past the bound. The stars are told
apart by node count, which the generator keeps unique among the waves of a case, and the
probe can read it only after a wave's first pass. ``wdog_in_place`` therefore runs a
projecting layer before its GIN layer. No port shows whether the GEMM unit or the routed
block held part of a chunk at the flush. In ``wdog_flush_contention`` no port shows
either whether a GEMM, walker or loader read was queued at the flush, and the drop of
such reads is shown only by the feature memory testbench and its checker.

The in-place pass of ``wdog_in_place`` lasts only 72 to 84 cycles for its stars, so each
lead is taken from the star's reference in the same run (the routed pass, half the
in-place pass and a fixed 61 cycles, measured at seed 1 in the simulator). A change of
the cycles between a release and the routed pass moves every expiry by the same amount,
and the case then fails and must be aimed again. The stars stall for about 200,000
cycles, so the case runs about 218,000 cycles, and at seed 3 on a loaded machine the
simulator took 1,470 s of the case's limit of 1,800 s. ``wdog_compute_mid_chunk`` and
``wdog_flush_contention`` passed at seeds 1 to 3 in the simulator and at seed 1 in
Verilator, ``wdog_in_place`` at seeds 1 to 7 in the simulator and at seed 1 in
Verilator, and ``wdog_late_fill_same_slot`` was run in the simulator only, at seeds 1
to 3 (see `Results`_).

``wdog_late_fill_same_slot`` cannot choose the engine or the wave context of a wave,
because the specification does not say which one takes it. The case makes every engine
load a new wave when the late fill returns, and its second half relies on wave contexts
being reused lowest first, which no port shows.

The tests compare the pass and layer of a ``WATCHDOG`` detail word for expiries in load
and write-back, where both fields are zero, and for the released stars of the three
aimed cases. The model does not know which pass a wave in compute had reached, so the
other compute expiries are checked by their phase bit only.

Responses that never return
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cache fill that never returns frees its MSHR once it is orphaned, and its late beats,
if any come, are dropped by their read token (microarchitecture guide, section Encoding
cache). ``lost_fills`` loses nine fills in turn and then needs the cache for a clean job.

A response that never returns to command-processor traffic (descriptors, programs,
tables, layer images, status records and completion entries) stops the job for good, as
the specification states. Only engine traffic is under a watchdog.

A layer-image error can never meet a graph that is already writing back, because every
graph needs every image of its job. The rule that such graphs finish normally is
therefore not exercised at the top level.

Descriptor and layer-image errors in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level model used to expect ``DESC_BUS`` for a graph whose descriptor read
fails, while the specification lets such a graph carry ``WEIGHT_BUS`` when its job's
image fails before the graph is recorded. The model now accepts either code for such a
graph of a job whose image fails, and ``DESC_BUS`` alone otherwise.
``fault_weight_desc_meet`` makes both errors meet in 17 jobs. At seed 1 in the simulator
at two engines of two MPUs the graph of the failed burst got ``DESC_BUS`` in 8 of them
and ``WEIGHT_BUS`` in 9. The
specification does not say when a graph counts as recorded, so the model also accepts a
graph's own fault code whenever it comes.

Gather sum store
~~~~~~~~~~~~~~~~

Each gather keeps its sums in 30 register-file macros (240 per engine), which layout
must place. ``pgn_ram_1r1w`` addresses a tile with the tile's own address width, so a
shape with fewer words than its macro would read beyond the address port. The gather
pads its stores to 32 words to avoid it.

Host interface counters
~~~~~~~~~~~~~~~~~~~~~~~

The performance counters of the host interface were rewritten as two 32-bit halves with
a registered carry (synthesis guide, section Results). They have not been proved equal
to the former design, because two attempts of the equivalence checker ran out of time.
They rest on the host interface testbench (see `Tests`_) and the top-level register and
interrupt cases.

Independence of the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit testbench was written together with its unit, so a misreading of the
specification that the two share is not caught there. Only the top-level model and
tests were written from the specification alone, without the RTL.
