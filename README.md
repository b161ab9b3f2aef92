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
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the shipped file lists, `make elab`
runs the synthesis tool's chip-rule lint on the whole top, and `make test` runs every
unit testbench in the simulator and in Verilator and every top-level test in the
simulator, and ends with a `test: N passed, M failed` line. `make test-top-vl` runs the
top-level tests in Verilator, `make mutants` runs the deliberate test bugs of
`dv/mutants/table.tsv`, and `make synth` and `make synth-unit U=MODULE` run synthesis
(see `syn/README.rst`). `.ci/run` installs what the build needs and runs
`make lint elab test`.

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
reference model in `dv/model/`. So do five-layer GIN and GIN with a virtual node (sum
and mean pooling) at width 128, whose programs keep the batch norm of the MLP in a pass
of its own. The unit testbenches pass in the simulator and in Verilator on fixed seeds. The top-level tests run in the simulator in `make test`;
their Verilator runs (`make test-top-vl`) need a build of the whole top that takes
longer than a CI run should, so they are not part of it.

Measured results:

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Table functions, worst error over all 65,536 inputs | 1 LSB for each of exp, log, sqrt and reciprocal | 1 LSB | `make test-unit T=func` |
| Memory engine read and write rate at 200 cycles of latency | 1.000 beat per cycle each | one beat per cycle | `make test-unit T=mem_engine` |
| GEMM MAC utilization of one 64-node pass, width 128 | 98.8% | (unit figure) | `make test-unit T=gemm` |
| Encoding-cache hit rate on the specified workload, unit testbench | 97.8% (seed 1) | 95% | `make test-unit T=enc_cache` |
| GEMM unit at 2.5 ns, slow corner, synthesis estimate | +175 ps worst slack | met | `make synth-unit U=pgn_gemm` |
| One engine at 2.5 ns, slow corner, synthesis estimate | -2,698 ps, 3.62 M cells | met | `make synth-unit U=pgn_engine` |
| Whole top at 2.5 ns, slow corner, synthesis estimate | -2,074 ps, 29.5 M cells, 730 macros | met | `make synth` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason.

- The system-level targets are not measured yet: GEMM MAC utilization over five-layer
  GIN at width 128 on 1,024 graphs, barrier idle time, the encoding-cache hit rate at
  the top, and the run with 10% malformed graphs. `make perf-gin` runs the GIN batch
  and prints these figures from the counters, but it has not yet been run to the end
  (one run was stopped unfinished on a loaded machine). No GAT or PNA program has been
  written for the top level yet.
- The GIN float64 check bounds each layer from the model's own fixed-point input. A
  bound carried through all five layers is about 10^9 LSB, so the error of the whole
  program is printed but not checked.
- One engine misses 2.5 ns in synthesis by about 2.7 ns. The worst paths run from a
  GEMM row register or the reset input through the feature memory's port arbiter, which
  grants six ports in series in the cycle of the requests, back to every client's
  accept. The reset input reaches the units' handshake logic through gates. The routed
  block alone misses by 136 ps (MPU operand select before the multiply, MPU rounding,
  gather read-modify-write). Layout (`make pnr`), the equivalence check and the
  gate-level test have not been run.
- The design is far larger than its budget: one engine is 3.6 M cells and 715 k
  flops, mostly the MPU rings, which carry 1,400-bit items through 19 stages.
- The routed block takes about 133 cycles per chunk on a 40-node molecular graph,
  where the architecture budgets about 60, because destination pieces share the
  feature-memory read port with the multicast. No staging buffer for GEMM outputs is
  built, so a GEMM and routed pass shares the feature memory between both stages.
- `gcn_watchdog` is cut off after 240 s (see `dv/known_failing.txt`). The watchdog
  bound is generous, about two million cycles for its graph, so the expiry comes too
  late for a test run.
- A watchdog expiry faults the wave's graphs but does not flush the GEMM or the routed
  block, so a unit that hangs keeps its engine waiting. A write response that never
  returns holds its wave's context, and an encoding-cache fill that never returns holds
  its MSHR.
- Interrupt coalescing is not built. `IRQ_COAL_COUNT` and `IRQ_COAL_TIMER` hold their
  values and have no effect.
- Two mutants (M19 and M23 of `dv/mutants/table.tsv`) survive their tests and are
  pending new tests. Two others (M04 and M10) are waived as equivalent by reasoning,
  not by an equivalence proof.
- Line and branch coverage, the formal proofs and layout are not set up yet.
- Each unit testbench was written by the unit's own designer. Only the top-level
  model and tests were written from the specification alone.
