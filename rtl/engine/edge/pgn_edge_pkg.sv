// Edge processor types

package pgn_edge_pkg;
  import pgn_pkg::*;

  // Landing ring of the graph loader
  localparam int unsigned RING_BEATS = 64;
  localparam int unsigned RING_W = $clog2(RING_BEATS);
  localparam int unsigned LOAD_SEQ_W = 6;
  localparam int unsigned LOAD_REQ_BEATS = 16;
  localparam int unsigned ARRAY_BEATS_W = 8;
  localparam int unsigned ARRAYS = 4;
  localparam int unsigned STREAM_ARRAYS = GRAPHS_PER_WAVE * ARRAYS;
  localparam int unsigned STREAM_ARRAY_W = $clog2(STREAM_ARRAYS);

  // Elements per beat of each array
  localparam int unsigned ROWPTR_PER_BEAT = WORD_W / 16;
  localparam int unsigned COLIDX_PER_BEAT = WORD_W / 16;
  localparam int unsigned EDGES_PER_BEAT = WORD_W / (EDGE_ATTRS * CODE_W);
  localparam int unsigned ROWPTR_ENTRIES = MAX_NODES + 1;
  localparam int unsigned ROWPTR_W = EDGE_COUNT_W;

  // Edge endpoints kept between the column and attribute passes
  localparam int unsigned PAIR_W = 2 * NODE_W;
  localparam int unsigned PAIR_WORDS = MAX_EDGES / EDGES_PER_BEAT;
  localparam int unsigned PAIR_WORD_W = EDGES_PER_BEAT * PAIR_W;

  // Node encoder
  localparam int unsigned NODE_SLOTS = 16;
  localparam int unsigned NODE_SLOT_W = $clog2(NODE_SLOTS);
  localparam int unsigned ENC_WORD_W = $clog2(NODE_ENTRY_WORDS);
  localparam int unsigned ENC_SUM_W = SUM_W + $clog2(NODE_GROUPS);
  localparam int unsigned ENC_ACC_W = NUM_LANES * ENC_SUM_W;
  localparam int unsigned ENC_ACC_WORDS = NODE_SLOTS * NODE_ENTRY_WORDS;
  localparam int unsigned ENC_ACC_ADDR_W = $clog2(ENC_ACC_WORDS);
  localparam int unsigned GROUP_COUNT_W = $clog2(NODE_GROUPS + 1);
  localparam int unsigned ATTR_COUNT_W = $clog2(NODE_ATTRS + 1);
  localparam int unsigned EDGE_ATTR_COUNT_W = $clog2(EDGE_ATTRS + 1);

  // Slot store, per buffer 32 slots of four 512-bit words
  localparam int unsigned SLOT_WORDS = MAX_CHUNKS / 2;
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_WORDS);
  localparam int unsigned SLOT_STORE_WORDS = 2 * MAX_SLOTS * SLOT_WORDS;
  localparam int unsigned SLOT_STORE_ADDR_W = $clog2(SLOT_STORE_WORDS);

  // Code matrix, one row of entries per source node and buffer
  localparam int unsigned CODE_ROW_W = MAX_NODES * CODE_ENTRY_W;
  localparam int unsigned CODE_ROWS = 2 * MAX_NODES;

  // Cycles without node or slot lookups after a refusal
  localparam int unsigned BACKOFF_CYCLES = 8;
  localparam int unsigned BACKOFF_W = $clog2(BACKOFF_CYCLES + 1);

  // Cache tags: bit 7 tells slot fetches from node lookups
  localparam int unsigned TAG_SLOT_FETCH = CACHE_TAG_W - 1;

  typedef enum logic [1:0] {
    ARRAY_ROWPTR = 2'd0,
    ARRAY_COLIDX = 2'd1,
    ARRAY_NODE   = 2'd2,
    ARRAY_EDGE   = 2'd3
  } array_e;

  // Graph of the wave being loaded
  typedef struct packed {
    logic                    valid;
    logic [NODE_COUNT_W-1:0] num_nodes;
    logic [EDGE_COUNT_W-1:0] num_edges;
    logic [SLOT_COUNT_W-1:0] num_slots;
    logic [NODE_W-1:0]       node_base;
    logic [SLOT_W-1:0]       slot_base;
  } load_graph_t;

  // Node attribute group
  typedef struct packed {
    logic [2:0]                         count;
    logic [GROUP_ATTRS-1:0][ATTR_W-1:0] attrs;
  } enc_group_t;

  // Window of a layer in the edge entry
  typedef struct packed {
    logic [CACHE_WORD_W-1:0] offset;
    logic [2:0]              words;
  } edge_window_t;

  // Table configuration and edge windows of one program slot
  typedef struct packed {
    logic [ATTR_COUNT_W-1:0]           node_attr_count;
    logic [EDGE_ATTR_COUNT_W-1:0]      edge_attr_count;
    logic [GROUP_COUNT_W-1:0]          group_count;
    logic [7:0]                        node_width;
    enc_group_t [NODE_GROUPS-1:0]      groups;
    logic [NODE_ATTRS-1:0][CODE_W-1:0] node_vocab;
    logic [EDGE_ATTRS-1:0][CODE_W-1:0] edge_vocab;
    edge_window_t [MAX_LAYERS-1:0]     windows;
  } edge_cfg_t;

  // Beat handed from the loader to the checker, in stream order
  typedef struct packed {
    logic [WORD_W-1:0]        data;
    axi_resp_e                resp;
    logic                     graph;
    array_e                   array;
    logic [ARRAY_BEATS_W-2:0] index;
    logic                     array_last;
    logic                     graph_last;
    logic [31:0]              address;
  } stream_beat_t;

  // Item from the checker to the slot map
  typedef enum logic [1:0] {
    ITEM_EDGE  = 2'd0,
    ITEM_ERROR = 2'd1,
    ITEM_END   = 2'd2
  } item_e;

  typedef struct packed {
    item_e                             kind;
    logic                              graph;
    logic [EDGE_W-1:0]                 edge_index;
    logic [NODE_W-1:0]                 source;
    logic [NODE_W-1:0]                 destination;
    logic [EDGE_ATTRS-1:0][CODE_W-1:0] codes;
    err_code_e                         code;
    logic [31:0]                       detail;
  } edge_item_t;

  // Node from the checker to the encoder
  typedef struct packed {
    logic                              graph;
    logic [NODE_W-1:0]                 wave_node;
    logic [NODE_ATTRS-1:0][CODE_W-1:0] codes;
  } node_item_t;

  // Edge entering the tables, or the end of a graph
  typedef struct packed {
    logic              last;
    logic [NODE_W-1:0] source;
    logic [NODE_W-1:0] destination;
    logic [SLOT_W-1:0] slot;
  } table_edge_t;

  // Failure report of one graph
  typedef struct packed {
    logic        valid;
    logic        graph;
    err_code_e   code;
    logic [31:0] detail;
  } fault_t;

endpackage
