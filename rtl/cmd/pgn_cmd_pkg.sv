// Command processor definitions

package pgn_cmd_pkg;
  import pgn_pkg::*;

  // Job contexts between the fetch and the completion entry
  localparam int unsigned JOB_CONTEXTS = 4;
  localparam int unsigned CTX_W = $clog2(JOB_CONTEXTS);

  // Graph descriptor staging and requests
  localparam int unsigned STAGE_DEPTH = 32;
  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH);
  localparam int unsigned DESC_REQS = 4;
  localparam int unsigned DESC_REQ_W = $clog2(DESC_REQS);
  localparam int unsigned DESC_REQ_BEATS = MAX_BURST_BEATS;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);

  // Window
  localparam int unsigned WINDOW_W = $clog2(WINDOW_DEPTH);
  localparam int unsigned RANK_W = WINDOW_W + 1;
  localparam int unsigned VERSION_W = 4;

  // Status and completion writes in flight
  localparam int unsigned WRITE_TAGS = 16;
  localparam int unsigned WRITE_TAG_W = $clog2(WRITE_TAGS);

  // Read tags: kind in the top bits
  localparam int unsigned TAG_KIND_W = 2;
  typedef enum logic [TAG_KIND_W-1:0] {
    READ_JOB     = 2'd0,
    READ_PROGRAM = 2'd1,
    READ_TABLE   = 2'd2,
    READ_GRAPH   = 2'd3
  } read_kind_e;

  localparam int unsigned STRIDE_W = 32 - $clog2(BEAT_BYTES);
  localparam int unsigned OUT_WORDS_W = 3;
  localparam int unsigned TOTAL_TILES_W = 16;

  // Accepted job as seen by the graph front end
  typedef struct packed {
    logic                   prog_slot;
    logic [CTX_W-1:0]       ctx;
    logic [31:0]            graph_count;
    logic [BEAT_ADDR_W-1:0] desc_base;
    logic [BEAT_ADDR_W-1:0] output_base;
    logic [STRIDE_W-1:0]    stride;
    logic [OUT_WORDS_W-1:0] out_words;
    logic                   out_graph;
  } graph_job_t;

  // Accepted job as seen by the weight scheduler
  typedef struct packed {
    logic                     prog_slot;
    logic [BEAT_ADDR_W-1:0]   weight_base;
    logic [LAYER_W:0]         num_layers;
    layer_t [MAX_LAYERS-1:0]  layers;
    logic [TOTAL_TILES_W-1:0] total_tiles;
  } weight_job_t;

  // Job context entry from the fetch
  typedef struct packed {
    logic [31:0]            job_id;
    err_code_e              code;
    logic [31:0]            detail;
    logic [BEAT_ADDR_W-1:0] status_base;
    logic [31:0]            graph_count;
    logic                   accepted;
    logic                   prog_slot;
  } job_entry_t;

  // Validated graph descriptor
  typedef struct packed {
    logic [NODE_COUNT_W-1:0] num_nodes;
    logic [EDGE_COUNT_W-1:0] num_edges;
    logic [SLOT_COUNT_W-1:0] num_slots;
    logic [BEAT_ADDR_W-1:0]  rowptr_addr;
    logic [BEAT_ADDR_W-1:0]  colidx_addr;
    logic [BEAT_ADDR_W-1:0]  node_attr_addr;
    logic [BEAT_ADDR_W-1:0]  edge_attr_addr;
  } graph_entry_t;

  // Graph waiting in the window
  typedef struct packed {
    graph_entry_t           graph;
    logic [31:0]            graph_index;
    logic [BEAT_ADDR_W-1:0] out_addr;
  } window_graph_t;

  // Staged descriptor with its check result
  typedef struct packed {
    graph_entry_t graph;
    err_code_e    code;
    logic [31:0]  detail;
  } staged_t;

  // Status record request
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [31:0]      graph_index;
    err_code_e        code;
    logic             overflow;
    logic [31:0]      detail;
  } record_t;

endpackage
