# Perugia-GNN

Perugia-GNN is a graph-neural-network inference accelerator for batches of small
graphs, written in SystemVerilog for one clock near 400 MHz on ASAP7. Eight graph
engines of 512 INT16 MACs each run message-passing programs on graphs of up to 64
nodes and 1,024 directed edges, fed by a shared 1 MiB weight buffer, a shared encoding
cache, an AXI4-Lite control port and one 512-bit AXI4 memory port.

```
            AXI4-Lite                                   AXI4 512-bit
                |                                             |
        +---------------+     +-------------------+    +---------------+
        | host interface|<--->| command processor |<-->| memory engine |<---+
        +---------------+     +-------------------+    +---------------+    |
          irq   rings,          | waves  | barrier         ^      ^         |
                error log       v        v                 |      |         |
        +------------------------------------------+   +--------+ +-------+ |
        | graph engine x 8                         |<->| weight | | enc.  | |
        |  edge processor, GEMM unit (16 trees of  |   | buffer | | cache |-+
        |  32 MACs), scatter, 8 MPUs, 8 gathers,   |<--| 1 MiB  | | 64 x 4|
        |  sequencer, feature memory 1,024 words   |   +--------+ +-------+
        +------------------------------------------+
```

## Features

- Runtime microcode: each pass chooses GEMM or bypass, routed or bypass, message and
  update op sequences, an aggregator (sum, min, max, mean, standard deviation) and its
  Q formats. Programs for GCN, GIN, GIN with a virtual node, GAT and PNA run end to
  end at the top level.
- INT16 data and weights, exact accumulation, round half to even and saturation, and a
  sticky overflow flag per graph.
- Exp, log, square root and reciprocal by table and linear interpolation, within one
  LSB of the correctly rounded result over all 65,536 inputs.
- Two submission rings, a completion ring, a level interrupt with coalescing by entry
  count and timer, a 16-record error log and fifteen 64-bit performance counters.
- Malformed graphs (backward row pointers, out-of-range or unsorted columns, codes
  outside their tables, under-declared edge combinations) fault alone, and the graph
  that shares their engine runs unchanged. Bus errors are charged to their owner, and
  a per-wave watchdog with a programmable memory term flushes a hung wave.

## Documents

| Document | Where | Contents |
| --- | --- | --- |
| Perugia-GNN interface specification | `doc/interface.rst` | Registers, descriptors, programs, arithmetic, errors, ordering and reset, as seen at the ports. |
| Perugia-GNN function specification | `doc/functions.rst` | The exact arithmetic of the table function unit and the degree scalars. |
| Microarchitecture | `doc/architecture.rst` | The units, their pipelines and storage. |
| Verification | `doc/verification.rst` | The test plan and the status of every test. |
| Design review | `doc/design_review.rst` | The review cases and the test or run that covers each. |
| Synthesis | `syn/README.rst` | Constraints, runs and results. |
| Layout | `pnr/README.rst` | Layout, equivalence and gate-level runs, and which blocks are laid out. |
| Register header | `sw/pgn_regs.h` | Register offsets, error codes and memory formats for software. |
| Tools | `tools/README.rst` | The tools that run each step, with their versions. |

## Building and testing

```
make lint elab test coverage formal mutants
```

This is the command that `.ci/run` runs after it has installed the Debian packages
that the build needs. `make lint` runs Verilator `-Wall` and slang on the shipped file
lists, and `make elab` runs the synthesis tool's chip-rule lint on the whole top.
`make test` runs every unit testbench in Verilator and in the simulator, every
top-level case once in Verilator, and the Python checks of the register header and the
reference model. It ends with a `test: N passed, M failed` line. Most top-level cases
run on the reduced top, two engines of two MPUs, under the name `small_<case>`, because
its model runs the cases about ten times as fast and the block's results do not depend
on its size. Cases whose checks hold only at the shipped size (`SHIPPED_SIZE_CASES` in
`dv/model/gen_case.py`: expiries aimed at cycles measured on it, a wave on every
engine) run on the shipped model under their own names. So do `mixed_models` (a GCN, a
GAT and a PNA job), `fault_bus_fill` (failed table fills) and `gcn_single_start`
(`gcn_single` again from another random start state), so that the shipped size still
sees every kind of job and a memory error. The shipped-size cases themselves run GCN
and GIN jobs. Line and user coverage come from the reduced model, and the shipped model
is built without them, which shortens its build and its runs by about a quarter. The
lines that only the shipped-size cases reach therefore count as missed in
`make coverage` (give `TOP_SHIPPED_VL_COVERAGE='$(VL_COVERAGE)'` to count them too).
Make starts the shipped model's build first, with every compile job but the two that
the reduced model's build takes beside it, and runs the unit testbenches while they
build. Each model's cases then start longest first (`TOP_LONGEST` and
`TOP_SMALL_LONGEST` in `dv/top/top.mk`), and `JOBS` defaults to the number of cores
(`nproc`). The simulator's runs of the top-level cases and the GIN batch are not part of
`make test` and CI, to keep CI's time down. You run them with `make test-top-sim` and
`make perf-gin` (see below).
On a machine shared with other work, three runs at a time, the 64 reduced-top runs
(`make run/vl/small_<case>`) took 30 minutes of wall time and 2,699 CPU seconds, and the
unit testbenches and Python checks 41 minutes and 3,610 CPU seconds. The time of a whole
`make test` in this shape is given with the last `.ci/run` in the known issues
(verification document, section "Time of make test").
`make coverage` reports the line and branch coverage of the RTL that the Verilator runs
of the last `make test` reached, unit and top-level, and the hits of every bin of the
test plan's cover points (`dv/cover`), and fails on a bin never hit unless
`dv/known_failing.txt` lists the cover points with a reason. `make formal` runs the formal
proofs of `dv/formal`, `make mutants` runs the deliberate test bugs of `dv/mutants/table.tsv`, and
`make synth` and `make synth-unit U=MODULE` run synthesis (see `syn/README.rst`), and
`make synth-small` synthesizes the reduced top of two engines of two MPUs.
`make pnr` lays out the blocks that `pnr/README.rst` lists, one at a time, and
`make pnr-unit U=MODULE` one of them. `make eq` proves each routed netlist equal to its
RTL, and `make gate-reset` runs the host interface's routed netlist through reset from
unknown values. `make gate-reset-small` and `make gate-run-small` run the reduced top's
synthesized netlist through reset from unknown values and through a GCN case. Layout and
the gate-level runs are outside CI.

`pgn_top` takes its engine count (`ENGINES`, 2 to 8) and its MPUs per engine (`MPUS`,
2, 4 or 8) as parameters, the shipped 8 and 8 by default. `make lint` and `make elab`
cover the shipped size and two engines of two MPUs. Give `TOP_ENGINES=N TOP_MPUS=M` to
run any top-level case at another size, in either simulator (for example
`make run/sim/gcn_single TOP_ENGINES=2 TOP_MPUS=2`). Verilator then builds the top in a
folder of its own (`build/vl/tb_top_2x2`), and the testbench writes its case files apart.
`make test` also runs `size_compare`, which runs `gcn_window` at the shipped size in the
simulator and at two engines of two MPUs in Verilator and compares the bytes that both
runs wrote. The cases of `SHIPPED_SIZE_CASES` refuse to run at another size.

To work on one test, `make test-unit T=NAME` runs it in both simulators, and
`make run/vl/NAME`, `make run/sim/NAME` and `make run/py/NAME` run it in one.
`make test-top-vl` runs every top-level test in Verilator at the shipped size, and
`make test-top-sim` every one in the simulator. The tools and the step that each one runs are listed in
`tools/README.rst`.

`make perf-gin` runs the five-layer GIN batch of 1,024 graphs on which the utilization,
barrier-idle and encoding-cache targets are specified, in the simulator, and prints the
figures that the performance counters give. It takes about 45 minutes in the
simulator (2,736 s in the last whole run), and a Verilator run would need hours, so the
batch has no Verilator run and is not part of `make test`.
`make perf-gin-128` runs the first 128 graphs of the same batch in a
fraction of that time. Both runs also print, for every engine, where its layer cycles
went (MAC issue, weight-tile and feature waits, GEMM setup and drain, routed and
update-only passes without a GEMM, pass switches and the barrier), as counted by a
probe that the testbench binds into each engine.
Both run at the reset value of `BARRIER_LEAD` unless you give `LEAD=N`, which writes
the lead before the job (for example `make perf-gin-128 LEAD=1`). `PERF_EVERY=N` prints
the running barrier idle and utilization every N cycles, and `BUILD=DIR` keeps a run
and its case files in a build folder of its own, so that runs at several leads can go
side by side.

## Status

Every unit is built and connected in `pgn_top`, and the whole top passes `make lint`
and `make elab` at its shipped size and at two engines of two MPUs. The engine count
and the MPUs per engine are parameters of the top, which every unit that depends on
them takes by name, and `CONFIG` reports them. GCN, GIN, GIN with a virtual node (sum
and mean pooling), GAT (five layers of four heads with a three-pass softmax) and PNA (two layers at width 64 with
four aggregators, three degree scalers and a dense update transformation in thirteen
accumulating K-pieces) run end to end through the host rings, the
memory engine, the encoding cache, the weight buffer and all eight engines, and every
case is bit-identical to the reference model in `dv/model/`. Each model's layers lie
within their float64 bounds. The engine carries the rework that followed the first
synthesis: a registered reset tree, queued feature-memory ports, a scatter staging
buffer with its own destination-piece port, and an MPU pipeline without a shared stall.
Interrupt coalescing, the performance counters and the fault paths (descriptor and
graph checks, bus errors on every kind of traffic, the watchdog flush, wave-tagged
encoding-cache deliveries and orphaned MSHRs) are built and tested at the top.
A GEMM pass can accumulate into its output region, which PNA uses for its dense update,
and a GEMM pass with an update sequence can write its results in place through the
staging buffer, which GIN, GIN with a virtual node and GAT use. A watchdog flush drops
the flushed units' queued feature-memory requests, and a job whose layer image fails
records every one of its graphs. The layer barrier lets an engine run up to
`BARRIER_LEAD` positions (wave round and layer) ahead of the slowest engine of its job,
2 after reset. A wave that ends tells the edge processor, which ends its slot fetch,
and an encoding-cache MSHR closes to new lookups once one of its waiters' waves
expires. The stream and arbitration cells, the feature memory
queue and ports, the watchdog, the layer barrier's lead, the memory engine's read path
and its write bursts and completions, the write-back's slot bound, the command
processor's status records from the dispatch and the encoding cache's generations and
MSHR waiters are proved formally at small sizes (`make formal`). Eleven
blocks are laid out at 2.5 ns.

Measured results:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Table functions, worst error over all 65,536 inputs | 1 LSB for each of exp, log, sqrt and reciprocal | 1 LSB | `make test-unit T=func` |
| Memory engine read and write rate at 200 cycles of latency | 1.000 beat per cycle each | one beat per cycle | `make test-unit T=mem_engine` |
| GEMM MAC utilization of one 64-node pass, width 128 | 98.7% | (unit figure) | `make test-unit T=gemm` |
| GEMM MAC utilization of one 64-node accumulating pass, width 128 | 79.4% | (unit figure) | `make test-unit T=gemm` |
| Encoding-cache hit rate on the specified workload, unit testbench | 97.7% (seed 1 in the simulator, 96.9% in Verilator) | 95% | `make test-unit T=enc_cache` |
| Routed stage on a 40-node molecular graph | 86.0 cycles per chunk | at most 115 (the review's cost bound for this graph) | `make test-unit T=routed` |
| Malformed run, 300 graphs with 30 malformed (15 kinds, twice each), seed 1 | 270 of 270 valid graphs bit-identical to the clean run, 30 of 30 malformed graphs with the right code | every valid graph identical, every malformed graph with its code | `make run/sim/fault_malformed` |
| Reduced top, two engines of two MPUs, in Verilator, seed 1 | 65 of 65 cases that `make test` runs there bit-identical to the model (last `.ci/run`), among them `fault_malformed` with 270 of 270 valid graphs bit-identical to its clean run and 30 of 30 malformed graphs with the right code | every case bit-identical to the model | `make run/vl/small_<case>` for each, the runs that `make test` makes |
| One clean job (`gcn_window`, 24 graphs) at the shipped size in the simulator and at two engines of two MPUs in Verilator | 61,328 written bytes (outputs, status records, completion entry) identical | identical | `make run/py/size_compare` |
| Verilator speed of the reduced top on a GCN case | 2,050 cycles per CPU second on `gcn_window` (201 for the shipped top) | (no target) | `make run/vl/size_small_gcn_window` |
| GEMM MAC utilization, five-layer GIN, 1,024 graphs, in-place program, at the reset barrier lead of 2 | 69.3% | at least 65% | `make perf-gin` (this run in the last `make test`, which then held the batch) |
| Barrier idle time, same batch, at the reset lead | 11.4% | under 15% | `make perf-gin` (this run in the last `make test`, which then held the batch) |
| Encoding-cache hit rate at the top, same batch, at the reset lead | 98.0% | at least 95% | `make perf-gin` (this run in the last `make test`, which then held the batch) |
| The same three figures at lead 1, the lock-step barrier | 65.4% utilization, 16.3% barrier idle, 98.0% hit rate (62.2%, 11.9% and 98.0% with a batch-norm pass of its own) | the targets above | `make perf-gin`, run before the lead was built, on the lock-step barrier that lead 1 keeps |
| GEMM MAC utilization, first 128 graphs of the same batch, in-place program, at lead 1 and at the reset lead of 2 | 68.5% at lead 1, 71.1% at lead 2 | (no target on this subset) | `make perf-gin-128 LEAD=1`, `make perf-gin-128 LEAD=2` |
| Barrier idle time, first 128 graphs, same program and leads | 12.3% at lead 1, 9.0% at lead 2 | (no target on this subset) | the same |
| Encoding-cache hit rate at the top, first 128 graphs, same program and leads | 97.7% at both | (no target on this subset) | the same |
| Line and branch coverage, the unit testbenches and the 65 reduced-top runs of the last `make test` in Verilator (the shipped model carries no coverage) | 98.5% of lines and 98.4% of branches of the measured files, every design file with procedural code measured | 90% of the RTL | `make coverage` after `make test` |
| Cover points of the test plan, same runs | 198 of 200 bins hit, 2 excluded with their reasons, 0 missed | every bin hit | `make coverage` after `make test` |
| Time of `.ci/run` on 8 cores, clean clone, empty HOME | 2,765 s (46 minutes), `make test` 36 minutes | about 30 minutes (aim) | `.ci/run` |
| Formal proofs at small sizes | 19 of 19 tasks proved without a bound (the stream cells, the feature memory queue, the feature memory's ports with read data in acceptance order, answers in order and within 19 cycles, the watchdog, the layer barrier's lead and progress rules at 2 engines, 2-layer jobs and every lead from 0 to 15, the memory engine's read path with routing, beat places, no loss or duplication and ID reuse, its write bursts, ID limit and completions matched to their writes exactly once, the write-back's slot bound, one status record per taken record with the completion after its response, one status record per dispatched graph from the dispatch with models of the graph front end and the engines, and the encoding cache's current-generation hits, waiters answered at most once, closed fills matching no lookup, and every waiter answered exactly once or dropped by its wave's expiry or end no later than 11 cycles after it joined, with fills of up to 2 beats, a memory that ends each fill within 5 cycles and a sequencer that never stalls) | every property proved | `make formal` |
| Routed block at 2.5 ns, MPUs and gathers built once | 2.02 M cells, 385 k registers, -380 ps (-34 ps layout estimate) | 1.5 M cells, 400 k registers, met | `make synth-unit U=pgn_routed SYN_UNIT_KEEP="pgn_mpu pgn_gather"` |
| Feature memory at 2.5 ns | +93 ps (+72 ps layout estimate) | met | `make synth-unit U=pgn_feature_buf` |
| Scatter at 2.5 ns | +80 ps (+65 ps layout estimate) | met | `make synth-unit U=pgn_scatter` |
| GEMM unit at 2.5 ns | +188 ps (+105 ps layout estimate) | met | `make synth-unit U=pgn_gemm` |
| Edge processor at 2.5 ns | -62 ps (+7 ps layout estimate), on the node encoder's partial-sum add | met | `make synth-unit U=pgn_edge_proc SYN_THREADS=1` |
| Engine sequencer at 2.5 ns | +333 ps (+57 ps layout estimate) | met | `make synth-unit U=pgn_engine_seq` |
| Memory engine at 2.5 ns | +239 ps (+269 ps layout estimate) | met | `make synth-unit U=pgn_mem_engine` |
| One engine at 2.5 ns, MPUs, gathers and trees built once | 2.85 M cells, -833 ps (-143 ps layout estimate) | met, within 2.3 M cells | `make synth-unit U=pgn_engine SYN_UNIT_KEEP="pgn_mpu pgn_gather pgn_gemm_tree"` |
| Encoding cache at 2.5 ns | +192 ps (+151 ps layout estimate) | met | `make synth-unit U=pgn_enc_cache` |
| Command processor at 2.5 ns | +81 ps (+45 ps layout estimate) | met | `make synth-unit U=pgn_cmd_proc` |
| Weight buffer at 2.5 ns | +141 ps (+69 ps layout estimate), 128 macros | met | `make synth-unit U=pgn_weight_buf` |
| Host interface at 2.5 ns | +147 ps (+328 ps layout estimate) | met | `make synth-unit U=pgn_host_if` |
| Whole top at 2.5 ns, engines, MPUs, gathers and trees built once | 21.77 M cells, 4.20 M registers, 3,178 macros, -1,459 ps (-18 ps layout estimate) | met | `make synth` |
| Reduced top (two engines of two MPUs) at 2.5 ns, flat, with path reports | 2.80 M cells, 564 k registers, 424 macros, -256 ps in the routed block (+19 ps layout estimate), every path of the top's own logic met (worst +19.7 ps in the encoding cache, +59.6 ps across an engine border) | met | `make synth-small` |
| One MPU at the shipped size, 2.5 ns | 203,583 cells, 37,715 registers, -93 ps (+1 ps layout estimate) | met | `make synth-unit U=pgn_mpu` |
| Host interface layout at 2.5 ns, slow and fast corners | setup +898 and +1,277 ps, hold +35 and +28 ps, every net routed, 0 router DRC violations | no negative slack, every net routed, no violation | `make pnr-unit U=pgn_host_if` |
| Engine sequencer layout, same checks | setup +383 and +1,227 ps, hold +21 and +15 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_engine_seq` |
| Memory engine layout, same checks | setup +331 and +1,241 ps, hold +47 and +19 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_mem_engine` |
| Feature memory layout, same checks | setup +580 and +1,179 ps, hold +33 and +14 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_feature_buf` |
| Scatter layout, same checks | setup +420 and +1,091 ps, hold +63 and +25 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_scatter` |
| Command processor layout, same checks | setup +463 and +1,106 ps, hold +49 and +11 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_cmd_proc` |
| Encoding cache layout, same checks | setup +498 and +1,052 ps, hold +40 and +6.5 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_enc_cache` |
| Edge processor layout, same checks | setup +347 and +1,189 ps, hold +24 and +15 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_edge_proc` |
| GEMM reduction tree layout, same checks | setup +535 and +1,325 ps, hold +33 and +22 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_gemm_tree` |
| Gather unit layout, same checks | setup +365 and +1,333 ps, hold +49 and +10 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_gather` |
| MPU layout, same checks | setup +110 and +933 ps, hold +4 and +8 ps, every net routed, 0 violations | the same | `make pnr-unit U=pgn_mpu` |
| Routed netlists of the laid-out blocks against their RTL | proved equal for the host interface, engine sequencer, memory engine, feature memory, edge processor, reduction tree and gather unit; no answer for the scatter, the encoding cache, the command processor and the MPU (1,929 compare points undecided after 1,800 s) | proved equal | `make eq-unit U=MODULE` |
| Host interface routed netlist, reset from unknown values | every control and register output known after reset | every control output known | `make gate-reset` |
| Reduced top's synthesized netlist, reset from unknown values | every AXI4 and AXI4-Lite valid, ready and response output and `irq` known in each of 64 cycles after reset | every control output known | `make gate-reset-small` |
| Reduced top's synthesized netlist, `gcn_single` against the model | both jobs bit-identical to the model in 15,398 cycles, the same counters as at RTL, 9 min 50 s and 6.8 GB | bit-identical to the model | `make gate-run-small` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason.

- The last `.ci/run`, on a clean clone with an empty HOME on 8 cores, at the design as it
  stands here but for documents, passed in 2,765 s (46 minutes): lint and elaboration 4
  minutes, `make test` 36 minutes, `make coverage` 1, `make formal` 3 and `make mutants` 5.
  The machine also ran two layout jobs at the lowest priority, which for the first 18
  minutes of `make test`, while the two models of the top were built, took a share of
  the cores equal to the run's, so the builds took 20 minutes (about 12 on the idle
  machine before). `make test` gave 120 passed, 0 failed and 0 known failing: every unit
  testbench in both simulators, 65 top-level cases on the reduced top and 9 on the
  shipped model in Verilator, and the Python checks. `make coverage` gave 98.5% of lines
  and 98.4% of branches and every one of the 200 cover-point bins hit or excluded (0
  missed, 2 excluded). `make formal` proved its 19 tasks and `make mutants` killed 28 of
  the 30 rows with 2 waived and none surviving.
- The in-place pass, the accumulating GEMM pass and its old-value reads and the hold of
  an early GEMM's upstream count until its pass's route stage starts were built after
  the review of the revision for closure and have not been reviewed themselves. The
  early GEMM start, the written-chunk counts and the four edge-piece registers were
  worked through in that review, which found no failing case in them. The edge
  processor's end of an ended wave's slot fetch and drop of a failed graph's lookups
  (`pgn_edge_proc`, `pgn_edge_slot_fetch`), the sequencer's `wave_end` (its pulse in
  `pgn_engine_seq`, the slot buffers and fetch issue of `pgn_seq_compute` and the fault
  reports of `pgn_seq_context`) and the feature memory's drop of a flushed unit's
  requests (`pgn_feature_buf`, its queue and the flush stages of `pgn_engine`) have
  since been read against the interface specification (design review BR-3 to BR-7).
  That reading found two faults and no case of wrong data. The late kill of an ended
  fetch's lookup wave is fixed (BR-3). A loading wave of a failed job is not ended
  (BR-7, see the next item). The aborted fetch of a queued wave
  leaves its slot buffer ready until that wave reaches compute, so the computing wave
  fetches one layer at a time meanwhile. The encoding cache and the edge processor
  have not been synthesized since the changes of BR-1 and BR-3, so their timing
  figures above are from the design before them.
- A wave of a job whose layer image fails gets its status records from the command
  processor, but its engine learns of the failure only when the wave asks the barrier
  for a layer. A wave still loading whose load waits on a node lookup that is never
  answered therefore keeps the engine's load path until its load watchdog expires, at
  least 829,440 cycles at the reset memory term, and its lookup wave stays live in the
  cache. The fill keeps taking lookups of other engines meanwhile (of a next job with
  the same tables), whose waves then wait on it and expire, although the interface
  specification (section Watchdog) has the engine stop waiting on an ended wave's
  lookups and the fill close (design review BR-7). No engine port carries the job's
  failure to a loading wave, so no unit testbench can show it, and no top-level case
  meets a layer-image error with a table read that never returns. It is not fixed.
- One engine, synthesized with its MPUs, gathers and reduction trees built once, has
  2.85 M cells against its budget of 2.3 M and misses 2.5 ns by 833 ps in the
  ideal-clock timing (143 ps in the layout estimate), in the two runs allowed after the
  rework. Its worst paths lie in the routed block. Two more crossed into the engine's
  other units and were changed after the last engine run: the scatter's edge-piece
  request drove the address pins of the edge processor's 16 slot-store macros from one
  adder cell (-398 ps) and now leaves the scatter from a register, and synthesis shared
  the write-back's request-end adder with its per-graph beat counts (-65 ps). The edge
  processor alone misses 2.5 ns by 62 ps in the ideal-clock timing of its last run, on
  the node encoder's partial-sum add, and meets it by 7 ps in the layout estimate. The
  run before met it (+16 ps, +78 ps in the layout estimate), and one before that missed
  by 193 ps (see `syn/README.rst`).
- The whole top misses 2.5 ns in both of its runs since the rework: 21.77 M cells and
  -1,459 ps in the ideal-clock timing, -18 ps in the layout estimate (`make synth`).
  The estimate misses on paths into the borders of the kept engines. Two runs of the
  current design with path reports (`make synth SYN_TOP_PATHS=1` and
  `SYN_TOP_PATHS=2`) were stopped by the kernel for lack of memory on a shared machine,
  the first after its netlist (21.78 M cells, -17 ps in the layout estimate, on a path
  from the edge processor's loader to the engine's memory read port) and the second
  during synthesis. The paths behind the top's ideal-clock figure have still not been
  read. The top's own paths were read on the reduced top instead (`make synth-small`),
  where every one of them meets 2.5 ns with the ideal clock and the layout estimate meets
  it by 19 ps. Its failing ends, down to -256 ps, all lie in the routed block: the gather
  finish's inverse degree into its products (-256 ps, mostly unbuffered fan-out), the
  MPU function unit's `value_negate` into its sum (-110 ps), the gather's `sum_bypass`
  into the sum store (-98 ps) and `sum_last` (-62 ps), its `local_shift` into the
  finish (-42 ps) and the scatter's `source_mask` (-40 ps). Only the first was read in
  full, and none was changed. At two engines each broadcast drives a quarter of the
  engines that it drives at the shipped size, so these slacks do not bound the whole
  top's (see `syn/README.rst`, section Top paths).
- Layout (`make pnr`) covers eleven blocks at full size. The host interface, the engine
  sequencer, the memory engine, the feature memory, the scatter, the encoding cache, the
  command processor, the edge processor and the engine's repeated blocks (one GEMM
  reduction tree, one gather unit and one MPU) are laid out at 2.5 ns with every net
  routed, no router DRC violation and positive setup and hold slack at both corners. The
  routed netlists of the first four, the edge processor, the tree and the gather are
  proved equal to their RTL (`make eq-unit`). The scatter's proof found no relation
  between its registers from any power-up, and none in 47 minutes with the reset
  held. The command processor's proof ran out of its budgets of 30 minutes
  from any power-up and 50 minutes with the reset held. The encoding cache's found no
  relation between its registers from any power-up in 18 minutes, and ran out of 25
  minutes with the reset held. They are not proved.
  The cache and the edge processor route clean only on a copy of the platform in which
  the M4 obstruction of the register file `fakeregfile_128x64` covers the whole macro.
  On the installed platform they ended with 1,416 and 4,090 router violations at that
  macro's pin edges (`pnr/README.rst`, sections Settings and Results). The other blocks'
  layouts were run on the installed platform and not again on the copy. The weight
  buffer's first layout was stopped in detailed routing with 106 router violations
  (46 at best) when its time ran out, so it, the GEMM unit, the
  routed block, the engine and the whole top are only synthesized. `make pnr` and
  `make eq` have not been run whole, and `make eq` stops at the scatter. `pnr/README.rst`
  lists each block.
- The MPU's routed netlist is not proved equal to its RTL, so `make eq` fails at
  `pgn_mpu`. Two runs of the equivalence checker (`make eq-unit U=pgn_mpu`) ran out of
  time without finding a difference. The better left 1,929 compare points undecided
  after 1,800 s, and the second, with two threads and 1,980 s, left 1,975.
- The MPU meets hold by 4 ps only after 87,005 hold buffers, about a quarter of its
  placed cells. The port delays are given against the ideal clock, while the MPU's own
  clock tree is 225 to 495 ps deep, so the ports that feed registers needed up to
  443 ps of added delay. Its finish report also lists one maximum-slew violation
  on a hold buffer (372 ps against 320 ps), which `pnr/check.py` does not read.
- The reduced top (two engines of two MPUs) is synthesized (2.80 M cells) but not laid
  out, which is far past one layout run. `pnr/README.rst` gives the plan. Its
  synthesized netlist, with ideal clocks and no buffers, leaves reset from unknown values
  with every control output known (`make gate-reset-small`), and runs `gcn_single`
  bit-identical to the model (`make gate-run-small`, about 28 cycles a second and
  6.8 GB). Only that one case has run at gate level, with the cells' timing checks off,
  and the checkers, cover points and probes that are bound into the RTL are left out.
- At the shipped size an MPU item carries two more bits than before (its local node
  number at the width that two MPUs need), which are always zero there. Synthesis does
  not remove them (`make synth-unit U=pgn_mpu`). They remain as 26 flops in each MPU,
  two in each of its 13 item registers, or 1,664 over the top's 64 MPUs. The MPU has
  203,583 cells, -93 ps in the ideal-clock timing and +1 ps in the layout estimate.
  The other cell and timing figures above are from the design before the change.
- `MPUS` takes 2, 4 or 8, not every count from 2 to 8, because the scatter picks a
  node's MPU from the low bits of the node's number. The top stops elaboration with a
  message for any other count.
- The cases listed in `SHIPPED_SIZE_CASES` (`dv/model/gen_case.py`) refuse to run at a
  smaller size. The list was drawn from what each case checks, and the other cases
  have not all been run at a smaller size, so a case that is not listed can still rely
  on the shipped size. The testbench reads `CONFIG` at the end of a run, not after
  reset, so that the host's timing at the shipped size is unchanged.
- The routed block misses its budget of 1.5 M cells by about a third (2.02 M) and
  misses 2.5 ns by 34 ps in the layout estimate (380 ps in the ideal-clock timing). Its
  registers are within budget. Each MPU took about 206,000 cells in that run, mostly
  four ALU slots and a side queue that hold whole items, whose fields can all be read on
  a later trip. The failing paths and their reasons are listed in the
  synthesis guide, section Results. Its flat synthesis ran out of memory, so its MPUs
  and gathers are built once.
- A wave that ends with every graph reported while the slot fetch of its next layer
  waits on a table read that never returns no longer holds the engine's slot fetch. The
  sequencer tells the edge processor on `wave_end`, which ends the fetch and drops its
  lookups by wave tag. A graph whose slot-fetch lookup fails is faulted two cycles
  after the failed answer arrives at the edge processor's cache port, and the sequencer
  records the fault in that cycle, whether or not other lookups of the fetch are
  outstanding. The edge processor then drops the graph's other lookups for the rest of
  its wave and, before the fetch reports done, kills the fetch's lookup wave in the
  cache, so a late answer reaches no later fetch. The edge processor testbench
  (`make test-unit T=edge_proc`, seed 1) ends a fetch by its wave with one lookup held,
  ends a fetch with one lookup of graph 0 failed and another held while graph 1 gets
  its slots in full, and shows graph 0's error while a lookup of graph 1 is held. It
  passes in both simulators, and the second of these cases failed on the previous
  design. `wave_end_fetch` passes in the simulator (`make run/sim/wave_end_fetch`, seed
  1): its graph is logged with `FILL_SLVERR` at cycle 7,890, 40 cycles after the memory
  model releases the failed row and while the held row is still outstanding, and the
  other 39 graphs are bit-exact. It passes in Verilator too (`make run/vl/wave_end_fetch`,
  logged at cycle 7,748, 42 cycles after the release). A failed lookup of a node
  encoding still faults its graph only when the load ends, so a load that also waits on
  a lookup that never returns expires with `WATCHDOG`, as the interface specification
  (section Memory errors) states. No top-level case fails one graph's slot-fetch lookup
  while its partner still fetches.
- The barrier lead's top-level cases (`lead_zero`, `lead_slot_wait`,
  `lead_identical_gin`, `lead_identical_gat`, `lead_mid_job`, `lead_faults`) and
  `mshr_held_fill` passed in the simulator in the last `.ci/run`, and each passed in
  Verilator at seed 1 from the default start state (`make run/vl/<case>`). `make test`
  runs `lead_mid_job` and `mshr_held_fill` on the shipped model and the others on the
  reduced top, and `make test-top-sim` runs all of them in the simulator. From
  start-state seeds 11 and 23 in Verilator, the five `lead_*` cases outside
  `SHIPPED_SIZE_CASES` passed at two engines of two MPUs, and `lead_mid_job` and
  `mshr_held_fill` at the shipped size. The reset lead
  of 2 is the smallest that meets the barrier-idle and utilization targets on the GIN
  batch, because lead 1 left 16.3% barrier idle in a run made before the lead was built
  (on the lock-step barrier that lead 1 keeps). Leads 3 and above were not measured on
  the whole batch.
- An encoding-cache MSHR now stops taking lookups as soon as one of its waiters' waves
  expires or ends, so a fill that never returns no longer takes merges from later waves.
  The cache testbench (`make test-unit T=enc_cache`) and the top-level case
  `mshr_held_fill` show it, and the cache testbench failed on the previous design. A
  closed fill that still has waiters and the new fill of the same key can both install,
  in two ways of one set, which wastes a way until one of them is evicted. Both hold the
  same sum, because both read the same rows under one epoch and a stale fill never
  installs. The cache testbench places the closed fill in the set's highest way, which
  every later hit reads, and each of 8 hits gets the table's sum (design review BR-2).
- The synthesis figure of the engine sequencer in the table above was taken before the
  sequencer gained `wave_end` and was split into `pgn_seq_load`, `pgn_seq_context` and
  `pgn_seq_drain`, and `make synth-unit` has not been run on it again. Its layout and
  proof were taken again on the split sequencer. The edge
  processor was synthesized again after its slot fetch learned to drop the lookups of a
  graph whose fill failed (see the item on the engine). The node encoder (`pgn_edge_node_enc`) has
  598 lines of logic and is not split.
- The routed stage takes 86.0 cycles per chunk on the 40-node molecule. This meets the
  review's cost bound (115) but not the architecture's estimate of about 1.5N plus a
  small overhead (about 80).
- An MPU item whose sequence has a table op holds one of 4 side-queue credits from
  entry to exit, so a message sequence with one table op on a lane-uniform operand
  (GAT's exp per edge) runs at 0.070 items a cycle on a star graph, not one item a
  cycle. This was measured with a routed-testbench case on a star with four ALU ops and
  a 16-lane exponential per message. A function stage of 16 function units that every
  item of such a pass goes through reached 1.000 items a cycle in the same case, but it
  added 48,156 cells and 10,603 registers to each MPU (250,563 cells against 202,407,
  `make synth-unit U=pgn_mpu`), about 3.1 M cells over the top's 64 MPUs or 14% of the
  whole top, missed 2.5 ns by 16 ps in the layout estimate, and raised the simulator's
  memory for a top-level run from about 2.4 to 3.3 GB. The stage is not in the design
  for that cost, and the rate case went with it.
- Each gather keeps its sums in 30 register-file macros (240 per engine), which
  layout must place. `pgn_ram_1r1w` addresses a tile with the tile's own address
  width, so a shape with fewer words than its macro would read beyond the address
  port; the gather pads its stores to 32 words to avoid it.
- `.ci/run` misses its aim of about 30 minutes: 2,765 s (46 minutes) in the run of the
  item above, against 5,777 s before, when every top-level case ran on the shipped
  model with coverage. `make test` (36 minutes) is set by the shipped model's build
  and its longest case, `lead_mid_job` (968 s in that run), which starts once the model
  is built. The reduced top's 65 cases took 2,602 CPU seconds in an earlier
  measurement against 26,828 at the shipped size. A shorter `make test` needs the
  shipped-size cases shortened (their watchdog expiries and the barrier comparisons
  of `lead_mid_job` are set by the case generator) or moved to the reduced top, which
  their checks of timing do not allow today. Most of a shipped-size run goes to the
  eight engines' logic (verification document, "Verilator speed"). Turning line
  coverage off for the engine's files made the engine testbench 22% faster, and the
  shipped model now carries no coverage at all.
- `wdog_compute_mid_chunk`, `wdog_flush_contention` and `wdog_in_place` place their
  expiries inside a pass by holding an edge row of each star until a probe that the
  testbench binds into every engine has seen the star count its compute bound less a
  lead. No port can stall a wave inside a chunk, and the compute bound keeps a pass that
  is not stalled far from expiring. The release follows the star's own count, so it
  does not depend on the memory's random stream, and each released star must stop
  inside its pass, before the length that a reference copy of the star ran that pass
  to, as well as carry its pass and layer in the detail word. The probe follows the
  compute sequencer's state encodings and the node count of its pass context, which
  are internal to the RTL, so a change to either leaves the aims unreleased and the
  cases fail. Its count leaves out only the barrier's cycles, which is exact for a
  star alone on its engine, and at every expiry seen the wave left its pass when the
  probe's count stood 4 cycles past the bound. The stars are told apart by node count,
  which the generator keeps unique among the waves of a case, and the probe can read
  it only after a wave's first pass, so `wdog_in_place` runs a projecting layer before
  its GIN layer. No port shows whether the GEMM unit or the routed block held part of a
  chunk at the flush.
- The in-place pass of `wdog_in_place` lasts only 72 to 84 cycles for its stars, so
  each lead is taken from the star's reference in the same run (the routed pass, half
  the in-place pass and a fixed 61 cycles, measured at seed 1 in the simulator). A
  change of the cycles between a release and the routed pass moves every expiry by
  the same amount, and the case then fails and must be aimed again. At seeds 1 to 7
  in the simulator and at seed 1 in Verilator, every star stopped 25 cycles or more
  inside its pass (verification document, section Results). It passed in Verilator
  (`make run/vl/wdog_in_place`, seed 1) and is no longer listed in
  `dv/known_failing.txt`. `wdog_compute_mid_chunk` and `wdog_flush_contention` passed
  at seeds 1 to 3 in the simulator and at seed 1 in Verilator, and
  `wdog_late_fill_same_slot` was run in the simulator only, at seeds 1 to 3. The
  stars of `wdog_in_place` now stall for about 200,000 cycles, so the case runs about
  218,000 cycles, and at seed 3 on a loaded machine the simulator took 1,470 s of the
  case's limit of 1,800 s.
- `wdog_flush_contention` expires a star on four engines inside its projecting and
  routing pass, and each engine's next waves must be bit-exact, but no port shows
  whether a GEMM, walker or loader read was queued at the flush. The drop of such
  reads is shown only by the feature memory testbench and its checker.
- `wdog_late_fill_same_slot` cannot choose the engine or the wave context of a wave,
  because the specification does not say which one takes it. The case makes every
  engine load a new wave when the late fill returns, and its second half relies on wave
  contexts being reused lowest first, which no port shows. Each late fill is released
  1,000 cycles after the loading job's first read of its own held row, and the case
  fails unless the expired graph has its record by then and every graph of the loading
  job has read its arrays and has no record yet.
- The tests compare the pass and layer of a `WATCHDOG` detail word for expiries in
  load and write-back, where both fields are zero, and for the released stars of
  `wdog_compute_mid_chunk`, `wdog_flush_contention` and `wdog_in_place`. The model
  does not know which pass a wave in compute had reached, so the other compute
  expiries are checked by their phase bit only.
- A cache fill that stayed open while 16 epochs started took merges of lookups of the
  new table generation whose 4-bit epoch had come round to its own, and gave them the
  old table's sum. The cache testbench's epoch-wrap case failed on that design in both
  simulators, and the MSHR now closes such a stale fill to lookups (design review
  BR-1). At the top this cannot happen. A fill stays open to lookups only while none
  of its waiters has been killed, its waiters' waves keep their job's program slot busy
  until their engine has reported every one of their graphs, the engine kills a wave's
  lookups within a few cycles of that report, and a job enters a program slot only when
  its last job has left every engine, so at most one epoch starts while a fill is open.
  The fix is shown by the cache testbench and `make formal/enc_cache` only.
- A cache fill that never returns keeps its MSHR for good once it is orphaned, so the
  cache runs on with one MSHR fewer for each such fill (its way is freed). A fill that
  is closed to lookups because one waiter's wave expired keeps its MSHR the same way. The
  specification allows freeing the MSHR too, since it fixes only the AXI ID, but the
  read's memory tag names the MSHR, so a late beat would reach the MSHR's next fill.
- A response that never returns to command-processor traffic (descriptors, programs,
  tables, layer images, status records, completion entries) stops the job for good, as
  the specification states. Only engine traffic is under a watchdog.
- A layer-image error can never meet a graph that is already writing back, because
  every graph needs every image of its job, so the rule that such graphs finish
  normally is not exercised at the top level.
- The float64 checks bound each layer, starting from the model's own fixed-point input.
  A bound carried through all layers exceeds the values, so whole programs are not
  held to one (GAT's largest layer error is about 28 LSB of Q7.8).
- The testbench fails a stalled run after 300,000 cycles without a status record or
  completion entry. On a heavily loaded machine the wall-clock limit of a run can come
  first.
- The mutant table holds 30 rows again: rows M01, M25 and M26 left it when their lines
  were gone, and a new draw added M31 to M33. M33, which lets an early GEMM's upstream
  count reach the last chunk before its pass's route stage starts, survived the engine
  sequencer testbench and `gin_early_start`, because in every case run the route stage
  starts sooner than the GEMM's pipeline emits a row. It is killed by a checker
  property of that documented hold (`a_early_emit_waits_route`), not by a functional
  failure, so the hazard itself has no test. Two rows (M04 and M10) are waived as
  equivalent by reasoning, not by an equivalence proof.
- Every top-level case has passed from X in the simulator at the shipped size, 68 of them
  on an earlier design and `wdog_write_response`, `fault_wdog_writeback`,
  `fault_wdog_compute_pair`, `wave_end_fetch` and `program_cover` on a later one. In
  Verilator every case passed from start-state seeds 11 and 23 with the same lines from
  both, the cases outside `SHIPPED_SIZE_CASES` at two engines of two MPUs and the six
  others (the GIN batches aside) at the shipped size. All but `program_cover` ran on
  models built before the cache's epoch fix and the edge processor's early kill
  (design review BR-1 and BR-3) and were not run again after them. Earlier runs from X
  found two faults, both fixed.
  The function unit's three `unique case` statements still warn once at time zero,
  before the first clock, on selects that are data registers loaded only with an input
  (its checker asserts the select known whenever an input is taken). See "Initial
  state" in the verification document for every run.
- Line and branch coverage comes from the unit testbenches and the reduced top's runs of
  `make test`. The shipped model is built without coverage, so the lines that only the
  shipped-size cases reach count as missed: the last `.ci/run` gave 98.5% of lines and
  98.4% of branches, against 98.6% and 98.5% when every case ran on the shipped model
  with coverage, and the engine sequencer lost 8 lines and 12 branches (verification
  document, section Coverage). Every design file with procedural code is measured. Four files hold
  only continuous assignments and instances, which Verilator does not count
  (`pgn_mem_engine`, `pgn_mpu_slots` and the two macro wrappers), and the report lists
  them apart. The ALU slots are counted by the MPU and routed testbenches only, because
  the counters of the top's slot library did not start from zero. The common cells
  (66.9% of lines) are covered least. Failing runs write no
  coverage file, so the known failing top-level cases add nothing. Checkers, packages,
  interfaces and the macro models are left out, each with its reason.
- The test plan's cover points (`dv/cover`, listed in the verification document's
  section Cover points) are reported by `make coverage`, bin by bin, and it fails on a
  bin never hit. The last `.ci/run` hit every bin but the two excluded with their
  reasons. `MIN`, `NOP`, `SHL`, `SQRT`, `LOG` and `RECIP` in a message sequence, the
  min and standard deviation aggregators with each scalar value, and max with s2 and s3
  come from `program_cover` alone, so a change to that case's program can leave them
  missed. The cover points of the shipped-size cases are not counted, because the
  shipped model carries no coverage.
- The formal proofs (`make formal`) miss their goal. The stream cells (the FIFO in all
  three forms, the skid buffer, the arbiter, the credit counter), the feature memory
  queue and the watchdog are proved without a bound, the watchdog's bound arithmetic
  only for inputs up to 1 and a memory term up to 15 with a resized package. The
  feature memory's ports (read data in acceptance order, answers in order and within
  19 cycles) and the memory engine's read path (routing, beat places, no loss or
  duplication, ID reuse) are proved without a bound by k-induction with lemmas, the
  read path at 3 clients and 4 IDs with clients that ask only with a tag none of their
  requests in flight holds, and the feature memory at 2 ports, so that its requests
  stay younger than half the stamp range is not proved at an engine's 6 ports. The memory engine's write path is proved without a bound (bursts, ID
  limit, each completion matched to its request after all of its bursts' responses,
  exactly once), with a subordinate model that takes a burst's data only after its
  address. The command processor's status records are proved from the dispatch, one
  per dispatched graph, with models in place of the graph front end and the engines,
  a fetch that pushes a job only while the front end is idle, a program slot taken
  only when none of its graphs awaits a record, and a window of 4 graphs, so the
  ranking of a full window of 16 is not proved. The encoding
  cache's proof holds the lookup and MSHR units with the fill, sequencer and response
  units replaced by inputs, so the data a delivery returns is not proved. Every waiter
  is proved answered exactly once or dropped only with a memory that ends each fill
  within 5 cycles and a sequencer, hit queue and error ports that never stall. A waiter
  of a fill that never returns leaves only when its wave expires, and the answer bound is not in the cache's bound checker (see the verification document,
  section Formal proofs).
- PNA runs two layers at width 64, not four at width 80 as before: a general update
  transformation over the node's features and its twelve scaled aggregates takes
  thirteen accumulating K-pieces a layer, and four such layers do not fit the
  specification's limit of 31 passes.
- An accumulating pass costs one extra cycle per row and column group for its old-value
  read, 79.4% MAC utilization on one 64-node pass at width 128 against 98.7% for a plain
  pass (`make test-unit T=gemm`).
- The top-level model expects `DESC_BUS` for a graph whose descriptor read fails, while
  the specification lets such a graph carry `WEIGHT_BUS` when its job's image fails
  before it is recorded. No case makes both errors meet.
- The rewritten performance counters of the host interface (two 32-bit halves with a
  registered carry) have not been proved equal to the former design. Two attempts of
  the equivalence checker ran out of time, so they rest on the host interface's unit
  testbench and the top-level register and interrupt cases.
- Each unit testbench was written by the unit's own designer. Only the top-level
  model and tests were written from the specification alone.
