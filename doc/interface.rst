Perugia-GNN interface specification
===================================

Perugia-GNN runs message-passing inference on batches of small graphs. Software places
job descriptors on two submission rings in host memory, rings a doorbell, and the block
fetches each job's program, table configuration and graph descriptors, loads the graphs,
runs every graph through the program's passes on its graph engines (eight in the shipped
block), writes each graph's result to its own output slot, writes one status record per
graph and one completion entry per job, and raises an interrupt.

This document specifies what you see at the block's ports. Field positions are also
given by the packed structs of ``pgn_pkg`` (``rtl/pkg/pgn_pkg.sv``), whose last declared
field lies at bit 0, which is byte 0 in memory. Values in memory are little-endian. An
INT16 array element *i* of a 64-byte word occupies bytes 2\ *i* and 2\ *i* + 1.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - The only clock, 400 MHz target.
   * - ``rst_n``
     - in
     - Synchronous active-low reset. The ports follow it three cycles late, as given
       under `Reset`_.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - target
     - AXI4-Lite, 16-bit address, 32-bit data (``awaddr``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``, ``rresp``,
       ``rvalid``, ``rready``).
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - manager
     - AXI4, 48-bit address, 512-bit data, 5-bit ID (``id``, ``addr``, ``len``, ``size``,
       ``burst``, ``cache``, ``prot``, ``valid``, ``ready`` on AW and AR; ``data``,
       ``strb``, ``last``, ``valid``, ``ready`` on W; ``id``, ``resp``, ``valid``,
       ``ready`` on B; ``id``, ``data``, ``resp``, ``last``, ``valid``, ``ready`` on R).
   * - ``irq``
     - out
     - Level interrupt, active high.

AXI4 manager
~~~~~~~~~~~~

Every burst is INCR with ``size`` = 6 (64 bytes a beat), ``cache`` = 4'b0011 and
``prot`` = 0, at most 16 beats long, and never crosses a 4 KiB boundary. Every address
is 64-byte aligned. Up to 32 read bursts are outstanding, each with its own read ID.
Write IDs are allocated from a separate pool of 32. The block may reorder its bursts
freely and expects read responses in any order across IDs and in order within one ID.
``m_axi_rready`` and ``m_axi_bready`` are held high after reset, so the memory system
must never rely on backpressure on R or B. The block accepts any ``rresp`` and ``bresp``
and acts on SLVERR and DECERR as given under `Memory errors`_.

AXI4-Lite target
~~~~~~~~~~~~~~~~

Registers are 32 bits wide at 4-byte aligned addresses. Address bits [1:0] are ignored.
``wstrb`` is honoured byte by byte for read-write registers. A write clears
``IRQ_STATUS`` bits or the performance counters (``PERF_CTRL``) only when ``wstrb[0]``
is set, while a write to ``ERRLOG_POP`` or ``ERRLOG_OVERFLOW`` pops the log or clears
the flag whatever its strobes. An access to an address that is not in the register map,
and a read of ``ERRLOG_POP`` or ``PERF_CTRL``, returns SLVERR, and a read returns 0. The
block accepts one read and one write at a time and answers each in order. When a read
and a write of the same register are accepted in the same cycle, the read returns the
value before the write.

Reset
~~~~~

``rst_n`` passes a two-flop synchronizer and one register stage in front of every unit,
so the ports follow it three cycles late. Count the first clock edge at which ``rst_n``
is sampled low as edge 0. A port can still accept a transfer at edges 0, 1 and 2. Every
``ready`` output is sampled low from edge 3 on, and every ``valid`` output and ``irq``
from edge 4 on. A low level of one cycle is a full reset.

Count the first edge at which ``rst_n`` is sampled high again as edge 0. The ports
accept again from edge 3 (``m_axi_rready`` and ``m_axi_bready`` from edge 4): an
AXI4-Lite access presented in the cycle before edge 3 is accepted at edge 3 and answered
normally, so software can program the rings and ring a doorbell from that cycle on.

Reset returns every register to the value in the register table, empties the error log
and clears the encoding cache, and the weight buffer's contents are lost. An AXI4-Lite
access accepted at edges 0 to 2 after ``rst_n`` falls may go unanswered, and reads and
writes outstanding on the memory port are abandoned. The host interconnect and the
memory system should therefore be reset with the block.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x50474E31
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Specification version 1.0.
   * - 0x008
     - ``CONFIG``
     - RO
     - 0x10201077
     - Engines in [3:0] minus one, MPUs per engine in [7:4] minus one, trees per engine
       in [15:8], MACs per tree in [23:16], lanes per MPU in [31:24]. The reset value is
       that of the shipped size. A smaller build reports its own engines and MPUs (see
       `Size`_).
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``. The rings are read only while it is set. Clearing it lets
       the job in progress finish and takes no new job.
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``BUSY``, a job is in progress. Bit 1 ``RING0_PENDING``, bit 2
       ``RING1_PENDING``, the ring holds descriptors not yet read.
   * - 0x018
     - ``GENERATION``
     - RO
     - 0
     - Table generation of the most recently started job.
   * - 0x01C
     - ``EPOCH``
     - RO
     - 0
     - Encoding-cache epoch, 4 bits, incremented on every epoch change. The first job
       after reset starts a new epoch, so it reads 1 after that job starts.
   * - 0x020, 0x024
     - ``RING0_BASE_LO``, ``_HI``
     - RW
     - 0
     - Byte address of ring 0, 64-byte aligned (bits [5:0] read as 0), upper 16 bits.
   * - 0x028
     - ``RING0_SIZE``
     - RW
     - 0
     - Entries in ring 0, a power of two from 2 to 65536. Any other value stops ring 0.
   * - 0x02C
     - ``RING0_HEAD``
     - RW
     - 0
     - Doorbell. The index of the next entry that software will write, modulo the size.
   * - 0x030
     - ``RING0_TAIL``
     - RO
     - 0
     - The index of the next entry the block will read.
   * - 0x040 to 0x050
     - ``RING1_*``
     - as ring 0
     - 0
     - Ring 1, same layout as ring 0 at offset + 0x20.
   * - 0x060, 0x064
     - ``CQ_BASE_LO``, ``_HI``
     - RW
     - 0
     - Byte address of the completion ring, 64-byte aligned.
   * - 0x068
     - ``CQ_SIZE``
     - RW
     - 0
     - Entries in the completion ring, a power of two from 2 to 65536. With any other
       value the block waits before writing a completion entry.
   * - 0x06C
     - ``CQ_PROD``
     - RO
     - 0
     - Index of the next completion entry the block will write.
   * - 0x070
     - ``CQ_CONS``
     - RW
     - 0
     - Index of the next completion entry software will read.
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 ``COMPLETION``, a completion entry was posted. Bit 1 ``ERROR``, a record
       entered the error log.
   * - 0x084
     - ``IRQ_MASK``
     - RW
     - 0
     - A set bit enables the matching status bit onto ``irq``.
   * - 0x088
     - ``IRQ_COAL_COUNT``
     - RW
     - 0
     - Unsignalled completion entries that set ``COMPLETION`` (see `Interrupt
       coalescing`_). 0 and 1 both signal every entry.
   * - 0x08C
     - ``IRQ_COAL_TIMER``
     - RW
     - 0
     - Cycles after the first unsignalled completion entry at which ``COMPLETION`` is
       set (see `Interrupt coalescing`_). 0 signals at once.
   * - 0x090
     - ``WDOG_MEM_TERM``
     - RW
     - 40960
     - Watchdog memory term *M* in [19:0], the cycles allowed for one dependent round
       trip to memory (see `Watchdog`_). Bits [31:20] read as 0. A wave takes the value
       that the register holds when the wave is dispatched.
   * - 0x094
     - ``BARRIER_LEAD``
     - RW
     - 2
     - Barrier lead in [3:0], 1 to 15 (see `Layer barrier`_). A written 0 is held as 1,
       and a read returns the value held. Bits [31:4] read as 0. A job takes the value
       that the register holds when it enters its program slot, which can be before the
       previous job completes.
   * - 0x0A0
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - Records held in the error log, 0 to 16.
   * - 0x0A4
     - ``ERRLOG_OVERFLOW``
     - RW
     - 0
     - Records dropped because the log was full, saturating at 0xFFFFFFFF. Any write
       clears it.
   * - 0x0A8
     - ``ERRLOG_POP``
     - WO
     - n/a
     - Any write removes the oldest record. A write to an empty log has no effect.
   * - 0x0B0
     - ``ERRLOG_JOB``
     - RO
     - 0
     - Job ID of the oldest record.
   * - 0x0B4
     - ``ERRLOG_GRAPH``
     - RO
     - 0
     - Graph index of the oldest record, 0xFFFFFFFF for a job-level error.
   * - 0x0B8
     - ``ERRLOG_CODE``
     - RO
     - 0
     - Error code in [7:0] and source in [11:8] of the oldest record.
   * - 0x0BC
     - ``ERRLOG_DETAIL``
     - RO
     - 0
     - Detail word of the oldest record (see `Error codes`_).
   * - 0x0FC
     - ``PERF_CTRL``
     - WO
     - n/a
     - Writing 1 to bit 0 clears every performance counter.
   * - 0x100 + 8\ *i*
     - ``PERF_LO[i]``
     - RO
     - 0
     - Low half of counter *i*. Reading it captures the high half.
   * - 0x104 + 8\ *i*
     - ``PERF_HI[i]``
     - RO
     - 0
     - High half of counter *i* as captured by the last read of ``PERF_LO[i]``.

``irq`` is high exactly when ``IRQ_STATUS & IRQ_MASK`` is not zero. When a write of 1
clears a status bit in the same cycle as the event that sets it, the bit stays set. The
``ERROR`` bit is set whenever a record enters the log, including one that is dropped.

Size
~~~~

The shipped block has 8 graph engines of 8 MPUs each. ``pgn_top`` takes both counts as
parameters (``ENGINES``, 2 to 8, and ``MPUS``, 2, 4 or 8), and a build at a smaller size
reports its own counts in ``CONFIG``, so 2 engines of 2 MPUs read 0x10201011. The trees
per engine, the MACs per tree and the lanes per MPU are the same in every build. Every
format and register field in this document is the same in every build.

A job without memory errors or watchdog expiries gives the same output bytes, status
records and completion entry at every size. Only the timing and the order in which its
graphs complete differ. With a memory error, which graphs wait on the failed data
depends on timing, so the set of graphs that report the error can differ between sizes.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

The ``COMPLETION`` bit signals completion entries in batches. An entry is unsignalled
from the cycle in which ``CQ_PROD`` advances past it until the block next sets
``COMPLETION``. The block sets ``COMPLETION`` when at least one entry is unsignalled and
either of these holds:

- the number of unsignalled entries is at least ``IRQ_COAL_COUNT``;
- ``IRQ_COAL_TIMER`` cycles have passed since ``CQ_PROD`` advanced past the first of
  them.

Every entry is then signalled, and counting starts again from zero. Counting in cycles
from the first cycle in which ``CQ_PROD`` reads the advanced value, ``IRQ_STATUS`` shows
the bit one cycle later when the count ends the batch, and ``IRQ_COAL_TIMER`` + 1 cycles
later when the timer ends it (counted from the first entry of the batch). With both
registers at 0, the reset value, every entry is signalled one cycle after ``CQ_PROD``
advances past it. To signal by count only, set ``IRQ_COAL_TIMER`` to 0xFFFFFFFF, which
is longer than any run.

A write to either register applies at once to the entries already unsignalled, so
lowering the count to the number waiting sets the bit two cycles after the write is
accepted. Coalescing works on ``IRQ_STATUS`` and is not affected by ``IRQ_MASK``. A
masked ``COMPLETION`` bit is set as usual, and ``irq`` rises in the cycle after you
unmask it. Clearing ``COMPLETION`` by a write of 1 does not change the count of
unsignalled entries. The ``ERROR`` bit is never coalesced.

The error-log source field takes these values: 0 command processor, 1 edge processor,
2 memory engine, 3 encoding cache, 4 engine sequencer.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Every counter is 64 bits wide and counts from reset or from the last clear.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - *i*
     - Counter
     - Counts
   * - 0
     - ``CYCLES``
     - Every cycle.
   * - 1
     - ``BUSY``
     - Cycles with a job in progress.
   * - 2
     - ``MAC``
     - Useful multiply-accumulates of every GEMM unit, added up. A GEMM pass counts
       its rows x ``in_width`` x ``out_width``.
   * - 3
     - ``BARRIER_IDLE``
     - Engine cycles spent waiting at the layer barrier, added up over engines.
   * - 4 to 7
     - ``CACHE_LOOKUPS``, ``CACHE_HITS``, ``CACHE_MISSES``, ``CACHE_MERGES``
     - Encoding-cache lookups and their outcome. A merge is also counted as a miss,
       and a lookup refused because every MSHR is busy is not counted.
   * - 8
     - ``GRAPHS``
     - Status records written.
   * - 9
     - ``JOBS``
     - Completion entries written.
   * - 10, 11
     - ``READ_BEATS``, ``WRITE_BEATS``
     - Beats transferred on the memory port.
   * - 12
     - ``LAYER_BUSY``
     - Engine cycles spent in a layer, added up over engines. An engine is in a layer
       from its request at the layer barrier until it finishes the layer, so
       ``BARRIER_IDLE`` is part of this count.
   * - 13
     - ``CONV_BUSY``
     - The part of ``LAYER_BUSY`` spent in convolution layers, which are the layers
       that hold at least one pass with ``route_en`` set.
   * - 14
     - ``CONV_MAC``
     - The part of ``MAC`` done in convolution layers.

The engine and MAC counters lag their events by up to four cycles. GEMM MAC
utilization over the convolution layers is ``CONV_MAC`` / (512 x ``CONV_BUSY``), and
the share of barrier idle time is ``BARRIER_IDLE`` / ``LAYER_BUSY``.

Rings
-----

The host submits a job by writing its 64-byte job descriptor at ring base + 64 x
``HEAD`` and then advancing ``HEAD``. A ring is empty when ``HEAD`` equals ``TAIL``.
Software must keep one entry free, so a ring of *n* entries holds at most *n* - 1 jobs,
and must not change ``BASE`` or ``SIZE`` while the ring is not empty. The block reads a
descriptor and then advances ``TAIL``, after which software may reuse the entry.

Jobs are taken one at a time. When the block picks its next job, ring 0 has priority
over ring 1. Jobs complete in the order in which they were taken, and each posts one
completion entry. The block writes completion entry *k* at ``CQ_BASE`` + 16 x
``CQ_PROD`` and then advances ``CQ_PROD``. It waits while the completion ring is full,
that is while (``CQ_PROD`` + 1) mod ``CQ_SIZE`` equals ``CQ_CONS``.

Job descriptor
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 22 58

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 4
     - ``job_id``
     - Copied into every status record, completion entry and error-log record.
   * - 4
     - 4
     - ``generation``
     - Table generation. Software changes it whenever it rewrites an embedding table.
   * - 8
     - 8
     - ``program_addr``
     - Program: a header word and one word per pass.
   * - 16
     - 8
     - ``table_cfg_addr``
     - Table configuration, four words.
   * - 24
     - 8
     - ``graph_desc_addr``
     - Array of ``graph_count`` graph descriptors of 64 bytes.
   * - 32
     - 4
     - ``graph_count``
     - Graphs in the job. A job with no graphs is checked only for ``JOB_BUS`` and
       ``JOB_ALIGN``, and otherwise completes at once with code 0. Its program and
       table configuration are not read.
   * - 36
     - 4
     - ``output_stride``
     - Bytes between output slots, a multiple of 64.
   * - 40
     - 8
     - ``output_base``
     - Output slot of graph *i* at ``output_base`` + *i* x ``output_stride``.
   * - 48
     - 8
     - ``status_base``
     - Status record of graph *i* at ``status_base`` + 16 x *i*.
   * - 56
     - 8
     - ``weight_base``
     - Layer images are placed relative to this address.

Every address in this document is a byte address whose bits [5:0] must be zero and
whose bits [63:48] are ignored.

Graph descriptor
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 22 58

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 2
     - ``num_nodes``
     - 1 to 64.
   * - 2
     - 2
     - ``num_edges``
     - 0 to 1,024 directed edges.
   * - 4
     - 1
     - ``num_slots``
     - Distinct edge attribute combinations that the graph may use, 0 to 32.
   * - 8
     - 8
     - ``rowptr_addr``
     - Row pointer, ``num_nodes`` + 1 UINT16 values.
   * - 16
     - 8
     - ``colidx_addr``
     - Column indices, ``num_edges`` UINT16 values.
   * - 24
     - 8
     - ``node_attr_addr``
     - Node attribute codes, 32 bytes a node.
   * - 32
     - 8
     - ``edge_attr_addr``
     - Edge attribute codes, 8 bytes an edge.

Bytes 5 to 7 and 40 to 63 are reserved and ignored.

Graph layout
~~~~~~~~~~~~

A graph is stored in CSR form with source nodes as rows. The edges of source *u* are
entries ``rowptr[u]`` to ``rowptr[u+1]`` - 1 of ``colidx``, whose values are their
destination nodes in strictly increasing order. Edge *e* is the *e*-th entry of
``colidx``, and its attribute codes are the four UINT16 values at ``edge_attr_addr`` +
8\ *e*. Node *n*'s attribute codes are the sixteen UINT16 values at ``node_attr_addr`` +
32\ *n*. Codes beyond the table configuration's attribute counts are ignored.

Table configuration
~~~~~~~~~~~~~~~~~~~

Four 64-byte words at ``table_cfg_addr`` (``table_cfg_t``).

.. list-table::
   :header-rows: 1
   :widths: 12 8 24 56

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 1
     - ``node_attr_count``
     - Node attributes, 0 to 16.
   * - 1
     - 1
     - ``edge_attr_count``
     - Edge attributes, 0 to 4.
   * - 2
     - 1
     - ``group_count``
     - Node attribute groups, 1 to 8 (ignored when there are no node attributes).
   * - 3
     - 1
     - ``node_width``
     - Node encoding width *D0*, 1 to 128.
   * - 4
     - 1
     - ``edge_row_words``
     - Length of an edge table row in 64-byte words, 1 to 20.
   * - 10 + 3\ *g*
     - 3
     - ``groups[g]``
     - Group *g*: attribute indices in bits [15:0] (4 bits each, first attribute in
       [3:0]) and the attribute count, 1 to 4, in bits [18:16].
   * - 64 + 8\ *a*
     - 8
     - ``node_tables[a]``
     - Table of node attribute *a*: base address in bits [47:0], vocabulary size in
       bits [63:48].
   * - 192 + 8\ *a*
     - 8
     - ``edge_tables[a]``
     - Table of edge attribute *a*, same layout.

Row *r* of node table *a* lies at its base + *r* x 64 x ceil(*D0* / 32) and holds *D0*
INT16 features. Row *r* of edge table *a* lies at its base + *r* x 64 x
``edge_row_words`` and holds ``edge_row_words`` x 32 INT16 features, which are the
edge vectors of every layer of the job side by side. The edge part of a concatenated
projection is folded into these rows by the host, because a sum of embeddings times a
matrix equals the sum of the projected embeddings. A code *c* of attribute *a* is valid
when *c* is below the attribute's vocabulary size.

Program
-------

A program is a header word followed by one word per pass, at ``program_addr``
(``program_header_t`` and ``pass_t``).

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 8 20 62

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 2
     - ``magic``
     - 0x4750.
   * - 2
     - 1
     - ``version``
     - 1.
   * - 3
     - 1
     - ``num_passes``
     - 1 to 31.
   * - 4
     - 1
     - ``num_regions``
     - Logical regions *R*, 2 to 8. Region 0 holds the node encodings.
   * - 5
     - 1
     - ``region_wpn``
     - Words per node of every region, 1 to 4.
   * - 6
     - 1
     - ``out_kind``
     - 0 node-level output (rows of ``out_region``), 1 graph-level output (the graph
       vector).
   * - 7
     - 1
     - ``out_region``
     - Region written back for a node-level output.
   * - 8
     - 1
     - ``out_width``
     - Output features, 1 to 128.
   * - 9
     - 1
     - ``num_layers``
     - Layers, 1 to 8.
   * - 16 + 6\ *l*
     - 6
     - ``layers[l]``
     - ``image_offset`` in bits [23:0] (1 KiB tiles from ``weight_base``),
       ``image_tiles`` in [36:24] (0 to 512), ``edge_word_offset`` in [41:37] and
       ``edge_words`` in [44:42] (0 to 4), the window of the edge rows used by layer
       *l*.

Every pass word belongs to the layer in progress, and the pass whose ``layer_end`` bit
is set closes it. The number of ``layer_end`` bits must equal ``num_layers``, and the
last pass must have it set.

Feature memory and regions
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine holds a feature memory of 1,024 words of 32 features. A region holds 64
nodes of ``region_wpn`` words each, so its size *S* is 64 x ``region_wpn`` words, and
chunk *g* (features 16\ *g* to 16\ *g* + 15) of node *n* lies in word *n* x
``region_wpn`` + *g* / 2, in the low half for even *g*. The engine keeps the regions of
the wave it computes, the region that the next wave is loaded into and the region that
the previous wave drains from, so a program is accepted only when *R* + 2 <=
floor(1024 / *S*). Every width must fit a region: ``node_width``, ``out_width`` and each
pass's ``in_width`` and ``out_width`` must not exceed 32 x ``region_wpn``. Node
encodings fill every word of a node in region 0, with zeros from *D0* upward. A pass
writes the chunks of its own width, with zeros in the lanes of the last chunk at and
beyond that width, and leaves the other chunks of the node as they were, so they are
undefined unless an earlier pass wrote them. A GEMM stage treats input features at and
beyond ``in_width`` as zero, and a route stage reads only the chunks below its own
``out_width``, so a program must read a region only within the width last written
there. In a wave of two
graphs, the first graph's nodes are numbered from 0 and the second graph's follow them.

Pass word
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 8 20 60

   * - Bits
     - Width
     - Field
     - Description
   * - 0
     - 1
     - ``gemm_en``
     - Run the GEMM stage.
   * - 1
     - 1
     - ``route_en``
     - Routed (1) or bypass (0) route stage.
   * - 2
     - 1
     - ``layer_end``
     - Last pass of its layer.
   * - 4:3
     - 2
     - ``pool``
     - 0 none, 1 sum pooling, 2 mean pooling.
   * - 5
     - 1
     - ``gemm_in_gvec``
     - The GEMM input is each graph's graph vector as a one-row matrix.
   * - 8:6
     - 3
     - ``gemm_in_region``
     - GEMM input region.
   * - 11:9
     - 3
     - ``gemm_out_region``
     - GEMM output region.
   * - 19:12
     - 8
     - ``in_width``
     - GEMM input features, 1 to 128.
   * - 29:20
     - 10
     - ``weight_tile``
     - First weight tile, relative to the layer image.
   * - 35:30
     - 6
     - ``gemm_shift``
     - Right shift from the accumulator to the output format.
   * - 45:36
     - 10
     - ``const_tile``
     - Tile of per-channel constants relative to the layer image, 1023 for none.
   * - 53:46
     - 8
     - ``out_width``
     - Output features of the pass, 1 to 128.
   * - 56:54
     - 3
     - ``src_region``
     - Region of the source pieces.
   * - 59:57
     - 3
     - ``dst_region``
     - Region of the destination pieces.
   * - 62:60
     - 3
     - ``out_region``
     - Region of the update results.
   * - 68:63
     - 6
     - ``edge_chunk``
     - First chunk of the layer's edge vector used by this pass.
   * - 71:69
     - 3
     - ``aggregator``
     - 0 sum, 1 min, 2 max, 3 mean, 4 standard deviation.
   * - 77:72
     - 6
     - ``agg_shift``
     - Right shift of the variance before the square root.
   * - 81:78
     - 4
     - ``msg_len``
     - Message sequence length, 0 to 8.
   * - 85:82
     - 4
     - ``upd_len``
     - Update sequence length, 0 to 12.
   * - 245:86
     - 160
     - ``msg_ops``
     - Eight 20-bit ops, op 0 in the low bits.
   * - 485:246
     - 240
     - ``upd_ops``
     - Twelve 20-bit ops.
   * - 486
     - 1
     - ``gemm_acc``
     - Accumulating GEMM stage: each output starts from the value that
       ``gemm_out_region`` holds.
   * - 511:487
     - 25
     - reserved
     - Written as zero.

A 20-bit op holds the opcode in bits [3:0], the destination temporary in [5:4], operand
A in [9:6], operand B in [13:10] and an immediate in [19:14].

Pass semantics
~~~~~~~~~~~~~~

A pass runs a GEMM stage, when ``gemm_en`` is set, and then a route stage. Every
result depends only on the graph itself, never on the graph that shares its wave, on
its engine, on its wave or on the order of dispatch. A pass sees every result of the
passes before it. Inside a pass the route stage follows the GEMM stage column group by
column group, so a pass whose route stage (``route_en``, or a bypass update) writes the
region that its own GEMM stage reads is refused with ``PROGRAM_FORMAT``.

A pass with ``gemm_en`` whose bypass update writes the GEMM's output region
(``out_region`` = ``gemm_out_region``) is an in-place pass, unless it pools or has
``gemm_in_gvec``, because such an update writes the graph vector store. An in-place
pass must have ``upd_len`` not zero, no ``gemm_acc``, and ``dst_region`` =
``out_region`` = ``gemm_out_region``. Its GEMM results are seen only as the update's
``DST`` and ``SRC`` operands and are never stored, and after the pass the region holds
the update results. A pass with ``gemm_en`` and ``route_en`` whose ``out_region`` is
``gemm_out_region`` is refused with ``PROGRAM_FORMAT``, with or without pooling, and so
is a bypass update into ``gemm_out_region`` that breaks the rules of an in-place pass.
In a pass without ``gemm_en`` the field ``gemm_out_region`` is not used.

Back-to-back GEMMs, such as the two linear layers of an MLP, are written as the feedback
pass: a GEMM pass with ``route_en`` = 0 whose ``gemm_in_region`` is the region that the
pass before it wrote. Its input stays in the engine's feature memory and is never
written to or read from host memory, and the batch norm or activation between the two
GEMMs runs as the first pass's bypass update or as a pass of its own.

**GEMM stage.** The input is the region ``gemm_in_region``, features 0 to ``in_width`` -
1, or with ``gemm_in_gvec`` each graph's graph vector. Weight tile *t* = *g* x
ceil(``in_width`` / 32) + *c* serves output column group *g* (outputs 16\ *g* to 16\ *g*
+ 15) and k-step *c* (inputs 32\ *c* to 32\ *c* + 31), and its word *r* holds the INT16
weights W[16\ *g* + *r*][32\ *c* .. 32\ *c* + 31]. Tile *t* of a layer image occupies the
sixteen consecutive 64-byte words at the image's address + 1024 x *t*. The accumulator
is exact,

  acc = sum over k of x[k] x W[j][k],

computed with 40 bits, which cannot overflow at 128 inputs. The output is
``round_sat16(acc, gemm_shift)``: acc / 2^shift rounded half to even and saturated to
INT16. Weights beyond ``in_width`` multiply features that are zero, and outputs at and
beyond ``out_width`` are written as zero. Without pooling the outputs go to
``gemm_out_region`` (or to the graph vector store with ``gemm_in_gvec``). With sum
pooling the accumulators of each graph's nodes are added exactly (45 bits hold the sum of
64 nodes) and the graph's result is ``round_sat16(sum, gemm_shift)``. With mean pooling it is
``round_sat16(sum x inv(n), gemm_shift + 14)`` with *n* the graph's node count and
inv(*n*) = RNE(2^14 / *n*), a single rounding of the exact product. Pooled results go
to the graph vector store. A pass with ``gemm_in_gvec`` reads every graph vector before
it writes any, so it may write the vectors it reads, and with mean pooling it scales by
the graph's node count like any other pass.

**Accumulating GEMM stage** (``gemm_acc`` = 1). Each output starts from the value *y*
that chunk *g* of node *n* holds in ``gemm_out_region`` before the pass, aligned to the
accumulator,

  acc = y x 2^shift + sum over k of x[k] x W[j][k],

and is rounded and saturated once, as ``round_sat16(acc, gemm_shift)``. Lanes at and
beyond ``out_width`` start from zero and are written as zero, like those of any other
pass. An accumulating pass must have ``gemm_shift`` at most 23, so the sum fits the 40-bit
accumulator, and no pooling and no ``gemm_in_gvec``. A product whose K dimension is split
over several passes (a K-piece of at most 128 inputs each) is thus rounded once per
piece, in the order of the program's passes.

**Routed stage** (``route_en`` = 1). For each output chunk *g* from 0 to
ceil(``out_width`` / 16) - 1 and each edge (*u*, *v*), the message sequence runs with
these operands: ``SRC`` is chunk *g* of node *u* in ``src_region``, ``DST`` is chunk *g*
of node *v* in ``dst_region``, ``EDGE`` is chunk ``edge_chunk`` + *g* of the edge's
slot vector for this layer (zero beyond the layer's window), ``SSC`` and ``DSC`` are
scalar values of *u* and *v*. Its result T0 is aggregated at *v*. Then for each node *v*
the update sequence runs with ``AGG`` the aggregate, ``DST`` chunk *g* of *v* in
``dst_region`` and ``DSC`` the scalar values of *v*, and its result T0 is written to
chunk *g* of *v* in ``out_region``. With ``upd_len`` = 0 the aggregate itself is
written.

**Bypass stage** (``route_en`` = 0). When ``upd_len`` is not zero, the update sequence
runs for each node and chunk with ``AGG`` = 0, ``DST`` and ``SRC`` both chunk *g* of
the node in ``dst_region``, and writes ``out_region``. In a pooling pass it runs once
for each graph with ``DST`` the pooled chunk and writes the graph vector store.

**Common operands.** ``GVEC`` is chunk *g* of the node's graph vector, and ``C0`` to
``C3`` are chunk *g* of the pass's four constant vectors. The constant tile's word *r*
holds features 32 x (*r* mod 4) to 32 x (*r* mod 4) + 31 of vector *r* / 4, and a pass
without a constant tile sees zeros. ``ZERO`` is 0. Temporaries T0 to T3 are 0 at the
start of every item. Output lanes at and beyond ``out_width`` are written as zero. A
saturation in such a lane of the GEMM stage never sets the overflow flag, while one in
an element-wise op or an aggregator sets it as in any other lane, so a program keeps
those lanes of its constants and edge vectors zero.

Element-wise ops
~~~~~~~~~~~~~~~~

Every op works lane by lane on INT16 values and writes temporary ``dst``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Code
     - Op
     - Result
   * - 0
     - ``NOP``
     - No change.
   * - 1, 2
     - ``ADD``, ``SUB``
     - sat16(a + b), sat16(a - b).
   * - 3
     - ``MUL``
     - round_sat16(a x b, imm).
   * - 4
     - ``RELU``
     - max(a, 0).
   * - 5
     - ``LRELU``
     - a when a >= 0, else round_sat16(a x b, imm).
   * - 6, 7
     - ``MIN``, ``MAX``
     - min(a, b), max(a, b).
   * - 8
     - ``BCAST``
     - Every lane takes lane imm[3:0] of a.
   * - 9
     - ``SHR``
     - round_sat16(a, imm).
   * - 10
     - ``SHL``
     - sat16(a x 2^imm).
   * - 11 to 14
     - ``EXP``, ``LOG``, ``SQRT``, ``RECIP``
     - The table function of each lane of a, as the Perugia-GNN function specification
       defines it. The overflow flag is set exactly when the function unit flags the
       lane, which includes a domain error such as LOG of a value at or below 0.
   * - 15
     - ``SCW``
     - Scalar value imm[1:0] of the node for chunk *g* takes lane imm[5:2] of a. Only
       in an update sequence, and it leaves ``dst`` unchanged.

Operands are encoded as 0 to 3 for T0 to T3, 4 ``SRC``, 5 ``DST``, 6 ``EDGE``, 7
``AGG``, 8 ``SSC``, 9 ``DSC``, 10 ``GVEC``, 11 to 14 ``C0`` to ``C3`` and 15 ``ZERO``.
``SSC`` and ``DSC`` give every lane the scalar value selected by imm[1:0] of the op
that names them. Because imm is also the shift of ``MUL`` and ``LRELU``, a product with
a scalar value is shifted by an amount whose low two bits are the scalar index, and a
following ``SHR`` completes the scaling. ``DSC`` reads the values as they were when the
sequence started, so an ``SCW`` in the same sequence is seen only by later passes.

In an update sequence ``SRC`` reads the same chunk as ``DST``, ``SSC`` reads the
destination's values like ``DSC``, and ``EDGE`` is 0. In the update sequence of a
pooling pass ``SRC``, ``DST`` and ``GVEC`` are all the pooled chunk, the scalar values
are 0 and ``SCW`` has no effect. A pooling pass with ``route_en`` set runs an ordinary
routed stage after the pooling.

Every saturation sets the overflow flag of the graph that owns the value: the
destination's graph in a message sequence, the node's graph in an update sequence, the
graph in pooling, and the node's graph for node encodings, the GEMM and aggregation.
The flag is sticky for the graph and is reported in its status record. It never makes
a result differ.

Scalar values
~~~~~~~~~~~~~

Each node has four INT16 scalar values for each of the eight chunks. At graph load every
chunk's values are set from the node's in-degree *d* (the number of edges whose
destination it is):

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Value
     - Format
     - Initial value
   * - s0
     - Q1.14
     - RNE(2^14 / sqrt(max(*d*, 1)))
   * - s1
     - Q1.14
     - RNE(2^14 / max(*d*, 1))
   * - s2
     - Q4.11
     - RNE(2^11 x ln(*d* + 1))
   * - s3
     - integer
     - *d*

``SCW`` changes them for the rest of the wave. The degree is clamped to at least 1
where it divides, following the reference layer definitions, so a node with no
incoming edges gets s0 = s1 = 16384 and no valid graph overflows on an isolated node.

Aggregation
~~~~~~~~~~~

Aggregation is exact, so its result never depends on the order of the edges. Sums
use 32 bits and sums of squares 48 bits. With *d* the node's in-degree and inv(*d*) =
RNE(2^14 / max(*d*, 1)):

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Aggregator
     - ``AGG``
   * - sum
     - sat16(sum).
   * - min, max
     - The minimum or maximum message, 0 when *d* = 0.
   * - mean
     - round_sat16(sum x inv(*d*), 14).
   * - std
     - With mean = RNE(sum x inv(*d*) / 2^14) and msq = RNE(sumsq x inv(*d*) /
       2^14), both unsaturated, var = max(msq - mean^2, 0) and ``AGG`` =
       SQRT(round_sat16(var, ``agg_shift``)).

A node with no incoming edges gets 0 from every aggregator.

Node encoding and edge slots
----------------------------

**Node encoding.** For node *n* and group *g*, the partial sum is the exact sum of the
rows E_a[code_a] over the group's attributes. The node's encoding is sat16 of the sum
of its groups' partial sums, feature by feature, so the grouping never changes a
result. Features from *D0* upward are zero, and the encoding is written to region 0. A
job without node attributes encodes every node as zero.

**Edge slots.** An edge's combination is its first ``edge_attr_count`` codes. Each
distinct combination of a graph takes the next slot of the graph's own range in edge
order, and the graph may use at most ``num_slots`` of them. For layer *l*, the slot
vector is words ``edge_word_offset`` to ``edge_word_offset`` + ``edge_words`` - 1 of
sat16(the sum over edge attributes of E_a[code_a]). A saturation in a word of a
layer's window sets the overflow flag of every graph that uses the combination, whether the encoding cache held
it already or not.

Encoding cache
~~~~~~~~~~~~~~

The encoding cache never changes a result. It holds group partial sums and edge
combination vectors tagged with an epoch. The block starts a new epoch, and clears the
cache, whenever a job starts whose ``generation`` or table configuration differs from
the previous job's, so software only has to change ``generation`` when it rewrites a
table in place. A job whose tables were rewritten without a change of ``generation``
or of the table configuration can receive stale sums.

The hit rate target is measured on a batch of 1,024 graphs of 10 to 40 nodes with the
nine node attributes of vocabularies 119, 5, 12, 12, 10, 6, 6, 2 and 2, in the eight
groups {0}, {1}, {2}, {3}, {4}, {5}, {6} and {7, 8}, and the three edge attributes of
vocabularies 5, 6 and 2. Every attribute draws one value with probability 0.95 and
the others uniformly. The hit rate is ``CACHE_HITS`` / ``CACHE_LOOKUPS``, and a lookup
that merges into a fill already in flight counts as a miss.

Results
-------

Output slot
~~~~~~~~~~~

With a node-level output, node *n* of the graph is written at the graph's output slot +
64 x *n* x ceil(``out_width`` / 32) as ceil(``out_width`` / 32) words of INT16 features,
and features at and beyond ``out_width`` are zero. With a graph-level output the graph
vector is written the same way as one row. The graph's output size must not exceed
``output_stride``. A graph that faults before its write-back writes nothing to its slot.
A graph whose wave expires in its write-back may have written any part of its output,
and the words written are correct.

Status record
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 60

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 4
     - ``graph_index``
     - Index of the graph in the job's descriptor array.
   * - 4
     - 4
     - ``job_id``
     - From the job descriptor.
   * - 8
     - 1
     - ``code``
     - 0 for success, otherwise the error code.
   * - 9
     - 1
     - ``flags``
     - Bit 0 the graph's overflow flag.
   * - 12
     - 4
     - ``valid_word``
     - 0x53544154.

Completion entry
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 60

   * - Byte
     - Size
     - Field
     - Description
   * - 0
     - 4
     - ``job_id``
     - From the job descriptor, 0 when the descriptor could not be read.
   * - 4
     - 1
     - ``code``
     - 0, or the job-level error code.
   * - 8
     - 4
     - ``graphs_faulted``
     - Status records of the job with a code other than 0.
   * - 12
     - 4
     - ``valid_word``
     - 0x434F4D50.

Ordering
~~~~~~~~

For each graph, every output write receives its response before the graph's status
record is written, except for a graph whose wave expires in its write-back. For each
job, every status record receives its response before the completion entry is written.
``CQ_PROD`` advances after the completion entry's write response, and
``IRQ_STATUS.COMPLETION`` is set in the same cycle. Status records of one
job are written in any order. Output slots of different graphs must not overlap, and
neither must output slots, status records and the completion ring: where they do, the
final memory contents are unpredictable. Reads of descriptors, programs, tables and
graphs are issued in any order, and software must not change them while the job runs.

Errors
------

Every graph of a job that was taken from a ring gets exactly one status record, except
that a job failing a check of its job descriptor, program or table configuration (codes
0x40 to 0x48) writes no status records. A job whose layer image fails (``WEIGHT_BUS``)
records every graph, as given under `Memory errors`_. Every error is also entered in
the error log. When a job breaks several
job-level rules, the code reported is the first met in the order job descriptor read,
alignment, program read, header checks, pass checks, table configuration read, table
configuration checks. A graph descriptor is checked in the order
node count, edge count, slot count, alignment (row pointer, column indices, node
attributes, edge attributes) and output size, and the detail word holds the offending
count, bits [31:0] of the misaligned address, or the graph's output size in bytes. The
detail word of ``JOB_BUS``, ``PROGRAM_BUS`` and ``TABLE_BUS`` holds bits [37:6] of the
job descriptor's, the program's or the table configuration's own address, and that of
``DESC_BUS`` bits [37:6] of the graph's own descriptor. The detail word of a job-level
error other than a bus error is informative only and may hold any value.

Error codes
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 22 46

   * - Code
     - Name
     - Detected by
     - Cause and outcome
   * - 0x01
     - ``NODE_COUNT``
     - command processor
     - ``num_nodes`` is 0 or over 64. Record at once, graph never dispatched.
   * - 0x02
     - ``EDGE_COUNT``
     - command processor
     - ``num_edges`` over 1,024. As above.
   * - 0x03
     - ``SLOT_COUNT``
     - command processor
     - ``num_slots`` over 32. As above.
   * - 0x04
     - ``GRAPH_ALIGN``
     - command processor
     - An array address is not 64-byte aligned. As above.
   * - 0x05
     - ``OUTPUT_SIZE``
     - command processor
     - The graph's output exceeds ``output_stride``. As above.
   * - 0x06
     - ``DESC_BUS``
     - command processor
     - The read of the graph's descriptor returned SLVERR or DECERR. Every graph whose
       descriptor was in the failed burst gets this record, and the job goes on.
   * - 0x10
     - ``ROWPTR_START``
     - edge processor
     - ``rowptr[0]`` is not 0.
   * - 0x11
     - ``ROWPTR_ORDER``
     - edge processor
     - ``rowptr`` decreases.
   * - 0x12
     - ``ROWPTR_END``
     - edge processor
     - ``rowptr[num_nodes]`` is not ``num_edges``.
   * - 0x13
     - ``COL_RANGE``
     - edge processor
     - A column index is not below ``num_nodes``.
   * - 0x14
     - ``COL_ORDER``
     - edge processor
     - Column indices of a row do not strictly increase.
   * - 0x15
     - ``NODE_CODE``
     - edge processor
     - A node attribute code is outside its table.
   * - 0x16
     - ``EDGE_CODE``
     - edge processor
     - An edge attribute code is outside its table.
   * - 0x17
     - ``SLOT_OVERFLOW``
     - edge processor
     - The graph uses more combinations than ``num_slots``.
   * - 0x20, 0x21
     - ``LOAD_SLVERR``, ``LOAD_DECERR``
     - edge processor
     - A read of the graph's arrays failed.
   * - 0x22, 0x23
     - ``WRITE_SLVERR``, ``WRITE_DECERR``
     - engine
     - A write of the graph's output failed. The rest of its output is still written.
   * - 0x24, 0x25
     - ``FILL_SLVERR``, ``FILL_DECERR``
     - encoding cache
     - A table read for a lookup of the graph failed.
   * - 0x26
     - ``WEIGHT_BUS``
     - command processor
     - A layer image read failed. See `Memory errors`_.
   * - 0x30
     - ``WATCHDOG``
     - engine
     - The graph's wave did not finish within its watchdog bound.
   * - 0x40
     - ``JOB_BUS``
     - command processor
     - The job descriptor could not be read. Job-level.
   * - 0x41
     - ``PROGRAM_BUS``
     - command processor
     - The program could not be read. Job-level.
   * - 0x42
     - ``PROGRAM_FORMAT``
     - command processor
     - Bad magic, version, pass, region or layer count, layer marks, an ``out_kind``
       above 1, a region field not below ``num_regions``, ``msg_len`` above 8,
       ``upd_len`` above 12, an aggregator above 4, pool mode 3, a GEMM pass whose
       output region is its input region, a routed pass whose ``out_region`` is its
       ``src_region`` or ``dst_region``, or a pass without pooling or ``gemm_in_gvec``
       whose GEMM stage reads the region that its route stage (``route_en``, or
       ``upd_len`` not zero) writes as ``out_region``, a pass with ``gemm_en`` whose
       route stage writes ``gemm_out_region`` and that is not an in-place pass (see
       `Pass semantics`_), or
       a pass with ``gemm_acc`` without ``gemm_en``, with pooling, with
       ``gemm_in_gvec``, or with ``gemm_shift`` above 23. Job-level.
   * - 0x43
     - ``FOOTPRINT``
     - command processor
     - *R* + 2 exceeds floor(1024 / *S*). Job-level.
   * - 0x44
     - ``WIDTH``
     - command processor
     - A width is 0, over 128 or over 32 x ``region_wpn``. Job-level.
   * - 0x45
     - ``JOB_ALIGN``
     - command processor
     - An address in the job descriptor is not 64-byte aligned, or ``output_stride``
       is not a multiple of 64. Job-level.
   * - 0x46
     - ``TABLE_CONFIG``
     - command processor
     - A table configuration field is out of range. Job-level.
   * - 0x47
     - ``IMAGE_SIZE``
     - command processor
     - A layer image exceeds 512 tiles or the job's images together exceed 1,024 tiles.
       Job-level.
   * - 0x48
     - ``TABLE_BUS``
     - command processor
     - The table configuration could not be read. Job-level.

The edge processor checks each graph's arrays in the order row pointer, column indices,
node attributes, edge attributes, and reports the first failure met in that order. The
detail word of a graph error holds the index of the offending node or edge, or the
failing address bits [37:6] for a bus error. For a failed read (``LOAD_*`` and
``FILL_*``) that is the address of the first beat whose response carried the error, and
for ``FILL_*`` it is the same for every graph that waited on the failed table read. For
a failed write it is the first address of the AXI4 burst whose write response carried
the error. Write responses can return out of order, so when several writes of one graph
fail, the detail word and the code name the burst whose error response returned
first. For ``WATCHDOG`` it holds 1 in bit 31, 30 or 29 when the wave
expired in its load, compute or write-back. A wave that expired in compute gives its
pass in bits [15:8] and its layer in bits [7:0], and the other phases leave both fields
zero.

A graph that fails on the edge processor is faulted before compute. Its rows are
cleared, it takes no slot beyond its own range, and the graph that shares its wave runs
unchanged.

Memory errors
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Read or write that failed
     - Outcome
   * - job descriptor
     - Completion entry with ``JOB_BUS`` and ``job_id`` 0, ring entry consumed.
   * - program or table configuration
     - Completion entry with ``PROGRAM_BUS`` or ``TABLE_BUS``.
   * - graph descriptor
     - ``DESC_BUS`` record for each graph of the failed burst. The job goes on.
   * - layer image
     - The job fails with ``WEIGHT_BUS``. Every graph of the job without a record gets
       one with that code, graphs already writing back finish normally, and the
       completion entry carries ``WEIGHT_BUS``. This holds whatever the job had
       recorded or dispatched when the load failed, and also for a graph whose
       descriptor was never read. The record of a graph that was never dispatched has
       ``flags`` 0. The job's error-log record and the record of each graph with
       ``WEIGHT_BUS`` carry bits [37:6] of the failed layer image's first address as
       their detail word.
   * - graph arrays
     - The graph faults with ``LOAD_SLVERR`` or ``LOAD_DECERR``.
   * - embedding table, for a lookup
     - Every graph waiting on the lookup faults with ``FILL_SLVERR`` or ``FILL_DECERR``,
       and nothing is installed in the cache.
   * - output
     - The graph's record carries ``WRITE_SLVERR`` or ``WRITE_DECERR``.
   * - status record or completion entry
     - Logged with source 0 and ``WRITE_SLVERR`` or ``WRITE_DECERR``. The record or
       entry counts as written.

When a layer image fails, each engine ends at once every wave of the job that it has
taken but not yet started to compute, including a wave taken after the failure. The
wave's load and slot fetch stop, its cache lookups are dropped, and each of its graphs
without a record gets ``WEIGHT_BUS`` with ``flags`` 0. A graph that had already faulted
on its own keeps its code. A wave that is computing learns of the failure when the
barrier grants its next layer.

A failed lookup of the edge rows that a layer reads (the layer's slot vectors) faults
the graph as soon as the failed answer reaches its engine. It does not wait for the
other lookups of that layer, even one that is never answered. The graph then makes no
further lookups, and the graph that shares its wave runs unchanged. A failed lookup of
a node encoding faults the graph when its load ends, so a load that also waits on a
lookup that is never answered expires instead (see Watchdog).

Layer barrier
~~~~~~~~~~~~~

Each engine computes the layers of a wave in order and asks the layer barrier for each
layer before it starts it. An engine's position in its job is the pair of its wave
round and its layer, ordered by round and then by layer, where a round follows the last
layer of the round before it. A wave that starts joins the latest round that an engine
of its job has started, or opens the next round when the engine's previous wave already
belongs to it. A request is granted once the layer's image is resident (or its load has
failed) and the request is at most *LEAD* positions ahead of every other engine of the
same job that waits at the barrier or computes a granted layer. An engine between two
layers, or between two waves, is not counted.

*LEAD* is the value of ``BARRIER_LEAD`` when the job entered its program slot. A job
can enter its slot while the job before it is still running, so a write made after a
completion interrupt can reach only the job after next. The reset value is 2, chosen on
the five-layer GIN batch of the performance targets, on which a lead of 1 leaves more
barrier idle time than the target allows. With *LEAD* = 1 every engine stays within one
layer of the slowest, and requests of engines at the same layer can share one
weight-tile broadcast. With a larger lead the faster engines run further ahead, and
fewer requests meet at the same layer.

The lead decides only which requests are granted and when. Outputs, status records and
error codes are the same at every lead, and only the timing and order of completions
change. The slowest active engine of a job is always granted once its image is
resident. A waiting engine within the lead whose image is resident is granted in the
cycle after one in which no engine has made a new request.

Watchdog
~~~~~~~~

Each wave (the one or two graphs that share an engine) has its own watchdog. It has a
bound for each of the wave's three phases, load, compute and write-back, all computed
when the wave is dispatched:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - Bound in cycles
   * - load
     - *I* x floor(*M* / 4) + 4 x *M*
   * - compute
     - 640 x *I* x *P* x *W* + *L* x *M*
   * - write-back
     - *I* x floor(*M* / 4) + 4 x *M*

Here *I* is *N* + *E* + 64, with *N* and *E* the nodes and edges of the wave's graphs
added up, *P* is the program's pass count, *W* its ``region_wpn``, *L* its layer count
and *M* the value of ``WDOG_MEM_TERM`` at dispatch. The reset value of *M* covers 400
cycles of memory latency behind full queues, so you only need to change it for a slower
memory system, or to make an expiry come early in a test.

The load phase starts at dispatch, compute when the wave takes the engine's compute
path, and write-back when its first output request can issue. The watchdog counts the
cycles of the current phase, except those spent waiting at the layer barrier, for the
other engines of the job or for the layer's image, and those spent waiting for regions,
a graph-vector buffer or an earlier wave on the same engine. Write-back cycles are
counted until every write response of the wave has returned. The wave expires in the
cycle after its count within one phase has passed that phase's bound, and a bound of 0
expires at the first counted cycle. Its live graphs then get their status records with
``WATCHDOG``. A larger lead changes how long a wave waits at the barrier, never the
bounds.

An expiry acts only on that wave's traffic, so the waves being loaded and written back
on the same engine run on. The wave's work is flushed from the engine, its late read
data and cache deliveries are dropped, it leaves the layer barrier, and the engine takes
its next wave. A wave also ends when every one of its graphs has its status record
before the wave has finished its program, for example after fill or weight errors, and
when its job's layer image fails before it computes (see `Memory errors`_). Its engine
then stops waiting on the wave's outstanding cache lookups in the same way, so the next
wave on the engine runs within its own bound. An ended wave's watchdog stops, so it
never gets a ``WATCHDOG`` record.

A read, write or cache fill whose response never returns keeps its AXI ID, and the
block runs on with one ID fewer. As soon as one wave that waits on a cache fill has
expired or ended, the fill takes no further lookups, although it still answers the
other waves that wait on it if its read returns. A later lookup of the same attribute
combination then reads the table again, so a fill that never returns faults only the
waves that were waiting on it when the first of them expired.

Only engine traffic is under a watchdog. When a read of a job descriptor, program, table
configuration, graph descriptor or layer image, or the write of a status record or
completion entry, never receives its response, the job in progress never completes, no
later job starts and nothing is logged. The memory system must answer these.

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Limit
     - Value
     - Violation
   * - nodes per graph
     - 1 to 64
     - ``NODE_COUNT``
   * - directed edges per graph
     - 0 to 1,024
     - ``EDGE_COUNT``
   * - distinct edge attribute combinations per graph
     - 0 to 32, declared
     - ``SLOT_COUNT``, ``SLOT_OVERFLOW``
   * - features of a matrix
     - 1 to 128
     - ``WIDTH``
   * - edge features of all layers
     - 640
     - ``TABLE_CONFIG``
   * - regions
     - *R* + 2 <= floor(1024 / *S*)
     - ``FOOTPRINT``
   * - passes, layers
     - 31, 8
     - ``PROGRAM_FORMAT``
   * - layer image
     - 512 tiles (512 KiB)
     - ``IMAGE_SIZE``
   * - all layer images of a job
     - 1,024 tiles (1 MiB)
     - ``IMAGE_SIZE``
   * - node attributes, groups, attributes per group, edge attributes
     - 16, 8, 4, 4
     - ``TABLE_CONFIG``
