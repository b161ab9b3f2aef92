// Encoding cache port model

module tb_edge_cache_model
  import pgn_pkg::*;
  import tb_edge_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
          pgn_enc_if.cache                                  port,
    input logic            [PROGRAM_SLOTS-1:0][EPOCH_W-1:0] slot_epoch
);

  typedef struct {
    logic [CACHE_TAG_W-1:0]  tag;
    logic [CACHE_WAVE_W-1:0] wave;
    cache_status_e           status;
    logic [BEAT_ADDR_W-1:0]  addr;
    int unsigned             first_word;
    int unsigned             count;
    int unsigned             sent;
    logic [WORD_W-1:0]       words[CACHE_ENTRY_WORDS];
    bit                      overflow[CACHE_ENTRY_WORDS];
    longint unsigned         ready_at;
    int unsigned             hold_number;
    bit                      released;
  } response_t;

  response_t       pending             [$];
  int              current = -1;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     lookups = 0;
  int unsigned     refusals = 0;
  int unsigned     node_lookups = 0;
  int unsigned     edge_lookups = 0;

  // Knobs
  int unsigned     ready_percent = 75;
  int unsigned     refuse_percent = 10;
  int unsigned     gap_percent = 15;
  int unsigned     min_latency = 1;
  int unsigned     max_latency = 60;

  // The next hold_edge edge lookups that are not refused are never answered
  int unsigned     hold_edge = 0;
  int unsigned     held = 0;

  // The next hold_node node lookups that are not refused are never answered
  int unsigned     hold_node = 0;
  int unsigned     held_node = 0;

  // Setting release_held answers held lookup number release_number (counted from 1)
  // release_delay cycles later, and released_cycle gives the cycle of its last word
  bit              release_held = 1'b0;
  int unsigned     release_number = 0;
  int unsigned     release_delay = 1;
  longint unsigned released_cycle = 0;

  function automatic void model_error(input string text);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t: cache model: %s", $time, text);
    end
  endfunction

  // Build the response to a request
  function automatic response_t respond();
    response_t response;
    tb_cfg_t cfg;
    int unsigned codes[GROUP_ATTRS];
    cfg = slot_cfg[port.req_prog_slot];
    response.tag = port.req_tag;
    response.wave = port.req_wave;
    response.first_word = port.req_word_offset;
    response.count = port.req_word_count;
    response.sent = 0;
    response.ready_at = cycle + min_latency + $urandom_range(max_latency - min_latency);
    response.hold_number = 0;
    response.released = 1'b0;
    for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
      codes[index] = port.req_codes[index];
    end
    if (port.req_epoch != slot_epoch[port.req_prog_slot]) begin
      model_error($sformatf(
                  "epoch %0d, slot %0d has %0d",
                  port.req_epoch,
                  port.req_prog_slot,
                  slot_epoch[port.req_prog_slot]
                  ));
    end
    if ($urandom_range(99) < refuse_percent) begin
      response.status = CACHE_REFUSED;
      refusals++;
      return response;
    end
    response.status = CACHE_OK;
    if (port.req_kind == KIND_NODE) begin
      node_lookups++;
      if (port.req_word_offset != 0 || port.req_word_count != (cfg.node_width + 15) / 16) begin
        model_error($sformatf(
                    "node lookup of words %0d+%0d", port.req_word_offset, port.req_word_count));
      end
      if (port.req_group >= cfg.group_count || cfg.node_attr_count == 0) begin
        model_error($sformatf("node lookup of group %0d", port.req_group));
      end
      for (int unsigned index = cfg.group_size[port.req_group]; index < GROUP_ATTRS; index++) begin
        if (codes[index] != 0) model_error("node lookup with an unused code set");
      end
      if (int'(port.req_group) == error_node_group && int'(codes[0]) == error_node_code) begin
        response.status = error_node_status;
        response.addr   = node_fill_addr(error_node_group, error_node_code);
        return response;
      end
      for (int unsigned word = 0; word < response.count; word++) begin
        for (int unsigned lane = 0; lane < NODE_SUM_FEATURES; lane++) begin
          int unsigned feature;
          int sum;
          feature = NODE_SUM_FEATURES * word + lane;
          sum = (feature < cfg.node_width) ? group_sum(cfg, port.req_group, codes, feature) :
              int'(mix(feature + 32'h5555 * word + codes[0]));
          response.words[word][32*lane+:32] = sum;
        end
        response.overflow[word] = 0;
      end
      if (hold_node != 0) begin
        response.ready_at = '1;
        hold_node--;
        held_node++;
      end
    end else begin
      edge_lookups++;
      if (port.req_word_count == 0 || port.req_word_offset + port.req_word_count >
          cfg.edge_row_words) begin
        model_error($sformatf(
                    "edge lookup of words %0d+%0d", port.req_word_offset, port.req_word_count));
      end
      for (int unsigned index = cfg.edge_attr_count; index < EDGE_ATTRS; index++) begin
        if (codes[index] != 0) model_error("edge lookup with an unused code set");
      end
      if (int'(codes[0]) == error_edge_code) begin
        response.status = error_edge_status;
        response.addr   = edge_fill_addr(error_edge_code);
        return response;
      end
      for (int unsigned word = 0; word < response.count; word++) begin
        response.overflow[word] = 0;
        for (int unsigned lane = 0; lane < WORD_FEATURES; lane++) begin
          bit saturated;
          int value;
          value = edge_feature(cfg, codes, 32 * (response.first_word + word) + lane, saturated);
          response.words[word][16*lane+:16] = 16'(value);
          if (saturated) response.overflow[word] = 1;
        end
      end
      if (hold_edge != 0) begin
        response.ready_at = '1;
        hold_edge--;
        held++;
        response.hold_number = held;
      end
    end
    return response;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      current = -1;
      port.req_ready <= 1'b0;
      port.rsp_valid <= 1'b0;
    end else begin
      // Release one held lookup
      if (release_held) begin
        foreach (pending[index]) begin
          if (pending[index].hold_number == release_number && !pending[index].released) begin
            pending[index].ready_at = cycle + release_delay;
            pending[index].released = 1'b1;
          end
        end
        release_held = 1'b0;
      end

      if (port.req_valid && port.req_ready) begin
        lookups++;
        pending.push_back(respond());
      end
      port.req_ready <= ($urandom_range(99) < ready_percent);

      // Responses complete in any order, the words of one never interleave with another's
      port.rsp_valid <= 1'b0;
      if (current < 0) begin
        int due[$];
        due.delete();
        for (int index = 0; index < pending.size(); index++) begin
          if (pending[index].ready_at <= cycle) due.push_back(index);
        end
        if (due.size() != 0) current = due[$urandom_range(due.size()-1)];
      end
      if (current >= 0 && $urandom_range(99) >= gap_percent) begin
        response_t response;
        response = pending[current];
        port.rsp_valid <= 1'b1;
        port.rsp_tag <= response.tag;
        port.rsp_wave <= response.wave;
        port.rsp_status <= response.status;
        port.rsp_hit <= 1'b0;
        port.rsp_word <= CACHE_WORD_W'(response.first_word + response.sent);
        port.rsp_data <= (response.status == CACHE_OK) ? response.words[response.sent] : 'x;
        port.rsp_addr <= (response.status inside {CACHE_SLVERR, CACHE_DECERR}) ? response.addr : 'x;
        port.rsp_overflow <= (response.status == CACHE_OK) ? response.overflow[response.sent] : 1'b0;
        if (response.status != CACHE_OK || response.sent + 1 == response.count) begin
          if (response.released) released_cycle = cycle;
          port.rsp_last <= 1'b1;
          pending.delete(current);
          current = -1;
        end else begin
          port.rsp_last <= 1'b0;
          pending[current].sent++;
        end
      end
    end
  end

endmodule
