// Node encoder

module pgn_edge_node_enc
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start,
    input  logic                                                cancel,
    // The encoder uses the node attribute fields of the configuration only
    /* verilator lint_off UNUSEDSIGNAL */
    input  edge_cfg_t                                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [    FEAT_ADDR_W-1:0]             load_base,
    input  logic              [                2:0]             load_wpn,
    input  logic              [GRAPHS_PER_WAVE-1:0]             graph_faulted,
    input  logic                                                node_valid,
    output logic                                                node_ready,
    input  node_item_t                                          node,
    output logic                                                req_valid,
    input  logic                                                req_ready,
    output logic              [        GROUP_W-1:0]             req_group,
    output logic              [    GROUP_ATTRS-1:0][CODE_W-1:0] req_codes,
    output logic              [  CACHE_COUNT_W-1:0]             req_word_count,
    output logic              [    CACHE_TAG_W-1:0]             req_tag,
    input  logic                                                rsp_valid,
    input  logic              [    CACHE_TAG_W-2:0]             rsp_tag,
    input  cache_status_e                                       rsp_status,
    input  logic              [               31:0]             rsp_addr,
    input  logic              [     ENC_WORD_W-1:0]             rsp_word,
    input  logic                                                rsp_last,
    input  logic              [         WORD_W-1:0]             rsp_data,
           pgn_fbuf_if.client                                   enc_wr,
    output fault_t                                              fill_fault,
    output logic              [GRAPHS_PER_WAVE-1:0]             overflow,
    output logic                                                busy
);

  localparam int unsigned OutstandingW = $clog2(NODE_GROUPS + 1);
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned DoneDepth = NODE_SLOTS;
  localparam int unsigned ChunkW = $clog2(MAX_CHUNKS);
  localparam int unsigned LowSumWidth = ENC_SUM_W / 2;
  localparam logic signed [ENC_SUM_W-1:0] SumMax = ENC_SUM_W'(32767);
  localparam logic signed [ENC_SUM_W-1:0] SumMin = -ENC_SUM_W'(32768);

  typedef logic [NODE_SLOT_W-1:0] slot_t;
  typedef logic [ENC_ACC_ADDR_W-1:0] acc_addr_t;
  typedef logic [NUM_LANES-1:0][ENC_SUM_W-1:0] acc_word_t;

  // Finished node waiting for its write-out
  typedef struct packed {
    logic              zero;
    slot_t             slot;
    logic [NODE_W-1:0] wave_node;
    logic              graph;
  } done_t;

  // Source of the partial sum that a response adds to
  typedef struct packed {
    logic first;
    logic newest;
    logic older;
    logic oldest;
  } base_select_t;

  // Word for the feature memory
  typedef struct packed {
    logic [FEAT_ADDR_W-1:0] address;
    logic [WORD_W-1:0]      data;
  } write_t;

  // Configuration of the load
  logic          [GROUP_COUNT_W-1:0]                   groups;
  logic          [  NODE_GROUPS-1:0]                   group_mask;
  logic          [         ChunkW:0]                   entry_words;
  logic                                                zero_nodes;
  logic                                                cancelling;

  // Node slots
  logic          [   NODE_SLOTS-1:0]                   slot_busy;
  logic          [   NODE_SLOTS-1:0]                   slot_queued;
  logic          [   NODE_SLOTS-1:0][ NODE_GROUPS-1:0] slot_pending;
  logic          [   NODE_SLOTS-1:0][OutstandingW-1:0] slot_outstanding;
  logic          [   NODE_SLOTS-1:0]                   slot_has_data;
  logic          [   NODE_SLOTS-1:0]                   slot_graph;
  logic          [   NODE_SLOTS-1:0][      NODE_W-1:0] slot_wave_node;
  logic          [   NODE_ATTRS-1:0][      CODE_W-1:0] slot_codes       [NODE_SLOTS];
  logic                                                free_any;
  slot_t                                               free_slot;
  logic                                                node_fire;

  // Lookup issue
  logic          [   NODE_SLOTS-1:0]                   candidates;
  slot_t                                               pick_slot;
  logic          [      GROUP_W-1:0]                   pick_group;
  logic                                                issue;
  slot_t                                               request_slot;
  logic          [    BACKOFF_W-1:0]                   backoff;

  // Response pipeline: read, ram data, sum and write
  slot_t                                               response_slot;
  logic          [      GROUP_W-1:0]                   response_group;
  logic                                                response_ok;
  logic                                                response_first;
  logic                                                merge_read;
  logic                                                stage2_valid;
  slot_t                                               stage2_slot;
  logic          [      GROUP_W-1:0]                   stage2_group;
  logic          [   ENC_WORD_W-1:0]                   stage2_word;
  cache_status_e                                       stage2_status;
  logic          [             31:0]                   stage2_addr;
  logic                                                stage2_first;
  logic                                                stage2_last;
  logic          [       WORD_W-1:0]                   stage2_data;
  logic                                                stage3_valid;
  slot_t                                               stage3_slot;
  logic          [      GROUP_W-1:0]                   stage3_group;
  logic          [   ENC_WORD_W-1:0]                   stage3_word;
  cache_status_e                                       stage3_status;
  logic          [             31:0]                   stage3_addr;
  logic                                                stage3_last;
  logic          [       WORD_W-1:0]                   stage3_data;
  base_select_t                                        stage2_select;
  logic                                                stage4_write;
  acc_addr_t                                           stage4_address;
  acc_word_t                                           stage4_sum;
  logic                                                stage3_write;
  logic                                                stage3_end;
  logic          [   NODE_SLOTS-1:0]                   lookup_up;
  logic          [   NODE_SLOTS-1:0]                   lookup_down;
  acc_addr_t                                           stage3_address;
  acc_word_t                                           stage3_base;
  acc_word_t                                           stage3_sum;
  logic                                                history1_valid;
  acc_addr_t                                           history1_address;
  acc_word_t                                           history1_data;
  acc_word_t                                           history2_data;
  acc_word_t                                           ram_rdata;
  acc_word_t                                           ram_data;
  logic                                                ram_read;
  acc_addr_t                                           ram_read_address;

  // Completion and write-out
  logic          [   NODE_SLOTS-1:0]                   complete;
  logic                                                done_push;
  done_t                                               done_in;
  logic                                                done_ready;
  logic                                                done_valid;
  logic                                                done_pop;
  done_t                                               done_out;
  logic                                                scan_push;
  slot_t                                               scan_slot;
  logic                                                out_active;
  slot_t                                               out_slot;
  logic                                                out_zero;
  logic                                                out_graph;
  logic          [  FEAT_ADDR_W-1:0]                   out_base;
  logic          [       ChunkW-1:0]                   out_chunk;
  logic                                                out_read;
  logic                                                out_issue;
  logic                                                out_final;
  logic                                                out_data;
  logic                                                out_whole;
  logic                                                out_room;
  logic          [       ChunkW-1:0]                   out_last_chunk;
  logic          [  WriteCountW-1:0]                   words_reserved;
  logic          [  WriteCountW-1:0]                   write_count;
  logic                                                out2_valid;
  logic                                                out2_read;
  logic                                                out2_whole;
  logic          [       ChunkW-1:0]                   out2_chunk;
  logic                                                out2_graph;
  logic          [  FEAT_ADDR_W-1:0]                   out2_address;
  logic                                                out3_valid;
  logic                                                out3_read;
  logic                                                out3_whole;
  logic          [       ChunkW-1:0]                   out3_chunk;
  logic                                                out3_graph;
  logic          [  FEAT_ADDR_W-1:0]                   out3_address;
  logic          [      CHUNK_W-1:0]                   out3_chunk_data;
  logic                                                out3_saturated;
  logic          [      CHUNK_W-1:0]                   low_chunk;
  logic                                                write_push;
  write_t                                              write_in;
  logic                                                write_valid;
  write_t                                              write_out;

  // Groups, entry words and the shape of the load
  assign groups      = (cfg.node_attr_count == '0) ? '0 : cfg.group_count;
  assign group_mask  = NODE_GROUPS'((16'd1 << groups) - 16'd1);
  assign entry_words = (ChunkW + 1)'((9'(cfg.node_width) + 9'd15) >> 4);
  assign zero_nodes  = (groups == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancelling <= 1'b0;
    end else if (start) begin
      cancelling <= 1'b0;
    end else if (cancel) begin
      cancelling <= 1'b1;
    end
  end

  // Take a node into a free slot, or straight to the write-out when it has no groups
  always_comb begin
    free_any  = (slot_busy != '1);
    free_slot = '0;
    for (int signed slot = NODE_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_busy[slot]) begin
        free_slot = slot_t'(slot);
      end
    end
  end

  assign node_ready = !cancelling && (zero_nodes ? (done_ready && !scan_push) : free_any);
  assign node_fire  = node_valid && node_ready;

  // Pick the lowest slot with a group left to look up
  always_comb begin
    for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
      candidates[slot] = slot_busy[slot] && (slot_pending[slot] != '0);
    end
    pick_slot = '0;
    for (int signed slot = NODE_SLOTS - 1; slot >= 0; slot--) begin
      if (candidates[slot]) begin
        pick_slot = slot_t'(slot);
      end
    end
    pick_group = '0;
    for (int signed group = NODE_GROUPS - 1; group >= 0; group--) begin
      if (slot_pending[pick_slot][group]) begin
        pick_group = GROUP_W'(group);
      end
    end
  end

  assign issue = (candidates != '0) && (backoff == '0) && (!req_valid || req_ready);

  // Lookup request, held until the cache takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (issue) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      request_slot <= pick_slot;
      req_group    <= pick_group;
      for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
        req_codes[index] <= (3'(index) < cfg.groups[pick_group].count) ?
            slot_codes[pick_slot][cfg.groups[pick_group].attrs[index]] : '0;
      end
    end
  end

  assign req_word_count = CACHE_COUNT_W'(entry_words);
  assign req_tag        = {1'b0, request_slot, req_group};

  // Stage 1: the registered response, reading the partial sum unless it is the first
  assign response_slot  = rsp_tag[GROUP_W+:NODE_SLOT_W];
  assign response_group = rsp_tag[GROUP_W-1:0];
  assign response_ok    = (rsp_status == CACHE_OK);
  assign response_first = !slot_has_data[response_slot];
  assign merge_read     = rsp_valid && response_ok && !response_first;

  // Stage 2: note writes still in flight to the same word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage2_valid <= rsp_valid;
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      stage2_slot   <= response_slot;
      stage2_group  <= response_group;
      stage2_word   <= rsp_word;
      stage2_status <= rsp_status;
      stage2_addr   <= rsp_addr;
      stage2_first  <= response_first;
      stage2_last   <= rsp_last;
      stage2_data   <= rsp_data;
    end
    if (stage2_valid) begin
      stage3_slot   <= stage2_slot;
      stage3_group  <= stage2_group;
      stage3_word   <= stage2_word;
      stage3_status <= stage2_status;
      stage3_addr   <= stage2_addr;
      stage3_last   <= stage2_last;
      stage3_data   <= stage2_data;
    end
  end

  // Pick the base a stage early: a first word, else the newest write in flight to the word,
  // else the RAM
  assign stage2_select = '{
          first: stage2_first,
          newest: stage3_write && (stage3_address == {stage2_slot, stage2_word}),
          older: stage4_write && (stage4_address == {stage2_slot, stage2_word}),
          oldest: history1_valid && (history1_address == {stage2_slot, stage2_word})
      };

  // Stage 3: add the group's sums, taking the words that the RAM read missed from the writes
  // still in flight, newest first
  assign stage3_write = stage3_valid && (stage3_status == CACHE_OK);
  assign stage3_address = {stage3_slot, stage3_word};

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    (* keep *)
    base_select_t select;

    // Register the choice in each lane and keep synthesis from merging the copies. One
    // register driving the multiplexers of all lanes leaves too little of the cycle for the add.
    always_ff @(posedge clk) begin
      if (stage2_valid) begin
        select <= stage2_select;
      end
    end

    always_comb begin
      if (select.first) begin
        stage3_base[lane] = '0;
      end else if (select.newest) begin
        stage3_base[lane] = stage4_sum[lane];
      end else if (select.older) begin
        stage3_base[lane] = history1_data[lane];
      end else if (select.oldest) begin
        stage3_base[lane] = history2_data[lane];
      end else begin
        stage3_base[lane] = ram_data[lane];
      end
    end

    // Add in two halves, the upper one for both carries, so that no carry chain spans the
    // lane. Synthesis builds a full-width add as one ripple chain that misses the clock.
    logic [ENC_SUM_W-1:0] addend;
    logic [LowSumWidth:0] low_sum;
    logic [ENC_SUM_W-LowSumWidth-1:0] high_sum;
    logic [ENC_SUM_W-LowSumWidth-1:0] high_sum_carry;

    assign addend = ENC_SUM_W'(signed'(stage3_data[SUM_W*lane+:SUM_W]));
    assign low_sum = {1'b0, stage3_base[lane][LowSumWidth-1:0]} + {1'b0, addend[LowSumWidth-1:0]};
    assign high_sum = stage3_base[lane][ENC_SUM_W-1:LowSumWidth] + addend[ENC_SUM_W-1:LowSumWidth];
    assign high_sum_carry = stage3_base[lane][ENC_SUM_W-1:LowSumWidth] +
        addend[ENC_SUM_W-1:LowSumWidth] + 1'b1;
    assign stage3_sum[lane] = {
      low_sum[LowSumWidth] ? high_sum_carry : high_sum, low_sum[LowSumWidth-1:0]
    };
  end

  // Stage 4: write the sum, and keep the last two writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage4_write   <= 1'b0;
      history1_valid <= 1'b0;
    end else begin
      stage4_write   <= stage3_write;
      history1_valid <= stage4_write;
    end
  end

  always_ff @(posedge clk) begin
    stage4_address   <= stage3_address;
    stage4_sum       <= stage3_sum;
    history1_address <= stage4_address;
    history1_data    <= stage4_sum;
    history2_data    <= history1_data;
  end

  // Partial sums of the slots, one entry word each
  assign ram_read = merge_read || out_read;
  assign ram_read_address = merge_read ? {response_slot, rsp_word} : {out_slot, out_chunk};

  pgn_ram_1r1w #(
      .WORDS(ENC_ACC_WORDS),
      .WIDTH(ENC_ACC_W)
  ) u_sums (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (ram_read),
      .raddr(ram_read_address),
      .rdata(ram_rdata),
      .wen  (stage4_write),
      .waddr(stage4_address),
      .wdata(stage4_sum)
  );

  always_ff @(posedge clk) begin
    ram_data <= ram_rdata;
  end

  // Backoff after a refusal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backoff <= '0;
    end else if (stage3_valid && (stage3_status == CACHE_REFUSED)) begin
      backoff <= BACKOFF_W'(BACKOFF_CYCLES);
    end else if (backoff != '0) begin
      backoff <= backoff - 1'b1;
    end
  end

  // A response ends on its last word, or at once when it carries no data
  assign stage3_end = stage3_valid && (stage3_last || (stage3_status != CACHE_OK));

  // Count no response that ends after a cancel has freed its slot. The count was cleared
  // with the slot, and a response still in stages 2 and 3 would wrap it.
  always_comb begin
    for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
      lookup_up[slot]   = issue && (pick_slot == slot_t'(slot));
      lookup_down[slot] = stage3_end && (stage3_slot == slot_t'(slot)) && slot_busy[slot];
    end
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy        <= '0;
      slot_queued      <= '0;
      slot_pending     <= '0;
      slot_outstanding <= '0;
      slot_has_data    <= '0;
      slot_graph       <= '0;
      slot_wave_node   <= '0;
    end else begin
      if (node_fire && !zero_nodes) begin
        slot_busy[free_slot]      <= 1'b1;
        slot_queued[free_slot]    <= 1'b0;
        slot_pending[free_slot]   <= group_mask;
        slot_has_data[free_slot]  <= 1'b0;
        slot_graph[free_slot]     <= node.graph;
        slot_wave_node[free_slot] <= node.wave_node;
      end
      if (issue) begin
        slot_pending[pick_slot][pick_group] <= 1'b0;
      end
      if (rsp_valid && response_ok && rsp_last) begin
        slot_has_data[response_slot] <= 1'b1;
      end
      if (stage3_valid && (stage3_status == CACHE_REFUSED)) begin
        slot_pending[stage3_slot][stage3_group] <= 1'b1;
      end

      // Outstanding lookups: one more at issue, one fewer as each response ends
      for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
        if (lookup_up[slot] && !lookup_down[slot]) begin
          slot_outstanding[slot] <= slot_outstanding[slot] + 1'b1;
        end else if (lookup_down[slot] && !lookup_up[slot]) begin
          slot_outstanding[slot] <= slot_outstanding[slot] - 1'b1;
        end
      end

      if (scan_push) begin
        slot_queued[scan_slot] <= 1'b1;
      end
      if (out_issue && out_final && !out_zero) begin
        slot_busy[out_slot]   <= 1'b0;
        slot_queued[out_slot] <= 1'b0;
      end
      if (done_pop && !done_out.zero && (cancelling || graph_faulted[done_out.graph])) begin
        slot_busy[done_out.slot]   <= 1'b0;
        slot_queued[done_out.slot] <= 1'b0;
      end

      // A failed graph or a cancelled load looks nothing more up
      for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
        if (slot_busy[slot] && (cancelling || graph_faulted[slot_graph[slot]])) begin
          slot_pending[slot] <= '0;
        end
      end

      // Free the waiting nodes of a cancelled load, since a lookup may never return
      for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
        if (cancelling && slot_busy[slot] && !slot_queued[slot]) begin
          slot_busy[slot]        <= 1'b0;
          slot_outstanding[slot] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node_fire && !zero_nodes) begin
      slot_codes[free_slot] <= node.codes;
    end
  end

  // Fault the node's graph on a fill error, naming the failed table read
  always_comb begin
    fill_fault = '0;
    fill_fault.valid  = stage3_valid &&
        ((stage3_status == CACHE_SLVERR) || (stage3_status == CACHE_DECERR));
    fill_fault.graph = slot_graph[stage3_slot];
    fill_fault.code = (stage3_status == CACHE_SLVERR) ? ERR_FILL_SLVERR : ERR_FILL_DECERR;
    fill_fault.detail = stage3_addr;
  end

  // Nodes whose lookups have all returned
  always_comb begin
    for (int unsigned slot = 0; slot < NODE_SLOTS; slot++) begin
      complete[slot] = slot_busy[slot] && !slot_queued[slot] && (slot_pending[slot] == '0) &&
          (slot_outstanding[slot] == '0);
    end
    scan_slot = '0;
    for (int signed slot = NODE_SLOTS - 1; slot >= 0; slot--) begin
      if (complete[slot]) begin
        scan_slot = slot_t'(slot);
      end
    end
  end

  assign scan_push = (complete != '0) && done_ready;
  assign done_push = scan_push || (node_fire && zero_nodes);

  always_comb begin
    done_in = '0;
    if (scan_push) begin
      done_in.slot      = scan_slot;
      done_in.wave_node = slot_wave_node[scan_slot];
      done_in.graph     = slot_graph[scan_slot];
    end else begin
      done_in.zero      = 1'b1;
      done_in.wave_node = node.wave_node;
      done_in.graph     = node.graph;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo_flops #(
      .WIDTH($bits(done_t)),
      .DEPTH(DoneDepth)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_ready),
      .in_data(done_in),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data(done_out),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write-out: every word of the node, sums saturated once and zeros beyond the width. A word
  // whose high chunk lies beyond the entry takes one step, a word of two sums takes two.
  assign done_pop = done_valid && (!out_active || (out_issue && out_final));
  assign out_last_chunk = ChunkW'(2 * load_wpn - 1);
  assign out_data = !out_zero && ((ChunkW + 1)'(out_chunk) < entry_words);
  assign out_whole = !out_chunk[0] && (out_zero || ((ChunkW + 1)'(out_chunk) + 1'b1 >= entry_words));
  assign out_room = out_chunk[0] || (words_reserved + write_count < WriteCountW'(WriteDepth));
  assign out_final = ((out_chunk | ChunkW'(out_whole)) == out_last_chunk);
  assign out_read = out_active && out_data && !merge_read && out_room;
  assign out_issue = out_active && out_room && (out_read || !out_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_active <= 1'b0;
      out_slot   <= '0;
      out_zero   <= 1'b0;
      out_graph  <= 1'b0;
      out_base   <= '0;
      out_chunk  <= '0;
    end else begin
      if (out_issue) begin
        out_chunk <= out_chunk + (out_whole ? ChunkW'(2) : ChunkW'(1));
        if (out_final) begin
          out_active <= 1'b0;
        end
      end
      if (done_pop) begin
        out_active <= !(cancelling || graph_faulted[done_out.graph]);
        out_slot   <= done_out.slot;
        out_zero   <= done_out.zero;
        out_graph  <= done_out.graph;
        out_base   <= load_base + FEAT_ADDR_W'(done_out.wave_node) * FEAT_ADDR_W'(load_wpn);
        out_chunk  <= '0;
      end
    end
  end

  // Words taken from the write queue's room but not yet in it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_reserved <= '0;
    end else if (start) begin
      words_reserved <= '0;
    end else begin
      if (out_issue && !out_chunk[0] && !write_push) begin
        words_reserved <= words_reserved + 1'b1;
      end else if (write_push && !(out_issue && !out_chunk[0])) begin
        words_reserved <= words_reserved - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out2_valid <= 1'b0;
      out3_valid <= 1'b0;
    end else begin
      out2_valid <= out_issue;
      out3_valid <= out2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out2_read    <= out_read;
    out2_whole   <= out_whole;
    out2_chunk   <= out_chunk;
    out2_graph   <= out_graph;
    out2_address <= out_base + FEAT_ADDR_W'(out_chunk >> 1);
    out3_read    <= out2_read;
    out3_whole   <= out2_whole;
    out3_chunk   <= out2_chunk;
    out3_graph   <= out2_graph;
    out3_address <= out2_address;
  end

  // Saturate to INT16 and clear the lanes beyond the width
  always_comb begin
    out3_chunk_data = '0;
    out3_saturated  = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [ENC_SUM_W-1:0] value;
      logic [7:0] feature;
      value   = ram_data[lane];
      feature = 8'(NUM_LANES * out3_chunk) + 8'(lane);
      if (out3_read && (feature < cfg.node_width)) begin
        if (value > SumMax) begin
          out3_chunk_data[DATA_W*lane+:DATA_W] = 16'h7fff;
          out3_saturated = 1'b1;
        end else if (value < SumMin) begin
          out3_chunk_data[DATA_W*lane+:DATA_W] = 16'h8000;
          out3_saturated = 1'b1;
        end else begin
          out3_chunk_data[DATA_W*lane+:DATA_W] = value[DATA_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out3_valid && !out3_chunk[0] && !out3_whole) begin
      low_chunk <= out3_chunk_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
    end else if (start) begin
      overflow <= '0;
    end else if (out3_valid && out3_saturated) begin
      overflow[out3_graph] <= 1'b1;
    end
  end

  assign write_push = out3_valid && (out3_chunk[0] || out3_whole);
  assign write_in.address = out3_address;
  assign write_in.data = out3_whole ? {CHUNK_W'(0), out3_chunk_data} : {out3_chunk_data, low_chunk};

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo_flops #(
      .WIDTH($bits(write_t)),
      .DEPTH(WriteDepth)
  ) u_writes (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(write_push),
      .in_ready(),
      .in_data(write_in),
      .out_valid(write_valid),
      .out_ready(enc_wr.req_ready),
      .out_data(write_out),
      .count(write_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign enc_wr.req_valid = write_valid;
  assign enc_wr.req_write = 1'b1;
  assign enc_wr.req_addr = write_out.address;
  assign enc_wr.req_half = 2'b11;
  assign enc_wr.req_wdata = write_out.data;

  assign busy = (slot_busy != '0) || done_valid || out_active || out2_valid || out3_valid ||
      write_valid || req_valid || rsp_valid || stage2_valid || stage3_valid || stage4_write;

endmodule
