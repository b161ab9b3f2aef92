Design review
=============

The plan of Perugia-GNN was reviewed before design work by reviewers who had no part in
it and worked concrete cases through it. A second reading of the plan and the
requirements added the cases marked SR. The first synthesis of the landed design gave
the findings marked FS, a review of the revised plan the cases marked RR, and a review of
its revision for closure the cases marked CR, and a review of its revision for
release the cases marked RL. A reading of the RTL against the interface specification,
of the encoding cache's epochs and of mechanisms built after those reviews (the edge
processor's end and drop of slot-fetch lookups, the sequencer's ``wave_end`` and the
feature memory's drop of a flushed unit's requests), gave the cases marked BR. The
review of the revision for 1.0 gave the cases marked R1, and the review of the reset and
error-detail fixes the cases marked FX, each listed in a section of its own. Each row gives the failing case, its severity, the fix, and the test or
run that covers it.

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
       other waves), top-level ``gcn_watchdog``, ``fault_wdog_load``,
       ``fault_wdog_compute``, ``fault_wdog_compute_pair`` and ``fault_wdog_writeback``
       (see the known issues), ``wdog_compute_mid_chunk`` (expiries inside a pass that
       projects and routes, with the engine's next wave loaded during the stall and
       bit-exact after the flush)
   * - DR-2
     - A graph that declared fewer slots than it used took its partner's slots.
     - high
     - Each graph owns a slot range of its declared size, and the first combination
       beyond it faults the graph without taking a slot.
     - edge processor testbench, under-declared graph next to a valid partner, and
       top-level ``fault_malformed`` (slot overflow paired before and after a valid
       partner, which matches its clean run)
   * - DR-3
     - Degree scalars saturated on isolated nodes under GCN and PNA.
     - high
     - The degree is clamped to at least 1 where it divides, and aggregators give zero
       on an empty neighbourhood.
     - top-level ``gcn_empty`` (GCN) and ``pna_empty`` (PNA)
   * - DR-4
     - PNA at width 80 on 64 nodes needed three live matrices in two banks.
     - high
     - One 1,024-word feature memory with regions per program, and a footprint check
       that rejects a program that does not fit.
     - ``FOOTPRINT`` rejection in the command processor testbench and top-level
       ``gcn_job_errors``; 64-node PNA end to end in ``pna_molecules`` and ``pna_hub``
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
       running graphs), top-level ``gcn_job_errors`` and ``fault_bus_weight``
       (rejected, faulted and waiting graphs, one record each). No graph can be
       draining when an image fails at the top, because every graph needs every image.
   * - DR-11
     - The encoding cache could not reach 95% hits on the stated workload.
     - high
     - No layer in the tag, edge entries hold every layer, large vocabularies in
       groups of their own, merges count as misses, and the workload is specified.
     - encoding cache testbench, top-level ``gcn_edge_saturate`` on the specified workload (97.7% at seed 1), and the
       1,024-graph GIN batch at the top (98.0%, ``make perf-gin``)
   * - DR-12
     - The utilization budget left out destination reads, chunk drains and the weight
       stall between waves.
     - medium
     - Destination pieces prefetched into a second set, double-buffered gather
       registers, and weight images resident for the job.
     - the 1,024-graph GIN batch (``make perf-gin``, then also run by ``make test``):
       69.3% GEMM MAC utilization and 11.4% barrier idle at the reset lead of 2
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
     - routed testbench (the three GAT passes with per-chunk scalar values), top-level
       ``gat_molecules``, ``gat_hub`` and ``gat_large_logits``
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
   * - FS-4
     - The routed stage took about 133 cycles per chunk on a 40-node molecular graph,
       because destination pieces for the next chunk shared the walker's feature memory
       port.
     - high
     - The loader reads destination pieces through a feature memory port of its own,
       and the walker and the loader follow every read by its response rather than a
       fixed latency.
     - routed testbench (cost on the 40-node molecule, 103.4 cycles per chunk, and
       random read latencies on every port), scatter testbench
   * - FS-5
     - In a pass with a GEMM and a routed stage, routing of chunk *g* waited until
       column group *g* was written to the feature memory and read back through it.
     - medium
     - A staging buffer of two chunk slots of source and destination pieces for 64
       nodes, which the GEMM fills with group *g* + 1 while the scatter routes chunk *g*.
       A bound checker asserts that no slot is overwritten before its release and no
       group is read before it is complete.
     - routed testbench (staged passes on random graphs and the cost graphs), GEMM
       testbench (staged chunks against their outputs), engine testbench, top-level
       GCN cases (layer 0 is staged, ``gcn_full`` on 64 nodes in four groups)
   * - RR-5
     - A routed cost of the pairs plus 20 cycles cannot be met on a star-like graph,
       a graph without edges or 32 single-source rounds.
     - medium
     - The cost is the largest of the busiest MPU's targets, the pairs plus one round
       trip per two rounds, and *N* destination loads, plus at most 20 cycles.
     - routed testbench (each term and the measured cycles per chunk on the molecule,
       a star, a graph without edges and 32 single-source slots)
   * - FS-1
     - The reset synchronizer ANDed the pad into its output, so the pad reached the
       feature memory's arbiter and the ready logic of every unit, and synthesis timed
       the reset input as data through those paths.
     - high
     - The synchronizer's output comes from flops only, and a registered reset tree
       gives every unit and every engine its own stage. Every ready is gated by the
       registered reset of the logic behind it, and the ports follow ``rst_n`` by the
       cycle counts that the interface specification gives.
     - reset synchronizer testbench (synchronizer and tree stage against the pad),
       top-level ``top_regs`` (a reset in mid traffic with reads offered at the last
       accepting edge and after it, and an access in the first accepting cycle)
   * - FS-2
     - The feature memory granted its six ports in series in the request cycle and
       returned ``req_ready`` combinationally, so one engine missed 2.5 ns by 2.7 ns on
       paths from a GEMM row register through the arbiter to every client's accept.
     - high
     - A two-entry request queue at every port, so each ready is a register, and a
       grant among the queue heads. Accesses to one word keep the order in which the
       ports accepted them, responses stay in order per port, and the GEMM, the
       scatter and the write-back follow their reads until the data returns.
     - feature memory testbench (random traffic, every port contending, every port
       on one bank half, reset in mid traffic, order of accesses to one word, grant
       against a serial walk), engine testbench and the top-level GCN cases
   * - FS-3
     - The routed block of one engine took 2.98 M cells and 590 k registers and missed
       the clock. Each MPU carried 1,400-bit items through 19 ring registers under one
       enable that depended on the function unit and the output queue, and every ALU
       slot selected operands from all nodes' destination pieces.
     - high
     - A pipeline without a shared stall, with exits reserved at entry, node operands
       read once at entry, a side queue in front of the function unit, and gather
       entries in register-file RAMs with a read-modify-write bypass.
     - MPU testbench (random passes, star passes with 16-lane table ops, back-to-back
       messages to one node, both parities in flight), routed testbench (every
       aggregator on 48 to 64 nodes, full sequences with table ops), ``make synth-unit
       U=pgn_routed`` with the MPUs and gathers built once (the cell budget and the
       clock are still missed, see the synthesis guide, section Results)
   * - RR-1
     - On a star graph with a 16-lane table op in the message sequence, items entered
       one a cycle and the side queue in front of the function unit overflowed.
     - high
     - An item whose sequence has a table op takes a side-queue credit at entry and
       keeps it until it leaves, so looping items never wait for a place. Without a
       credit an item waits in the input queue.
     - MPU testbench (star passes, credits exhausted while looping items and new
       messages compete, checked by count), routed testbench (star with full
       sequences), MPU checker assertions on credits and side-queue overflow
   * - RR-3
     - After a watchdog expiry, a late cache fill overwrote the slot store of the next
       wave, which then reported a clean status with a wrong result.
     - high
     - Cache waiters and responses carry the wave, the edge processor drops a
       delivery for a wave that is no longer loading or fetching, and the cache drops
       the waiters of an expired wave. A slot fetch of a wave that ended early is
       aborted when a load takes its table buffer or context.
     - top-level ``wdog_late_fill``, ``wdog_late_fill_same_slot`` (the late fill
       arrives while every engine loads a new wave, once right after the expiry and
       once after a wave in between), ``fault_bus_weight``, edge processor testbench
       (a load into the table buffer and into the context of an ended wave's slot
       fetch)
   * - RR-4
     - A fill that never returned kept taking merges, so nearly every later graph with
       the same combination faulted.
     - medium
     - An MSHR whose waiters have all expired is orphaned: it matches no lookup and is
       freed when its read completes.
     - top-level ``wdog_lost_fill``
   * - CR-1
     - Folding the batch norm into the first linear layer's pass removed both early
       GEMM starts, so a five-layer GIN layer at width 128 on a wave of about 50 nodes
       came to about 64% utilization instead of 69%.
     - high
     - A GEMM-and-update pass starts its GEMM under the route-only pass before it, and
       a GEMM-only pass starts once the GEMM stage of the pass before it has finished,
       following that pass's update writes. Rows that emit still wait for the pass
       before to end.
     - GEMM testbench (in-place passes write the staging buffer only), routed
       testbench (an in-place pass in each random wave), engine sequencer testbench
       (both early starts in every wave of its first program, with checker assertions
       that an early start waits for the running GEMM stage and that its emitting rows
       wait for the pass before), top-level ``gin_early_start`` (both early starts on
       graphs of 48 to 64 nodes, bit-exact), ``gin_empty_pair`` (a graph without edges
       in a pair under the in-place program), ``program_random`` (both sequences in
       random programs) and ``gin_batch`` (``make perf-gin``, 69.3% on the in-place program at the
       reset lead of 2)
   * - CR-2
     - A wave expired while its GEMM row read waited, ungranted, in a feature-memory
       port queue. The flush reset the GEMM unit but not the queue, so the stale word
       could answer the next wave's first row read with no fault. The walker's piece
       reads and the loader's destination reads were exposed in the same way.
     - high
     - The feature memory drops the queued requests of the GEMM unit's and the routed
       block's ports and discards their reads in flight in every cycle in which the
       units are held in reset for the flush.
     - feature memory testbench (ports flushed for 1 to 24 cycles under contention,
       every response after a flush checked against a read made after it), feature
       memory checker assertions ``a_no_response_after_flush``, ``a_flush_empties``,
       ``a_flush_no_grant`` and ``a_flush_silent``, and top-level
       ``wdog_flush_contention`` (a star on four engines is released when a probe of
       its engine has counted its compute bound less a lead of 300 to 900 cycles,
       must expire inside its projecting and routing pass, and each engine's next
       waves are bit-exact; no port shows whether a read was queued at the flush)
   * - CR-3
     - A job whose first layer image failed before any of its graphs was recorded or
       dispatched wrote no status records, so the number of records depended on memory
       latency (``fault_bus_weight`` in Verilator, where the image error of the second
       job came back before any of its descriptors had been checked).
     - high
     - The front end records every graph of the job that was not dispatched with
       ``WEIGHT_BUS``, up to the job's graph count and including graphs whose
       descriptors were never read, whatever was recorded or dispatched before the
       failure.
     - command processor testbench (an image error before any record or dispatch of a
       job of 40 graphs whose last descriptors are never read, one record for every
       graph), top-level ``fault_bus_weight``, ``fault_weight_before_dispatch`` (1,024
       graphs, descriptors answered only after the image error) and
       ``fault_weight_after_dispatch`` (256 graphs, the failed burst answered after
       waves wait for it at the barrier), each with exactly one ``WEIGHT_BUS`` record
       per graph and a clean job after it
   * - RL-1
     - A job whose images no longer fit would stop a job that runs: a six-layer PNA at
       width 80 needs about 1.1 MiB, and a GIN job of 330 KiB entering while a
       four-layer PNA of about 750 KiB drains would leave waves waiting for image space
       while their watchdogs count. Raised as high, but the interface specification
       already prevented it, and the plan did not say so.
     - high as raised, no fault in the design
     - A job whose images exceed 1 MiB is refused with ``IMAGE_SIZE``, and a job enters
       its program slot only when its images fit beside those of the job in the other
       slot, so no wave of a running job waits for image space. The plan states both
       rules, and the interface specification's register table says that
       ``BARRIER_LEAD`` is sampled when a job enters its slot, which can be before the
       previous job completes.
     - top-level ``fault_job_checks`` (``IMAGE_SIZE`` for three images of 400 tiles),
       top-level ``lead_slot_wait`` (a job that does not fit beside the
       draining one waits to enter its slot and then runs bit-exact)
   * - RL-2
     - After a generation change a wave missed on the dominant bond and its MSHR's read
       never returned. Waves on other engines merged into the same MSHR before the first
       waiters expired, so it was never orphaned and nearly every later wave of the job
       expired.
     - medium
     - An MSHR closes to new lookups as soon as the wave of any of its waiters expires
       or ends, keeps its other waiters, and stays allocated until its read returns. A
       later lookup of the same combination takes a new MSHR and reads the table again.
     - encoding cache testbench (a fill held for good while waves keep looking up its
       combination, failing on the former design), cache checker assertions
       ``a_orphan_closed`` and ``a_killed_no_merge``, top-level ``mshr_held_fill``
       (node 0 of 64 graphs looks up the held row, and every graph whose first array
       read follows the first expiry must be bit-exact) and ``wdog_lost_fill``
   * - RL-3
     - A lead of 0 would refuse every request, the slowest engine's included, and with
       the watchdog stopped at the barrier nothing would expire.
     - low
     - ``BARRIER_LEAD`` holds a written 0 as 1 and reads back what it holds, so the
       barrier never sees a lead below 1. Its grant rule also grants the slowest
       active engine at any lead, 0 included, once its image is resident.
     - host interface testbench (a written 0 reads 1, bits [3:0] held and bits above
       read 0), ``make formal`` task ``barrier`` (the slowest active engine waits at
       most 2 cycles without a grant, for every lead from 0 to 15, unbounded), the
       barrier checker's ``a_slowest_granted`` and ``a_grant_in_time`` in every
       simulation of the command processor, top-level ``lead_zero``, ``lead_identical_gin``,
       ``lead_identical_gat``, ``lead_mid_job`` and ``lead_faults`` (each passed in the
       simulator and in Verilator at the shipped size; ``make test`` runs
       ``lead_mid_job`` on the shipped model and the others on the reduced top)
   * - RL-4
     - The claim that results do not depend on the configuration or the lead fails
       under memory errors, because which waves merged into a failed fill, or were
       draining at an image error, depends on timing.
     - low
     - The equality is stated for runs without memory errors or expiries. With an error
       a test accepts the error on every graph that could have used the failed data and
       checks the rest bit for bit.
     - top-level ``lead_identical_gin`` and ``lead_identical_gat`` (clean jobs,
       bit-identical at leads 1, the reset value and 15), ``lead_faults`` (an expiry
       and a malformed graph at lead 15, every other graph bit-exact), ``size_compare``
       (``gcn_window``, a clean job, at the shipped size and at two engines of two MPUs,
       every written byte equal) and ``small_fault_malformed`` (the malformed run at two
       engines of two MPUs, each code as the specification gives it).
   * - BR-1
     - A cache fill held open while 16 epochs start. Its stale MSHR still matched any
       lookup with an equal key, 4-bit epoch included, so a lookup of a new table
       generation whose epoch came round to the fill's merged into it and got the old
       table's sum. At the top it cannot happen, because a wave keeps its job's program
       slot busy until its engine has reported all of its graphs, so at most one epoch
       starts while a fill is open.
     - medium (the cache alone)
     - A stale MSHR whose epoch is current again is closed to lookups. It still
       answers its own waiters, and never installs.
     - encoding cache testbench, epoch-wrap phase (failed on the former design in both
       simulators), cache proof checker and ``make formal/enc_cache``
       (``a_merge_current``, k-induction)
   * - BR-2
     - A fill closed by an expired wave, with a waiter left, and the new fill of the same
       key both install in one set. Checked whether a later lookup can read the older
       copy with data of another generation or fill.
     - none found
     - No fix at the time. Both fills read the same rows under one epoch and a stale
       fill never installs, so both ways hold the same sum, and one way is wasted until
       evicted. Raised again as R1-2.
     - encoding cache testbench, two-ways phase (the closed fill installs in the
       set's highest way, and all 8 later lookups hit it with the table's sum)
   * - BR-3
     - A slot fetch ended by ``wave_end`` had its lookup wave killed in the cache only
       after the fetch reported done (3 cycles late in the edge processor testbench,
       later while a request waited at the cache port), where a flush kills an expired
       wave's lookups at once. A lookup of another engine could merge in that time
       into a fill that never returns, and its wave then expired. Also worked through,
       with no fault: ``wave_end`` in the cycle a fetch starts (the sequencer starts no
       fetch for a wave without live graphs), a request held at the port at the end
       (taken later and killed again after done), and late responses of the ended
       fetch (dropped by lookup wave).
     - low
     - The edge processor kills the ended fetch's lookup wave in the cycle of
       ``wave_end``, and again after done as before.
     - edge processor testbench, wave-end case (the kill must come in the cycle after
       ``wave_end`` is driven, failed on the former design), checker assertion
       ``a_ended_fetch_kill``, top-level ``wave_end_fetch``
   * - BR-4
     - The edge processor's drop of a graph's lookups after a failed one. Worked
       through: a failure while the partner still waits, a failure in the cycle that
       the graph's next lookup issues, refusals of the dropped graph, a late hit of the
       dropped graph during the next layer's fetch, which reuses the lookup wave (held
       off by the dropped flags, which stay until the table buffer is loaded again),
       and a failure in the cycle of an abort (no drop, and the end or expiry records
       the graph).
     - none found
     - No fix.
     - edge processor testbench, failed lookup with a held one of the same graph (the
       held lookup is answered during the next fetch of the same wave and must be
       dropped) and with a held one of the partner
   * - BR-5
     - The sequencer's ``wave_end``. Worked through: one pulse a cycle after a wave is
       left without live graphs, none after reset, and no slot fetch for a wave
       without live graphs. The aborted fetch of a queued wave leaves its slot buffer ready until
       the wave reaches compute and finishes, so the computing wave fetches one layer
       at a time meanwhile.
     - none found (the held buffer costs time only)
     - No fix.
     - engine sequencer testbench (each wave ends once, with every graph reported),
       edge processor testbench wave-end case
   * - BR-6
     - The feature memory's drop of a flushed unit's requests. Worked through: a
       request taken in the last cycle before the units' reset (dropped by the clear),
       a head granted in the first flush cycle (a read is discarded, and a write lands
       in the expiring wave's own region before it is freed), a read answered in the
       first reset cycle (reaches a unit held in reset), and another port's head that
       waits for an older request of a flushed port (released when it is dropped).
     - none found
     - No fix.
     - feature memory testbench flush cases and checkers (see CR-2), ``make formal``
       task ``fbuf`` (14 cycles), top-level ``wdog_flush_contention``
   * - BR-7
     - A wave of a job whose layer image fails gets its records from the command
       processor, but its engine learns of the failure only when the wave asks the
       barrier for a layer. A wave still loading, whose load waits on a node lookup
       that is never answered, holds the engine's load path until its load watchdog
       expires (at least 829,440 cycles at the reset memory term), and its lookup wave
       stays live, so the fill keeps taking lookups of other engines, whose waves then
       expire.
     - low (needs a layer-image error and a table read that never returns)
     - Fixed. The command processor sends each program slot's failed flag to the
       engines, and an engine ends every queued or loading wave of a failed slot as it
       ends a wave whose graphs are all recorded. The edge processor drops the wave's
       slot fetch and load, and the wave's lookups are killed in the cache.
     - top-level ``fault_weight_loading`` (both jobs end by cycle 43,656 against a
       load bound of at least 890,880, the next job bit-exact; on the former design no
       job ended within the case's limit), engine sequencer testbench failed-slot phase
       and edge processor testbench ended-load case (both failed on the former design),
       checker assertions ``a_failed_wave_ends`` and ``a_ended_load_stops``

Review of the revision for 1.0
------------------------------

The revision for 1.0 ends the queued and loading waves of a failed job and computes
lane-uniform table ops in a function stage of the MPU ring. Its review gave the cases
below. The review also worked through a dispatch that meets the failed flag (the flag
is a level, so the wave is still ended), the credits of looping items (the ring drains,
so nothing deadlocks) and the clear of the flag when a slot is reused (the program load
comes before any dispatch), and found no fault in them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1-1
     - An engine faults a graph of a loading wave, for example on a bad column, and its
       record is on its way when the job's layer image fails. The command processor's
       sweep writes ``WEIGHT_BUS`` for the graph, and the engine's own record then
       arrives, so the graph gets two records.
     - high
     - Exactly one record per graph, either the engine's code or ``WEIGHT_BUS``.
       Engines report each graph of an ended wave once, and the record unit's sweep
       covers only graphs that were never dispatched.
     - top-level ``fault_weight_record_meet`` (the image error swept across the
       malformed graph's fault, each order met), command processor testbench phase of
       engine faults one cycle before, in and after the failure, record checker
       assertions ``a_record_once`` and ``a_weight_bus_failed``, ``make formal/cmd_record``
       and ``make formal/cmd_dispatch``
   * - R1-2
     - A fill that was closed by a killed wave and the new fill of the same key both
       install, so the key is held in two ways of one set. A hit encoder that ORs the
       matching way numbers would read a third way. The lookup takes the highest
       matching way, so BR-2 found no wrong data, but a way is wasted and the result
       rests on that encoding.
     - high
     - A closed fill answers its own waiters and installs nothing. The cache checker
       asserts that no key is held in two ways.
     - encoding cache testbench, two-ways, killed-wave and install-kill phases (the
       first failed on the former design), checker assertions ``a_key_one_way`` and
       ``a_killed_no_install``, ``make formal/enc_cache`` (``a_closed_no_install``),
       top-level ``fault_weight_loading``
   * - R1-3
     - One function unit shared by the new function stage and the side queue loses a
       lane or starves the side queue, because the stage cannot stall.
     - high
     - The stage has its own pipelined one-lane function unit and its own copy of the
       tables.
     - MPU and routed testbenches, mixed passes with a lane-uniform exponential in the
       messages and a 16-lane reciprocal in the updates, bit-exact and each using both
       function units, top-level ``program_uniform``
   * - R1-4
     - An item that skips the function stage and one that went through it reach the
       loop-back in the same cycle, and one of them is lost.
     - high
     - Every item of a pass that uses the stage goes through it, and the stage is
       switched in or out only between passes, when the MPU is empty.
     - the MPU checker's assertions of one item per place at the exit, the update
       queue and the stage's place, and of a stage switched only while the MPU is empty,
       the mixed passes of R1-3, top-level ``program_uniform`` (passes that alternate
       with and without the stage)
   * - R1-5
     - One item a cycle cannot be reached on a whole star graph, because each chunk
       also costs the scatter's destination-piece loads.
     - medium
     - The rate is measured on a continuous stream into one MPU while its input queue
       holds items. The GAT routed-stage cycles per chunk on the 40-node molecule are
       reported beside those of a pass without table ops.
     - the MPU testbench's rate case (1.000 items a cycle with the op at positions 4,
       1 and 0) and the routed testbench's report of GAT's passes on the molecule
       (169.1 and 118.8 cycles per chunk against 86.0 without table ops)

Review of the reset and error-detail fixes
------------------------------------------

A later change makes every unit leave reset at the same edge, frees an orphaned cache
fill at once with a read token that drops its late beats, gives bus errors the address
of the failed beat or burst, and cuts the weight buffer's image reads at 1 KiB
boundaries. A review of that change gave the cases marked FX. It also worked through a
one-cycle pulse with a flush pending, an orphan freed while its row pick waits, a late
beat that arrives in the cycle of its MSHR's reallocation, the token budget (at most 47
of 64 tokens taken), the failed address's timing against the fill's end, bursts cut at
4 KiB pages, and the weight buffer's 16 read IDs against 200 cycles of latency, and
found no fault in them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Cover
   * - FX-1
     - A graph writes three requests. The first request's burst at beat 16 answers
       SLVERR first, the second request's burst at beat 32 answers DECERR next, and
       the first request's other bursts answer late, so the second request completes
       first. The write-back kept the first completion with an error and reported
       ``WRITE_DECERR`` at beat 96, where the specification names the SLVERR burst.
     - medium
     - The memory engine reports each request's first error as its response leaves the
       response stages, never stalled, so reports of every client come in return order,
       and the write-back keeps the first report of each graph.
     - engine sequencer testbench, crossed responses of two requests of one graph
       (failed on the former design), memory engine testbench's check of every report
       against the return order, ``make formal/mem_write_done`` (``a_error_report``)
   * - FX-2
     - A fill reads two rows. A beat of the first answers SLVERR, then a beat of the
       second answers DECERR. The waiters got ``FILL_DECERR``, the worst response,
       with the address of the SLVERR beat.
     - low
     - The MSHR keeps the code of its first failed beat with that beat's address.
     - encoding cache testbench, whose every error response must carry the code of the
       beat that its address names, and whose fill-error phase reads a SLVERR row and a
       DECERR row in one fill at random latency. It was not run on the former design.
   * - FX-3
     - The synchronizer's second flop was built once for the top and once for each
       engine. A ``rst_n`` edge inside the setup window of the first flop could
       resolve differently in two copies, and one engine would leave reset a cycle
       apart from the units it talks to.
     - low
     - One second flop drives every unit's reset stage.
     - none in simulation, which has no metastability. The reset cases
       ``reset_power_silent``, ``reset_after_jobs`` and ``reset_mid_traffic`` run on
       the tree with one second flop.

Mechanisms not reviewed
-----------------------

The in-place pass, the accumulating GEMM pass with its old-value reads, and the hold of
an early GEMM's upstream count until its pass's route stage starts were built after the
review of the revision for closure, and no review has worked through them. The early
GEMM start, the written-chunk counts and the four edge-piece registers were worked
through in that review, which found no failing case in them.
