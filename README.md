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
| Register header | `sw/pgn_regs.h` | Register offsets, error codes and memory formats for software. |
| Tools | `tools/README.rst` | The tools that run each step, with their versions. |

## Building and testing

```
make lint elab test mutants
```

This is the command that `.ci/run` runs after it has installed the Debian packages
that the build needs. `make lint` runs Verilator `-Wall` and slang on the shipped file
lists, and `make elab` runs the synthesis tool's chip-rule lint on the whole top.
`make test` runs every unit testbench and every top-level test in Verilator and in
the simulator, and the Python checks of the register header and the reference model.
It ends with a `test: N passed, M failed` line. The top-level Verilator runs share one
build of `tb_top`, which make starts first and runs the other tests while it builds.
The longest top-level cases (`TOP_LONGEST` in `dv/top/top.mk`) start first.
`make mutants` runs the deliberate test bugs of `dv/mutants/table.tsv`, and
`make synth` and `make synth-unit U=MODULE` run synthesis (see `syn/README.rst`).

To work on one test, `make test-unit T=NAME` runs it in both simulators, and
`make run/vl/NAME`, `make run/sim/NAME` and `make run/py/NAME` run it in one.
`make test-top-vl` runs every top-level test in Verilator. The tools and the step that
each one runs are listed in `tools/README.rst`.

`make perf-gin` runs the five-layer GIN batch of 1,024 graphs on which the utilization,
barrier-idle and encoding-cache targets are specified, in the simulator, and prints the
figures that the performance counters give. It runs for hours, so it is not part of
`make test`.

## Status

Every unit is built and connected in `pgn_top`, and the whole top passes `make lint`
and `make elab`. GCN, GIN, GIN with a virtual node (sum and mean pooling), GAT (five
layers of four heads with a three-pass softmax) and PNA (four layers at width 80 with
four aggregators and three degree scalers) run end to end through the host rings, the
memory engine, the encoding cache, the weight buffer and all eight engines, and every
case is bit-identical to the reference model in `dv/model/`. Each model's layers lie
within their float64 bounds. The engine carries the rework that followed the first
synthesis: a registered reset tree, queued feature-memory ports, a scatter staging
buffer with its own destination-piece port, and an MPU pipeline without a shared stall.
Interrupt coalescing, the performance counters and the fault paths (descriptor and
graph checks, bus errors on every kind of traffic, the watchdog flush, wave-tagged
encoding-cache deliveries and orphaned MSHRs) are built and tested at the top.

Measured results:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Table functions, worst error over all 65,536 inputs | 1 LSB for each of exp, log, sqrt and reciprocal | 1 LSB | `make test-unit T=func` |
| Memory engine read and write rate at 200 cycles of latency | 1.000 beat per cycle each | one beat per cycle | `make test-unit T=mem_engine` |
| GEMM MAC utilization of one 64-node pass, width 128 | 98.8% | (unit figure) | `make test-unit T=gemm` |
| Encoding-cache hit rate on the specified workload, unit testbench | 97.8% (seed 1) | 95% | `make test-unit T=enc_cache` |
| Routed stage on a 40-node molecular graph | 88.9 cycles per chunk | at most 115 (the review's cost bound for this graph) | `make test-unit T=routed` |
| Malformed run, 300 graphs with 30 malformed (15 kinds, twice each), seed 1 | 270 of 270 valid graphs bit-identical to the clean run, 30 of 30 malformed graphs with the right code | every valid graph identical, every malformed graph with its code | `make run/sim/fault_malformed` |
| GEMM MAC utilization, five-layer GIN, 1,024 graphs | not measured | at least 65% | `make perf-gin` |
| Barrier idle time, same batch | not measured | under 15% | `make perf-gin` |
| Encoding-cache hit rate at the top, same batch | not measured | at least 95% | `make perf-gin` |
| Routed block at 2.5 ns, MPUs and gathers built once | 2.07 M cells, 399 k registers, -801 ps (-19 ps layout estimate) | 1.5 M cells, 400 k registers, met | `make synth-unit U=pgn_routed SYN_UNIT_KEEP="pgn_mpu pgn_gather"` |
| Feature memory at 2.5 ns | +173 ps (+40 ps layout estimate) | met | `make synth-unit U=pgn_feature_buf` |
| Scatter at 2.5 ns | +80 ps (+65 ps layout estimate) | met | `make synth-unit U=pgn_scatter` |
| GEMM unit at 2.5 ns | +175 ps worst slack, before the feature-memory rework | met | `make synth-unit U=pgn_gemm` |
| One engine at 2.5 ns, before the rework | -2,698 ps, 3.62 M cells | met, within 2.3 M cells | `make synth-unit U=pgn_engine` |
| Whole top at 2.5 ns, before the rework | -2,074 ps, 29.5 M cells, 730 macros | met | `make synth` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason.

- The system-level targets (GEMM MAC utilization, barrier idle time and the
  encoding-cache hit rate on the five-layer GIN batch of 1,024 graphs) are not
  measured. `make perf-gin` exists but has not been run to its end, because the batch
  needs about three million cycles, hours in the simulator. Small GIN cases gave 25%
  to 33% utilization and 9% to 21% barrier idle, which are not the target batch.
- The engine and the whole top have not been synthesized since the rework, so their
  rows above describe the design before it. The routed block misses its budget of
  1.5 M cells and misses 2.5 ns by 801 ps in the ideal-clock timing (19 ps in the
  layout estimate). Its worst paths start at pass settings and shared constant vectors
  that fan out unbuffered to all eight MPUs and gathers, and most of its cells are MPU
  pipeline registers (9 stages of 1,758-bit items). Its flat synthesis ran out of
  memory. Layout (`make pnr`), the equivalence check and the gate-level test have not
  been run.
- The routed stage takes 88.9 cycles per chunk on the 40-node molecule. This meets the
  review's cost bound (115) but not the architecture's estimate of about 1.5N plus a
  small overhead (about 80).
- An MPU item whose sequence has a table op holds one of 4 side-queue credits from
  entry to exit, so a table op on a lane-uniform operand (GAT's exp per edge) no longer
  runs at one item a cycle.
- Each gather keeps its sums in 30 register-file macros (240 per engine), which
  layout must place. `pgn_ram_1r1w` addresses a tile with the tile's own address
  width, so a shape with fewer words than its macro would read beyond the address
  port; the gather pads its stores to 32 words to avoid it.
- `make test` is estimated at 50 to 70 minutes on 8 cores, over the aim of about 30
  minutes but inside the CI limit of 120. Its 55 top-level Verilator runs need 3.5 to
  4.2 million cycles in all, and the Verilator model of the top simulates 200 to 335
  cycles per CPU second (see "Verilator speed" in the verification document). Not
  every top-level case has been run in Verilator yet, and the whole `make test` has
  not been run.
- `fault_bus_weight` and `fault_wdog_load` fail in Verilator (listed in
  `dv/known_failing.txt`), while the simulator's runs pass. In the first, the job after
  the one whose weight load takes a bus error writes its completion entry without a
  status record for any of its graphs. In the second, two `WATCHDOG` records carry
  detail words that the case's phase mask refuses. Neither is diagnosed yet.
- The engine sequencer testbench fails in Verilator (`vl/engine_seq` in
  `dv/known_failing.txt`): graphs 5 and 7 expire at their watchdog, while the
  simulator's run of the same seed passes. It was first seen once the reset tree, the
  queued feature memory and the watchdog flush came together, and it is not yet
  diagnosed.
- `fault_wdog_compute_pair` fails (see `dv/known_failing.txt`): the encoding-cache
  checker asserts that a lookup is answered within 100,000 cycles, and a table read
  that never returns stops the run before the wave's compute bound of about 160,000
  cycles has passed.
- No top-level test makes a wave expire in compute in mid-chunk, so the flush of the
  GEMM unit and the routed block is exercised only in the engine sequencer testbench,
  against stand-ins for both units. `wdog_late_fill` does not force the next wave onto
  the same engine and slot.
- A cache fill that never returns keeps its MSHR and its way for good once it is
  orphaned, so the cache runs on with one MSHR fewer for each such fill.
- A response that never returns to command-processor traffic (descriptors, programs,
  tables, layer images, status records, completion entries) stops the job for good, as
  the specification states. Only engine traffic is under a watchdog.
- A layer-image error can never meet a graph that is already writing back, because
  every graph needs every image of its job, so the rule that such graphs finish
  normally is not exercised at the top level.
- The PNA program draws its update transformation in a restricted form, U_mix times
  one diagonal block per aggregator and scaler, because the specification has no
  operand that adds K-piece results of two node-wise regions. A general PNA update
  cannot be written as a program yet.
- The float64 checks bound each layer, starting from the model's own fixed-point input.
  A bound carried through all layers exceeds the values, so whole programs are not
  held to one (GAT's largest layer error is about 28 LSB of Q7.8).
- The testbench fails a stalled run after 300,000 cycles without a status record or
  completion entry. On a heavily loaded machine the wall-clock limit of a run can come
  first.
- Mutant row M01 left the table because its line is gone, so the table holds 29 rows.
  Two rows (M04 and M10) are waived as equivalent by reasoning, not by an equivalence
  proof.
- Line and branch coverage, the formal proofs and layout are not set up yet.
- Each unit testbench was written by the unit's own designer. Only the top-level
  model and tests were written from the specification alone.
