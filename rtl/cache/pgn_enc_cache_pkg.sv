// Encoding cache definitions

package pgn_enc_cache_pkg;
  import pgn_pkg::*;

  // Port index, at the width of the largest build
  localparam int unsigned PORT_W = $clog2(NUM_ENGINES);

  // A waiter's tag is the engine's tag below the wave of its lookup
  localparam int unsigned WAITER_TAG_W = CACHE_WAVE_W + CACHE_TAG_W;
  localparam int unsigned WAVE_IDS = 2 ** CACHE_WAVE_W;
  localparam int unsigned ENTRIES = CACHE_SETS * CACHE_WAYS;
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned ENTRY_W = SET_W + WAY_W;
  localparam int unsigned MSHR_W = $clog2(CACHE_MSHRS);

  // Read tokens. A fill holds one from its allocation to its end, and a freed fill's
  // token stays taken until every beat it asked for has returned. Reads held by the
  // memory engine, the request pipeline and the MSHRs take fewer than FILL_TOKENS, so
  // a token is always free.
  localparam int unsigned FILL_TOKENS = 2 * MAX_READS;
  localparam int unsigned TOKEN_W = $clog2(FILL_TOKENS);
  localparam int unsigned ENTRY_WORDS_W = $clog2(CACHE_ENTRY_WORDS + 1);

  // Data RAM, one region of CACHE_ENTRY_WORDS words per entry
  localparam int unsigned DATA_WORDS = ENTRIES * CACHE_ENTRY_WORDS;
  localparam int unsigned DATA_ADDR_W = $clog2(DATA_WORDS);

  // Fill accumulators, one region of ACC_BEATS beats per MSHR
  localparam int unsigned ACC_LANES = WORD_FEATURES;
  localparam int unsigned ACC_LANE_W = DATA_W + $clog2(GROUP_ATTRS);
  localparam int unsigned ACC_DATA_W = ACC_LANES * ACC_LANE_W;
  localparam int unsigned ACC_BEAT_W = $clog2(CACHE_ENTRY_WORDS);
  localparam int unsigned ACC_BEATS = 2 ** ACC_BEAT_W;
  localparam int unsigned ACC_WORDS = CACHE_MSHRS * ACC_BEATS;
  localparam int unsigned ACC_ADDR_W = MSHR_W + ACC_BEAT_W;

  // Attribute count field of a group definition
  localparam int unsigned GROUP_COUNT_W = 3;

  // Fill plan sizes
  localparam int unsigned ROWS_W = $clog2(GROUP_ATTRS + 1);
  localparam int unsigned ROW_SEL_W = $clog2(GROUP_ATTRS);
  localparam int unsigned ROW_BEATS_W = $clog2(CACHE_ENTRY_WORDS + 1);
  localparam int unsigned FILL_BEATS_W = $clog2(GROUP_ATTRS * CACHE_ENTRY_WORDS + 1);
  localparam int unsigned WIDTH_W = $clog2(MAX_FEATURES + 1);
  localparam int unsigned ROW_OFFSET_W = CODE_W + ROW_BEATS_W;

  // Memory tag of a row read
  typedef struct packed {
    logic [TOKEN_W-1:0]   token;
    logic [MSHR_W-1:0]    mshr;
    logic [ROW_SEL_W-1:0] row;
  } fill_tag_t;

  // Queues
  localparam int unsigned HIT_QUEUE_DEPTH = 8;
  localparam int unsigned HIT_COUNT_W = $clog2(HIT_QUEUE_DEPTH + 1);
  localparam int unsigned REFUSE_DEPTH = 4;
  localparam int unsigned REFUSE_COUNT_W = $clog2(REFUSE_DEPTH + 1);

  // Lookup request of one port
  typedef struct packed {
    logic                               kind;
    logic                               prog_slot;
    logic [EPOCH_W-1:0]                 epoch;
    logic [GROUP_W-1:0]                 group;
    logic [GROUP_ATTRS-1:0][CODE_W-1:0] codes;
    logic [CACHE_WORD_W-1:0]            word_offset;
    logic [CACHE_COUNT_W-1:0]           word_count;
    logic [WAITER_TAG_W-1:0]            tag;
  } cache_request_t;

  // Entry tag
  typedef struct packed {
    logic                               kind;
    logic [GROUP_W-1:0]                 group;
    logic [GROUP_ATTRS-1:0][CODE_W-1:0] codes;
    logic [EPOCH_W-1:0]                 epoch;
  } cache_key_t;

  // Rows a fill reads and the shape of the entry it builds
  typedef struct packed {
    logic [ROWS_W-1:0]                       rows;
    logic [ROW_BEATS_W-1:0]                  row_beats;
    logic [FILL_BEATS_W-1:0]                 beats;
    logic [ENTRY_WORDS_W-1:0]                entry_words;
    logic [WIDTH_W-1:0]                      node_width;
    logic [GROUP_ATTRS-1:0][BEAT_ADDR_W-1:0] row_base;
  } fill_plan_t;

  // Word window a requester waits for
  typedef struct packed {
    logic [WAITER_TAG_W-1:0]  tag;
    logic [CACHE_WORD_W-1:0]  word_offset;
    logic [CACHE_COUNT_W-1:0] word_count;
  } waiter_t;

  // Read of a resident entry
  typedef struct packed {
    logic [PORT_W-1:0]        port;
    waiter_t                  waiter;
    logic [ENTRY_W-1:0]       entry;
    logic [ENTRY_WORDS_W-1:0] entry_words;
  } hit_job_t;

  // Response beat without its data
  typedef struct packed {
    logic [WAITER_TAG_W-1:0] tag;
    cache_status_e           status;
    logic                    hit;
    logic [CACHE_WORD_W-1:0] word;
    logic                    last;
    logic                    overflow;
  } response_meta_t;

  // Table configuration fields the cache uses
  typedef struct packed {
    logic [NODE_GROUPS-1:0][GROUP_COUNT_W-1:0]           group_count;
    logic [NODE_GROUPS-1:0][GROUP_ATTRS-1:0][ATTR_W-1:0] group_attrs;
    logic [NODE_ATTRS-1:0][BEAT_ADDR_W-1:0]              node_base;
    logic [EDGE_ATTRS-1:0][BEAT_ADDR_W-1:0]              edge_base;
    logic [7:0]                                          node_width;
    logic [7:0]                                          edge_row_words;
    logic [7:0]                                          edge_attr_count;
  } cache_table_t;

  // Fill state of an MSHR
  typedef enum logic [2:0] {
    MSHR_IDLE     = 3'd0,
    MSHR_FILL     = 3'd1,
    MSHR_COMPLETE = 3'd2,
    MSHR_INSTALL  = 3'd3,
    MSHR_DELIVER  = 3'd4,
    MSHR_ERROR    = 3'd5
  } mshr_phase_e;

  // Set of a key: each code folded to a nibble, weighted by an odd factor of its
  // position and added with the group and kind, so small codes of different
  // groups spread over every set
  function automatic logic [SET_W-1:0] set_index(input logic kind, input logic [GROUP_W-1:0] group,
                                                 input logic [GROUP_ATTRS-1:0][CODE_W-1:0] codes);
    logic [SET_W-1:0] index;
    logic [SET_W-1:0] folded;
    index = SET_W'(group) * SET_W'(9) + (kind ? SET_W'(CACHE_SETS / 2) : '0);
    for (int unsigned position = 0; position < GROUP_ATTRS; position++) begin
      folded = '0;
      for (int unsigned part = 0; part < CODE_W / SET_W; part++) begin
        folded ^= codes[position][part*SET_W+:SET_W];
      end
      index += folded * SET_W'(2 * position + 1);
    end
    return index;
  endfunction

endpackage
