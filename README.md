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
  Q formats. A GEMM pass can accumulate into its output region or write its results in
  place through the staging buffer. Programs for GCN, GIN, GIN with a virtual node, GAT
  and PNA run end to end at the top level, bit-identical to the reference model.
- INT16 data and weights, exact accumulation, round half to even and saturation, and a
  sticky overflow flag per graph.
- Exp, log, square root and reciprocal by table and linear interpolation, within one
  LSB of the correctly rounded result over all 65,536 inputs.
- Two submission rings, a completion ring, a level interrupt with coalescing by entry
  count and timer, a 16-record error log and fifteen 64-bit performance counters.
- A layer barrier that lets an engine run up to `BARRIER_LEAD` positions (wave round
  and layer) ahead of the slowest engine of its job, 2 after reset.
- Malformed graphs (backward row pointers, out-of-range or unsorted columns, codes
  outside their tables, under-declared edge combinations) fault alone, and the graph
  that shares their engine runs unchanged. Bus errors are charged to their owner, and
  a per-wave watchdog with a programmable memory term flushes a hung wave.
- The engine count (`ENGINES`, 2 to 8) and the MPUs per engine (`MPUS`, 2, 4 or 8) are
  parameters of `pgn_top`, the shipped 8 and 8 by default, and `CONFIG` reports them.

## Building and testing

CI runs `.ci/run`, which installs the Debian packages that the build needs and then runs

```
make lint elab test coverage formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Lints the shipped file lists with Verilator and slang, at the shipped size and at two engines of two MPUs. |
| `make elab` | Runs the chip-rule lint of synthesis on the whole top at both sizes. |
| `make test` | Runs every unit testbench in Verilator and in the simulator, every top-level case once in Verilator (most of them on the reduced top of two engines of two MPUs) and the Python checks, and ends with `test: N passed, M failed`. |
| `make coverage` | Reports line and branch coverage and the test plan's cover points from the Verilator runs of the last `make test`, and fails on a bin never hit. |
| `make formal` | Runs the formal proofs of `dv/formal`. |
| `make mutants` | Runs the deliberate one-line test bugs of `dv/mutants/table.tsv` against their unit testbenches. |

To work on one test, `make test-unit T=NAME` runs it in both simulators, and
`make run/vl/NAME`, `make run/sim/NAME` and `make run/py/NAME` run it in one. Give
`TOP_ENGINES=N TOP_MPUS=M` to run a top-level case at another size.
`make test-top-vl` runs every top-level case in Verilator at the shipped size, and
`make test-top-sim` every one in the simulator. `make perf-gin` runs the five-layer GIN
batch of the performance targets in the simulator, and `make perf-gin-128` its first
128 graphs. The verification guide, section Running the tests, gives the details.

`make synth` synthesizes the whole top, `make synth-unit U=MODULE` one unit and
`make synth-small` the reduced top (see the synthesis guide). `make pnr` lays out every
unit of the design from one configuration and one set of constraints: each block whole
at its shipped size, the GEMM unit at four of its 16 trees, and the top, the engine and
the routed block unit by unit, since they hold only instances and wiring. The layout
guide's section Blocks lists the units. `make pnr-unit U=MODULE` lays out one of them, and `make eq`
and `make eq-unit U=MODULE` prove the routed netlists equal to their RTL.
`make gate-reset` runs the host interface's routed netlist through reset from unknown
values, and `make gate-reset-small` and `make gate-run-small` run the reduced top's
synthesized netlist through reset and through `gcn_single`. Synthesis, layout and the
gate-level runs are outside CI.

The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Documents

| Document | Where | Contents |
| --- | --- | --- |
| Perugia-GNN interface specification | `doc/interface.rst` | Registers, descriptors, programs, arithmetic, errors, ordering and reset, as seen at the ports. |
| Perugia-GNN function specification | `doc/functions.rst` | The exact arithmetic of the table function unit and the degree scalars. |
| Microarchitecture | `doc/architecture.rst` | The units, their pipelines and storage. |
| Verification | `doc/verification.rst` | The test plan, the status of every test and the known issues in detail. |
| Design review | `doc/design_review.rst` | The review cases and the test or run that covers each. |
| Synthesis | `syn/README.rst` | Constraints, runs and results. |
| Layout | `pnr/README.rst` | Layout, equivalence and gate-level runs, and which blocks are laid out. |
| Register header | `sw/pgn_regs.h` | Register offsets, error codes and memory formats for software. |
| Tools | `tools/README.rst` | The tools that run each step, with their versions. |

## Measured results

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Table functions, worst error over all 65,536 inputs | 1 LSB for each of exp, log, sqrt and reciprocal | 1 LSB | `make test-unit T=func` |
| Memory engine read and write rate at 200 cycles of latency | 1.000 beat per cycle each, and 1.000 for an engine's reads from a base 0x3c0 past a 4 KiB page | one beat per cycle | `make test-unit T=mem_engine` |
| Weight buffer's image loads at 200 cycles of latency, 256 and 512 tiles, base 0x3c0 past a 4 KiB page and aligned | 0.9998 to 1.0000 and 1.0000 beats per cycle | one beat per cycle | `make test-unit T=wbuf` |
| The same at the top, a 512-tile image from the image's first beat to its last (`weight_rate_unaligned`, `weight_rate_aligned`) | 0.999 and 1.000 beats per cycle at two engines of two MPUs and at the shipped size | at least 0.990 (the case's limit, for the ramp at either end) | `make run/vl/small_weight_rate_unaligned`, `make run/sim/weight_rate_unaligned` |
| One-cycle resets at power-up with no register access (`reset_power_silent`), after two jobs (`reset_after_jobs`) and in mid-traffic (`reset_mid_traffic`), every checker on from the first reset | memory port and `irq` silent for 2,000 cycles, every register at its reset value, an access at edge 3 answered, the next job bit-exact with its own MAC counts, at two engines of two MPUs from start states 1 to 7 in both simulators and at the shipped size from starts 1 to 7 (power-up) and 1 (the others) | as the interface specification's section Reset gives | `make test-reset`, `make test-reset-sim` |
| Bus-error details (`fault_fill_detail`, `fault_write_detail`), nine cache fills that never return followed by a clean job (`lost_fills`) | every detail word the failed beat's or burst's address, the write errors' code of the burst whose response returned first, the clean job's 12 graphs bit-exact | as the interface specification gives | `make run/vl/small_<case>`, `make run/sim/<case>` |
| GEMM MAC utilization of one 64-node pass at width 128, plain and accumulating | 98.7% and 79.4% | (unit figure) | `make test-unit T=gemm` |
| Encoding-cache hit rate on the specified workload, unit testbench | 97.7% (seed 1 in the simulator, 96.9% in Verilator) | 95% | `make test-unit T=enc_cache` |
| Routed stage on a 40-node molecular graph | 86.0 cycles per chunk | at most 115 (the review's cost bound for this graph) | `make test-unit T=routed` |
| MPU rate on a continuous stream into one MPU, four ALU ops and one table op on a lane-uniform operand per message | 1.000 items a cycle (321 messages in 321 cycles with the op at position 4, 1 and 0, both simulators, seed 1) | one item a cycle | `make test-unit T=mpu` |
| GAT's routed passes on the 40-node molecule, as the GAT program writes them (exponential on a lane-uniform operand) | 169.1 cycles per chunk for the mean pass and 118.8 for the weighted pass (291.0 and 209.4 with a 16-lane exponential), beside 86.0 for a pass without table ops | (reported beside the pass without table ops) | `make test-unit T=routed` |
| A failed job's loading wave held on a table read that never returns, and a next job with the same tables (`fault_weight_loading`, two engines of two MPUs, seed 1) | every graph of the failed job with one record, the next job's 16 graphs bit-exact, last completion at cycle 43,656 in Verilator and 42,774 in the simulator against a load watchdog bound of at least 890,880 | every graph one record, the run ends long before the bound | `make run/vl/small_fault_weight_loading`, `make run/sim/fault_weight_loading TOP_ENGINES=2 TOP_MPUS=2` |
| Malformed run, 300 graphs with 30 malformed (15 kinds, twice each), seed 1 | 270 of 270 valid graphs bit-identical to the clean run, 30 of 30 malformed graphs with the right code | every valid graph identical, every malformed graph with its code | `make run/sim/fault_malformed` |
| Reduced top, two engines of two MPUs, in Verilator, seed 1 | 83 of 83 runs that `make test` makes there bit-identical to the model (last `.ci/run`), `fault_malformed` among them with the same counts as above | every case bit-identical to the model | `make run/vl/small_<case>` for each, the runs that `make test` makes |
| One clean job (`gcn_window`, 24 graphs) at the shipped size in the simulator and at two engines of two MPUs in Verilator | 61,328 written bytes (outputs, status records, completion entry) identical | identical | `make run/py/size_compare` |
| Verilator speed of the reduced top on a GCN case | 2,050 cycles per CPU second on `gcn_window` (201 for the shipped top) | (no target) | `make run/vl/size_small_gcn_window` |
| Five-layer GIN, 1,024 graphs, in-place program, at the reset barrier lead of 2, design before the MPU's function stage (GIN has no table op) | 69.3% GEMM MAC utilization, 11.4% barrier idle, 98.0% encoding-cache hits | at least 65%, under 15%, at least 95% | `make perf-gin` (the run in the last `make test` that still held the batch) |
| The same at lead 1, the lock-step barrier | 65.4%, 16.3% and 98.0% (62.2%, 11.9% and 98.0% with a batch-norm pass of its own) | the targets above | `make perf-gin`, run before the lead was built, on the lock-step barrier that lead 1 keeps |
| First 128 graphs of the same batch, at lead 1 and at lead 2 | 68.5% and 71.1% utilization, 12.3% and 9.0% barrier idle, 97.7% hits at both | (no target on this subset) | `make perf-gin-128 LEAD=1`, `make perf-gin-128 LEAD=2` |
| Line and branch coverage, unit testbenches and the 83 reduced-top runs of the last `make test` | 98.6% of lines and 98.5% of branches, every design file with procedural code measured | 90% of the RTL | `make coverage` after `make test` |
| Cover points of the test plan, same runs | 199 of 201 bins hit, 2 excluded with their reasons, 0 missed | every bin hit | `make coverage` after `make test` |
| Formal proofs at small sizes | 19 of 19 tasks proved without a bound (each task with its sizes and environment in the verification guide, section Formal proofs) | every property proved | `make formal` |
| Deliberate test bugs | 28 of 30 killed, 2 waived, none surviving | every row killed, at most two waived | `make mutants` |
| Time of `.ci/run` on 8 cores, clean clone, empty HOME | 2,885 s (48 minutes, beside layout runs on the same cores), 140 runs of `make test` passed and 0 failed, formal 19 of 19, mutants 28 killed and 2 waived | about 30 minutes (aim) | `.ci/run` |
| Host interface routed netlist, reset from unknown values | every control and register output known after reset | every control output known | `make gate-reset` |
| Reduced top's synthesized netlist, reset from unknown values | every AXI4 and AXI4-Lite valid, ready and response output and `irq` known in each of 64 cycles after reset, on the current design (14 s on a loaded machine) | every control output known | `make gate-reset-small` |
| Reduced top's synthesized netlist, `gcn_single` against the model | both jobs bit-identical to the model in 15,398 cycles, the same counters as at RTL, on the current design (6 min 28 s on a loaded machine) | bit-identical to the model | `make gate-run-small` |

Every block below is synthesized at 2.5 ns with `make synth-unit U=<block>` unless its
row names another target, against a target of no negative slack. Slack is given with
the ideal clock and, in parentheses, in the layout estimate. Every laid-out block was
laid out with `make pnr-unit U=<block>` and had every net routed and no router
violation, against a target of no negative setup or hold slack at the slow (WC) and
fast (BC) corners. Its routed netlist is compared with its RTL by
`make eq-unit U=<block>`, against a target of a proof. On the current design, from a
clean checkout, `make synth` passed and every one of the 26 blocks of `make pnr` passed
its gate with these figures. That `make pnr` stopped for lack of disk space after 14
blocks, and the other 12 were run with `make pnr-unit` in the same folder (layout guide,
section Results). `make eq` still fails at `pgn_mpu`, whose proof has not been run.

| Block | Synthesis | Layout setup, WC and BC (ps) | Layout hold, WC and BC (ps) | Routed netlist against RTL |
| --- | --- | --- | --- | --- |
| `pgn_top_reset` | 10 cells, 3 registers after merging its equal stages, in its layout run | +1,824, +1,919 | +35, +29 | proved |
| `pgn_engine_reset` | 19 cells, 2 registers after merging its equal stages, +1,758 ps (+1,775 ps) | +1,812, +1,912 | +41, +43 | proved |
| `pgn_perf_events` | 824 cells, +837 ps (+788 ps) | +872, +1,453 | +8.7, +25 | proved |
| `pgn_writeback` | 12,277 cells, +32 ps (+28 ps) | +509, +1,244 | +36, +24 | proved |
| `pgn_host_if` | 15,407 cells in its layout run | +889, +1,278 | +26, +19 | proved |
| `pgn_wtile_mux` | 16,540 cells, 24,648 port bits, +1,083 ps (+928 ps) | +937, +1,228 (at 2% utilization for its pins) | +73, +49 | proved |
| `pgn_engine_seq` | 23,399 cells, +382 ps (+229 ps), the synthesis of `make pnr-unit U=pgn_engine_seq PNR_CORES=3` | +596, +1,155 | +17, +18 | proved |
| `pgn_mem_engine` | 32,252 cells, +255 ps (+275 ps), the synthesis of `make pnr-unit U=pgn_mem_engine PNR_CORES=3` | +277, +1,199 | +44, +15 | proved |
| `pgn_gvec_store` | 34,185 cells, +680 ps (+553 ps) | +836, +1,176 | +57, +26 | proved |
| `pgn_feature_buf` | 40,581 cells, +93 ps (+72 ps) | +580, +1,179 | +33, +14 | proved |
| `pgn_scatter` | 52,099 cells, +19 ps (+1 ps) | +755, +1,145 | +46, +24 | proved, with the RTL's x taken as any value (`EQ_X_pgn_scatter=any`) |
| `pgn_enc_cache` | 90,491 cells, +81 ps (+21 ps), the synthesis of `make pnr-unit U=pgn_enc_cache PNR_CORES=3` | +450, +1,039 | +44, +8.3 | proved, with the RTL's x (reads past the end of two memories) taken as any value, `EQ_X_pgn_enc_cache=any` (layout guide, section Proofs) |
| `pgn_cmd_proc` | 85,190 cells in its layout run | +450, +1,041 | +45, +8.7 | proved, with the RTL's x taken as any value (`EQ_X_pgn_cmd_proc=any`) |
| `pgn_edge_proc` | 128,269 cells, -54 ps (+15 ps) on the node encoder's partial-sum add, the synthesis of `make pnr-unit U=pgn_edge_proc PNR_CORES=3` | +340, +1,114 | +33, +11 | proved |
| `pgn_weight_buf` | 53,572 cells, 128 macros, +141 ps (+195 ps) | +194, +994 (at 55% utilization) | +46, +9.8 | proved |
| `pgn_gemm_tree` | 20,469 cells in its layout run | +535, +1,325 | +33, +22 | proved |
| `pgn_gather` | 37,146 cells, +64 ps (+203 ps) | +467, +1,525 | +46, +17 | proved |
| `pgn_routed_status` | 528 cells, +1,020 ps (+1,072 ps) | +1,133, +1,445 | +45, +43 | proved |
| `pgn_scatter_stage` | 2,166 cells, 4 macros, +1,320 ps (+1,261 ps) | +1,277, +1,393 | +9.9, +6.5 | proved |
| `pgn_routed_output` | 2,317 cells, +207 ps (+77 ps) | +452, +992 (at 4% utilization for its 4,913 port bits) | +84, +39 | proved |
| `pgn_routed_config` | 3,035 cells, +1,105 ps (+1,005 ps) | +1,223, +1,612 | +19, +21 | proved |
| `pgn_routed_gvec` | 3,086 cells, +1,470 ps (+1,245 ps) | +1,741, +1,871 | +24, +24 | proved |
| `pgn_scalar_table` | 9,534 cells, 8 macros, +778 ps (+900 ps) | +1,183, +1,350 | +51, +21 | proved |
| `pgn_routed_const` | 35,917 cells, +1,154 ps (+829 ps) | +1,494, +1,756 (at 30% utilization with a second hold repair) | +37, +23 | proved |
| `pgn_mpu`, with its function stage | 257,193 cells, 53,312 registers, -188 ps (+16 ps) on the stage's place register into unbuffered selects | +101, +1,067 | +2.7, +9.8 | not run on this netlist (no answer twice on the MPU before the stage) |
| `pgn_gemm` | 477,164 cells, +188 ps (+105 ps) | four of its 16 trees (137,387 cells): +684, +1,323 | +46, +14 | proved at four trees, with the RTL's x taken as any value (`EQ_X_pgn_gemm=any`) |
| `pgn_routed`, MPUs and gathers built once (`SYN_UNIT_KEEP="pgn_mpu pgn_gather"`), before the MPU's function stage and before its own logic moved into `pgn_routed_status` and `pgn_routed_gvec` | 2.12 M cells, 395 k registers, -464 ps (-97 ps), against 1.5 M cells and 400 k registers | unit by unit, in the rows of its units | unit by unit | unit by unit |
| `pgn_engine`, MPUs, gathers and trees built once (`SYN_UNIT_KEEP="pgn_mpu pgn_gather pgn_gemm_tree"`) | 2.85 M cells, -833 ps (-143 ps), against 2.3 M cells | not laid out | not laid out | not run |
| Whole top, engines, MPUs, gathers and trees built once (`make synth`, 2 min 37 s) | 25.53 M cells, 5.25 M registers, 3,178 macros, -338 ps (-22 ps, from the edge loader's `request_address` to the engine's `rd.req_addr`) | unit by unit, in the rows of its units | unit by unit | unit by unit |
| Reduced top, flat, with path reports (`make synth-small SYN_THREADS=3`, 29 min on a loaded machine) | 3.03 M cells, 622 k registers, 424 macros, -1,526 ps (+55 ps), the worst ends behind unbuffered fan-out: the encoding cache's install valid bit into its overflow flags' read register -1,526 ps, the write-back's address -166 ps, the edge loader's read pointer into the memory engine's burst count -137 ps; the reset tree and the top's event registers met | not laid out | not laid out | not run |

## Known issues

Each line is a failing test, a missed target, a gap in the tests or a feature not yet
built, with its reason and the section that holds its detail.

- One engine has 2.85 M cells against its budget of 2.3 M and misses 2.5 ns. Its worst
  paths lie in the routed block (synthesis guide, section Results).
- The routed block has 2.12 M cells against its budget of 1.5 M and misses 2.5 ns by
  97 ps in the layout estimate, on the MPU's ALU operand select. Each MPU's ALU slots
  and side queue hold whole items. That run predates the MPU's function stage
  (synthesis guide, section Results).
- The MPU's function stage for lane-uniform table ops adds 53,610 cells and 15,597
  registers to each MPU, about 3.4 M cells over the top, because it holds nine whole
  items beside its function unit. The whole top has been synthesized with it
  (25.53 M cells), the routed block and the engine alone have not (verification guide,
  section Function stage cost).
- The MPU misses 2.5 ns by 188 ps with the ideal clock, where the function stage's
  place register drives about 1,700 unbuffered selects. The layout estimate meets the
  clock by 16 ps and the layout by 100.6 ps (synthesis guide, section Results).
- In the routed block's run the gather finish's products miss 2.5 ns by 147 ps with the
  ideal clock on the multiply's carry chain, and the scatter's count of targets into
  `outstanding` by 20 ps (synthesis guide, section Gather and scatter paths).
- PNA's reciprocal stays a 16-lane op in the side queue, because its operand is clamped
  by a constant vector. It runs once per node and chunk, not per edge (verification
  guide, section Function stage cost).
- In the reduced top, three paths miss 2.5 ns with the ideal clock behind unbuffered
  fan-out, which the layout estimate meets: the encoding cache's install valid bit into
  its overflow flags' read register (-1,526 ps, on a full adder of the smallest size
  driving 16 loads), the write-back's address (-166 ps) and engine 0's edge loader into
  the memory engine's burst count, across the engine border (-137 ps). No layout has
  timed them in the reduced top (synthesis guide, section Top paths).
- The whole top misses 2.5 ns, and the paths behind its ideal-clock slack have not been
  read. Both runs with path reports were stopped for lack of memory (synthesis guide,
  sections Whole top and Top paths).
- The edge processor misses 2.5 ns by 54 ps with the ideal clock, on the node encoder's
  partial-sum add, which is a ripple of full adders behind a large fan-out (synthesis
  guide, section Results).
- Each MPU keeps two always-zero bits in each of its 13 item registers at the shipped
  size, 1,664 flops over the top. Synthesis does not remove them (synthesis guide,
  section Results).
- Several synthesis figures predate later changes of their units, among them the engine's,
  the routed block's and the whole top's (synthesis guide, section Known limits).
- The GEMM unit is laid out at four of its 16 trees only, because a whole layout needs 8
  to 10 GB and over an hour. The routed block, the engine and the whole top are past one
  layout run and are laid out unit by unit. No layout covers the wires between their
  units, so a path from one unit into another is bounded only by the port budgets of the
  constraints, and the whole top's synthesis misses its layout estimate by 22 ps on the
  engine's read address out of the edge loader (layout guide, section Blocks).
- The MPU's routed netlist has not been proved equal to its RTL on its current design,
  after two runs without an answer on the MPU before its function stage, so `make eq`
  fails at `pgn_mpu`. The encoding cache, the scatter, the command processor and the GEMM
  unit at four trees are proved only with the RTL's unknown values taken as any value,
  which leaves reads past the end of a memory, reached only from a power-up without
  reset, unexamined by the proof (layout guide, section Proofs).
- The encoding cache and the edge processor route clean only on a platform copy whose
  register file has its M4 obstruction over the whole macro. On the installed platform
  the router leaves violations at that macro's pin edges (layout guide, sections
  Settings and Results).
- The MPU meets hold by 2.7 ps only after 88,205 hold buffers, and the repair after its
  clock tree stopped at its buffer limit. The port delays are given against the ideal
  clock while the MPU's own clock tree is 144 to 470 ps deep (layout guide, section
  Results).
- The reduced top is not laid out, and only its synthesized netlist has run at gate
  level, through one case. Its layout is far past one layout run (layout guide, section
  Reduced top).
- `MPUS` takes 2, 4 or 8 only, because the scatter picks a node's MPU from the low bits
  of the node's number (verification guide, section Reduced top).
- The routed stage takes 86.0 cycles per chunk on the 40-node molecule, within the
  review's bound of 115 but above the early estimate of about 80 (verification guide,
  section Routed stage cost).
- An accumulating GEMM pass reaches 79.4% MAC utilization against 98.7% for a plain
  pass, because it reads the old value once per row and column group (microarchitecture
  guide, section GEMM unit).
- PNA runs two layers at width 64, not four at width 80. Four layers with a dense
  update of thirteen K-pieces do not fit the specification's limit of 31 passes
  (verification guide, section PNA program).
- The aimed watchdog cases follow internal encodings of the compute sequencer, and a
  change of cycles before their passes makes them fail until they are aimed again. The
  pass and layer of a compute expiry are checked only for their released stars
  (verification guide, section Aimed watchdog cases).
- A failed node-encoding lookup faults its graph only when the load ends, and no
  top-level case fails one graph's slot-fetch lookup while its partner still fetches
  (verification guide, section Slot-fetch fill errors).
- The aborted slot fetch of a queued wave leaves its slot buffer ready until that wave
  reaches compute, so the computing wave fetches one layer at a time meanwhile. It
  costs time only (design review, case BR-5).
- Which failed read reaches a graph first depends on timing, so the model accepts the
  address of any failed read of the graph's arrays or of its lookups' table rows as a
  `LOAD` or `FILL` detail word, and a design that named the wrong one of them would pass
  (verification guide, section Bus-error details, image read rate and lost fills).
- The cache's read tokens count the beats that each one is owed. A beat that arrived
  with nothing owed would wrap its count and lose that token for good. Only the
  checker's `a_beat_asked` would show it (microarchitecture guide, section Encoding
  cache).
- A response that never returns to command-processor traffic stops its job, as the
  specification states.
  Only engine traffic is under a watchdog (verification guide, section Responses that
  never return).
- A layer-image error cannot meet a graph that is writing back, so the rule that such
  graphs finish normally is not exercised at the top level. Every graph needs every
  image of its job (verification guide, section Responses that never return).
- Whole programs are not held to a float64 bound, only each layer from the model's own
  input, because a bound carried through all layers exceeds the values (verification
  guide, section Float64 check).
- On a heavily loaded machine a run's wall-clock limit can come before the testbench's
  stall limit of 300,000 cycles (verification guide, section Testbench).
- Mutant M33's hazard has no functional test, and M04 and M10 are waived as equivalent
  by reasoning only. M33 is killed by a checker property (verification guide, section
  Mutants).
- Most runs from X and from other start states used models built before the fixes of
  BR-1 and BR-3 and were not repeated. The function unit warns once at time zero on
  selects that are loaded only with an input (verification guide, section Initial
  state).
- Lines that only the shipped-size cases reach count as missed in `make coverage`,
  because the shipped model is built without coverage to save time. The common cells
  are covered least, at 66.9% of lines (verification guide, section Coverage).
- Several cover-point bins are hit by `program_cover` alone, so a change to its program
  can leave them missed (verification guide, section Cover points measured).
- The formal proofs run at small sizes and in restricted environments, so the feature
  memory's stamp range at 6 ports, a full dispatch window of 16 and the data of a cache
  delivery are not proved (verification guide, section Formal proofs).
- The host interface's split performance counters are not proved equal to the former
  design, because two runs of the equivalence checker ran out of time (verification
  guide, section Host interface counters).
- The unit testbenches were written with their units, so a misreading that a unit and
  its testbench share is not caught there. Only the top-level model and tests were
  written from the specification alone (verification guide, section Independence of
  the unit testbenches).
- The in-place pass, the accumulating GEMM pass and the hold of an early GEMM's
  upstream count have not been through a design review. They were built after the
  review of the revision for closure (design review, section Mechanisms not reviewed).
- Leads 3 and above were not measured on the whole GIN batch, and the figure at lead 1
  comes from a run before the lead was built (verification guide, section Performance
  run).
- `pgn_ram_1r1w` addresses a tile with the tile's own address width, so a shape with
  fewer words than its macro would read beyond the address port. The gather pads its
  stores to 32 words to avoid it (verification guide, section Gather sum store).
- `program_uniform` does not show which unit ran each table op, and at seed 1 seven
  of its 33 table ops do not reach the output when negated. The overflow flag is set in
  most of its graphs (verification guide, section Lane-uniform table ops).
- The layer-image cases run on the reduced top only, and `fault_weight_loading` does not
  check that the next job had a wave on every engine (verification guide, section Fault
  tests).
- The specification does not say when a graph of a failed job counts as recorded, so
  the model accepts a graph's own fault code at any time, and a kill of an ended load
  that meets a flush in the same cycle waits for the end of its cancel (verification
  guide, section Failed jobs end their loading waves).
