// Slot vector fetch and slot store

module pgn_edge_slot_fetch
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start,
    input  logic                                                abort,
    input  logic                                                table_load,
    input  logic                                                table_load_buf,
    input  logic                                                store_buf,
    input  logic                                                table_buf,
    input  logic                                                prog_slot,
    input  logic          [        LAYER_W-1:0]                 layer,
    input  edge_window_t  [  PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0] windows,
    input  logic          [  PROGRAM_SLOTS-1:0][   EPOCH_W-1:0] slot_epoch,
    input  logic          [                1:0][ MAX_SLOTS-1:0] slot_present,
    input  logic          [                1:0][ MAX_SLOTS-1:0] slot_owner,
    output logic                                                codes_buf,
    output logic          [         SLOT_W-1:0]                 codes_slot,
    input  logic          [     EDGE_ATTRS-1:0][    CODE_W-1:0] codes,
    output logic                                                req_valid,
    input  logic                                                req_ready,
    output logic                                                req_prog_slot,
    output logic          [        EPOCH_W-1:0]                 req_epoch,
    output logic          [    GROUP_ATTRS-1:0][    CODE_W-1:0] req_codes,
    output logic          [   CACHE_WORD_W-1:0]                 req_word_offset,
    output logic          [  CACHE_COUNT_W-1:0]                 req_word_count,
    output logic          [    CACHE_TAG_W-1:0]                 req_tag,
    input  logic                                                rsp_valid,
    input  logic          [         SLOT_W-1:0]                 rsp_slot,
    input  cache_status_e                                       rsp_status,
    input  logic          [               31:0]                 rsp_addr,
    input  logic          [   CACHE_WORD_W-1:0]                 rsp_word,
    input  logic                                                rsp_last,
    input  logic          [         WORD_W-1:0]                 rsp_data,
    input  logic                                                rsp_overflow,
    input  logic                                                piece_req_valid,
    input  logic                                                piece_req_buf,
    input  logic          [         SLOT_W-1:0]                 piece_req_slot,
    input  logic          [    CHUNK_IDX_W-1:0]                 piece_req_chunk,
    output logic                                                piece_rsp_valid,
    output logic          [        CHUNK_W-1:0]                 piece_rsp_data,
    output logic                                                kill_request,
    input  logic                                                kill_ack,
    output logic                                                done,
    output logic          [GRAPHS_PER_WAVE-1:0]                 overflow,
    output logic          [GRAPHS_PER_WAVE-1:0]                 error,
    output err_code_e                                           code           [GRAPHS_PER_WAVE],
    output logic          [               31:0]                 detail         [GRAPHS_PER_WAVE]
);

  localparam int unsigned OutstandingW = SLOT_COUNT_W;
  localparam logic [2:0] FullWords = 3'(SLOT_WORDS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_STORE_ADDR_W-1:0] store_addr_t;

  logic                                                    active;
  logic                                                    store_q;
  logic                                                    table_q;
  logic                                                    prog_q;
  logic         [   CACHE_WORD_W-1:0]                      offset;
  logic         [                2:0]                      words;
  logic         [      MAX_SLOTS-1:0]                      pending_fetch;
  logic         [      MAX_SLOTS-1:0]                      pending_zero;
  logic         [    SLOT_WORD_W-1:0]                      zero_word;
  logic         [GRAPHS_PER_WAVE-1:0][   OutstandingW-1:0] outstanding;
  logic         [                1:0][GRAPHS_PER_WAVE-1:0] dropped;
  logic                                                    abandoned;
  logic         [      BACKOFF_W-1:0]                      backoff;
  edge_window_t                                            window;
  logic         [                2:0]                      window_words;

  slot_t                                                   pick_slot;
  slot_t                                                   zero_slot;
  logic                                                    issue;
  logic                                                    issue_owner;
  logic                                                    response_take;
  logic                                                    response_ok;
  logic                                                    response_end;
  slot_t                                                   response_slot;
  logic                                                    response_owner;
  logic                                                    response_error;
  logic         [GRAPHS_PER_WAVE-1:0]                      drop;
  logic         [GRAPHS_PER_WAVE-1:0]                      count_up;
  logic         [GRAPHS_PER_WAVE-1:0]                      count_down;
  logic         [      MAX_SLOTS-1:0]                      fetch_next;
  logic         [      MAX_SLOTS-1:0]                      start_skip;
  logic         [      MAX_SLOTS-1:0]                      drop_slots;
  logic                                                    all_clear;
  logic                                                    zero_write;
  logic                                                    store_write;
  store_addr_t                                             store_write_address;
  logic         [         WORD_W-1:0]                      store_write_data;
  logic         [         WORD_W-1:0]                      store_rdata;
  logic                                                    piece_valid;
  logic                                                    piece_high;

  // Window of the layer, at most one slot's worth of words
  assign window = windows[prog_slot][layer];
  assign window_words = (window.words > FullWords) ? FullWords : window.words;

  // Lowest slot still to request and lowest still to clear
  always_comb begin
    pick_slot = '0;
    zero_slot = '0;
    for (int signed slot = MAX_SLOTS - 1; slot >= 0; slot--) begin
      if (pending_fetch[slot]) begin
        pick_slot = slot_t'(slot);
      end
      if (pending_zero[slot]) begin
        zero_slot = slot_t'(slot);
      end
    end
  end

  // Request the layer's window of each present slot's edge entry
  assign codes_buf = table_q;
  assign codes_slot = pick_slot;
  assign issue = active && (pending_fetch != '0) && (backoff == '0) && (!req_valid || req_ready);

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
      req_codes <= codes;
      req_tag   <= {1'b1, (CACHE_TAG_W - 1 - SLOT_W)'(0), pick_slot};
    end
  end

  assign req_prog_slot = prog_q;
  assign req_epoch = slot_epoch[prog_q];
  assign req_word_offset = offset;
  assign req_word_count = CACHE_COUNT_W'(words);

  // Responses, but none for a graph whose lookups were dropped after a fill error
  assign response_slot = rsp_slot;
  assign response_owner = slot_owner[table_q][response_slot];
  assign response_take = rsp_valid && !dropped[table_q][response_owner];
  assign response_ok = response_take && (rsp_status == CACHE_OK);
  assign response_end = response_take && (rsp_last || (rsp_status != CACHE_OK));
  assign response_error = response_take &&
      ((rsp_status == CACHE_SLVERR) || (rsp_status == CACHE_DECERR));
  assign issue_owner = slot_owner[table_q][pick_slot];

  // Drop the rest of a graph's lookups once one of them fails
  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_drop
    assign drop[graph] = active && response_error && (response_owner == 1'(graph)) && !abort;
  end

  always_comb begin
    start_skip = '0;
    drop_slots = '0;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      start_skip[slot] = dropped[table_buf][slot_owner[table_buf][slot]];
      drop_slots[slot] = drop[slot_owner[table_q][slot]];
    end
  end

  // Zero words go in when no response word needs the store
  assign zero_write = active && !response_ok && (pending_zero != '0);

  // A fetch that dropped lookups has its lookup wave killed before it reports done. The
  // kill closes the fills that they wait on, and a later fetch of the wave reuses the
  // lookup wave, so it must not start before the kill.
  assign all_clear = (pending_fetch == '0) && (pending_zero == '0) && (outstanding == '0) &&
      !req_valid;

  always_comb begin
    fetch_next = pending_fetch;
    if (issue) begin
      fetch_next[pick_slot] = 1'b0;
    end
    if (response_take && (rsp_status == CACHE_REFUSED)) begin
      fetch_next[response_slot] = 1'b1;
    end
    fetch_next &= ~drop_slots;
  end

  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_count
    assign count_up[graph]   = issue && (issue_owner == 1'(graph));
    assign count_down[graph] = response_end && (response_owner == 1'(graph));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      done          <= 1'b0;
      store_q       <= 1'b0;
      table_q       <= 1'b0;
      prog_q        <= 1'b0;
      offset        <= '0;
      words         <= '0;
      pending_fetch <= '0;
      pending_zero  <= '0;
      zero_word     <= '0;
      outstanding   <= '0;
      abandoned     <= 1'b0;
      kill_request  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active        <= 1'b1;
        store_q       <= store_buf;
        table_q       <= table_buf;
        prog_q        <= prog_slot;
        offset        <= window.offset;
        words         <= window_words;
        pending_fetch <= (window_words != '0) ? (slot_present[table_buf] & ~start_skip) : '0;
        pending_zero  <= (window_words != FullWords) ? slot_present[table_buf] : '0;
        zero_word     <= window_words[SLOT_WORD_W-1:0];
        abandoned     <= 1'b0;
        kill_request  <= 1'b0;
      end else if (active) begin
        pending_fetch <= fetch_next;
        for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
          if (drop[graph]) begin
            outstanding[graph] <= '0;
          end else if (count_up[graph] && !count_down[graph]) begin
            outstanding[graph] <= outstanding[graph] + 1'b1;
          end else if (count_down[graph] && !count_up[graph]) begin
            outstanding[graph] <= outstanding[graph] - 1'b1;
          end
        end
        if (zero_write) begin
          zero_word <= zero_word + 1'b1;
          if (zero_word == '1) begin
            pending_zero[zero_slot] <= 1'b0;
            zero_word               <= words[SLOT_WORD_W-1:0];
          end
        end
        if ((all_clear && !abandoned) || (kill_request && kill_ack)) begin
          active <= 1'b0;
          done   <= 1'b1;
        end

        // Kill the lookup wave before done once a lookup was dropped
        if (drop != '0) begin
          abandoned <= 1'b1;
        end
        if (kill_request && kill_ack) begin
          kill_request <= 1'b0;
        end else if (all_clear && abandoned) begin
          kill_request <= 1'b1;
        end

        // Stop waiting for the lookups of an expired wave, whose responses are dropped
        if (abort) begin
          pending_fetch <= '0;
          pending_zero  <= '0;
          outstanding   <= '0;
          abandoned     <= 1'b0;
          kill_request  <= 1'b0;
        end
      end
    end
  end

  // Graphs whose lookups are dropped, kept with the tables until a load replaces them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      dropped[table_q] <= dropped[table_q] | drop;
      if (table_load) begin
        dropped[table_load_buf] <= '0;
      end
    end
  end

  // Backoff after a refusal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backoff <= '0;
    end else if (rsp_valid && (rsp_status == CACHE_REFUSED)) begin
      backoff <= BACKOFF_W'(BACKOFF_CYCLES);
    end else if (backoff != '0) begin
      backoff <= backoff - 1'b1;
    end
  end

  // Overflow and fill errors of the graph owning the slot, with the failed table read's
  // address. A fill error is shown from its response until the fetch is done. An aborted
  // fetch reports neither, because its wave's context may already hold the next wave when
  // it ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
      error    <= '0;
      code     <= '{default: ERR_NONE};
      detail   <= '{default: '0};
    end else if (start || abort || done) begin
      overflow <= '0;
      error    <= '0;
      code     <= '{default: ERR_NONE};
      detail   <= '{default: '0};
    end else begin
      if (response_ok && rsp_overflow) begin
        overflow[response_owner] <= 1'b1;
      end
      if (drop[response_owner]) begin
        error[response_owner]  <= 1'b1;
        code[response_owner]   <= (rsp_status == CACHE_SLVERR) ? ERR_FILL_SLVERR : ERR_FILL_DECERR;
        detail[response_owner] <= rsp_addr;
      end
    end
  end

  // Slot store, both buffers, written by responses and zero words
  assign store_write = response_ok || zero_write;
  assign store_write_address = response_ok ?
      {store_q, response_slot, SLOT_WORD_W'(rsp_word - offset)} :
      {store_q, zero_slot, zero_word};
  assign store_write_data = response_ok ? rsp_data : '0;

  pgn_ram_1r1w #(
      .WORDS(SLOT_STORE_WORDS),
      .WIDTH(WORD_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (piece_req_valid),
      .raddr({piece_req_buf, piece_req_slot, piece_req_chunk[CHUNK_IDX_W-1:1]}),
      .rdata(store_rdata),
      .wen  (store_write),
      .waddr(store_write_address),
      .wdata(store_write_data)
  );

  // Piece reads, the chunk's half of the word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid     <= 1'b0;
      piece_rsp_valid <= 1'b0;
    end else begin
      piece_valid     <= piece_req_valid;
      piece_rsp_valid <= piece_valid;
    end
  end

  always_ff @(posedge clk) begin
    piece_high <= piece_req_chunk[0];
    if (piece_valid) begin
      piece_rsp_data <= piece_high ? store_rdata[CHUNK_W+:CHUNK_W] : store_rdata[CHUNK_W-1:0];
    end
  end

endmodule
