Design review
=============

The plan of Perugia-GNN was reviewed before design work by reviewers who had no part in
it and worked concrete cases through it. A second reading of the plan and the
requirements added the cases marked SR. Each row gives the failing case, its severity,
the fix, and the test or run that covers it. A cover marked *planned* has not been run
yet, and the known issues in the README list it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Cover
   * - DR-1
     - A watchdog expiry of the computing wave dropped the read data of the wave being
       loaded and cut the write-back of the wave draining on the same engine.
     - high
     - Engine traffic is tagged by wave, each wave has its own watchdog over load,
       compute and write-back, and an expiry acts only on its own traffic.
     - engine sequencer testbench (expiry in load, compute and write-back beside
       other waves); top-level ``gcn_watchdog`` is a known issue (run time)
   * - DR-2
     - A graph that declared fewer slots than it used took its partner's slots.
     - high
     - Each graph owns a slot range of its declared size, and the first combination
       beyond it faults the graph without taking a slot.
     - edge processor testbench, under-declared graph next to a valid partner
   * - DR-3
     - Degree scalars saturated on isolated nodes under GCN and PNA.
     - high
     - The degree is clamped to at least 1 where it divides, and aggregators give zero
       on an empty neighbourhood.
     - top-level ``gcn_empty`` (GCN); PNA at the top is planned
   * - DR-4
     - PNA at width 80 on 64 nodes needed three live matrices in two banks.
     - high
     - One 1,024-word feature memory with regions per program, and a footprint check
       that rejects a program that does not fit.
     - ``FOOTPRINT`` rejection in the command processor testbench and top-level
       ``gcn_job_errors``; 64-node PNA end to end is planned
   * - DR-5
     - GAT's source score and GCN's source normalization had no operand path.
     - high
     - Per-node scalar values ride with every multicast and destination piece.
     - top-level GCN tests against the bit-exact model, and ``gcn_float`` against
       the float64 layer
   * - DR-6
     - GIN with a virtual node had no per-graph vector operand or storage.
     - high
     - A per-graph vector store written by pooling passes and read by the MPUs and the
       GEMM.
     - routed and GEMM testbenches (pooling, graph-vector input); top-level
       ``gin_vn_sum`` and ``gin_vn_mean``
   * - DR-7
     - Edge-piece and destination registers were overwritten while MPU queues still
       held older work.
     - high
     - Two edge-piece registers and two sets of destination pieces and gather registers
       per MPU, selected by parity.
     - scatter and routed testbenches with the star graph, checker assertion,
       top-level ``gcn_star``
   * - DR-8
     - The slot store overflowed above width 128.
     - medium
     - No matrix is wider than 128 features.
     - ``WIDTH`` rejection in the command processor testbench and top-level
       ``gcn_job_errors``
   * - DR-9
     - K-piece rounding depended on the wave's node count.
     - medium
     - K-pieces are separate GEMM passes fixed by the program, so a result never
       depends on the partner, engine, wave or order.
     - top-level ``gcn_order``
   * - DR-10
     - A job-failure sweep wrote duplicate and early status records.
     - medium
     - A record-issued bit per graph, a sweep over graphs without one, and draining
       graphs finish normally.
     - command processor testbench (weight failure with rejected, faulted and
       running graphs), top-level ``gcn_job_errors``
   * - DR-11
     - The encoding cache could not reach 95% hits on the stated workload.
     - high
     - No layer in the tag, edge entries hold every layer, large vocabularies in
       groups of their own, merges count as misses, and the workload is specified.
     - encoding cache testbench, top-level ``gcn_edge_saturate`` on the specified workload (97.8% at seed 1); the
       top-level target run is planned
   * - DR-12
     - The utilization budget left out destination reads, chunk drains and the weight
       stall between waves.
     - medium
     - Destination pieces prefetched into a second set, double-buffered gather
       registers, and weight images resident for the job.
     - planned: MAC utilization and barrier idle target runs
   * - DR-13
     - The MPU function tables were missing from the storage budget.
     - medium
     - One function unit per MPU serving one lane per cycle.
     - function unit testbench over all 65,536 inputs
   * - SR-1
     - A loaded wave's watchdog ran while it waited for its own engine, so a small
       wave behind a large one could expire while healthy.
     - high
     - The watchdog also pauses while the wave waits for an earlier wave on its engine.
     - engine sequencer testbench (a wave queued behind a slow one and a long
       barrier hold, neither expiring), top-level ``gcn_wave_queue``
   * - SR-2
     - Round retirement did not protect gather registers and destination pieces from
       reuse two chunks later.
     - high
     - A parity set is released only when every MPU has retired and drained that chunk,
       including chunks without rounds.
     - routed testbench (every aggregator on random graphs up to 64 nodes, reset
       in mid-pass)
   * - SR-3
     - Cache tags omitted the table configuration, so a job with other groups hit
       wrong sums.
     - high
     - A new cache epoch starts when the generation or the table configuration changes.
     - command processor testbench (epoch changes), encoding cache testbench
       (epoch change with fills in flight), top-level ``gcn_cache_groups``
   * - SR-4
     - The scalar word could not hold the scores of a GAT layer with more than two
       heads.
     - medium
     - Four scalar values per node and chunk.
     - routed testbench (the three GAT passes with per-chunk scalar values); GAT at
       the top is planned
   * - SR-5
     - A bus error on one graph-descriptor read failed the whole job and left graphs
       without records.
     - high
     - Each graph of the failed burst gets a ``DESC_BUS`` record and the job goes on.
     - command processor testbench, top-level ``gcn_desc_bus``
   * - SR-6
     - A hit on a saturated edge vector did not set the graph's overflow flag.
     - medium
     - Each edge entry keeps an overflow bit per word, returned with every hit, fill
       and merge.
     - encoding cache testbench, top-level ``gcn_edge_saturate``
