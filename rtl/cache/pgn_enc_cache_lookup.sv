// Encoding cache lookup pipeline

module pgn_enc_cache_lookup
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter  int unsigned PORTS          = NUM_ENGINES,
    localparam int unsigned PortIndexWidth = $clog2(PORTS)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Engine requests
    input  logic           [        PORTS-1:0]            req_valid,
    output logic           [        PORTS-1:0]            req_ready,
    input  cache_request_t [        PORTS-1:0]            request,
    // Table configuration and epoch
    input  cache_table_t   [PROGRAM_SLOTS-1:0]            tables,
    input  logic                                          epoch_start,
    // MSHR state
    input  logic           [  CACHE_MSHRS-1:0]            mshr_busy,
    input  logic           [  CACHE_MSHRS-1:0]            mshr_free,
    input  logic           [  CACHE_MSHRS-1:0]            mshr_mergeable,
    input  logic           [  CACHE_MSHRS-1:0]            mshr_closed,
    input  cache_key_t     [  CACHE_MSHRS-1:0]            mshr_key,
    input  logic           [  CACHE_MSHRS-1:0][PORTS-1:0] mshr_waiting,
    input  logic           [      ENTRIES-1:0]            entry_locked,
    // Miss outcome
    output logic                                          alloc_valid,
    output logic           [       MSHR_W-1:0]            alloc_mshr,
    output logic           [      ENTRY_W-1:0]            alloc_entry,
    output cache_key_t                                    alloc_key,
    output fill_plan_t                                    alloc_plan,
    output logic                                          merge_valid,
    output logic           [       MSHR_W-1:0]            merge_mshr,
    output logic           [       PORT_W-1:0]            waiter_port,
    output waiter_t                                       waiter,
    // Hit and refusal outcome
    output logic                                          hit_valid,
    output hit_job_t                                      hit_job,
    output logic                                          refuse_valid,
    output logic           [       PORT_W-1:0]            refuse_port,
    output logic           [ WAITER_TAG_W-1:0]            refuse_tag,
    // Credit returns
    input  logic                                          hit_pop,
    input  logic           [        PORTS-1:0]            refuse_sent,
    // Completed install
    input  logic                                          set_valid,
    input  logic           [      ENTRY_W-1:0]            set_valid_entry,
    // Perf pulses
    output logic                                          lookup_event,
    output logic                                          hit_event,
    output logic                                          miss_event,
    output logic                                          merge_event
);

  localparam logic [WIDTH_W-1:0] MaxWidth = WIDTH_W'(MAX_FEATURES);
  localparam logic [ROW_BEATS_W-1:0] MaxRowWords = ROW_BEATS_W'(CACHE_ENTRY_WORDS);
  localparam logic [ROWS_W-1:0] MaxRows = ROWS_W'(GROUP_ATTRS);
  localparam int unsigned FeatureShift = $clog2(WORD_FEATURES);
  localparam int unsigned SumShift = $clog2(NODE_SUM_FEATURES);

  // Arbitration
  logic           [         PORTS-1:0]                                eligible;
  logic           [         PORTS-1:0]                                grant;
  logic                                                               grant_valid;
  logic           [PortIndexWidth-1:0]                                grant_index;
  logic           [        PORT_W-1:0]                                grant_port;
  logic           [   HIT_COUNT_W-1:0]                                hit_credit;
  logic           [         PORTS-1:0][REFUSE_COUNT_W-1:0]            refuse_credit;

  // Tag store
  cache_key_t     [       ENTRIES-1:0]                                tags_q;
  logic           [       ENTRIES-1:0]                                valid_q;
  logic           [    CACHE_SETS-1:0][    CACHE_WAYS-1:0][WAY_W-1:0] age_q;

  // Request stage
  logic                                                               l1_valid;
  logic           [        PORT_W-1:0]                                l1_port;
  cache_request_t                                                     l1_request;
  logic           [       GROUP_W-1:0]                                l1_group;
  cache_key_t                                                         l1_key;
  logic           [         SET_W-1:0]                                l1_set;
  cache_table_t                                                       l1_table;
  logic           [ GROUP_COUNT_W-1:0]                                l1_group_count;
  logic           [   GROUP_ATTRS-1:0][        ATTR_W-1:0]            l1_group_attrs;
  logic           [       WIDTH_W-1:0]                                l1_width;
  logic           [   ROW_BEATS_W-1:0]                                l1_edge_words;
  logic           [        ROWS_W-1:0]                                l1_rows;
  fill_plan_t                                                         l1_plan;

  // Compare stage
  logic                                                               l2_valid;
  logic           [        PORT_W-1:0]                                l2_port;
  waiter_t                                                            l2_waiter;
  cache_key_t                                                         l2_key;
  logic           [         SET_W-1:0]                                l2_set;
  fill_plan_t                                                         l2_plan;
  cache_key_t     [    CACHE_WAYS-1:0]                                l2_tags;

  // Decision
  logic           [    CACHE_WAYS-1:0]                                way_valid;
  logic           [    CACHE_WAYS-1:0]                                way_locked;
  logic           [    CACHE_WAYS-1:0]                                way_match;
  logic           [    CACHE_WAYS-1:0][         WAY_W-1:0]            way_age;
  logic                                                               hit;
  logic           [         WAY_W-1:0]                                hit_way;
  logic           [   CACHE_MSHRS-1:0]                                mshr_match;
  logic           [   CACHE_MSHRS-1:0]                                mshr_joinable;
  logic           [        MSHR_W-1:0]                                match_mshr;
  logic           [        MSHR_W-1:0]                                free_mshr;
  logic                                                               free_any;
  logic           [    CACHE_WAYS-1:0]                                victim_candidate;
  logic           [    CACHE_WAYS-1:0]                                victim_invalid;
  logic           [    CACHE_WAYS-1:0]                                way_oldest;
  logic           [         WAY_W-1:0]                                victim_way;
  logic                                                               do_hit;
  logic                                                               do_merge;
  logic                                                               do_alloc;
  logic                                                               do_refuse;
  logic                                                               touch;
  logic           [         WAY_W-1:0]                                touch_way;

  // Pick a port that has room for any outcome of its lookup
  for (genvar port = 0; port < PORTS; port++) begin : g_eligible
    assign eligible[port] = rst_n && req_valid[port] && (hit_credit != '0) &&
        (refuse_credit[port] != '0);
  end

  pgn_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .hold(1'b0),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign req_ready = grant;

  // Widen the granted index to the port field
  always_comb begin
    grant_port = '0;
    grant_port[PortIndexWidth-1:0] = grant_index;
  end

  // Register the granted request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
    end else begin
      l1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      l1_port    <= grant_port;
      l1_request <= request[grant_index];
    end
  end

  // Form the key and its set. An edge lookup has no group.
  assign l1_group = (l1_request.kind == KIND_NODE) ? l1_request.group : '0;
  assign l1_key = '{
          kind: l1_request.kind,
          group: l1_group,
          codes: l1_request.codes,
          epoch: l1_request.epoch
      };
  assign l1_set = set_index(l1_request.kind, l1_group, l1_request.codes);

  // Plan the fill from the slot's table configuration
  assign l1_table = tables[l1_request.prog_slot];
  assign l1_group_count = l1_table.group_count[l1_request.group];
  assign l1_group_attrs = l1_table.group_attrs[l1_request.group];
  assign l1_width = (l1_table.node_width > MaxWidth) ? MaxWidth : l1_table.node_width;
  assign l1_edge_words = (l1_table.edge_row_words > 8'(MaxRowWords)) ? MaxRowWords :
      ROW_BEATS_W'(l1_table.edge_row_words);

  always_comb begin
    l1_plan = '0;
    if (l1_request.kind == KIND_NODE) begin
      l1_rows = (l1_group_count > MaxRows) ? MaxRows : l1_group_count;
      l1_plan.row_beats = ROW_BEATS_W'((l1_width + WIDTH_W'(WORD_FEATURES - 1)) >> FeatureShift);
      l1_plan.entry_words = ENTRY_WORDS_W'((l1_width + WIDTH_W'(NODE_SUM_FEATURES - 1)) >>
                                           SumShift);
      l1_plan.node_width = l1_width;
      for (int unsigned row = 0; row < GROUP_ATTRS; row++) begin
        l1_plan.row_base[row] = l1_table.node_base[l1_group_attrs[row]];
      end
    end else begin
      l1_rows = (l1_table.edge_attr_count > 8'(MaxRows)) ? MaxRows :
          ROWS_W'(l1_table.edge_attr_count);
      l1_plan.row_beats = l1_edge_words;
      l1_plan.entry_words = l1_edge_words;
      l1_plan.node_width = MaxWidth;
      for (int unsigned row = 0; row < GROUP_ATTRS; row++) begin
        l1_plan.row_base[row] = l1_table.edge_base[row];
      end
    end

    // A row of no beats reads nothing
    l1_plan.rows  = (l1_plan.row_beats == '0) ? '0 : l1_rows;
    l1_plan.beats = FILL_BEATS_W'(l1_plan.rows) * FILL_BEATS_W'(l1_plan.row_beats);
  end

  // Register the request with its set's tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l2_valid <= 1'b0;
    end else begin
      l2_valid <= l1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid) begin
      l2_port <= l1_port;
      l2_waiter <= '{
          tag: l1_request.tag,
          word_offset: l1_request.word_offset,
          word_count: l1_request.word_count
      };
      l2_key <= l1_key;
      l2_set <= l1_set;
      l2_plan <= l1_plan;
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        l2_tags[way] <= tags_q[{l1_set, WAY_W'(way)}];
      end
    end
  end

  // Compare the ways. Only the tag values come from the snapshot: valid, lock
  // and age bits are read live, so an allocation by the lookup ahead is seen.
  always_comb begin
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      way_valid[way]  = valid_q[{l2_set, WAY_W'(way)}];
      way_locked[way] = entry_locked[{l2_set, WAY_W'(way)}];
      way_age[way]    = age_q[l2_set][way];
      way_match[way]  = way_valid[way] && (l2_tags[way] == l2_key);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      if (way_match[way]) begin
        hit_way = WAY_W'(way);
      end
    end
  end

  assign hit = (way_match != '0);

  // Match the fills in flight
  always_comb begin
    match_mshr = '0;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      mshr_match[mshr] = mshr_busy[mshr] && !mshr_closed[mshr] && (mshr_key[mshr] == l2_key);
      mshr_joinable[mshr] = mshr_match[mshr] && mshr_mergeable[mshr] &&
          !mshr_waiting[mshr][l2_port[PortIndexWidth-1:0]];
      if (mshr_match[mshr]) begin
        match_mshr = MSHR_W'(mshr);
      end
    end
  end

  // Lowest free MSHR
  always_comb begin
    free_mshr = '0;
    for (int mshr = CACHE_MSHRS - 1; mshr >= 0; mshr--) begin
      if (mshr_free[mshr]) begin
        free_mshr = MSHR_W'(mshr);
      end
    end
  end

  assign free_any = (mshr_free != '0);

  // Victim: the lowest invalid way without a fill, else the oldest such way
  assign victim_candidate = ~way_locked;
  assign victim_invalid = victim_candidate & ~way_valid;

  always_comb begin
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      way_oldest[way] = victim_candidate[way];
      for (int unsigned other = 0; other < CACHE_WAYS; other++) begin
        if (other != way && victim_candidate[other] && (way_age[other] > way_age[way])) begin
          way_oldest[way] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    victim_way = '0;
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if ((victim_invalid != '0) ? victim_invalid[way] : way_oldest[way]) begin
        victim_way = WAY_W'(way);
      end
    end
  end

  // Outcome
  assign do_hit = l2_valid && hit;
  assign do_merge = l2_valid && !hit && (mshr_match != '0) && (mshr_joinable != '0);
  assign do_alloc = l2_valid && !hit && (mshr_match == '0) && free_any && (victim_candidate != '0);
  assign do_refuse = l2_valid && !do_hit && !do_merge && !do_alloc;

  assign alloc_valid = do_alloc;
  assign alloc_mshr = free_mshr;
  assign alloc_entry = {l2_set, victim_way};
  assign alloc_key = l2_key;
  assign alloc_plan = l2_plan;
  assign merge_valid = do_merge;
  assign merge_mshr = match_mshr;
  assign waiter_port = l2_port;
  assign waiter = l2_waiter;

  assign hit_valid = do_hit;
  assign hit_job = '{
          port: l2_port,
          waiter: l2_waiter,
          entry: {l2_set, hit_way},
          entry_words: l2_plan.entry_words
      };

  assign refuse_valid = do_refuse;
  assign refuse_port = l2_port;
  assign refuse_tag = l2_waiter.tag;

  // Tags, written when a fill takes the way
  always_ff @(posedge clk) begin
    if (do_alloc) begin
      tags_q[alloc_entry] <= l2_key;
    end
  end

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n || epoch_start) begin
      valid_q <= '0;
    end else begin
      if (set_valid) begin
        valid_q[set_valid_entry] <= 1'b1;
      end
      if (do_alloc) begin
        valid_q[alloc_entry] <= 1'b0;
      end
    end
  end

  // Ages within the set, 0 for the most recent way
  assign touch = do_hit || do_alloc;
  assign touch_way = do_hit ? hit_way : victim_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < CACHE_SETS; set++) begin
        for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
          age_q[set][way] <= WAY_W'(way);
        end
      end
    end else if (touch) begin
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        if (WAY_W'(way) == touch_way) begin
          age_q[l2_set][way] <= '0;
        end else if (way_age[way] < way_age[touch_way]) begin
          age_q[l2_set][way] <= way_age[way] + 1'b1;
        end
      end
    end
  end

  // Hit queue credit, taken by every grant and returned by outcome or pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_credit <= HIT_COUNT_W'(HIT_QUEUE_DEPTH);
    end else begin
      hit_credit <= hit_credit - HIT_COUNT_W'(grant_valid) +
          HIT_COUNT_W'(l2_valid && !do_hit) + HIT_COUNT_W'(hit_pop);
    end
  end

  // Refusal queue credit of each port
  for (genvar port = 0; port < PORTS; port++) begin : g_refuse_credit
    logic returned;
    assign returned = l2_valid && (l2_port == PORT_W'(port)) && !do_refuse;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refuse_credit[port] <= REFUSE_COUNT_W'(REFUSE_DEPTH);
      end else begin
        refuse_credit[port] <= refuse_credit[port] - REFUSE_COUNT_W'(grant[port]) +
            REFUSE_COUNT_W'(returned) + REFUSE_COUNT_W'(refuse_sent[port]);
      end
    end
  end

  // Perf pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_event <= 1'b0;
      hit_event    <= 1'b0;
      miss_event   <= 1'b0;
      merge_event  <= 1'b0;
    end else begin
      lookup_event <= do_hit || do_merge || do_alloc;
      hit_event    <= do_hit;
      miss_event   <= do_merge || do_alloc;
      merge_event  <= do_merge;
    end
  end

endmodule
