// Encoding cache testbench model

package tb_enc_cache_pkg;
  import pgn_pkg::*;

  localparam int unsigned Ports = NUM_ENGINES;
  localparam int unsigned Tags = 2 ** CACHE_TAG_W;
  localparam int unsigned Lanes = WORD_FEATURES;
  localparam int unsigned SumLanes = WORD_W / SUM_W;

  // Byte address ranges that answer with an error
  localparam longint unsigned SlverrBase = 64'h0000_7000_0000;
  localparam longint unsigned SlverrEnd = 64'h0000_7100_0000;
  localparam longint unsigned DecerrBase = 64'h0000_7800_0000;
  localparam longint unsigned DecerrEnd = 64'h0000_7900_0000;

  // Tables that answer normally are placed from here
  localparam longint unsigned TableArea = 64'h0000_1000_0000;

  typedef logic [GROUP_ATTRS-1:0][CODE_W-1:0] codes_t;

  // A lookup as an engine would make it
  typedef struct {
    bit          kind;
    bit          slot;
    logic [3:0]  epoch;
    logic [2:0]  group;
    codes_t      codes;
    int unsigned offset;
    int unsigned count;
    bit          retry;
  } lookup_t;

  // Mix of 64 bits
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  // Response of the memory for a beat
  function automatic axi_resp_e beat_resp(input longint unsigned beat_addr);
    longint unsigned byte_addr;
    byte_addr = beat_addr * BEAT_BYTES;
    if (byte_addr >= DecerrBase && byte_addr < DecerrEnd) begin
      return RESP_DECERR;
    end else if (byte_addr >= SlverrBase && byte_addr < SlverrEnd) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Table contents. Each beat draws a magnitude class, so that some sums
  // saturate and others do not.
  function automatic logic signed [DATA_W-1:0] table_value(input longint unsigned beat_addr,
                                                           input int unsigned lane);
    logic [63:0] beat_hash;
    logic [63:0] lane_hash;
    int          magnitude;
    beat_hash = mix64(64'(beat_addr) ^ 64'h5a5a_0000_0000_0000);
    lane_hash = mix64({beat_addr[55:0], 8'(lane)});
    case (beat_hash[1:0])
      2'd0: magnitude = int'(lane_hash[8:0]);
      2'd1: magnitude = int'(lane_hash[12:0]);
      2'd2: magnitude = int'(lane_hash[14:0]);
      default: magnitude = 24576 + int'(lane_hash[12:0]);
    endcase
    if (lane_hash[40]) begin
      magnitude = -magnitude - 1;
    end
    return DATA_W'(magnitude);
  endfunction

  function automatic logic [WORD_W-1:0] memory_word(input longint unsigned beat_addr);
    logic [WORD_W-1:0] word;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      word[lane*DATA_W+:DATA_W] = table_value(beat_addr, lane);
    end
    return word;
  endfunction

  // Shape of an entry under a configuration
  function automatic int unsigned clamp(input int unsigned value, input int unsigned limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic int unsigned node_width(input table_cfg_t cfg);
    return clamp(cfg.node_width, MAX_FEATURES);
  endfunction

  function automatic int unsigned node_row_beats(input table_cfg_t cfg);
    return (node_width(cfg) + Lanes - 1) / Lanes;
  endfunction

  function automatic int unsigned edge_words(input table_cfg_t cfg);
    return clamp(cfg.edge_row_words, CACHE_ENTRY_WORDS);
  endfunction

  function automatic int unsigned entry_words(input table_cfg_t cfg, input bit kind);
    if (kind == KIND_NODE) begin
      return (node_width(cfg) + SumLanes - 1) / SumLanes;
    end
    return edge_words(cfg);
  endfunction

  function automatic int unsigned row_count(input table_cfg_t cfg, input bit kind,
                                            input logic [2:0] group);
    if (kind == KIND_NODE) begin
      return clamp(cfg.groups[group].count, GROUP_ATTRS);
    end
    return clamp(cfg.edge_attr_count, EDGE_ATTRS);
  endfunction

  // Beat address of row j's beat b
  function automatic longint unsigned row_beat(input table_cfg_t cfg, input bit kind,
                                               input logic [2:0] group, input codes_t codes,
                                               input int unsigned row, input int unsigned beat);
    longint unsigned base;
    longint unsigned row_beats;
    if (kind == KIND_NODE) begin
      base = cfg.node_tables[cfg.groups[group].attrs[row]].base / BEAT_BYTES;
      row_beats = node_row_beats(cfg);
    end else begin
      base = cfg.edge_tables[row].base / BEAT_BYTES;
      row_beats = edge_words(cfg);
    end
    return base + longint'(codes[row]) * row_beats + beat;
  endfunction

  // Worst response over every beat the lookup reads, OKAY only when none fails
  function automatic axi_resp_e lookup_resp(input table_cfg_t cfg, input bit kind,
                                            input logic [2:0] group, input codes_t codes);
    axi_resp_e   worst;
    axi_resp_e   resp;
    int unsigned beats;
    worst = RESP_OKAY;
    beats = (kind == KIND_NODE) ? node_row_beats(cfg) : edge_words(cfg);
    for (int unsigned row = 0; row < row_count(cfg, kind, group); row++) begin
      for (int unsigned beat = 0; beat < beats; beat++) begin
        resp = beat_resp(row_beat(cfg, kind, group, codes, row, beat));
        if (resp == RESP_DECERR || (resp == RESP_SLVERR && worst != RESP_DECERR)) begin
          worst = resp;
        end
      end
    end
    return worst;
  endfunction

  // Expected entry word: node words hold exact 32-bit sums of 16 features with
  // features from D0 zero, edge words hold 32 sums saturated to INT16
  function automatic void entry_word(input table_cfg_t cfg, input bit kind, input logic [2:0] group,
                                     input codes_t codes, input int unsigned word,
                                     output logic [WORD_W-1:0] data, output bit overflow);
    int unsigned rows;
    longint      sum;
    data = '0;
    overflow = 1'b0;
    rows = row_count(cfg, kind, group);
    if (word >= entry_words(cfg, kind)) begin
      return;
    end
    if (kind == KIND_NODE) begin
      for (int unsigned lane = 0; lane < SumLanes; lane++) begin
        int unsigned feature;
        feature = word * SumLanes + lane;
        sum = 0;
        if (feature < node_width(cfg)) begin
          for (int unsigned row = 0; row < rows; row++) begin
            sum += longint'(table_value(row_beat(cfg, kind, group, codes, row, feature / Lanes),
                                        feature % Lanes));
          end
        end
        data[lane*SUM_W+:SUM_W] = SUM_W'(sum);
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sum = 0;
        for (int unsigned row = 0; row < rows; row++) begin
          sum += longint'(table_value(row_beat(cfg, kind, group, codes, row, word), lane));
        end
        if (sum > 32767 || sum < -32768) begin
          overflow = 1'b1;
        end
        data[lane*DATA_W+:DATA_W] = sat16(64'(sum));
      end
    end
  endfunction

  // Set of a key, as the cache indexes it: with f(c) the XOR
  // of the four nibbles of code c, (f(c0) + 3 f(c1) + 5 f(c2) + 7 f(c3) +
  // 9 group) mod 16 for a node key, with 8 in place of 9 group for an edge key
  function automatic logic [3:0] key_set(input bit kind, input logic [2:0] group,
                                         input codes_t codes);
    int unsigned sum;
    sum = (kind == KIND_EDGE) ? 8 : 9 * group;
    for (int unsigned position = 0; position < 4; position++) begin
      logic [15:0] code;
      code = codes[position];
      sum += (2 * position + 1) * int'(code[3:0] ^ code[7:4] ^ code[11:8] ^ code[15:12]);
    end
    return 4'(sum);
  endfunction

  // Text of a key, for the testbench's own bookkeeping. Edge keys have no group.
  function automatic string key_text(input bit kind, input logic [2:0] group, input codes_t codes,
                                     input logic [3:0] epoch);
    return $sformatf("%0d.%0d.%h.%0d", kind, (kind == KIND_EDGE) ? 3'd0 : group, codes, epoch);
  endfunction

endpackage
