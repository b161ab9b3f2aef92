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
  Q formats.
- INT16 data and weights, exact accumulation, round half to even and saturation, and a
  sticky overflow flag per graph.
- Exp, log, square root and reciprocal by table and linear interpolation, within one
  LSB of the correctly rounded result over all 65,536 inputs.
- Two submission rings, a completion ring, a level interrupt, a 16-record error log and
  64-bit performance counters.
- Malformed graphs (backward row pointers, out-of-range or unsorted columns, codes
  outside their tables, under-declared edge combinations) fault alone, and the graph
  that shares their engine runs unchanged.

## Documents

| Document | Where | Contents |
| --- | --- | --- |
| Perugia-GNN interface specification | `doc/interface.rst` | Registers, descriptors, programs, arithmetic, errors, ordering and reset, as seen at the ports. |
| Perugia-GNN function specification | `doc/functions.rst` | The exact arithmetic of the table function unit and the degree scalars. |
| Microarchitecture | `doc/architecture.rst` | The units, their pipelines and storage. |
| Verification | `doc/verification.rst` | The test plan and the status of every test. |
| Design review | `doc/design_review.rst` | The review cases and the test or run that covers each. |
| Register header | `sw/pgn_regs.h` | Register offsets, error codes and memory formats for software. |
| Tools | `tools/README.rst` | The tools that run each step, with their versions. |

## Building and testing

```
make lint elab test mutants
```

This is the command that `.ci/run` runs after it has installed the Debian packages
that the build needs. `make lint` runs Verilator `-Wall` and slang on the shipped file
lists, and `make elab` runs the synthesis tool's chip-rule lint on the whole top.
`make test` runs every unit testbench and every top-level test in Verilator and in the
simulator, and the Python checks of the register header and the reference model. It
ends with a `test: N passed, M failed` line. The top-level tests share one Verilator
build of `tb_top`, which the first of them makes while the others wait. `make mutants`
runs the deliberate test bugs of `dv/mutants/table.tsv`, and `make synth` and
`make synth-unit U=MODULE` run synthesis (see `syn/README.rst`).

To work on one test, `make test-unit T=NAME` runs it in both simulators, and
`make run/vl/NAME`, `make run/sim/NAME` and `make run/py/NAME` run it in one.
`make test-top-vl` runs only the top-level tests in Verilator. The tools and the step
that each one runs are listed in `tools/README.rst`.

`make perf-gin` runs the five-layer GIN batch of 1,024 graphs on which the utilization,
barrier-idle and encoding-cache targets are specified, in the simulator, and prints the
figures that the performance counters give. It runs far longer than a test should (the
case generation alone took 18 minutes on a loaded machine), so it is not part of
`make test`.

## Status

Every unit is built and connected in `pgn_top`, and the whole top passes `make lint`
and `make elab`. GCN programs run end to end through the host rings, the memory
engine, the encoding cache, the weight buffer and all eight engines, using all four
pass kinds and a mean-pooling readout, and the results are bit-identical to the
reference model in `dv/model/`. GAT (five layers of four heads of 16 features, with a
three-pass softmax) and PNA (four layers at width 80 with four aggregators and three
degree scalers) run end to end the same way. GAT is bit-identical to the model in every
case, and PNA on molecules, but three PNA cases on graphs with many nodes without
incoming edges fail (see the known issues). Every layer of the model lies within its float64 bound. The unit
testbenches pass in the simulator and in Verilator on fixed seeds. The top-level tests
run in the simulator in `make test`; their Verilator runs (`make test-top-vl`) need a
build of the whole top that takes longer than a CI run should, so they are not part of
it.

Measured results:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Table functions, worst error over all 65,536 inputs | 1 LSB for each of exp, log, sqrt and reciprocal | 1 LSB | `make test-unit T=func` |
| Memory engine read and write rate at 200 cycles of latency | 1.000 beat per cycle each | one beat per cycle | `make test-unit T=mem_engine` |
| GEMM MAC utilization of one 64-node pass, width 128 | 98.8% | (unit figure) | `make test-unit T=gemm` |
| Encoding-cache hit rate on the specified workload, unit testbench | 97.8% (seed 1) | 95% | `make test-unit T=enc_cache` |
| Routed stage on a 40-node molecular graph | 103.4 cycles per chunk | at most 135 (the review's cost bound) | `make test-unit T=routed` |
| GEMM unit at 2.5 ns, slow corner, synthesis estimate | +175 ps worst slack | met | `make synth-unit U=pgn_gemm` |
| One engine at 2.5 ns, slow corner, synthesis estimate | -2,698 ps, 3.62 M cells | met | `make synth-unit U=pgn_engine` |
| Whole top at 2.5 ns, slow corner, synthesis estimate | -2,074 ps, 29.5 M cells, 730 macros | met | `make synth` |
| Malformed run, 300 graphs with 30 malformed (15 kinds, twice each), seed 1 | 270 of 270 valid graphs bit-identical to the clean run, 30 of 30 malformed graphs with the right code | every valid graph identical, every malformed graph with its code | `make run/sim/fault_malformed` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason.

- The system-level targets are not measured yet: GEMM MAC utilization over five-layer
  GIN at width 128 on 1,024 graphs, barrier idle time and the encoding-cache hit rate at
  the top. No GIN program has been written for the top level yet.
- The four `fault_wdog_*` tests fail (see `dv/known_failing.txt`), because they
  program `WDOG_MEM_TERM`, which the design does not have yet. Run against a design that
  has the register and the per-phase bound, `fault_wdog_load`, `fault_wdog_compute` and
  `fault_wdog_writeback` pass, and `fault_wdog_compute_pair` is stopped by the encoding-cache checker's
  progress assertion after the held table read has waited 100,000 cycles, before the
  wave's compute bound of about 160,000 cycles has passed.
- The specification gives no outcome for a status-record or completion-entry write
  response that never returns, for a read of a job descriptor, program, table
  configuration, graph descriptor or layer image that never returns, and for the output
  already written by a wave that expires in its write-back. No test checks these, apart
  from `fault_wdog_writeback`, which accepts a `WATCHDOG` record with part of the output
  written.
- A layer-image error can never meet a graph that is already writing back, because
  every graph needs every image of its job, so the rule that such graphs finish
  normally is not exercised at the top level.
- The testbench fails a stalled run after 300,000 cycles without a status record or
  completion entry. On a machine loaded several times over the simulator can run below
  400 cycles a second, and the wall-clock limit of a run (900 s) then comes first.
- Which position of a pair a malformed graph takes in `fault_malformed` is arranged
  through its declared slot count, following the pairing rule of the microarchitecture,
  and cannot be seen at the ports.
- One engine missed 2.5 ns in synthesis by about 2.7 ns, through the feature memory's
  port arbiter and the reset input. Both are reworked (design review FS-1 and FS-2), but
  the engine and the top have not been synthesized again. The feature memory now answers
  reads after a varying number of cycles, so any new reader must follow its reads to
  `rsp_valid`, as the GEMM, the scatter and the write-back do. The routed block alone
  misses by 136 ps (MPU operand select before the multiply, MPU rounding, gather
  read-modify-write). Layout (`make pnr`), the equivalence check and the gate-level test
  have not been run.
- The routed block misses its budget of 1.5 M cells: with its MPUs and gathers built
  once (see `syn/README.rst`) it is 2.07 M cells and 399 k registers, and misses
  2.5 ns by 801 ps in the ideal-clock timing and by 19 ps in the layout estimate. The
  worst paths start at pass settings and shared constant vectors that fan out
  unbuffered to all eight MPUs and gathers. Most cells are MPU pipeline registers, which carry 1,758-bit items through 9 stages
  and 4 side-queue entries, each with an inverter and a multiplexer. The flat run of
  `make synth-unit U=pgn_routed` was stopped three times by the kernel for lack of
  memory on the shared machine, and the engine was not synthesized again.
- An MPU item whose sequence has a table op holds one of 4 side-queue credits from
  entry to exit, so at most 4 such items are in an MPU at once. A table op on a
  lane-uniform operand no longer runs at one item a cycle.
- Each gather keeps its sums in 30 register-file macros (240 per engine), which
  layout must place.
- `pgn_ram_1r1w` addresses a tile with the tile's own address width, so a shape with
  fewer words than its macro reads beyond the address port. The gather pads its
  stores to 32 words to avoid it.
- The routed block takes 103.4 cycles per chunk on a 40-node molecular graph. This
  meets the cost bound of the design review (135) but not the architecture's estimate
  of about 1.5N plus a small overhead (about 80), because the current MPUs take 20
  cycles from a multicast to its retirement, which round *r* + 2 waits for, and release
  a chunk late enough that the loader of chunk *g* + 2 waits. The graph without edges
  meets its bound (84) by two cycles only, for the same reason.
- `pna_hub`, `pna_empty` and `pna_star_layer` fail. In a pass with a GEMM and a routed
  stage whose routed output region is the GEMM's input region, which the specification
  allows, the routed stage writes chunk 0 of that region before the GEMM's last column
  group has read it. PNA's source-projection pass is such a pass, and the GEMM's
  features 64 to 79 come out wrong whenever the routed stage runs ahead, as it does on
  stars and next to edgeless graphs, where most nodes have no incoming edges. PNA on
  molecules matches (see `dv/known_failing.txt`).
- The PNA program draws its update transformation in a restricted form, U_mix times
  one diagonal block per aggregator and scaler, because the specification has no
  operand that adds K-piece results of two node-wise regions. A general PNA update
  cannot be written as a program yet.
- The GAT program's layers lie within their float64 bound, but the largest error in a
  layer is about 28 LSB of Q7.8 (under 2% of the values). The bound carried through all
  five layers exceeds the values, so the whole program is not held to one.
- A top-level run in Verilator simulates about 110 clock cycles per CPU second, and
  takes two to eight times as long as the same run in the simulator. The call into
  the hierarchical ALU block takes about 45% of that time. Nine of the 21 top-level
  cases have not been run in Verilator yet, so the length of a CI run is not known.
  Scaled from the simulator's times, all top-level Verilator runs together need about
  4 hours of CPU, and `gcn_job_errors` alone nearly an hour, close to the 3,600 s
  limit of a Verilator run. That one run would set the length of a CI run at about an
  hour.
- The Verilator build of the whole top took 32 minutes with four jobs on a machine
  loaded about seven times over. Its 1,540 s of CPU come to about 7 minutes on four idle
  cores, but it was not timed on an idle machine.
- `gcn_watchdog` is cut off after 240 s (see `dv/known_failing.txt`). The watchdog
  bound is generous, about two million cycles for its graph, so the expiry comes too
  late for a test run.
- A watchdog expiry faults the wave's graphs but does not flush the GEMM or the routed
  block, so a unit that hangs keeps its engine waiting. A write response that never
  returns holds its wave's context, and an encoding-cache fill that never returns holds
  its MSHR.
- Interrupt coalescing is not built. `IRQ_COAL_COUNT` and `IRQ_COAL_TIMER` hold their
  values and have no effect.
- Two mutants (M04 and M10 of `dv/mutants/table.tsv`) are waived as equivalent by
  reasoning, not by an equivalence proof.
- Line and branch coverage, the formal proofs and layout are not set up yet.
- Each unit testbench was written by the unit's own designer. Only the top-level
  model and tests were written from the specification alone.
