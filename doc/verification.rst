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
runs. You run one test in both simulators with

.. code-block:: sh

   make test-unit T=gcn_single

and all of them with ``make test``. At start-up the testbench calls the case generator,
``dv/model/gen_case.py``, which writes the memory image and the expected results of its
case into ``build/top/vl/<case>`` or ``build/top/sim/<case>``. The generator is seeded by
the test's seed (``+seed``, 1 unless the Makefile says otherwise), so a run can be
repeated exactly. Every run prints its progress and ends with ``RESULT: PASS`` or
``RESULT: FAIL (<n> errors)``.

Before the design elaborates you can bring the testbench up on a stand-in, which answers
the registers and replays the expected results through the ports:

.. code-block:: sh

   verilator --binary --timing --assert -Mdir build/top/standin \
       -f dv/top/tb_standin.f --top-module tb_top
   build/top/standin/Vtb_top +case=gcn_window +seed=1

A pass against the stand-in only shows that the testbench agrees with itself.
``+nogen`` runs the case files already in the work folder (``+workdir``) without calling
the generator, so that you can rerun a case that you have edited by hand.
``+standin_fault=1`` corrupts one output word and ``+standin_fault=2`` writes one status
record twice, and both must make the run fail.

Reference model
---------------

``dv/model/pgn_model.py`` runs a job as the specification describes it: descriptor
reads and every limit with its error code, the program and table checks, the graph
checks in the specified order, node encoding with exact group sums and one saturation,
edge slots, the GEMM and route stages of every pass kind, sum and mean pooling, graph
vector input, every element-wise op, the scalar values and their writes, every
aggregator, the overflow flag, the output slot, the status record and the error log.
Because a graph's result never depends on its partner, engine, wave or dispatch order,
the model works graph by graph. The table functions follow the arithmetic of the
function specification exactly. Over all 65,536 inputs they reproduce its accuracy
table (for example 176 low, 15 high and 65,345 exact results for EXP).

Where the specification leaves an outcome open, the model either lists every outcome it
allows or raises ``Ambiguous``, and the generator never builds such a case. The graphs
of a layer-image error may finish normally or carry ``WEIGHT_BUS`` without output. The
neighbours of a failed descriptor read may carry ``DESC_BUS``, and the partner of a
graph that hits its watchdog may carry ``WATCHDOG``. The cases below are avoided.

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
file's docstring). ``dv/model/pgn_gcn.py`` holds the GCN program, its parameters and
the float64 layer, and ``dv/model/pgn_gin.py`` the same for GIN and GIN with a virtual
node (GIN-VN).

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
At that width a region takes 256 words, so the footprint rule leaves two regions. Node
features *h* are in region 0 at the start and end of every layer, and a layer runs these
passes.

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
       Region 0 to region 1.
   * - first linear layer
     - GEMM, bypass
     - W\ :sub:`1`, region 1 to region 0.
   * - batch norm
     - bypass, bypass
     - C1 x DST + C2 and ReLU, region 0 to region 1.
   * - second linear layer (feedback pass)
     - GEMM, bypass
     - W\ :sub:`2`, region 1 to region 0. This is the back-to-back GEMM of the MLP, whose
       input is the previous GEMM's output after the batch norm, with the route stage
       bypassed.

The second linear layer is the feedback pass of the interface specification, a GEMM pass
with ``route_en`` = 0 that reads the region the pass before it wrote. The graph-level variant ends with one pass of mean pooling
of *h* times W\ :sub:`r` into the graph vector, and the node-level variant writes
region 0. GIN takes 21 passes and GIN-VN 31, the limit. Each GIN layer image holds
W\ :sub:`1`, W\ :sub:`2` and one constant tile (65 tiles), and a GIN-VN image adds
W\ :sub:`v1`, W\ :sub:`v2` and a second constant tile (130 tiles). The last layer's
image also holds W\ :sub:`r`.

The generator draws the weights, tables, eps (from -0.2 to 0.4) and the Q formats per
seed: 7 or 8 fraction bits for features and edge vectors, 11 to 13 for weights, 12 to 14
for 1 + eps and 11 to 13 for batch-norm scales. A sum-pooled vector is held with *s*
fewer fraction bits than the features (``gemm_shift`` is the weight bits plus *s*, with
*s* from 2 to 4), and the batch-norm multiply shifts by *s* less to return to the
feature format.

The batch norm cannot ride in the first linear layer's pass as its bypass update,
because with two regions that update would write the pass's own GEMM input region, which
the specification refuses with ``PROGRAM_FORMAT``. The programs therefore give it a pass
of its own, and ``gin_fused_bn`` checks the refusal.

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
       number of bursts pass, and withheld reads that never return.
   * - protocol checks (``tb_protocol_checker``)
     - Concurrent assertions on both ports, listed below.
   * - scoreboard (``tb_top_pkg``)
     - Checks every written byte and the invariants, listed below.
   * - watchdog
     - Fails the run at a cycle limit per case, and after 300,000 cycles without a
       transfer on either port.

The protocol checks are these.

* From the first clock edge that samples ``rst_n`` low until two edges after it rises,
  every ready and valid output and ``irq`` are low.
* ``m_axi_rready`` and ``m_axi_bready`` are high whenever the block is out of reset.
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
* A graph carries ``DESC_BUS`` exactly when its descriptor lay in a read burst that
  returned SLVERR or DECERR on any beat.
* Every error-log record is explained by a status record, a job-level code or a
  written-record error, with its source and, where the specification fixes it, its
  detail word. Records missing from the log are allowed only up to
  ``ERRLOG_OVERFLOW``.
* After the last job, ``STATUS`` is idle, ``TAIL`` equals ``HEAD``, ``CQ_PROD`` equals
  ``CQ_CONS``, the error log is empty and ``GENERATION`` is the last job's.

Tests
-----

Every test runs in Verilator and in the simulator, from a random initial state of the
design, with assertions on. ``make run/sim/<test>`` and ``make run/vl/<test>`` run one
test in one simulator, and every top-level case shares one Verilator build of
``tb_top``.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Status
   * - ``top_regs``
     - Every register's reset value, access type and byte strobes, low address bits,
       read-only registers under writes, unmapped reads and writes (SLVERR, data 0),
       a read and a write of one register together, an access in the first cycle after
       a reset of six cycles and after a reset of one cycle (registers written before it
       must read their reset values), ``IRQ_STATUS`` write-1-to-clear and masking,
       ring 0 before ring 1, error-log overflow, pop and clear, counter clear, a reset
       during a 24-graph job followed by reset values and a new job, and a full
       completion ring.
     - passes (``run/sim``)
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
       destination region), a job without graphs, a layer-image error whose graphs
       write no output, a status-record write error and a completion-entry write error,
       between valid jobs.
     - passes (``run/sim``)
   * - ``gcn_edge_saturate``
     - An edge combination whose sum saturates in layer 0's window, used by one graph
       of a job and then by one graph of the next job, which finds it in the cache.
       Both, and no other graph, report overflow.
     - passes (``run/sim``)
   * - ``gcn_watchdog``
     - One graph's row-pointer read never answered while the engines load and drain 23
       other graphs. The graph faults with ``WATCHDOG``, at most one partner with it,
       and every other graph is bit-identical.
     - passes (``run/sim``), about 25 minutes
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
   * - ``gcn_float``
     - The float64 check above.
     - passes
   * - ``gin_float``
     - The GIN float64 check above.
     - passes
   * - ``model_check``
     - The table functions against the function specification's accuracy table, the
       degree scalars' ranges, rounding examples, the pass word against ``pass_t`` in
       the shared package, and four aggregators on a graph worked out by hand.
     - passes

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
reported as not measured.

Cover points
------------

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
     - ``gcn_graph_errors``, ``gcn_job_errors``, ``gcn_watchdog``, ``gcn_desc_bus``
     - hit in the simulator, every code seen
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
   * - error-log overflow
     - ``top_regs``
     - hit, 4 records dropped
   * - reset during traffic, reset of one cycle
     - ``top_regs``
     - hit

Results
-------

The runs below used seed 1 in the simulator (``make run/sim/<test>``), from a random
initial state, on a machine shared with synthesis and other builds, so the times are
long by up to a factor of four (the earlier GIN runs by more, with the machine loaded about
six times over). The Verilator build of ``tb_top`` had not finished
when this was written, so no top-level test has a Verilator result yet.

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
     - about 1,500 s
     - Not rerun after the model's changes. The held graph faults after about 2.2 million cycles.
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
   * - ``gcn_float``
     - 61 s
     - Passes.
   * - ``model_check``
     - 43 s
     - Passes.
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
   * - ``gin_float``
     - 1,207 s
     - Passes on three seeds. The largest error of a layer is 1.7 LSB, at 0.12 of its
       bound, of a virtual-node vector 3.5 LSB at 0.39, and of the readout 0.7 LSB at up
       to 0.997, where the reciprocal term dominates. The whole program differs from
       float64 by up to 7.4 LSB, unchecked.
   * - ``gin_batch`` (``make perf-gin``)
     - not finished
     - Started once and stopped unfinished. The case generation alone took 1,110 s on a
       machine loaded about seven times over, and the simulation had not reached
       100,000 cycles after six more minutes. The batch needs about three million
       cycles by estimate (64 waves on each engine), which would have taken hours at that
       load. No figure was measured.

``gin_float`` was run before the testbench checked the performance counters at the end
of every case and before the design refused a pass that writes its own GEMM input
region, and the other GIN tests after both.

Tests that take longer than about three minutes on an idle machine are ``gcn_watchdog``,
whose watchdog bound is about 2.2 million cycles, and probably ``gcn_job_errors``,
``gcn_malformed`` and the five-layer GIN cases, which the Makefile allows an hour each.
