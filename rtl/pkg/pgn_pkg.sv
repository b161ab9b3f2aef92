// Perugia-GNN shared definitions

package pgn_pkg;

  // Shipped configuration
  localparam int unsigned NUM_ENGINES = 8;
  localparam int unsigned NUM_TREES = 16;
  localparam int unsigned MACS_PER_TREE = 32;
  localparam int unsigned NUM_MPUS = 8;
  localparam int unsigned NUM_LANES = 16;

  // Smallest build. Engine and MPU counts are top parameters up to the shipped ones.
  localparam int unsigned MIN_ENGINES = 2;
  localparam int unsigned MIN_MPUS = 2;

  // Data widths
  localparam int unsigned DATA_W = 16;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned WORD_W = 512;
  localparam int unsigned CHUNK_W = NUM_LANES * DATA_W;
  localparam int unsigned WORD_FEATURES = WORD_W / DATA_W;
  localparam int unsigned STRB_W = WORD_W / 8;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned SUMSQ_W = 48;
  localparam int unsigned SCALARS = 4;
  localparam int unsigned SCALAR_WORD_W = SCALARS * DATA_W;

  // Graph limits
  localparam int unsigned MAX_NODES = 64;
  localparam int unsigned MAX_EDGES = 1024;
  localparam int unsigned MAX_SLOTS = 32;
  localparam int unsigned MAX_FEATURES = 128;
  localparam int unsigned MAX_CHUNKS = MAX_FEATURES / NUM_LANES;
  localparam int unsigned MAX_WPN = MAX_FEATURES / WORD_FEATURES;
  localparam int unsigned MAX_EDGE_FEATURES = 640;
  localparam int unsigned MAX_EDGE_WORDS = MAX_EDGE_FEATURES / WORD_FEATURES;
  localparam int unsigned NODE_W = $clog2(MAX_NODES);
  localparam int unsigned NODE_COUNT_W = NODE_W + 1;
  localparam int unsigned EDGE_W = $clog2(MAX_EDGES);
  localparam int unsigned EDGE_COUNT_W = EDGE_W + 1;
  localparam int unsigned SLOT_W = $clog2(MAX_SLOTS);
  localparam int unsigned SLOT_COUNT_W = SLOT_W + 1;
  localparam int unsigned DEGREE_W = EDGE_COUNT_W;
  localparam int unsigned CHUNK_IDX_W = $clog2(MAX_CHUNKS);
  localparam int unsigned GRAPHS_PER_WAVE = 2;
  localparam int unsigned WINDOW_DEPTH = 16;

  // Feature memory
  localparam int unsigned FEAT_WORDS = 1024;
  localparam int unsigned FEAT_ADDR_W = $clog2(FEAT_WORDS);
  localparam int unsigned FEAT_BANKS = 4;
  localparam int unsigned BANK_WORDS = FEAT_WORDS / FEAT_BANKS;
  localparam int unsigned MAX_REGIONS = 8;
  localparam int unsigned REGION_W = $clog2(MAX_REGIONS);
  localparam int unsigned MAX_PHYS_REGIONS = 16;

  // Programs
  localparam int unsigned MAX_PASSES = 31;
  localparam int unsigned PASS_W = $clog2(MAX_PASSES + 1);
  localparam int unsigned MAX_LAYERS = 8;
  localparam int unsigned LAYER_W = $clog2(MAX_LAYERS);
  localparam int unsigned PROGRAM_SLOTS = 2;
  localparam int unsigned MSG_OPS = 8;
  localparam int unsigned UPD_OPS = 12;
  localparam int unsigned OP_W = 20;
  localparam int unsigned GEMM_ACC_MAX_SHIFT = 23;

  // Weight buffer
  localparam int unsigned WBUF_TILES = 1024;
  localparam int unsigned TILE_W = $clog2(WBUF_TILES);
  localparam int unsigned MAX_IMAGE_TILES = 512;
  localparam int unsigned TILE_BYTES = NUM_TREES * WORD_W / 8;
  localparam int unsigned CONST_VECTORS = 4;
  localparam logic [TILE_W-1:0] NO_CONST_TILE = '1;

  // Encoding cache
  localparam int unsigned CACHE_SETS = 16;
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned CACHE_MSHRS = 8;
  localparam int unsigned CACHE_ENTRY_WORDS = MAX_EDGE_WORDS;
  localparam int unsigned NODE_ATTRS = 16;
  localparam int unsigned NODE_GROUPS = 8;
  localparam int unsigned GROUP_ATTRS = 4;
  localparam int unsigned EDGE_ATTRS = 4;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned GROUP_W = $clog2(NODE_GROUPS);
  localparam int unsigned ATTR_W = $clog2(NODE_ATTRS);
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned NODE_SUM_FEATURES = WORD_W / SUM_W;
  localparam int unsigned NODE_ENTRY_WORDS = MAX_FEATURES / NODE_SUM_FEATURES;

  // AXI
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_DATA_W = WORD_W;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = WORD_W / 8;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - $clog2(BEAT_BYTES);

  // Memory engine clients
  localparam int unsigned MEM_TAG_W = 12;
  localparam int unsigned MEM_REQ_BEATS_W = 7;
  localparam int unsigned MEM_MAX_REQ_BEATS = 64;
  localparam int unsigned WAVE_W = 2;
  localparam int unsigned RD_CLIENT_CMD = 0;
  localparam int unsigned RD_CLIENT_WBUF = 1;
  localparam int unsigned RD_CLIENT_CACHE = 2;
  localparam int unsigned RD_CLIENT_ENGINE0 = 3;
  localparam int unsigned RD_CLIENTS = RD_CLIENT_ENGINE0 + NUM_ENGINES;
  localparam int unsigned WR_CLIENT_CMD = 0;
  localparam int unsigned WR_CLIENT_ENGINE0 = 1;
  localparam int unsigned WR_CLIENTS = WR_CLIENT_ENGINE0 + NUM_ENGINES;
  // Read IDs of the weight buffer, whose 16 whole bursts (256 beats) cover the round
  // trip of a read at 200 cycles of memory latency
  localparam int unsigned WBUF_READ_LIMIT = 16;

  // Host interface
  localparam logic [31:0] BLOCK_ID = 32'h5047_4E31;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;
  localparam int unsigned ERRLOG_DEPTH = 16;
  localparam int unsigned JOB_DESC_BYTES = 64;
  localparam int unsigned GRAPH_DESC_BYTES = 64;
  localparam int unsigned STATUS_BYTES = 16;
  localparam int unsigned COMPLETION_BYTES = 16;
  localparam logic [15:0] PROGRAM_MAGIC = 16'h4750;
  localparam logic [7:0] PROGRAM_VERSION = 8'h01;

  // AXI responses
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // Error codes
  typedef enum logic [7:0] {
    ERR_NONE           = 8'h00,
    // graph descriptor limits
    ERR_NODE_COUNT     = 8'h01,
    ERR_EDGE_COUNT     = 8'h02,
    ERR_SLOT_COUNT     = 8'h03,
    ERR_GRAPH_ALIGN    = 8'h04,
    ERR_OUTPUT_SIZE    = 8'h05,
    ERR_DESC_BUS       = 8'h06,
    // graph contents
    ERR_ROWPTR_START   = 8'h10,
    ERR_ROWPTR_ORDER   = 8'h11,
    ERR_ROWPTR_END     = 8'h12,
    ERR_COL_RANGE      = 8'h13,
    ERR_COL_ORDER      = 8'h14,
    ERR_NODE_CODE      = 8'h15,
    ERR_EDGE_CODE      = 8'h16,
    ERR_SLOT_OVERFLOW  = 8'h17,
    // memory responses
    ERR_LOAD_SLVERR    = 8'h20,
    ERR_LOAD_DECERR    = 8'h21,
    ERR_WRITE_SLVERR   = 8'h22,
    ERR_WRITE_DECERR   = 8'h23,
    ERR_FILL_SLVERR    = 8'h24,
    ERR_FILL_DECERR    = 8'h25,
    ERR_WEIGHT_BUS     = 8'h26,
    // engine
    ERR_WATCHDOG       = 8'h30,
    // job
    ERR_JOB_BUS        = 8'h40,
    ERR_PROGRAM_BUS    = 8'h41,
    ERR_PROGRAM_FORMAT = 8'h42,
    ERR_FOOTPRINT      = 8'h43,
    ERR_WIDTH          = 8'h44,
    ERR_JOB_ALIGN      = 8'h45,
    ERR_TABLE_CONFIG   = 8'h46,
    ERR_IMAGE_SIZE     = 8'h47,
    ERR_TABLE_BUS      = 8'h48
  } err_code_e;

  // Error log sources
  typedef enum logic [3:0] {
    SRC_COMMAND = 4'd0,
    SRC_EDGE    = 4'd1,
    SRC_MEMORY  = 4'd2,
    SRC_CACHE   = 4'd3,
    SRC_ENGINE  = 4'd4
  } err_source_e;

  // Aggregators
  typedef enum logic [2:0] {
    AGG_SUM  = 3'd0,
    AGG_MIN  = 3'd1,
    AGG_MAX  = 3'd2,
    AGG_MEAN = 3'd3,
    AGG_STD  = 3'd4
  } agg_e;

  // Pooling modes
  typedef enum logic [1:0] {
    POOL_NONE = 2'd0,
    POOL_SUM  = 2'd1,
    POOL_MEAN = 2'd2
  } pool_e;

  // Element-wise opcodes
  typedef enum logic [3:0] {
    OP_NOP   = 4'd0,
    OP_ADD   = 4'd1,
    OP_SUB   = 4'd2,
    OP_MUL   = 4'd3,
    OP_RELU  = 4'd4,
    OP_LRELU = 4'd5,
    OP_MIN   = 4'd6,
    OP_MAX   = 4'd7,
    OP_BCAST = 4'd8,
    OP_SHR   = 4'd9,
    OP_SHL   = 4'd10,
    OP_EXP   = 4'd11,
    OP_LOG   = 4'd12,
    OP_SQRT  = 4'd13,
    OP_RECIP = 4'd14,
    OP_SCW   = 4'd15
  } opcode_e;

  // Operand selects
  typedef enum logic [3:0] {
    OPD_T0   = 4'd0,
    OPD_T1   = 4'd1,
    OPD_T2   = 4'd2,
    OPD_T3   = 4'd3,
    OPD_SRC  = 4'd4,
    OPD_DST  = 4'd5,
    OPD_EDGE = 4'd6,
    OPD_AGG  = 4'd7,
    OPD_SSC  = 4'd8,
    OPD_DSC  = 4'd9,
    OPD_GVEC = 4'd10,
    OPD_C0   = 4'd11,
    OPD_C1   = 4'd12,
    OPD_C2   = 4'd13,
    OPD_C3   = 4'd14,
    OPD_ZERO = 4'd15
  } operand_e;

  // Table functions
  typedef enum logic [1:0] {
    FUNC_EXP   = 2'd0,
    FUNC_LOG   = 2'd1,
    FUNC_SQRT  = 2'd2,
    FUNC_RECIP = 2'd3
  } func_e;

  // Element-wise op, 20 bits
  typedef struct packed {
    logic [5:0] imm;
    operand_e   src_b;
    operand_e   src_a;
    logic [1:0] dst;
    opcode_e    opcode;
  } op_t;

  // Microcode pass, one 512-bit word
  typedef struct packed {
    logic [24:0]         reserved;
    logic                gemm_acc;
    op_t [UPD_OPS-1:0]   upd_ops;
    op_t [MSG_OPS-1:0]   msg_ops;
    logic [3:0]          upd_len;
    logic [3:0]          msg_len;
    logic [5:0]          agg_shift;
    agg_e                aggregator;
    logic [5:0]          edge_chunk;
    logic [REGION_W-1:0] out_region;
    logic [REGION_W-1:0] dst_region;
    logic [REGION_W-1:0] src_region;
    logic [7:0]          out_width;
    logic [TILE_W-1:0]   const_tile;
    logic [5:0]          gemm_shift;
    logic [TILE_W-1:0]   weight_tile;
    logic [7:0]          in_width;
    logic [REGION_W-1:0] gemm_out_region;
    logic [REGION_W-1:0] gemm_in_region;
    logic                gemm_in_gvec;
    pool_e               pool;
    logic                layer_end;
    logic                route_en;
    logic                gemm_en;
  } pass_t;

  // Layer entry of the program header, 48 bits
  typedef struct packed {
    logic [2:0]  reserved;
    logic [2:0]  edge_words;
    logic [4:0]  edge_word_offset;
    logic [12:0] image_tiles;
    logic [23:0] image_offset;
  } layer_t;

  // Program header, one 512-bit word
  typedef struct packed {
    layer_t [MAX_LAYERS-1:0] layers;
    logic [31:0]             reserved;
    logic [7:0]              reserved_b;
    logic [7:0]              reserved_c;
    logic [7:0]              num_layers;
    logic [7:0]              out_width;
    logic [7:0]              out_region;
    logic [7:0]              out_kind;
    logic [7:0]              region_wpn;
    logic [7:0]              num_regions;
    logic [7:0]              num_passes;
    logic [7:0]              version;
    logic [15:0]             magic;
  } program_header_t;

  localparam logic [7:0] OUT_NODE = 8'd0;
  localparam logic [7:0] OUT_GRAPH = 8'd1;

  // Job descriptor, one 512-bit word
  typedef struct packed {
    logic [63:0] weight_base;
    logic [63:0] status_base;
    logic [63:0] output_base;
    logic [31:0] output_stride;
    logic [31:0] graph_count;
    logic [63:0] graph_desc_addr;
    logic [63:0] table_cfg_addr;
    logic [63:0] program_addr;
    logic [31:0] generation;
    logic [31:0] job_id;
  } job_desc_t;

  // Graph descriptor, one 512-bit word
  typedef struct packed {
    logic [191:0] reserved;
    logic [63:0]  edge_attr_addr;
    logic [63:0]  node_attr_addr;
    logic [63:0]  colidx_addr;
    logic [63:0]  rowptr_addr;
    logic [15:0]  reserved_b;
    logic [7:0]   reserved_c;
    logic [7:0]   num_slots;
    logic [15:0]  num_edges;
    logic [15:0]  num_nodes;
  } graph_desc_t;

  // Table configuration, four 512-bit words
  typedef struct packed {
    logic [4:0]                         reserved;
    logic [2:0]                         count;
    logic [GROUP_ATTRS-1:0][ATTR_W-1:0] attrs;
  } group_def_t;

  typedef struct packed {
    logic [15:0] vocab;
    logic [47:0] base;
  } table_ref_t;

  typedef struct packed {
    logic [255:0]                 reserved_e;
    table_ref_t [EDGE_ATTRS-1:0]  edge_tables;
    table_ref_t [NODE_ATTRS-1:0]  node_tables;
    logic [239:0]                 reserved;
    group_def_t [NODE_GROUPS-1:0] groups;
    logic [39:0]                  reserved_b;
    logic [7:0]                   edge_row_words;
    logic [7:0]                   node_width;
    logic [7:0]                   group_count;
    logic [7:0]                   edge_attr_count;
    logic [7:0]                   node_attr_count;
  } table_cfg_t;

  // Status record, 16 bytes
  typedef struct packed {
    logic [31:0] valid_word;
    logic [15:0] reserved;
    logic [7:0]  flags;
    err_code_e   code;
    logic [31:0] job_id;
    logic [31:0] graph_index;
  } status_record_t;

  localparam logic [31:0] STATUS_VALID = 32'h5354_4154;
  localparam int unsigned STATUS_FLAG_OVERFLOW = 0;

  // Completion entry, 16 bytes
  typedef struct packed {
    logic [31:0] valid_word;
    logic [31:0] graphs_faulted;
    logic [23:0] reserved;
    err_code_e   code;
    logic [31:0] job_id;
  } completion_t;

  localparam logic [31:0] COMPLETION_VALID = 32'h434F_4D50;

  // Register map, byte offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CONFIG = 16'h0008;
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_GENERATION = 16'h0018;
  localparam logic [15:0] REG_EPOCH = 16'h001C;
  localparam logic [15:0] REG_RING0_BASE_LO = 16'h0020;
  localparam logic [15:0] REG_RING0_BASE_HI = 16'h0024;
  localparam logic [15:0] REG_RING0_SIZE = 16'h0028;
  localparam logic [15:0] REG_RING0_HEAD = 16'h002C;
  localparam logic [15:0] REG_RING0_TAIL = 16'h0030;
  localparam logic [15:0] REG_RING1_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_RING1_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_RING1_SIZE = 16'h0048;
  localparam logic [15:0] REG_RING1_HEAD = 16'h004C;
  localparam logic [15:0] REG_RING1_TAIL = 16'h0050;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h0060;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h0064;
  localparam logic [15:0] REG_CQ_SIZE = 16'h0068;
  localparam logic [15:0] REG_CQ_PROD = 16'h006C;
  localparam logic [15:0] REG_CQ_CONS = 16'h0070;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0080;
  localparam logic [15:0] REG_IRQ_MASK = 16'h0084;
  localparam logic [15:0] REG_IRQ_COAL_COUNT = 16'h0088;
  localparam logic [15:0] REG_IRQ_COAL_TIMER = 16'h008C;
  localparam logic [15:0] REG_WDOG_MEM_TERM = 16'h0090;
  localparam logic [15:0] REG_BARRIER_LEAD = 16'h0094;
  localparam logic [15:0] REG_ERRLOG_COUNT = 16'h00A0;
  localparam logic [15:0] REG_ERRLOG_OVERFLOW = 16'h00A4;
  localparam logic [15:0] REG_ERRLOG_POP = 16'h00A8;
  localparam logic [15:0] REG_ERRLOG_JOB = 16'h00B0;
  localparam logic [15:0] REG_ERRLOG_GRAPH = 16'h00B4;
  localparam logic [15:0] REG_ERRLOG_CODE = 16'h00B8;
  localparam logic [15:0] REG_ERRLOG_DETAIL = 16'h00BC;
  localparam logic [15:0] REG_PERF_CTRL = 16'h00FC;
  localparam logic [15:0] REG_PERF_BASE = 16'h0100;
  localparam int unsigned PERF_COUNTERS = 15;

  // Watchdog memory term, cycles per dependent memory round trip
  localparam int unsigned WDOG_MEM_TERM_W = 20;
  localparam logic [WDOG_MEM_TERM_W-1:0] WDOG_MEM_TERM_RESET = 20'd40960;

  // Barrier lead, positions an engine may run ahead of its job's slowest engine
  localparam int unsigned BARRIER_LEAD_W = 4;
  localparam logic [BARRIER_LEAD_W-1:0] BARRIER_LEAD_RESET = 4'd2;

  // Watchdog cycles per item and chunk: a message and an update sequence of table ops
  localparam int unsigned WDOG_CHUNK_ITEM_CYCLES = 16 * (MSG_OPS + UPD_OPS);

  // Performance counter indices
  localparam int unsigned PERF_CYCLES = 0;
  localparam int unsigned PERF_BUSY = 1;
  localparam int unsigned PERF_MAC_ACTIVE = 2;
  localparam int unsigned PERF_BARRIER_IDLE = 3;
  localparam int unsigned PERF_CACHE_LOOKUPS = 4;
  localparam int unsigned PERF_CACHE_HITS = 5;
  localparam int unsigned PERF_CACHE_MISSES = 6;
  localparam int unsigned PERF_CACHE_MERGES = 7;
  localparam int unsigned PERF_GRAPHS = 8;
  localparam int unsigned PERF_JOBS = 9;
  localparam int unsigned PERF_READ_BEATS = 10;
  localparam int unsigned PERF_WRITE_BEATS = 11;
  localparam int unsigned PERF_LAYER_BUSY = 12;
  localparam int unsigned PERF_CONV_BUSY = 13;
  localparam int unsigned PERF_CONV_MAC = 14;

  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;


  // Graph of a wave, as dispatched
  typedef struct packed {
    logic [31:0]             graph_index;
    logic [NODE_COUNT_W-1:0] num_nodes;
    logic [EDGE_COUNT_W-1:0] num_edges;
    logic [SLOT_COUNT_W-1:0] num_slots;
    logic [NODE_W-1:0]       node_base;
    logic [SLOT_W-1:0]       slot_base;
    logic [BEAT_ADDR_W-1:0]  rowptr_addr;
    logic [BEAT_ADDR_W-1:0]  colidx_addr;
    logic [BEAT_ADDR_W-1:0]  node_attr_addr;
    logic [BEAT_ADDR_W-1:0]  edge_attr_addr;
    logic [BEAT_ADDR_W-1:0]  out_addr;
  } wave_graph_t;

  // Wave, one or two graphs
  typedef struct packed {
    logic                              prog_slot;
    logic [GRAPHS_PER_WAVE-1:0]        graph_valid;
    wave_graph_t [GRAPHS_PER_WAVE-1:0] graphs;
  } wave_t;

  // Graph completion from an engine
  typedef struct packed {
    logic        prog_slot;
    logic [31:0] graph_index;
    err_code_e   code;
    logic        overflow;
    logic [31:0] detail;
  } graph_done_t;

  // Error log record
  typedef struct packed {
    logic [31:0] job_id;
    logic [31:0] graph_index;
    err_source_e source;
    err_code_e   code;
    logic [31:0] detail;
  } errlog_t;

  // Encoding cache request kinds and responses
  typedef enum logic [1:0] {
    CACHE_OK      = 2'd0,
    CACHE_REFUSED = 2'd1,
    CACHE_SLVERR  = 2'd2,
    CACHE_DECERR  = 2'd3
  } cache_status_e;

  localparam logic KIND_NODE = 1'b0;
  localparam logic KIND_EDGE = 1'b1;
  localparam int unsigned CACHE_TAG_W = 8;
  // Wave of a cache lookup: the engine's wave context and a bit that changes with each load
  localparam int unsigned CACHE_WAVE_W = WAVE_W + 1;
  localparam int unsigned CACHE_WORD_W = $clog2(CACHE_ENTRY_WORDS);
  localparam int unsigned CACHE_COUNT_W = CACHE_WORD_W + 1;

  // Table configuration word indices in the job broadcast
  localparam int unsigned JOB_WORDS = 36;
  localparam int unsigned JOB_WORD_W = $clog2(JOB_WORDS);
  localparam int unsigned JOB_WORD_TABLE = 32;


  // Engine-internal constants
  localparam int unsigned FBUF_LATENCY = 2;
  localparam int unsigned ROUTE_LATENCY = 2;
  localparam int unsigned EDGE_ROUNDS = 4;
  localparam int unsigned EDGE_ROUND_W = $clog2(EDGE_ROUNDS);
  localparam int unsigned CODE_ENTRY_W = SLOT_W + 1;
  localparam int unsigned SLOT_PIECE_CHUNKS = MAX_CHUNKS;

  // Pass context from the sequencer to the engine units
  typedef struct packed {
    pass_t                      pass;
    logic [LAYER_W-1:0]         layer;
    logic [FEAT_ADDR_W-1:0]     gemm_in_base;
    logic [FEAT_ADDR_W-1:0]     gemm_out_base;
    logic [FEAT_ADDR_W-1:0]     src_base;
    logic [FEAT_ADDR_W-1:0]     dst_base;
    logic [FEAT_ADDR_W-1:0]     out_base;
    logic [2:0]                 wpn;
    logic [NODE_COUNT_W-1:0]    num_nodes;
    logic [NODE_COUNT_W-1:0]    split;
    logic [GRAPHS_PER_WAVE-1:0] graph_live;
    logic [TILE_W-1:0]          image_tile;
    logic                       table_buf;
    logic                       slot_buf;
    logic                       gvec_buf;
  } pass_ctx_t;

  // A GEMM-and-route pass whose route stage reads the GEMM's output region takes its
  // pieces from the scatter's staging buffer. The context is passed whole.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pass_staged(input pass_ctx_t ctx);
    logic any_live;
    any_live = (ctx.graph_live[0] && (ctx.split != '0)) ||
        (ctx.graph_live[1] && (ctx.num_nodes > ctx.split));
    return ctx.pass.gemm_en && (ctx.pass.route_en || (ctx.pass.upd_len != '0)) &&
        (ctx.pass.pool == POOL_NONE) && !ctx.pass.gemm_in_gvec && (ctx.pass.out_width != '0) &&
        any_live && ((ctx.gemm_out_base == ctx.src_base) || (ctx.gemm_out_base == ctx.dst_base));
  endfunction

  // A staged pass whose update writes the GEMM's output region. Its GEMM results go to
  // the staging buffer only, so the update is the region's one writer.
  function automatic logic pass_in_place(input pass_ctx_t ctx);
    return pass_staged(ctx) && !ctx.pass.route_en && (ctx.out_base == ctx.gemm_out_base);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Round half to even of value >> shift, then saturate to INT16
  function automatic logic signed [DATA_W-1:0] round_sat16(input logic signed [63:0] value,
                                                           input logic [5:0] shift);
    logic signed [63:0] shifted;
    logic               round_bit;
    logic               sticky;
    logic signed [63:0] rounded;
    if (shift == 0) begin
      rounded = value;
    end else begin
      shifted   = value >>> shift;
      round_bit = value[shift-1];
      sticky    = (shift > 1) ? |(value & ((64'sd1 <<< (shift - 1)) - 1)) : 1'b0;
      rounded   = shifted + 64'(round_bit && (sticky || shifted[0]));
    end
    if (rounded > 64'sd32767) begin
      return 16'sh7fff;
    end else if (rounded < -64'sd32768) begin
      return 16'sh8000;
    end else begin
      return rounded[DATA_W-1:0];
    end
  endfunction

  // True when round_sat16 saturates
  function automatic logic round_sat16_overflow(input logic signed [63:0] value,
                                                input logic [5:0] shift);
    logic signed [63:0] shifted;
    logic               round_bit;
    logic               sticky;
    logic signed [63:0] rounded;
    if (shift == 0) begin
      rounded = value;
    end else begin
      shifted   = value >>> shift;
      round_bit = value[shift-1];
      sticky    = (shift > 1) ? |(value & ((64'sd1 <<< (shift - 1)) - 1)) : 1'b0;
      rounded   = shifted + 64'(round_bit && (sticky || shifted[0]));
    end
    return (rounded > 64'sd32767) || (rounded < -64'sd32768);
  endfunction

  // Saturate to INT16
  function automatic logic signed [DATA_W-1:0] sat16(input logic signed [63:0] value);
    if (value > 64'sd32767) begin
      return 16'sh7fff;
    end else if (value < -64'sd32768) begin
      return 16'sh8000;
    end else begin
      return value[DATA_W-1:0];
    end
  endfunction

endpackage
