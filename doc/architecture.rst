Perugia-GNN microarchitecture
=============================

Perugia-GNN is built from five shared units and eight graph engines on one clock,
``clk``, with one synchronous active-low reset. The host interface and the command
processor turn ring entries into waves of one or two graphs. The memory engine carries
all traffic to the 512-bit AXI4 port, and the weight buffer and the encoding cache feed
the engines with layer weights and summed embeddings. Each engine can load one wave,
compute a second and write back a third at the same time.

You find the behaviour at the ports in the Perugia-GNN interface specification, and the
arithmetic of the table functions and the degree scalars in the Perugia-GNN function
specification. This guide describes how the RTL implements them in the shipped
configuration of ``pgn_pkg`` (``NUM_ENGINES`` = 8, ``NUM_TREES`` = 16,
``MACS_PER_TREE`` = 32, ``NUM_MPUS`` = 8, ``NUM_LANES`` = 16).

The engine count and the MPUs per engine are also parameters of ``pgn_top``
(``ENGINES`` and ``MPUS``, the package's counts by default), so that a smaller top can
be built and simulated. They are passed down by name to every unit whose ports or tables
depend on them: the memory engine's clients, the encoding cache's ports (``PORTS``), the
command processor's dispatch and barrier, the weight buffer's tile ports, the host
interface's ``CONFIG`` value, and in each engine the routed block, the scatter, the MPUs
and the gathers. ``MPUS`` must be a power of two, because node *v* belongs to MPU *v*
mod ``MPUS`` and the scatter takes that MPU from the low bits of the node number. With
fewer MPUs each one holds more local nodes, and its node operand store and the gather's
stores grow to two words per local node. The package's types keep the shipped widths
(engine and port numbers stay three bits), and an MPU item carries its local node number
at the width that two MPUs need, five bits, of which the shipped size uses three. The
trees, the MACs per tree and the lanes per MPU are fixed, because the weight tile, the
word and the chunk formats depend on them. The tables below give the shipped sizes.

Top level
---------

``pgn_top`` has flat ports only. Beside the units below it holds the reset tree of the
units at the top (``pgn_top_reset``, see Reset) and ``pgn_perf_events``, which
registers the MAC counts and barrier-idle flags of the engines (``g_engine[0..7]``) and
adds them into the performance counter inputs. The top itself holds only instances and
wiring.

::

       s_axil_*   irq
           |       ^
   +-------+-------+---+  host_cmd  +--------------------+   rd, wr   +-----------------+
   | pgn_host_if       |<---------->| pgn_cmd_proc       |<---------->| pgn_mem_engine  |
   | registers, rings, |            | job fetch, checks, |            |                 |
   | error log, perf   |            | window, pairing,   |            | 11 read clients |
   +-------------------+            | barrier, records   |            | 9 write clients |
                                    +--+------+------+---+            | 32 read IDs     |
                         job (cache    |      |      | dispatch[8]    | 32 write IDs    |
                         and engines)  |wload |      | barrier[8]     |                 |
          +----------------------------+      v      |                |                 |
          |                  +------------------+    |      rd        |                 |
          |                  | pgn_weight_buf   |<---|--------------->|                 |
          v                  | 1 MiB, 16 banks  |    |                |                 |-- m_axi_*
   +----------------+        +--------+---------+    |                |                 |
   | pgn_enc_cache  |        rd       |              |                |                 |
   | 16 sets x 4    |<----------------|--------------|--------------->|                 |
   | 8 MSHRs        |                 | wtile[8]     |                |                 |
   +-------+--------+                 |              |                |                 |
           | enc[8]                   |              |                |                 |
           v                          v              v                |                 |
   +----------------------------------------------------------+ rd, wr |                 |
   |                      pgn_engine x 8                      |<------>|                 |
   +----------------------------------------------------------+  (x8)  +-----------------+

The units are connected through SystemVerilog interfaces, one modport on each side.

===============  =====================  ==================================================
Instance         Interface              Carries
===============  =====================  ==================================================
``host_cmd``     ``pgn_host_cmd_if``    Rings, completion ring, error records, busy, epoch
                                        and event pulses, between ``pgn_host_if``
                                        (``host``) and ``pgn_cmd_proc`` (``command``).
``job``          ``pgn_job_if``         Program and table words and epochs, from
                                        ``pgn_cmd_proc`` to the cache and the engines.
``wload``        ``pgn_wload_if``       Image loads, to ``pgn_weight_buf``.
``mem_rd[11]``   ``pgn_mem_rd_if``      Reads of client 0 (command processor), 1 (weight
                                        buffer), 2 (cache) and 3 to 10 (engines).
``mem_wr[9]``    ``pgn_mem_wr_if``      Writes of client 0 (command processor) and 1 to 8
                                        (engines).
``wtile[8]``     ``pgn_wtile_if``       Tile requests and responses of each engine. The
                                        weight buffer drives the tile data once, on
                                        ``tile_data``, which the top wires to the
                                        ``rsp_data`` of every instance.
``enc[8]``       ``pgn_enc_if``         Cache lookups and responses of each engine.
``dispatch[8]``  ``pgn_dispatch_if``    Waves to each engine, graph completions, MAC count
                                        and barrier idle back.
``barrier[8]``   ``pgn_barrier_if``     Layer requests, grants with the image tile and
                                        layer done.
===============  =====================  ==================================================

Graph engine
------------

``pgn_engine`` holds one sequencer, one edge processor, one GEMM unit, one routed block,
one write-back unit, the feature memory and the graph vector store, each with its own
reset stage in ``pgn_engine_reset``. The GEMM unit and the routed block share the
engine's weight port through ``pgn_wtile_mux``. The engine itself holds only instances
and wiring.

::

    dispatch  barrier  job            cache       rd
       |         |      |               |          |
   +---+---------+------+---+ load_*, +-+----------+------------------+
   | pgn_engine_seq         | flush   | pgn_edge_proc                 |
   |  program store         |-------->|  loader, CSR checker,         |
   |  region allocator      | slot_   |  slot map, tables,            |
   |  watchdog, 4 waves     | fetch_* |  degree ROM, node encoder,    |
   |  pass sequencing       |-------->|  slot fetch                   |
   +--+--------+--------+---+         +--+----------------+-----------+
      | gemm_  | route_ | wb_*           | enc_wr         | route
      | ctrl   | ctrl   |                |                v
      v        |        |                |      +--------------------------+
   +----------+|        |                |      | pgn_routed               |
   | pgn_gemm |+--------|----------------|----->|  config, const, scalars, |
   | 16 trees |         v                |      |  pgn_scatter + loader,   |
   | x 32 MAC |  +---------------+       |      |  staging buffer,         |
   +----+-----+  | pgn_writeback |--> wr |      |  8 x pgn_mpu, 8 x        |
        |        +-------+-------+       |      |  pgn_gather, output      |
        |                |               |      +------------+-------------+
        |                |               |                   |
   =====+================+===============+===================+====== feature_port[7]
        pgn_feature_buf: 1,024 words of 512 bits, 4 banks x 2 halves
   =====+================+===================================+====== gvec_port[5]
        pgn_gvec_store: 2 buffers x 2 graphs x 4 words

   pgn_gemm (gemm_tile), pgn_routed (routed_tile) --> pgn_wtile_mux --> wtile

The sequencer drives the edge processor and the write-back unit over flat ports
(``load_*``, ``flush``, ``wave_end``, ``slot_fetch_*`` and ``wb_*``), and the rest are
interfaces. Both take the job broadcast ``job``, whose ``slot_failed`` vector has one bit
per program slot that the command processor sets when the slot's job has a failed layer
image and clears when the next job enters the slot. The sequencer ends the waves of a
failed slot that have not reached compute (see Engine sequencer).

===================  ===================  ==================================================
Instance             Interface            Carries
===================  ===================  ==================================================
``feature_port[7]``  ``pgn_fbuf_if``      Feature memory ports 0 (edge processor
                                          ``enc_wr``), 1 and 2 (GEMM ``in_rd``,
                                          ``out_wr``), 3 and 4 (routed ``piece_rd``,
                                          ``out_wr``), 5 (write-back ``fbuf_rd``) and 6
                                          (routed ``dst_rd``).
``gvec_port[5]``     ``pgn_fbuf_if``      Graph vector store ports 0 and 1 (GEMM), 2 and 3
                                          (routed block) and 4 (write-back).
``gemm_ctrl``,       ``pgn_pass_if``      Pass start, context and progress, between the
``route_ctrl``                            sequencer and the GEMM unit or routed block.
``route``            ``pgn_route_if``     Code rows, slot masks, edge pieces and scalar
                                          initialisation, from the edge processor.
``stage``            ``pgn_stage_if``     Output chunks of a staged pass, from the GEMM
                                          unit to the scatter's staging buffer.
``gemm_tile``,       ``pgn_wtile_if``     Tile requests of the GEMM unit and the routed
``routed_tile``                           constants, to ``pgn_wtile_mux``.
``mcast[8]``         ``pgn_mcast_if``     Multicasts and pieces from the scatter to each
                                          MPU, and credits back.
``agg[8]``           ``pgn_agg_if``       Messages and aggregate requests from each MPU to
                                          its gather unit, and aggregates back.
===================  ===================  ==================================================

How a job flows
---------------

**Rings and validation.** Software writes a job descriptor into ring 0 or ring 1 and
advances the ring's ``HEAD``. While ``CTRL.ENABLE`` is set and a job context is free,
``pgn_cmd_fetch`` takes the next job, ring 0 first, and advances ``TAIL`` once the
descriptor has been read. It checks the descriptor, waits until the next of the two
program slots is free, and reads and checks the header, the passes and the table
configuration. A job that fails a check or a read, and a job without graphs, goes
straight to its completion entry.

**Program broadcast.** Each program and table word that reads without error is broadcast
on ``job`` into the program slot as it arrives. Words 0 to 31 hold the header and passes,
and words 32 to 35 the table configuration (``JOB_WORD_TABLE``). The engines' program
stores, the edge processors and the encoding cache capture what they need. When the job
is accepted, the epoch advances if its ``generation`` or table configuration differs
from the previous job's, and ``epoch_start`` clears the cache. The weight scheduler then
loads the job's layer images into the weight ring.

**Window and pairing.** The graph front end reads the graph descriptors, records a graph
that breaks a limit at once, and passes the others into the 16-entry window. When the
window is full, or the job has no more descriptors, the graph with the most edges is
paired with the graph of fewest edges that fits beside it (at most 64 nodes, 1,024 edges
and 32 declared slots in all). The graph with fewer slots goes first, so the partner's
nodes and slots follow it (``node_base``, ``slot_base``).

**Dispatch and load.** The wave goes to an engine that raises ``wave_ready``, in
round-robin order. The engine gives it a wave context (whose index is the wave's tag),
region 0 and a routing-table buffer, and arms its watchdog. The edge processor reads the
arrays, checks them, builds the routing tables and in-degrees, writes the node encodings
into region 0 and initialises the scalar table. A graph that fails is reported when the
load ends, and the other graph of the wave goes on.

**Passes and barrier.** When the wave's turn to compute comes, it takes its other regions
and a graph-vector buffer. Before the first pass of each layer the sequencer waits for the
barrier's grant, which carries the ring tile of the layer image, while the slot vectors
are fetched one layer ahead. For each pass the sequencer reads the pass word, maps the
logical regions to physical bases and starts the GEMM unit, the routed block or both.
The routed block follows the GEMM column group by column group.

**Write-back, records and completion.** A finished wave keeps only its output region (or
its graph vectors) and joins the drain queue. The write-back writes each live graph's
rows into its output slot and reports the graph when its last write response is back.
The command processor writes the status record of each reported graph. Once all
records of the job have their responses and the job's image loads are over, it writes
the completion entry, advances ``CQ_PROD`` and sets the interrupt status. Jobs complete
in the order they were taken.

Units
-----

The RAM macros of each unit are listed under `Storage`_.

Host interface
~~~~~~~~~~~~~~

``pgn_host_if`` connects the flat ``s_axil_*`` ports, ``irq``, ``cmd``
(``pgn_host_cmd_if.host``) and the ``perf_add`` vector of the top level. It holds the
register map of the Perugia-GNN interface specification in flops, the 16-entry error log
(a ``pgn_fifo`` of ``errlog_t``) and fifteen 64-bit performance counters. It takes one
write and one read at a time. A write is accepted in the cycle that ``s_axil_awvalid``
and ``s_axil_wvalid`` are both high and no write response waits, and both responses are
registered. The error log does not stall the command processor (``errlog_ready`` is tied
high), so a record that arrives while the log is full is dropped and counted.
Interrupt coalescing keeps a saturating count of unsignalled completion entries and a
saturating cycle count from the first of them, and compares both with their registers
in the cycle after they change, so the status bit is set two cycles after the event.
The top level registers every engine's MAC count, barrier wait and layer activity and
adds the eight engines up into ``perf_add`` in the next stage. The host interface
registers ``perf_add`` before its counters add it, so no counter adds more than one
registered value a cycle. The layer activity comes from the
barrier, which keeps the convolution layers (those with a routed pass) of each program
slot. The program check collects the routed passes and layer marks by pass index as the
words arrive in any order and derives the convolution layers from them.

Command processor
~~~~~~~~~~~~~~~~~

``pgn_cmd_proc`` connects ``host``, ``rd``, ``wr``, ``wload``, ``job``, ``dispatch[8]``
and ``barrier[8]``. It contains the following modules.

- ``pgn_cmd_fetch`` and ``pgn_cmd_program_check`` choose the ring, read and check the
  job, the header, the passes and the table configuration, broadcast the words on
  ``job`` and keep the epoch. The header checks take two cycles and the others run as
  the words arrive. The previous job's four table words are kept in flops.
- ``pgn_cmd_slots`` marks a program slot busy while its graph front end or image load is
  active or any of its graphs is in an engine.
- ``pgn_cmd_weight`` places the images of a job in the 1,024-tile ring after the previous
  job's images and loads them one at a time. All images of a job stay resident until the
  job leaves its program slot, and a job waits until its images and those of the job in
  the other slot fit together.
- ``pgn_cmd_barrier`` keeps each engine's position in its job as one number, the base
  of its wave round (the round times the job's layer count) plus its layer. The base of
  the job's open round and of the round after it are kept per program slot, so a new
  request takes its position from a register and one add. A request is granted when its
  image is resident (or its load failed) and it is at most *LEAD* positions ahead of
  every active engine of the same job, where *LEAD* is ``BARRIER_LEAD`` as it stood when
  the job entered its slot, latched per slot. Positions are 16 bits and compared by
  their signed difference, so they may wrap. The comparison is registered, so a grant
  reaches the engine three cycles after its request at the earliest, and no grant is
  given in the cycle after any engine's new request, whose position the registered
  comparison does not hold yet.
- ``pgn_cmd_graph_fetch`` reads descriptors in requests of up to 16 beats, four in
  flight, into a 32-entry staging RAM, checks the limits of each as it arrives, and
  flushes the window when an image load fails.
- ``pgn_cmd_window`` and ``pgn_cmd_pair`` hold the 16-entry window, rank it by edge
  count and keep the wave register.
- ``pgn_cmd_record`` and ``pgn_cmd_errlog`` keep four job contexts in take order, write
  status records as masked one-beat writes and completion entries with 16 write tags,
  and merge job, graph and write errors into the error log.

The job fetch and the descriptor reads share ``rd``, the fetch first, and the read tag
carries the read kind in its top two bits. About one wave can be formed every seven
cycles, because each change of the window restarts the six-stage pairing pipeline.
Records are taken from the front end and the eight engines in round-robin order, one a
cycle.

Memory engine
~~~~~~~~~~~~~

``pgn_mem_engine`` serves ``rd[11]`` and ``wr[9]`` and drives the ``m_axi_*`` ports. The
read path (``pgn_mem_read``) gives each read client a splitter that holds one request of
up to 64 beats and cuts it into INCR bursts of at most 16 beats that do not cross 4 KiB
(``pgn_mem_burst_size``). A round-robin arbiter issues one burst a cycle, each with the
lowest free of 32 read IDs (``pgn_mem_id_pool``), through a skid register on AR. A table
indexed by ID holds the client, tag, wave and first beat index of each burst. R beats
are registered, looked up and broadcast to all clients with one valid per client, two
cycles after the R handshake. RREADY is held high, because each client reserves room
before it asks. The weight buffer may hold at most 16 read IDs (``WBUF_READ_LIMIT``), and
no IDs are reserved for the other clients.

The write path (``pgn_mem_write``) registers one request per client and splits one
request at a time into bursts, with a separate pool of 32 write IDs. An 8-entry order
queue takes W beats from the clients in AW order, one beat a cycle. Each burst keeps its
first beat within the request, and the request record, held at the ID of the request's
first burst, keeps the first error response (SLVERR or DECERR) to return and that
burst's first beat. B responses are registered and looked up in two stages, so each
client sees them three cycles after the B handshake. When a request's first error
response leaves these stages, its client gets ``error_valid`` with the request's tag and
wave, the response in ``done_resp`` and the burst's first beat in ``done_beat``. Error
reports of all clients therefore keep the order in which the error responses returned.
Each client request also gets one ``done`` after its last B response, with its wave tag
and the same first error and beat, or OKAY and beat 0. The two share their fields, because
both come from the one response in the last stage, and an error report in the cycle of a
completion belongs to the same request.

Weight buffer
~~~~~~~~~~~~~

``pgn_weight_buf`` connects ``load``, ``mem``, ``tile[8]`` (modport ``control``, without
the data) and the 8,192-bit broadcast output ``tile_data``. It has 16 banks, one per
reduction tree, each a ``pgn_ram_sp`` of 1,024 words of 512 bits with an output
register, and tile *t* is word *t* of all banks. A load reads the image in requests that
end on 1 KiB boundaries. The first runs from the image's first beat to the next boundary
and each later one is 64 beats, so every burst of the image but the first and the last
is 16 beats, and the buffer's 16 read IDs carry 256 beats, enough for full rate at 200
cycles of latency. A request's tag is its 1 KiB unit counted from the unit of the
image's first beat, from which each returning beat *b* of the image is placed in bank
*b* mod 16 at tile ``req_base_tile`` + *b* / 16. One load runs at a time, and ``done``
carries the worst response.

Reads serve one tile a cycle. A round-robin arbiter picks an engine, and each engine
that asks for the same tile in that cycle is served by the same read. A bank write takes
the cycle, so no read is granted while load beats arrive. Reads and writes reach the
banks through one register stage, so only registers drive the macros, and a read that
is granted never meets the write of the next cycle. The 16 words of a tile reach every
engine four cycles after the grant, through one register slice on ``tile_data``. Each
engine's requests are answered in order.

The buffer takes ``rst_n`` from the top's synchronizer and holds its own
``pgn_reset_stage``, so the port reaches one flop and the reset fan-out starts from a
register inside the block.

Encoding cache
~~~~~~~~~~~~~~

``pgn_enc_cache`` serves ``port[8]``, reads tables through ``mem`` and listens to
``job``. It is built from ``pgn_enc_cache_config`` (table configuration of both program
slots and the current epoch), ``pgn_enc_cache_lookup``, ``pgn_enc_cache_mshr``,
``pgn_enc_cache_fill``, ``pgn_enc_cache_seq`` and ``pgn_enc_cache_respond``.

The cache has 16 sets of 4 ways. The tag of an entry is the 72-bit key {kind, group,
four codes, epoch}, and the tags, valid bits and 2-bit ages sit in flops. The set index
is a hash of the key (``set_index``). Each entry owns 20 words (``CACHE_ENTRY_WORDS``) of
a 1,280-word data RAM with a one-bit overflow flag per word. A node entry holds
ceil(*D0* / 16) words of 32-bit sums, and an edge entry ``edge_row_words`` words of
saturated INT16 sums.

A lookup hits a valid way with an equal key. A miss that matches a fill in flight joins
that fill, and is refused when its port already waits on it. A fill that has lost a
waiter to an expired or ended wave is closed and matches no lookup (see Closed and
orphaned fills). A miss that matches no fill takes the lowest free of 8 MSHRs and a
victim way (the lowest invalid way without a pending fill, else the oldest such way),
and is refused when either is lacking. The MSHR reads one table row per attribute, and
the fill adds the rows in an accumulator RAM of 18 bits per lane. The sequencer then
installs the entry into the data RAM and delivers it to each waiting port from there.
Hits wait in an 8-entry hit queue and alternate with installs and deliveries.

Each fill holds a read token from its allocation until its MSHR is idle, and the memory
tag of a row read carries the token, the MSHR and the row. A response beat counts for a
fill only while that fill still reads under the beat's token, so the beats of an earlier
fill of the same MSHR are dropped before they reach the accumulator. A token owes the
beats it has asked for until they return, and an allocation takes the lowest token that
is neither held nor owed. There are 64 tokens (``FILL_TOKENS``), more than the 8 MSHRs,
the memory engine's 32 reads and the few requests and beats on their way between the
cache and the AXI port can hold together, so a token is always free.

When a beat of a fill answers SLVERR or DECERR, the MSHR keeps the response and the beat
address of the fill's first such beat (the row's base, plus the code times the row size,
plus the beat). Every waiter of the failed fill, including those that merged into it,
gets an error response with that code and that address on ``rsp_addr``, and nothing is
installed.

The lookup pipeline takes one request a cycle. The data RAM is single-port and one
response bus serves all ports, so the cache returns one data word a cycle in all. The
words of one response are not interleaved with another response on the same port.

Engine sequencer
~~~~~~~~~~~~~~~~

``pgn_engine_seq`` keeps four wave contexts (``1 << WAVE_W``). A context moves through
the states ``CTX_LOAD``, ``CTX_QUEUED``, ``CTX_COMPUTE``, ``CTX_WB_WAIT``, ``CTX_DRAIN``
and ``CTX_RETIRE``, and at most one context is loading, one computing and one draining.
Waves compute and drain in the order they were taken. The engine raises ``wave_ready``
when the load path is idle, a context and a routing-table buffer are free, region 0 fits
for the region size of both program slots, and no compute start is taking regions. The
sequencer contains the following modules.

- ``pgn_program_store`` holds both program slots in one ``pgn_ram_sp`` of 64 words and
  the header fields of each slot in flops. A pass word is read two cycles after the
  request, and the job broadcast takes priority.
- ``pgn_region_alloc`` treats the feature memory as 16 units of 64 words and places a
  region of ``region_wpn`` units first-fit at a multiple of its size. Region 0 is taken
  at dispatch and the others when compute starts, and at the end of compute only the
  output region is kept.
- ``pgn_watchdog`` keeps one down-counter per context, loaded with the bound of the
  wave's current phase.
- ``pgn_seq_compute`` sequences the passes, handles the barrier, forms the pass context
  (``pass_ctx_t``) and schedules the slot fetch one layer ahead into one of two
  slot-store buffers. While a route stage runs alone, because its pass has no GEMM stage
  or its GEMM stage is done, it reads the next pass word of the same layer. When that
  pass has a GEMM stage and no routed stage, reads neither pooled nor graph vectors, and
  takes its input from the running pass's output region, the GEMM unit is started at
  once with a context of its own and follows the route stage's ``chunks_written``. The
  next pass may have an update sequence only when the running pass has no GEMM stage.
  Otherwise the word is kept, so the next pass starts without a read.
- ``pgn_seq_done`` sends one graph completion a cycle on ``dispatch``.
- ``pgn_seq_load`` picks the next free context after the last one taken, raises
  ``wave_ready``, and runs the load of the accepted wave on the edge processor until it
  is done or, after an expiry or an end, flushed.
- ``pgn_seq_context`` holds the registers of every context (state, graph masks, reports,
  codes, the wave's description and its regions) and forms each cycle's reports and
  overflow flags of every graph. The context states are defined in ``pgn_seq_pkg``.
- ``pgn_seq_drain`` queues the computed waves and starts the write-back of one at a
  time.

``pgn_engine_seq`` itself connects these modules, allocates the shared buffers, frees
regions and buffers as waves end, and drives ``flush`` and ``wave_end``.

The sequencer registers ``job.slot_failed``. A context in ``CTX_LOAD`` or
``CTX_QUEUED`` whose program slot's bit is set has its live graphs reported with
``WEIGHT_BUS``, detail 0 and overflow flag 0, unless the wave expires in the same cycle.
The wave then has no live graph, so ``wave_end`` follows and the edge processor drops
its load and slot fetch. Its watchdog is disarmed, a load in progress is flushed as
after an expiry, and a queued wave finishes as soon as the compute path takes it. A
slot-store buffer fetched for it is freed at once. The completions of such a wave are
held until the context reaches ``CTX_RETIRE``, because the last completion of a job
frees its program slot while the regions are freed by that slot's ``region_wpn``. A
graph that was reported before keeps its code and sends one completion only. A wave in
compute is not ended by the bit and learns of the failure at its next barrier grant
(``grant_fault``).

Two routing-table buffers (taken at dispatch, freed at the end of compute) and two
graph-vector buffers (taken when compute starts, kept through the drain only for a
graph-level output) let a wave be loaded while another computes. ``pgn_writeback`` reads
the output region or the graph vectors at one word a cycle into a 4-entry queue, writes
requests of up to 64 beats, and checks each request against the graph's output slot
before it issues. The tag of a request holds its offset in the slot. The first error
report (``error_valid``) of a graph sets the graph's code and, from the tag's offset plus
``done_beat``, the slot line of the failed burst, which the context adds to ``out_addr``
for the detail word. A graph has several requests in flight, and a request completes only
on its last response, so its completions can come in another order than its errors.
Completions only count the graph's requests in flight. ``pgn_wtile_mux`` keeps 8 tile requests outstanding and returns the
responses in order.

Feature memory and graph vector store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pgn_feature_buf`` holds 1,024 words of 512 bits in four banks, selected by address bits
9 and 8. Regions are placed anywhere in it, and no bank is set aside as an input or
output buffer. Each bank is two halves of 256 words of 256 bits with their own address,
so chunk *g* of one node and chunk *g* + 1 of another can be accessed in the same cycle.
A chunk write enables one half and a word access both.

Every port has a two-entry request queue (``pgn_feature_buf_queue``) whose head sits in
the first place. Its ``req_ready`` is formed from the queue's state and the memory's
reset, so a client never waits on another client's request in the same cycle. In each
cycle a rotating priority over the queue heads grants each head whose halves are still
free. The heads are compared pairwise first and put into priority order, so the chain
that remains is one bit wide. Because the heads are flops, the grant, the half conflict
check and the address and data select reach the macro pins in the cycle of the grant.

Accesses to one word take effect in the order the ports accepted them, as they did when
acceptance was service. Every request carries a stamp of its acceptance cycle, and a head
waits while another port holds an older request for the same word and half where either
one writes. A producer can therefore signal a consumer as soon as its write is accepted. A
head only waits for older requests, so no wait closes a loop, and a head is granted within
2 x *P* x *P* cycles for *P* ports (at most 22 in ``make test-unit T=feature_buf`` at seed 1, with six ports). A read
returns two cycles after its grant, so at least three cycles after acceptance and later
when ports contend. Responses of one port stay in order, and at most four reads of a port
are between acceptance and response.

Every client that reads the feature memory therefore follows its reads with a queue and
takes the data when ``rsp_valid`` is set:

====================  ==========================================================
Client                Read tracking
====================  ==========================================================
GEMM ``in_rd``        Row items wait in a 4-entry queue, and the data stage starts
                      from the returning word.
Scatter ``piece_rd``  Walker pairs wait with their code rows until the source
                      piece returns.
Scatter loader        The loader has a port of its own and keeps up to eight
                      destination-piece reads in flight, taken in order on
                      ``rsp_valid``.
Write-back            Last-beat flag, lane count and store of each read wait in a
``fbuf_rd``           4-entry queue, which each read enters one cycle after its
                      acceptance.
====================  ==========================================================

Because a response carries no tag, a read that a flushed unit left at its port would
answer the unit's first read after the flush. The engine therefore drops the flushed
units' requests at the feature memory. Its ``port_flush`` input is set for ports 1 to 4
and 6 (the GEMM unit and the routed block) in every cycle in which those units are held
in reset, from a reset stage of its own that follows the same ``unit_flush`` as theirs.
While a port is flushed its queue is emptied at each clock edge, including the request
taken at that edge, and no read response reaches the port after the flush's first cycle.
The unit's first request after the flush therefore finds an empty queue and nothing in
flight. The flush is kept off the grant chain, so a head queued before the flush can
still be granted in its first cycle. A read granted then is not answered.

The flush drops requests rather than waiting for the ports to drain. A queued head can
wait up to 2 x *P* x *P* cycles behind older requests of other ports, so a wait would
make the flush's length depend on the traffic of the waves being loaded and written
back, while the drop takes effect at the flush's first clock edge and adds only a clear
on the queue's valid flops and a mask on the two response flops, all driven by a
register. A write that is dropped, or granted in the flush's first cycle, belongs to the
expired wave and targets a region that the wave holds until its compute ends, so no
other wave reads it.

``pgn_gvec_store`` holds 16 words in one bank of two halves, addressed {buffer, graph,
word}, with five ports. It keeps the grant in the request cycle and returns reads
``FBUF_LATENCY`` (2) cycles after acceptance, because it is small and the scatter loader
pipelines graph vector reads on that latency. The requests are put into rotation order
before the half checks, and the granted access is registered in front of the RAM, whose
own output register drives the ports. A client's request therefore reaches no RAM
multiplexer in its request cycle.

Edge processor
~~~~~~~~~~~~~~

``pgn_edge_proc`` connects ``job``, ``rd``, ``cache``, ``enc_wr`` and ``route``. It
contains the following modules.

- ``pgn_edge_loader`` reads the wave's eight arrays in stream order (row pointer, column
  indices, node attributes and edge attributes of the first graph, then of the second)
  in requests of up to 16 beats. The tag holds a 6-bit load number (``LOAD_SEQ_W``) and
  the ring position. Responses land out of order in a 64-beat landing ring and are read
  in order into a two-beat queue.
- ``pgn_edge_csr`` checks the arrays in stream order. It takes a whole row-pointer beat,
  one column index, one node or one edge a cycle. A 128-word buffer keeps each edge's
  endpoints until its attributes arrive.
- ``pgn_edge_slot_map`` checks the edge codes against their vocabularies, looks the
  combination up among the graph's slots and allocates the next slot of the graph's
  range, one edge a cycle.
- ``pgn_edge_tables`` holds the code matrix (per table buffer, row *u* holds 64 entries
  of {present, slot}), the slot masks ``slot_present`` and ``slot_sources``, and the
  in-degrees. After the load it runs each in-degree through ``pgn_degree_rom`` and writes
  the scalar word into all chunks of the scalar table, one node a cycle.
- ``pgn_edge_node_enc`` keeps up to 16 nodes in flight, makes one cache lookup per group,
  adds the partial sums in 35-bit lanes and writes the encodings, saturated to INT16,
  into region 0. A lookup answered with a fill error faults its node's graph, with bits
  [31:0] of the response's ``rsp_addr`` (address bits [37:6] of the failed table read)
  as the detail word.
- ``pgn_edge_slot_fetch`` requests, one layer ahead of its use, the layer's window of
  each present slot's edge entry and writes it into the slot store (2 buffers of 32
  slots of 4 words), with zero words elsewhere. A fill error gives its graph's code and
  the same address bits on ``slot_fetch_code`` and ``slot_fetch_detail``.

Node lookups and slot fetches share ``cache`` in round-robin order, and a refusal stops
new lookups for 8 cycles. Only in-degrees are counted. The code matrix is also the
adjacency mask, since an entry without its present bit is no edge.

GEMM unit
~~~~~~~~~

``pgn_gemm`` connects ``ctrl``, ``in_rd``, ``out_wr``, ``gvec_rd``, ``gvec_wr``,
``stage``, ``wtile`` and ``mac_count``. It has 16 reduction trees (``pgn_gemm_tree``) of 32
multipliers, the tile holder ``pgn_gemm_tiles``, the accumulators ``pgn_gemm_acc`` and 16
rounding lanes (``pgn_gemm_round``).

The unit is split along its stages. ``pgn_gemm`` itself latches the pass, derives its
bounds in the setup cycle, sequences the pass and preloads the graph vectors. The other
stages are modules of their own, which share the row item and the queue entry of
``pgn_gemm_pkg``:

=====================  ==============================================================
Module                 Contents
=====================  ==============================================================
``pgn_gemm_issue``     Row, k-step and group counters, the upstream and credit checks,
                       the feature read request and the MAC count
``pgn_gemm_pipe``      Read queue, feature select, tiles, trees, old-value alignment,
                       accumulators and rounding, up to the chunk that leaves the
                       last stage
``pgn_gemm_output``    Output queue and its credits, the writes to the feature memory,
                       the graph vector store and the staging buffer, the count of
                       written groups and the overflow flags
=====================  ==============================================================

The loop runs over column groups, then k-steps, then rows, so tile *t* = *g* x
ceil(``in_width`` / 32) + *c* stays in the trees while all rows of the wave stream
past, one row a cycle. A row multiplies a 32-feature k-slice by 16 rows of 32 weights,
512 MACs. The trees accumulate into a 64-entry register file of 16 lanes of 45 bits, each held
as three 15-bit parts with their carries (752 bits a row),
indexed by node, or by graph in a pooling pass. The first contribution to an entry
writes it without reading, and the last sends the sum to rounding instead of the
register file. Each emitted row gives one 16-lane chunk, queued for the feature memory
or the graph vector store in 20 entries, which are reserved by credit at issue and cover
the loop from issue to write at one chunk a cycle, and ``chunks_done`` counts finished
column groups. A queue entry holds the node and group
rather than the address, which is formed at the head. In a staged pass (see the routed
block) the head is also written to the scatter's staging buffer, and it leaves the queue
when both writes are taken. In an in-place pass it is written to the staging buffer only. In a pass with ``gemm_in_gvec`` the graph vectors are first copied into flops,
because the outputs may overwrite them.

``pgn_gemm_tiles`` holds the tile in use and two prefetched tiles. With fewer rows in the
wave than the tile round trip, the unit waits for tiles. ``mac_count`` reports the
useful MACs of each accepted row.

In an accumulating pass (``gemm_acc``) each column group begins with a load item for
every row of the wave, ahead of the group's first k-step. A load item reads chunk *g* of
its node through ``in_rd``, at the address where the output chunk will be written and
with only that half of the word enabled. The trees get no features from it and it
counts no MACs. Its chunk travels beside the pipeline to stage 7, where each lane is
sign-extended and shifted left by ``gemm_shift`` into 39 bits (lanes at and beyond
``out_width`` become zero), and in stage 8 the aligned value takes the place of the
tree sum in a fresh accumulator entry. The row's first k-step then adds to that entry
like any later k-step, and rounding and saturation happen once, when the last k-step
emits.

The load items use the input port, which the k-step rows already take every cycle, so
an accumulating pass spends *N* more issue cycles per column group, one for each of the
*N* rows of the wave. A group takes *N* (*K* + 1) cycles instead of *N* *K*, with *K* =
ceil(``in_width`` / 32), which is 25% more at full input width. A load item does not wait
for a tile, so the load items of a group also fill cycles in which its first tile is
still arriving. The GEMM testbench (``make test-unit T=gemm``) runs a 64-node pass of
``in_width`` and ``out_width`` 128 on ideal ports in 2,074 cycles, and the same pass with
``gemm_acc`` in 2,579 cycles, which is 79.4% MAC utilization.

The output region of an accumulating pass is the region that it reads. The load item of
node *n* and group *g* is issued before the node's first k-step of that group, and the
output chunk is written only after the last, so the read is accepted by the feature
memory long before the write. The memory keeps accesses to one word half in the order
that its ports accepted them, which makes the read return the value from before the
pass.

A GEMM pass may start while the pass before it still writes the GEMM's input region.
The sequencer then drives ``upstream_chunks`` with the chunks that pass has written, and
a row of k-step *c* is issued only when chunks 2 *c* and 2 *c* + 1 (or every input
chunk, for a narrower input) are written. A row that emits waits until
``upstream_chunks`` reaches 8 (``MAX_CHUNKS``), which the sequencer shows only once the
pass before has ended, because that pass may still read the region that the GEMM
writes. When the early pass has an update sequence, the count stays at 7 until that
pass's route stage has started, because the start clears the staging buffer's counts and
no staged chunk may arrive before it. In every other pass ``upstream_chunks`` is 8 from
the start.

A load item of column group *g* waits until the pass before has written chunk *g*
(``upstream_chunks`` above *g*), not until that pass has ended. This matters only when
the pass before writes the accumulating pass's output region. When the sequencer starts
a GEMM early, the GEMM stage of the pass before is not running and that pass writes the
GEMM's input region, which is never its output region. The K-pieces of one product,
which accumulate into one region, therefore follow each other without overlap, and the
wait never stalls a load item that the k-step rows behind it would not stall anyway.
Those rows need chunk 0 and more before they issue, and the load items of later groups
follow rows that waited for the end.

Routed block
~~~~~~~~~~~~

``pgn_routed`` connects ``ctrl``, ``route``, ``piece_rd``, ``dst_rd``, ``stage``,
``out_wr``, ``gvec_rd``, ``gvec_wr`` and ``wconst``. Destination node *v* belongs to MPU
*v* mod ``MPUS`` as local node *v* / ``MPUS``, so *v* mod 8 and *v* / 8 at the shipped
size. The block contains the following modules.

- ``pgn_routed_config`` decodes the pass and scans both op sequences in 12 cycles to
  find the operands in use and the table ops whose operand is the same in all lanes.
- ``pgn_routed_const`` fetches the pass's constant tile once and hands each chunk's four
  constant vectors to the MPUs, by chunk parity.
- ``pgn_scalar_table`` has eight RAMs, one per chunk, of 128 words of 64 bits (two
  buffers of 64 nodes). It is written by scalar initialisation and by ``OP_SCW``
  results.
- ``pgn_scatter`` and ``pgn_scatter_loader`` work chunk by chunk. The loader sends each
  live destination node's piece, scalar word and inverse degree, as far as the pass uses
  them, to its MPU. The walker runs one round per slot present. A round loads the slot's
  edge piece into each MPU's register for round *r* mod 4 (``EDGE_ROUNDS``), then reads
  the code row, source piece and source scalar word of each source of the slot and
  multicasts them to the destinations whose code names the slot. A multicast is sent
  only when each targeted MPU holds a credit (8-entry queues), and round *r* + 4 starts
  only after all MPUs have retired round *r*.
- ``pgn_scatter_stage`` is the staging buffer, two chunk slots of source and
  destination pieces for 64 nodes.
- Eight ``pgn_mpu`` units, each with four ``pgn_mpu_alu`` slots in series (grouped
  in ``pgn_mpu_slots``), the function stage ``pgn_mpu_stage`` and the side queue
  ``pgn_mpu_func``, each of the last two around a ``pgn_func_unit`` of its own, and
  eight ``pgn_gather`` units with ``pgn_gather_finish``.
- ``pgn_routed_output`` writes one result chunk a cycle to the feature memory or the
  graph vector store and queues scalar writes.
- ``pgn_routed_status`` holds ``busy``, ``done`` and the pass's overflow flags. It
  counts the writes of each chunk and reports on ``chunks_written`` how many chunks,
  from the first on, have been written for every live node.
- ``pgn_routed_gvec`` holds the graph vector chunks that the scatter loads for the
  ``GVEC`` operand, one for each graph of the wave and chunk parity.

``pgn_routed`` itself holds only these instances and the wires between them, so every
gate and register of the block lies in a module that is laid out alone.

The walker reads source pieces through ``piece_rd`` and the loader reads destination
pieces through ``dst_rd``, so neither waits for the other. Every read is followed by its
response (``rsp_valid``) and never by a fixed latency, because a feature memory port
may answer a cycle or two later under load. The walker takes one (slot, source) pair a
cycle into a 12-entry queue. The code row and scalar word of the pair return after two
cycles, its piece when the memory answers, and the pair is multicast once both are in.
The end of each chunk enters the same queue as a marker, so the walker starts the next
round and the next chunk without waiting for the queue to drain. The loader reads one
node a cycle, with up to eight reads in flight, and the end of its chunk follows the
reads in the same way. Destination pieces, gather entries and constants are held in two
sets by chunk parity, so chunk *g* + 1 loads while chunk *g* runs.

Staged passes
~~~~~~~~~~~~~

A pass with a GEMM stage and a route stage (routed, or bypass with an update sequence)
is staged when its ``src_region`` or ``dst_region`` is the GEMM's output region and no
pooling or graph-vector input is involved. In a staged pass the GEMM unit writes each
output chunk to the staging buffer through ``stage`` as well as to the feature memory,
and the scatter reads the pieces of that region from the staging buffer only. The GEMM
unit still writes its output region because a later pass may read it, but the route
stage never waits for that write.

Column group *g* goes to slot *g* mod 2. Each slot has one RAM for source pieces and one
for destination pieces (``pgn_ram_sp``, 64 x 256 bits), both written with the same chunk,
so the walker, the loader and the GEMM unit each use their own RAM. The buffer counts
the groups whose last node is written (``complete``) and the chunks whose marker the
scatter has sent (``released``), and both counts restart with the pass. The following
rules keep the slots consistent.

- The loader starts chunk *g* only when ``complete`` > *g*, and the walker follows the
  loader.
- The GEMM unit writes group *g* only when *g* < ``released`` + 2, so group *g* + 2 waits
  until the scatter has read every source piece of chunk *g*. The output queue of the
  GEMM unit then fills and its issue stalls.
- A chunk's marker leaves the scatter only after every pair of the chunk has been
  multicast, so all of its source pieces have been read.

The GEMM unit therefore fills column group *g* + 1 while the scatter routes chunk *g*.
In a pass that is not staged the loader starts chunk *g* when ``upstream_chunks`` shows
that the GEMM unit has written column group *g* to the feature memory.

An in-place pass is a staged bypass pass whose update writes the GEMM's output region
(``dst_region`` = ``out_region`` = ``gemm_out_region``). Its GEMM unit writes each chunk
to the staging buffer only, and ``chunks_done`` then counts the groups whose last chunk
is staged. The loader reads the destination pieces from the staging buffer, and the
update writes each finished chunk to the output region, so every address of the region
has one writer in the pass. The rules above hold unchanged. In a bypass pass the walker
sends a chunk's marker only after the loader has delivered every destination piece of
the chunk, so a slot is released only after its last read.

Route stage cost
~~~~~~~~~~~~~~~~

The cycles per chunk of a routed pass are at most the largest of three terms plus 20:

- the number of targets of the busiest MPU,
- the number of (slot, source) pairs, plus one pipeline round trip for every two rounds,
- the number of live nodes *N*, whose destination pieces the loader reads for the next
  chunk.

The round trip is the time from a pair's take to its retirement by an idle MPU, which
limits a round *r* + 4 that waits for round *r*. The bound keeps one round trip for
every two rounds, because the star below needs that margin. The routed testbench
reports each term and the measured cycles per chunk (the interval between chunk releases
over a pass of eight chunks). These are the results at seed 1
(``make test-unit T=routed``), with a round trip of 15 cycles.

=======================  ========  =====  ======  =====  =====  ========
Graph                    Targets   Pairs  Rounds  Loads  Bound  Measured
=======================  ========  =====  ======  =====  =====  ========
Molecule, 40 nodes       12        65     3       40     115    86.0
Star, 63 sources         63        63     3       64     113    106.6
No edges, 64 nodes       0         0      0       64     84     78.0
32 single-source slots   8         32     32      64     292    139.1
=======================  ========  =====  ======  =====  =====  ========

The molecule took 133 cycles per chunk when the loader and the walker shared one port.
A staged pass with the GEMM stand-in writing one chunk a cycle gives the same figures,
because the GEMM fills a group of 40 or 64 nodes faster than the scatter routes a chunk.
Note that the update sequences of the current MPUs limit the graph without edges, which
releases a chunk every 78 cycles while its loader needs about 66.

An MPU expands each multicast into one message a cycle and runs it through a pipeline
without a shared stall. Every stage carries a valid bit and moves on every cycle. An
item is an entry register, two stages in each of the four ALU slots, in a pass that
uses it the function stage, and, only when the op at its program counter is a 16-lane
table op, an entry of the function side queue. One trip executes up to four ALU ops,
at most one lane-uniform table op in the function stage, and then at most one 16-lane
table op. An item goes round again until its sequence ends. Looping items take the
entry before aggregates, which take it before new messages.

A table op whose operand A is lane-uniform (``msg_uniform`` and ``upd_uniform``, which
``pgn_routed_config`` derives from the sequences) needs one evaluation for all 16
lanes. The function stage evaluates it with a pipelined one-lane ``pgn_func_unit`` and
its own copy of the tables, and writes the result into every lane of the op's
temporary. The stage holds the items beside the unit's eight stages and merges the
result in a ninth register, so it adds 9 cycles to a trip. In a pass whose message or
update sequence has a lane-uniform table op, every item of the pass goes through the
stage, whether it uses it or not, so that no two paths meet at the loop-back or the
exit. In any other pass the stage is left out of the ring and stays empty. The MPU
places the stage ahead of the ALU slot at which the first such op falls on an item's
first trip, the message sequence's op if it has one (program counter *p* for *p* up
to 4, *p* - 4 for *p* up to 8, and *p* - 8 above), or ahead of the exit for a place of
4. A message of four ALU ops and one lane-uniform table op in any position therefore
makes one trip, and the MPU takes one message a cycle. The place is a register that
follows the pass settings, so it changes only between passes, when the MPU is empty.
An item that reaches the exit with a lane-uniform table op at its program counter goes
round again to the stage.

When an item enters, it reads its node's destination piece and scalar word from a
register-file RAM of the MPU (two parities of 8 local nodes, 320 bits a word) and
carries them to its last trip. The read is issued in the cycle in which the item is
chosen. On the item's first trip the first ALU slot selects the read data in place of
the item's own fields, by operand selects that the entry moves to the read data, and
writes the data into the item, so a looping item keeps the operands it carries. An ALU
slot therefore selects its operands among the item's own fields (source or aggregate,
temporaries, destination piece and scalar words), the edge piece of the item's round,
the chunk's four constant vectors and the two graph vectors. The item also carries the
operand selects of its next op, decoded one-hot with its parity, round and graph
applied, so the select is an AND-OR that starts at registers. These shared registers
are written only when no item that reads them is in flight.

Each MPU and each gather unit keeps its own copy of the pass settings, and each MPU
also its own copy of the constant vectors and graph vectors, so that no register drives
more than one unit. A copy follows the shared register one cycle late. The lag is never
seen, because the scatter loads a chunk's constants and graph vectors before it delivers
the chunk's last destination piece, no item of the chunk enters before that delivery,
and every item of an older chunk of the same parity has left before the load. The pass
settings change only between passes, when the MPUs and gathers are empty.

An item enters only when its exit is reserved, so nothing downstream can hold a stage:

- An update takes one of the 4 credits of the output queue, returned when the result
  leaves the queue.
- An item whose sequence has a 16-lane table op, or an aggregate that still needs its
  square root, takes one of the 4 side-queue credits and keeps it until it leaves the
  MPU. A looping item therefore never waits for a place in the side queue. An item
  without a credit waits in the input queue or the aggregate queue. Lane-uniform table
  ops take no credit, because the function stage never holds an item back.
- Messages leave for the gather, which takes one every cycle.

The side queue holds 4 items with their table operands. It feeds its function unit one
lane a cycle from its oldest unfed entry (16 cycles), writes each result into its
entry by tag, and lets an entry leave once all of its lanes are back. Items that use no table op pass the side queue on the same cycle, and because
aggregation does not depend on the order of messages, they overtake the items that wait
in it. A passing item has the exit first. When a finished side-queue entry loses the
exit, new items are held at the entry until it leaves, so the bubble they leave reaches
the exit within one trip.

After a chunk's marker has passed and its messages have left the MPU, the MPU asks its
gather unit for each node's aggregate and runs the update sequence. The MPU registers
each aggregate as it arrives, before it enters the aggregate queue.

A gather unit keeps 16 entries (8 local nodes, 2 parities) of 16 lanes with a 32-bit sum
and a 48-bit sum of squares, in three register-file RAMs (sum, low 24 bits and high 24
bits of the squares), and takes one message a cycle. Each RAM is read one stage before
the stage that updates it. A message to the entry that was written in the cycle before
takes the written value from a bypass register, because the RAM returns old data when a
word is read and written at the same edge. Sum, minimum and maximum finish at once. Mean
and standard deviation finish one lane a cycle, so the MPU keeps at most two such
requests outstanding, and a standard deviation goes through the function unit as a
square root.

Pipelines
---------

The clock is 2.5 ns at the ASAP7 slow corner. A stage may hold at most one 16x16
multiply (1.5 ns) or one 40-bit add (a 32-bit add takes 1.1 ns), and a RAM output is
registered before any logic. The tables below give each pipeline as counted from the
RTL, with the element that limits each stage. No timing report of the assembled design
exists yet. A stage marked *unverified* holds more than the rule allows, or logic whose
depth cannot be judged from the code, and you should check it first when the design is
timed.

**Feature memory access** (``pgn_feature_buf``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
0      Request into the port's queue              Queue write, no decision
1      Rotating grant over the queue heads, half  Pairwise compares of the heads and stamps, a
       conflicts, address and data to the halves  six-step chain of single bits, then the
                                                  multiplexer into the macro pins
2      Macro read                                 RAM access, then register
3      Bank multiplexer to the port               4-to-1 multiplexer of 512 bits, registered by
                                                  the client
=====  =========================================  ================================================

**GEMM datapath** (``pgn_gemm``), counted from the cycle the feature read is accepted when
no other port contends (stage 1 comes later when one does)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
0      Row address into the port's queue          Row x wpn product, base select and two 10-bit
                                                  adds
1      Feature memory grant                       Grant from the queue heads into the macro pins
2      Feature memory read                        RAM access, then register
3      Feature word, masked at ``in_width``,      Bank multiplexer and lane mask, one
       copied into every tree, or a load item's   registered copy per tree
       old chunk taken from its half
4      Two byte partial products per MAC          8x16 multiplies of 24 bits
5      Tree stage 1, low and high halves apart    Carry chains of at most 22 bits
6      Tree stage 2, accumulator read issued      Carry chains of at most 22 bits
7      Join the halves into the 37-bit sum,       21-bit carry chain, RAM read then register
       align a load item's old value
8      Accumulate in three 15-bit parts, each     15-bit adds, forwarding selects copied
       lower part keeping its carry, from the     per tree
       aligned old value for a load item
9      Scale by inv(*n*), six partial products    Small multiplies, scale copied per part
10     Add the lowest 20-bit segment              20-bit add
11     Add the middle segment with its carry      20-bit add
12     Add the top segment with its carry         20-bit add
13     Shift by ``gemm_shift`` + 14, round bit    Barrel shift and sticky OR
       and sticky
14     Round half to even and saturate into the   Increment and compare, queue storage as
       output queue                               the register
=====  =========================================  ================================================

**MPU entry and ALU slots** (``pgn_mpu``, ``pgn_mpu_alu``), four slots in series

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
E      Pick a looping item, an aggregate or a     Credit checks, then the op lookup. The node
       message, issue the read of its node        operand RAM is addressed beside them.
       operands, look up its first op
A      Operand select, with the node operands of  RAM output (218 ps) into an AND-OR over 33
       a new item taken from the RAM, per-lane    one-hot selects in front of one 16x16
       multiply, add, min, max, broadcast or      multiply. A RAM output is not registered
       left shift                                 here, so the stage is *unverified*.
B      Round half to even at the op's shift,      Variable shift of 34 bits to the low 16, the
       which is zero for a sum or a left shift,   range check by the sign bits above them and
       write the temporary, look up the next op   a 16-bit increment
       and decode its operand selects
X      Pass to the exit or push into the side     One-hot operand select of the table
       queue, then loop back, send the message    operand, or the exit multiplexer and the
       or queue the result                        output address (node x wpn plus base)
=====  =========================================  ================================================

The side queue feeds ``pgn_func_unit`` from a register, one lane a cycle. The unit's
eight stages are listed in the Perugia-GNN function specification, section Pipeline.
Results are written into the queue entry that their tag names.

**MPU function stage** (``pgn_mpu_stage``), placed ahead of an ALU slot or the exit

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
F0     Select lane 0 of operand A, with the node  The stage's place multiplexer after the
       operands of a new item taken from the      previous slot's result register, then the
       RAM when the stage is first                AND-OR select of one lane into the unit's
                                                  input register
F1-F8  ``pgn_func_unit``, while the item moves    As in the function specification
       through eight registers beside it
F9     Write the result into every lane of the    Temporary multiplexer, then the op lookup
       destination temporary, look up the next    and operand select decode as in stage B
       op
=====  =========================================  ================================================

The ALU slot that follows the stage takes its item through a two-way multiplexer
between the stage's output and the previous slot's result, ahead of its operand select.

**Gather** (``pgn_gather``) and **finish** (``pgn_gather_finish``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
G1     Register the message or finish request     Register
G2     Read the sum RAM, square each lane         16x16 multiply
G3     Sum, minimum or maximum into the entry,    RAM output, bypass select and a 32-bit add
       read the low RAM
G4     Low 24 bits of the sum of squares, read    RAM output, bypass select and a 24-bit add
       the high RAM
G5     High 24 bits with the carry                RAM output, bypass select and a 24-bit add
G6     Saturate a sum, or queue for the finish    Sign-bit compare, or the queue write
F1     Sum and squares times inv(*d*)             17 x 16-bit multiplies in parallel
F2     First carry-propagating adds               34-bit add
F3     Mean rounded, upper squares added          35-bit add and a 68-bit increment
F4     Mean squared, mean of squares rounded      18 x 18-bit multiply (*unverified*)
F5     Variance, clamped at zero                  41-bit subtract (*unverified*)
F6     Round and saturate by ``agg_shift``        Variable shift and increment
=====  =========================================  ================================================

**Scatter walker** (``pgn_scatter``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
W0     Take the lowest source, request its code   64-bit priority encoder
       row and scalar word
W1     Held piece request, code matrix read       Piece address, then the feature memory port
                                                  (*unverified*)
W2     Targets of the source, push to the queue   64 compares of 5 bits against the slot
W3     Multicast once the piece is in, against    8-way credit check
       credits
=====  =========================================  ================================================

**Edge processor**: slot map (``pgn_edge_slot_map``) and node encoder
(``pgn_edge_node_enc``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
S1     Edge codes against their vocabularies      Four 16-bit compares
S2     Combination against the graph's slots,     32 compares of 64 bits, then the allocation
       allocate a slot
S3     Edge into the tables                       6-bit add of the node base
E1     Registered cache word, sum RAM read        Register
E2     Sum RAM, write-history compare, base       RAM access, then register, and the select
       select copied per lane                     registered once per lane
E3     Add the group's partial sums, write back   Four-way forwarding multiplexer and a 35-bit
                                                  add
O1     Write-out read                             Register
O2     Sum RAM, word address                      RAM access, then register
O3     Saturate to INT16, clear beyond *D0*       35-bit compare per lane
=====  =========================================  ================================================

**Encoding cache**: lookup, fill request, accumulation and data read

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
L0     Round-robin grant over 8 ports             8-way arbiter with credit checks
L1     Key, set hash, tags of the set, fill plan  Set hash, then the 16-to-1 tag multiplexer
L2     Compare 4 ways and 8 MSHRs, pick victim    72-bit equality compares, then the decision
       and MSHR, decide                           and the tag, valid and age updates
                                                  (*unverified*)
M1     Pick an MSHR to read a row                 8-way arbiter
M2     Row code, base and size of the MSHR        32-to-1 multiplexer of 16-bit codes
M3     Row offset                                 16 x 5-bit multiply
M4     Row address into the request register      42-bit add
P0     Register the table beat, read the          Register
       partial sum
P1     Accumulator RAM                            RAM access, then register
P2     Add the row, lane by lane                  Forwarding multiplexer, its selects decided
                                                  in P1 and copied per lane, and an 18-bit add
P3     Write the partial sum                      Register
D0     Entry word address                         11-bit add into the macro
D1     Data RAM                                   RAM access, then register
D2     Zero words past the entry, port register   Register
=====  =========================================  ================================================

**Weight buffer tile read** (``pgn_weight_buf``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
T0     Grant, compare each engine's tile          8-way arbiter and eight 10-bit compares
T1     Bank address register to the macros        Wire and fan-out to 128 macros
T2     Bank read                                  RAM access, then register
T3     Broadcast slice, response to the engines   Wire
=====  =========================================  ================================================

**Memory engine read path** (``pgn_mem_read``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
R0     Request into the splitter, first burst     6-bit page offset subtract and compares
       sized
R1     Grant, free ID, splitter steps             11-way arbiter and a 42-bit address add. The
                                                  grant takes the AR skid's room from a copy of
                                                  its full flag, not from its ready, which
                                                  carries the reset input
R2     AR skid register to ``m_axi_ar*``          Register
D1     R beat registered                          Register
D2     Route by ID, beat index, one valid per     32-to-1 multiplexer and a 6-bit add
       client
=====  =========================================  ================================================

**Command processor pairing** (``pgn_cmd_pair``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
1      Order each pair of the window by edges     11-bit compares
2      Rank of each graph                         16-input population count
3      Largest graph and its sizes                One-hot multiplexer
4      Graphs that fit beside it                  11-bit adds and compares
5      Fitting graphs by rank                     Rank decode
6      Fitting graph with the fewest edges        16-bit priority encoder
=====  =========================================  ================================================

**Watchdog bound** (``pgn_watchdog``)

=====  =========================================  ================================================
Stage  Work                                       Limiting element
=====  =========================================  ================================================
1      Items, chunk passes, layer memory term     8-bit product, 5 x 20-bit multiply
2      Cycles per item from the chunk passes,     Multiply by a constant, two 6 x 18-bit
       memory product of each half of the items   multiplies
3      Items times cycles per item, memory        12 x 24-bit multiply (*unverified*)
       halves joined
4      Add the memory terms                       32-bit add, 1.1 ns
5      Phase bound into the wave's counter        Register select
=====  =========================================  ================================================

Storage
-------

Each RAM sits behind ``pgn_ram_sp`` or ``pgn_ram_1r1w``. A shape of at most 4,096 bits is
built from flops. A larger shape is tiled with the macro that covers it in the least
area, from the ASAP7 SRAM macros for ``pgn_ram_sp`` and the register-file macros for
``pgn_ram_1r1w``, so when you change a shape the wrapper picks its macro again. The
table lists the macros that the shipped configuration selects. The
area is that of the wrappers' selection table, including the placement halo.

===========================  ==============  ===================  =====  =========
Instance                     Shape (words    Macro                Count  Area
                             x bits)                                     (um^2)
===========================  ==============  ===================  =====  =========
Weight buffer banks          16 x 1024x512   fakeram7_256x256     128    419,584
Cache data                   1280 x 512      fakeram7_256x256     10     32,780
Cache fill accumulator       256 x 576       fakeregfile_128x64   18     8,365
Descriptor staging           32 x 232        fakeregfile_32x46    6      1,258
**Shared, total**                                                 162    461,987
Feature memory               8 x 256x256     fakeram7_256x256     8      26,224
Program store                64 x 512        fakeram7_64x256      2      3,785
Scalar table                 8 x 128x64      fakeram7_128x64      8      4,243
Endpoint buffer              128 x 96        fakeram7_128x64      2      1,061
Landing ring                 64 x 512        fakeregfile_64x64    8      3,164
Node encoder sums            128 x 560       fakeregfile_128x64   9      4,183
Slot store                   256 x 512       fakeregfile_128x64   16     7,436
Staging buffer               4 x 64x256      fakeram7_64x256      4      7,569
Code matrix                  128 x 384       fakeregfile_128x64   6      2,788
GEMM accumulators            64 x 752        fakeregfile_64x64    12     4,746
Gather sums                  8 x 32x512      fakeregfile_32x46    96     20,127
Gather squares, low, high    16 x 32x384     fakeregfile_32x46    144    30,191
MPU node operands            8 x 32x320      fakeregfile_32x46    56     11,741
**Per engine, total**                                             371    127,258
**Block, total**                                                  3,130  1,480,051
===========================  ==============  ===================  =====  =========

The macros hold 1,123 KiB in the shared units and 180 KiB in each engine. The
arrays below are built from flops. Their sizes are counted from the declarations, and
synthesis may trim bits that are never read.

==============================================  =============  =================
Array                                           Unit           Bits
==============================================  =============  =================
MPU pipeline registers, 9 items of 1,758 bits,  Engine         about 210,000
ALU results and 4 side-queue entries, 8 MPUs
MPU function stages, 9 items of 1,758 bits,     Engine         about 127,000
8 MPUs
MPU inverse degrees and edge pieces             Engine         6,144
MPU and gather copies of the pass settings,     Engine         about 28,000
constants and graph vectors
GEMM tiles (3) and graph-vector copy            Engine         28,672
Graph vector store                              Engine         8,192
Routed constants and graph-vector chunks        Engine         11,264
Slot codes and slot sources, 2 buffers          Engine         8,192
Cache tags, valid bits, ages, overflow flags     Cache          6,080
Window, 16 graphs                               Command        4,256
Previous and incoming table configuration       Command        4,096
Error log, 16 records                           Host           1,728
==============================================  =============  =================

Fault containment
-----------------

**Wave tags.** Each engine read and write request carries its wave context index on
``req_wave``, and the memory engine returns it on ``rsp_wave`` and ``done_wave``. The
write-back charges each write completion and error report to its wave and graph by
``done_wave``, and its tag carries a 3-bit count of the context's lives, so a late
completion or error report of an expired wave is dropped. The edge loader accepts a read beat only when the load number in its tag
matches the load in progress, so late data of a cancelled or earlier load is dropped.
Cache lookups carry ``req_wave``, the wave context and a bit that the edge processor
flips at every load of that context, and the cache returns it on ``rsp_wave``. The edge
processor passes a response on only to the load or slot fetch in progress with that
wave, so a late fill never writes the slot store or the load region of another wave.

**Early end of a wave.** A wave whose graphs have all been reported (every graph
faulted, for example with ``WEIGHT_BUS`` at the barrier) finishes at once and frees its
routing-table buffer and its context, while the slot fetch of its next layer may still
wait for lookups. The sequencer drops that fetch's result when it completes. It also
sets bit *c* of ``wave_end`` for one cycle when the last live graph of context *c* has
been reported, by an expiry or otherwise, two cycles after the report. The edge
processor keeps the lookup wave, the table buffer and the context of a fetch from its
start, and aborts the fetch as an expiry does when ``wave_end`` names its context. A
load in progress of that context is cancelled as after an expiry, and its lookup wave is
killed in that cycle and again once the load path is idle. The
aborted fetch reports done as soon as no lookup of it waits at the cache port, and its
lookup wave is then killed in the cache, so a lookup that never returns holds neither
the slot fetch nor the next wave. A load that takes the fetch's table buffer or context
also aborts it, before the load writes the slots that the fetch reads. An aborted fetch
reports no overflow or fill error, because its context may already hold the next wave.

**Failed lookups of a slot fetch.** The slot fetch counts its outstanding lookups per
graph. A lookup answered with a fill error sets that graph's error bit in the next
cycle, clears the graph's pending slots and its count, and marks the graph dropped for
that routing-table buffer until the next load into it, so later fetches skip its slots
and late answers for them are ignored. The sequencer takes the error when it is first
shown, not when the fetch reports done, so the graph is recorded while its partner's
lookups are still outstanding. A fetch that dropped lookups has the cache kill its
lookup wave before it reports done, because the wave's next fetch reuses that tag. A
failed node-encoding lookup of a load still faults its graph only when the load ends.

**Watchdog.** At dispatch ``pgn_watchdog`` computes the three phase bounds of the
Watchdog section of the Perugia-GNN interface specification. The per-chunk cycles of an
item (320) are the parameter ``WATCHDOG_CHUNK_ITEM_CYCLES`` of ``pgn_engine``, and the
memory term comes from ``WDOG_MEM_TERM`` through a register stage in each sequencer. The
counter is loaded with the load bound at dispatch and reloaded when compute and the
drain start, and the compute and write-back bounds are kept per context until then. It
runs while the wave loads, computes and drains, and while its write responses are
outstanding. It stops while the wave waits at the barrier, for regions or a graph-vector
buffer, or behind an earlier wave. An expiry reports ``WATCHDOG`` for the wave's live
graphs and acts on that wave alone, so the other waves of the engine run on.

- A load in progress is cancelled with ``flush``. The node encoder frees its waiting
  nodes at once, because a lookup may never return.
- A slot fetch of the wave stops waiting for its lookups, reports done and drops the
  responses that still come.
- The cache is told on ``kill_valid`` and ``kill_wave``. It drops the wave's waiters
  from every MSHR and closes those MSHRs to lookups, and a fill left without waiters is
  orphaned (below). The cache marks a wave live again at its next lookup, and a lookup
  that was held at the port when the wave expired is taken after the kill. The edge
  processor therefore kills the wave again once the cancelled load or the aborted slot
  fetch has no lookup left at the port. A flush has priority on ``kill_valid``, and a
  repeated kill waits for a cycle without one.
- A wave in compute withdraws its barrier request, or ends a granted layer with
  ``layer_done``. A pass in flight is flushed. The sequencer holds ``unit_flush`` for at
  least 16 cycles and until the weight-tile multiplexer has no request outstanding, and
  the engine resets the control state of the GEMM unit and the routed block from it.
  Over the same cycles the feature memory drops the units' queued requests and their
  reads in flight (see Feature memory and graph vector store), the graph vector store
  answers two cycles after acceptance and the routing tables at a fixed latency, so
  nothing a unit requested can reach the next pass. The routed block's scalar table
  takes the initial words of the wave being loaded during the flush, because its RAM
  writes do not depend on the reset.
- A drain stops issuing requests (``wb_stop``) and finishes the bursts it issued. The
  context stops waiting for the wave's write responses, and the write-back forgets the
  wave's outstanding count, so the context is freed even when a response never
  returns.

**Graph masks.** A graph is live while it is valid and not yet reported, and the pass
context carries the live mask (``graph_live``). The GEMM skips the rows of a dead graph,
the routed block masks its nodes as sources and destinations, and the write-back writes
nothing for it. In the edge processor each graph owns the slot range of its declared
count, so it cannot take its partner's slots. A faulted graph makes no further cache
lookups, and when the load ends its rows, slot masks and degrees are cleared. Write-back
addresses are computed from the graph's output slot and checked against its bounds,
and a request outside them is not issued.

**Record issue.** Each graph of an engine context has a ``reported`` bit, set by its
first report (a fault or the write-back's completion). Later reports of the graph are
ignored, and the context is freed only after all reports have been sent and all writes
have completed. The command processor keeps no bit per graph. A graph is held by one of
the staging RAM, the window, the wave register or an engine at a time, and the holder
issues its record. Each job context counts the records still to come and the record
writes still outstanding, starting from the job's graph count. When an image load
fails, the front end stops issuing descriptor reads, waits for the reads in flight,
and records with ``WEIGHT_BUS`` every graph not yet dispatched: those in its queue and
the window, then each remaining graph index up to the job's graph count, whether its
descriptor was staged or never read. This holds whatever the job had recorded or
dispatched before the failure, so the number of records never depends on memory
latency. A graph of that job that comes back from an engine without a fault of its own
is recorded with ``WEIGHT_BUS`` too. Such a graph has run with the ring tiles of an image that did not
load, because the barrier grants a failed layer, and its output slot has been written.

**Cache epochs.** The 4-bit epoch is part of the cache key, and each lookup carries the
epoch of its job's program slot (``slot_epoch``). ``epoch_start`` clears all valid bits.
An MSHR allocated in an older epoch, or when a new epoch starts during its fill, is marked
stale. Its data is delivered to its waiters but the entry is not made valid.

**Lost responses.** An AXI read ID is released only on the burst's last beat and a write
ID only on its response, so a request whose response never returns keeps its ID, and the
block runs on with one ID fewer. A write whose response never returns holds its wave
context only until the wave expires in its write-back.

**Closed and orphaned fills.** An MSHR is closed in the cycle that one of its waiters
is dropped because the engine killed its wave, and stays closed until it is allocated
again. A closed MSHR takes no merge and matches no lookup, so a later lookup of the same
key takes a new MSHR (or is refused until one is free) and reads the table again.
Without this, a fill that never returns would take merges from the waves of other
engines before its first waiters expired, would never be orphaned, and every later wave
that needs its key would expire. A closed MSHR keeps its other waiters and answers them
if its read returns, but its entry is never made valid.

A closed fill still writes its words into its own way, because deliveries read the data
RAM, and the way stays locked until the last waiter is answered and invalid after that.
The entry is not made valid even when the fill closes in the last cycle of its install,
since a lookup in that cycle already sees the fill closed and can allocate a new fill of
the key. The new fill installs the key, so a key is held in one way of its set at most.
A stale fill is handled the same way (see Cache epochs).

An MSHR in its fill phase whose waiters have all been dropped is marked orphaned, which
also closes it. An orphan asks for no further row, and it is freed without an install as
soon as none of its beats is left in the accumulator pipeline, whether its read has
returned or not. A row picked for it and not yet in the request pipeline's select stage
is dropped. Its token stays owed until the beats it asked for have returned, and those
beats are dropped (see Encoding cache), so a read that never returns costs an AXI ID but
no MSHR. An orphan never installs, so its way is unlocked as soon as it is orphaned and
another fill can take it.

Reset
-----

``rst_n`` reaches only the first flop of ``pgn_reset_sync`` in ``pgn_top_reset``, and
its one second flop drives the whole reset tree. A second flop built once for each part
of the tree could resolve a metastable sample differently in each copy, so it is not
replicated. The top gives the host interface, the command processor, the memory engine,
the encoding cache and the registers of the performance events each its own
``pgn_reset_stage``, the weight buffer holds its own stage inside, and each engine gives
each of its units a stage in its ``pgn_engine_reset``, all fed from that flop. Every
reset net therefore starts at a flop and is timed as an ordinary one-cycle path, and
every unit is one stage behind the synchronizer.
Counting the first edge at which ``rst_n`` is sampled low as edge 0, every unit, at the
top or in an engine, samples its reset low from edge 3, and counting the first edge at
which ``rst_n`` is sampled high again as edge 0, every unit leaves reset at edge 3.

Units pass requests, responses and events to each other through registers, so a unit
that ran while its partner was in reset, or the other way round, would take the
partner's state from before the reset as new work. Because every unit enters and leaves
reset at the same edge, even a low level of one cycle resets the units together, and no
unit sees another's state from before the reset: the edge loader's and the write-back's
requests, the engines' lookups, barrier requests, records and tile requests, and the
counts and flags that the performance counters add. The GEMM unit, the routed block and
the flush of their feature-memory ports have stages that also follow the sequencer's
``unit_flush``. The flush counts only while the sequencer's own stage does not hold it in
reset, because in that cycle the sequencer still drives its state from before the reset,
which would otherwise hold the two units in reset one edge longer than the rest of the
block.

Each unit takes its stage's output as its synchronous active-low reset. Control state is
reset. Datapath registers and RAM contents are not, and nothing depends on their values,
because valid bits guard them (cache valid bits, resident image bits, context and slot
states). The program store's header fields reset to one pass, two regions of one word per
node and one layer.

Every ``ready`` that a unit drives is gated by the unit's own registered reset, so no
port accepts a transfer while the logic behind it is in reset. The feature memory also
grants no queued request while it is in reset. Bound checkers take their disable from the
reset input of the unit they are bound to, which is its registered local reset. They
sample it (``disable iff ($sampled(!rst_n))``), so that the edge at which a registered
reset rises is not taken for operation. The disable covers only the edges that sample
the reset low, so after a low level of one cycle the next edge already compares with the
values from before the reset. A property that compares a signal with its value at the
edge before, at the edge where it starts, therefore checks that edge against the reset
value instead (``$past(rst_n)``). The top-level testbench holds the checkers off for the
first cycles, until the first reset has passed the tree, whose flops start unknown.
