// Encoding cache model

module tb_engine_cache
  import pgn_pkg::*;
  import tb_engine_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          pgn_enc_if.cache port
);

  typedef struct {
    logic [CACHE_TAG_W-1:0] tag;
    logic [CACHE_WAVE_W-1:0] wave;
    int unsigned first;
    int unsigned count;
    int unsigned sent;
    logic [WORD_W-1:0] words[CACHE_ENTRY_WORDS];
    bit overflow[CACHE_ENTRY_WORDS];
    longint unsigned due;
  } response_t;

  response_t responses[$];
  longint unsigned cycle = 0;
  int current = -1;
  int unsigned lookups = 0;
  int unsigned errors = 0;

  initial begin
    port.req_ready = 0;
    port.rsp_valid = 0;
    port.rsp_tag = '0;
    port.rsp_wave = '0;
    port.rsp_status = CACHE_OK;
    port.rsp_hit = 0;
    port.rsp_word = '0;
    port.rsp_last = 0;
    port.rsp_data = '0;
    port.rsp_overflow = 0;
    port.rsp_addr = '0;
  end

  // Entry words of a lookup, from the tables of the test
  function automatic response_t respond();
    response_t response;
    response.tag   = port.req_tag;
    response.wave  = port.req_wave;
    response.first = port.req_word_offset;
    response.count = port.req_word_count;
    response.sent  = 0;
    response.due   = cycle + $urandom_range(60, 1);
    for (int unsigned w = 0; w < CACHE_ENTRY_WORDS; w++) begin
      response.words[w] = '0;
      response.overflow[w] = 0;
    end
    if (port.req_kind == KIND_NODE) begin
      // One attribute per group, group g holds attribute g
      int unsigned attr;
      int unsigned code;
      attr = port.req_group;
      code = port.req_codes[0];
      if (attr > 1 || code >= (attr == 0 ? NodeVocab0 : NodeVocab1)) begin
        errors++;
        $display("ERROR %0t: cache model: node lookup of group %0d code %0d", $time, attr, code);
      end else begin
        for (int unsigned f = 0; f < Features; f++) begin
          response.words[f/16][(f%16)*32+:32] = 32'(node_table[attr][code][f]);
        end
      end
    end else begin
      int unsigned code;
      code = port.req_codes[0];
      if (code >= EdgeVocab) begin
        errors++;
        $display("ERROR %0t: cache model: edge lookup of code %0d", $time, code);
      end else begin
        for (int unsigned f = 0; f < Features; f++) begin
          response.words[0][f*16+:16] = 16'(edge_table[code][f]);
        end
      end
    end
    return response;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      responses.delete();
      current = -1;
    end
    if (rst_n && port.req_valid && port.req_ready) begin
      lookups++;
      if (port.req_word_count == 0) begin
        errors++;
        $display("ERROR %0t: cache model: lookup of no words", $time);
      end
      responses.push_back(respond());
    end
    #1;
    port.req_ready = rst_n && ($urandom_range(99) < 75);
    port.rsp_valid = 0;
    port.rsp_last  = 0;
    if (current < 0) begin
      for (int i = 0; i < responses.size(); i++) begin
        if (responses[i].due <= cycle) begin
          current = i;
          break;
        end
      end
    end
    if (current >= 0) begin
      response_t   response;
      int unsigned word;
      response = responses[current];
      word = response.first + response.sent;
      port.rsp_valid = 1;
      port.rsp_tag = response.tag;
      port.rsp_wave = response.wave;
      port.rsp_status = CACHE_OK;
      port.rsp_hit = ($urandom_range(1) == 1);
      port.rsp_word = CACHE_WORD_W'(word);
      port.rsp_data = response.words[word];
      port.rsp_overflow = response.overflow[word];
      responses[current].sent++;
      if (responses[current].sent == response.count) begin
        port.rsp_last = 1;
        responses.delete(current);
        current = -1;
      end
    end
  end

endmodule
