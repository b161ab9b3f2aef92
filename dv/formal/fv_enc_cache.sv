// Encoding cache lookup and MSHR properties

module fv_enc_cache
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter int unsigned PORTS        = NUM_ENGINES,
    // Bounded-response environment and the answer bound it gives
    parameter bit          ANSWER       = 1'b0,
    parameter int unsigned FILL_BEATS   = 2,
    parameter int unsigned FILL_LIMIT   = 4,
    parameter int unsigned STALL_LIMIT  = 0,
    parameter int unsigned ANSWER_BOUND = 11,
    // Read tokens at the proof size
    parameter int unsigned TOKENS       = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic           [        PORTS-1:0]               req_valid,
    input cache_request_t [        PORTS-1:0]               request,
    input cache_table_t   [PROGRAM_SLOTS-1:0]               tables,
    input logic                                             job_epoch_start,
    input logic           [      EPOCH_W-1:0]               job_epoch,
    input logic                                             hit_take,
    input logic           [        PORTS-1:0]               refuse_take,
    input logic           [        PORTS-1:0][WAVE_IDS-1:0] wave_dead,
    input logic                                             mem_req_ready,
    input logic                                             beat_valid,
    input logic           [       MSHR_W-1:0]               beat_mshr,
    input logic           [      TOKEN_W-1:0]               beat_token,
    input logic           [    ROW_SEL_W-1:0]               beat_row,
    input logic           [   ACC_BEAT_W-1:0]               beat_index,
    input logic           [              1:0]               beat_resp,
    input logic           [  CACHE_MSHRS-1:0]               acc_busy,
    input logic                                             fill_done_valid,
    input logic           [       MSHR_W-1:0]               fill_done_mshr,
    input logic                                             install_start,
    input logic           [       MSHR_W-1:0]               install_start_mshr,
    input logic                                             install_end,
    input logic           [       MSHR_W-1:0]               install_end_mshr,
    input logic                                             deliver_take,
    input logic           [       MSHR_W-1:0]               deliver_take_mshr,
    input logic           [        PORTS-1:0]               error_take
);

  localparam int unsigned RefuseWidth = $clog2(REFUSE_DEPTH + 1);

  logic          [          PORTS-1:0]                   req_ready;
  logic          [        EPOCH_W-1:0]                   current_epoch;
  logic                                                  epoch_start;
  logic                                                  alloc_valid;
  logic          [         MSHR_W-1:0]                   alloc_mshr;
  logic          [        ENTRY_W-1:0]                   alloc_entry;
  cache_key_t                                            alloc_key;
  fill_plan_t                                            alloc_plan;
  logic                                                  merge_valid;
  logic          [         MSHR_W-1:0]                   merge_mshr;
  logic          [         PORT_W-1:0]                   waiter_port;
  waiter_t                                               waiter;
  logic                                                  hit_valid;
  hit_job_t                                              hit_job;
  logic                                                  refuse_valid;
  logic          [         PORT_W-1:0]                   refuse_port;
  logic          [   WAITER_TAG_W-1:0]                   refuse_tag;
  logic          [          PORTS-1:0]                   refuse_sent;
  logic          [    CACHE_MSHRS-1:0]                   mshr_busy;
  logic          [    CACHE_MSHRS-1:0]                   mshr_free;
  logic          [    CACHE_MSHRS-1:0]                   mshr_closed;
  logic          [    CACHE_MSHRS-1:0]                   mshr_mergeable;
  cache_key_t    [    CACHE_MSHRS-1:0]                   mshr_key;
  fill_plan_t    [    CACHE_MSHRS-1:0]                   mshr_plan;
  logic          [    CACHE_MSHRS-1:0][     ENTRY_W-1:0] mshr_entry;
  logic          [    CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiting;
  logic          [    CACHE_MSHRS-1:0][      PORT_W-1:0] mshr_first_port;
  waiter_t       [    CACHE_MSHRS-1:0]                   mshr_first_waiter;
  logic          [        ENTRIES-1:0]                   entry_locked;
  logic          [    CACHE_MSHRS-1:0]                   install_ready;
  logic          [    CACHE_MSHRS-1:0]                   deliver_ready;
  logic                                                  set_valid;
  logic          [        ENTRY_W-1:0]                   set_valid_entry;
  logic          [          PORTS-1:0]                   error_valid;
  logic          [          PORTS-1:0][WAITER_TAG_W-1:0] error_tag;
  cache_status_e [          PORTS-1:0]                   error_status;
  logic          [          PORTS-1:0][ BEAT_ADDR_W-1:0] error_addr;
  fill_tag_t                                             beat_tag;
  logic                                                  beat_live;
  logic                                                  mem_req_valid;
  logic          [    BEAT_ADDR_W-1:0]                   mem_req_addr;
  logic          [MEM_REQ_BEATS_W-1:0]                   mem_req_beats;
  logic          [      MEM_TAG_W-1:0]                   mem_req_tag;
  logic                                                  beat_final;
  logic          [    HIT_COUNT_W-1:0]                   hit_count;
  logic                                                  hit_pop;
  logic                                                  lookup_event;
  logic                                                  hit_event;
  logic                                                  miss_event;
  logic                                                  merge_event;
  // Starts low in a proof, and the first reset sets it
  logic                                                  started = 1'b0;

  pgn_enc_cache_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .request(request),
      .tables(tables),
      .epoch_start(epoch_start),
      .mshr_busy(mshr_busy),
      .mshr_free(mshr_free),
      .mshr_mergeable(mshr_mergeable),
      .mshr_closed(mshr_closed),
      .mshr_key(mshr_key),
      .mshr_waiting(mshr_waiting),
      .entry_locked(entry_locked),
      .alloc_valid(alloc_valid),
      .alloc_mshr(alloc_mshr),
      .alloc_entry(alloc_entry),
      .alloc_key(alloc_key),
      .alloc_plan(alloc_plan),
      .merge_valid(merge_valid),
      .merge_mshr(merge_mshr),
      .waiter_port(waiter_port),
      .waiter(waiter),
      .hit_valid(hit_valid),
      .hit_job(hit_job),
      .refuse_valid(refuse_valid),
      .refuse_port(refuse_port),
      .refuse_tag(refuse_tag),
      .hit_pop(hit_pop),
      .refuse_sent(refuse_sent),
      .set_valid(set_valid),
      .set_valid_entry(set_valid_entry),
      .lookup_event(lookup_event),
      .hit_event(hit_event),
      .miss_event(miss_event),
      .merge_event(merge_event)
  );

  pgn_enc_cache_mshr #(
      .TOKENS(TOKENS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_mshr(alloc_mshr),
      .alloc_entry(alloc_entry),
      .alloc_key(alloc_key),
      .alloc_plan(alloc_plan),
      .merge_valid(merge_valid),
      .merge_mshr(merge_mshr),
      .waiter_port(waiter_port),
      .waiter(waiter),
      .current_epoch(current_epoch),
      .epoch_start(epoch_start),
      .hit_count(hit_count),
      .hit_pop(hit_pop),
      .wave_dead(wave_dead),
      .mshr_busy(mshr_busy),
      .mshr_free(mshr_free),
      .mshr_closed(mshr_closed),
      .mshr_mergeable(mshr_mergeable),
      .mshr_key(mshr_key),
      .mshr_plan(mshr_plan),
      .mshr_entry(mshr_entry),
      .mshr_waiting(mshr_waiting),
      .mshr_first_port(mshr_first_port),
      .mshr_first_waiter(mshr_first_waiter),
      .entry_locked(entry_locked),
      .install_ready(install_ready),
      .deliver_ready(deliver_ready),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_addr(mem_req_addr),
      .mem_req_beats(mem_req_beats),
      .mem_req_tag(mem_req_tag),
      .arrive_valid(beat_valid),
      .arrive_tag(beat_tag),
      .arrive_beat(beat_index),
      .arrive_resp(axi_resp_e'(beat_resp)),
      .arrive_live(beat_live),
      .beat_final(beat_final),
      .acc_busy(acc_busy),
      .fill_done_valid(fill_done_valid),
      .fill_done_mshr(fill_done_mshr),
      .install_start(install_start),
      .install_start_mshr(install_start_mshr),
      .install_end(install_end),
      .install_end_mshr(install_end_mshr),
      .deliver_take(deliver_take),
      .deliver_take_mshr(deliver_take_mshr),
      .set_valid(set_valid),
      .set_valid_entry(set_valid_entry),
      .error_valid(error_valid),
      .error_tag(error_tag),
      .error_status(error_status),
      .error_addr(error_addr),
      .error_take(error_take)
  );

  assign beat_tag = '{token: beat_token, mshr: beat_mshr, row: beat_row};

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Epoch, as the configuration keeps it
  assign epoch_start = rst_n && job_epoch_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_epoch <= '0;
    end else if (job_epoch_start) begin
      current_epoch <= job_epoch;
    end
  end

  // Hit and refusal queues, as counts
  logic [PORTS-1:0][RefuseWidth-1:0] refused;

  assign hit_pop = hit_take && (hit_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_count <= '0;
    end else begin
      hit_count <= hit_count + HIT_COUNT_W'(hit_valid) - HIT_COUNT_W'(hit_pop);
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_refused
    assign refuse_sent[port] = refuse_take[port] && (refused[port] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refused[port] <= '0;
      end else begin
        refused[port] <= refused[port] +
            RefuseWidth'(refuse_valid && (refuse_port == PORT_W'(port))) -
            RefuseWidth'(refuse_sent[port]);
      end
    end
  end

  // Fill and sequencer. Beats arrive only for a fill that still expects them, a fill
  // ends after its last beat, one install runs at a time, and a delivery or an error
  // answer goes to a waiting port.
  logic installing;

  always_comb begin
    installing = 1'b0;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (u_mshr.phase_q[mshr] == MSHR_INSTALL) begin
        installing = 1'b1;
      end
    end
  end

  m_beat :
  assume property (@(posedge clk) !beat_live ||
                   (u_mshr.received_q[beat_mshr] < mshr_plan[beat_mshr].beats));

  // A fill's last beat leaves the accumulator pipeline as the fill ends
  m_fill_done_busy :
  assume property (@(posedge clk) !fill_done_valid || acc_busy[fill_done_mshr]);

  m_fill_done :
  assume property (@(posedge clk) !fill_done_valid ||
                   ((u_mshr.phase_q[fill_done_mshr] == MSHR_FILL) &&
                    (u_mshr.received_q[fill_done_mshr] == mshr_plan[fill_done_mshr].beats) &&
                    !(beat_valid && (beat_mshr == fill_done_mshr))));

  m_install_start :
  assume property (@(posedge clk) !install_start ||
                   (install_ready[install_start_mshr] && !installing));

  m_install_end :
  assume property (@(posedge clk) !install_end ||
                   (u_mshr.phase_q[install_end_mshr] == MSHR_INSTALL));

  m_deliver :
  assume property (@(posedge clk) !deliver_take ||
                   (deliver_ready[deliver_take_mshr] && (mshr_waiting[deliver_take_mshr] != '0)));

  for (genvar port = 0; port < PORTS; port++) begin : g_error_take
    m_error_take :
    assume property (@(posedge clk) !error_take[port] || error_valid[port]);
  end

  // Memory: beats asked under each token at the request port and not yet returned, and
  // the MSHR that asked. A beat answers a read that was asked. The bounded-response
  // environment sends only beats of fills still reading, as it did before tokens.
  logic [TOKENS-1:0][FILL_BEATS_W:0] asked;
  logic [TOKENS-1:0][MSHR_W-1:0] asked_mshr;
  fill_tag_t issued_tag;

  assign issued_tag = fill_tag_t'(mem_req_tag[$bits(fill_tag_t)-1:0]);

  for (genvar token = 0; token < TOKENS; token++) begin : g_asked
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        asked[token] <= '0;
      end else begin
        asked[token] <= asked[token] + ((mem_req_valid && mem_req_ready &&
                                         (issued_tag.token == TOKEN_W'(token))) ?
            (FILL_BEATS_W + 1)'(mem_req_beats) : '0) -
            (FILL_BEATS_W + 1)'(beat_valid && (beat_token == TOKEN_W'(token)));
      end
      if (mem_req_valid && mem_req_ready && (issued_tag.token == TOKEN_W'(token))) begin
        asked_mshr[token] <= issued_tag.mshr;
      end
    end
  end

  m_token_range :
  assume property (@(posedge clk) !beat_valid || (32'(beat_token) < TOKENS));

  if (ANSWER) begin : g_live_beats
    m_beat_live :
    assume property (@(posedge clk) !beat_valid || beat_live);
  end else begin : g_asked_beats
    m_beat_asked :
    assume property (@(posedge clk) !beat_valid ||
                     ((asked[beat_token] != '0) && (asked_mshr[beat_token] == beat_mshr)));
  end

  // Waiters as the proof sees them, by MSHR and port, with the wave of each
  logic       [CACHE_MSHRS-1:0][PORTS-1:0]                   pending;
  logic       [CACHE_MSHRS-1:0][PORTS-1:0][WAITER_TAG_W-1:0] pending_tag;
  logic       [CACHE_MSHRS-1:0][PORTS-1:0]                   delivered;
  logic       [CACHE_MSHRS-1:0][PORTS-1:0]                   errored;
  logic       [CACHE_MSHRS-1:0][PORTS-1:0]                   dropped;
  logic       [CACHE_MSHRS-1:0][PORTS-1:0]                   joined;
  logic       [CACHE_MSHRS-1:0]                              filling;
  logic       [CACHE_MSHRS-1:0]                              closed;
  logic       [CACHE_MSHRS-1:0]                              current;
  logic       [    ENTRIES-1:0]                              entry_current;
  cache_key_t [    ENTRIES-1:0]                              entry_key;

  always_comb begin
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        delivered[mshr][port] = deliver_take && (deliver_take_mshr == MSHR_W'(mshr)) &&
            (mshr_first_port[mshr] == PORT_W'(port));
        errored[mshr][port] = error_take[port] && (u_mshr.error_mshr[port] == MSHR_W'(mshr));
        dropped[mshr][port] = pending[mshr][port] &&
            wave_dead[port][pending_tag[mshr][port][WAITER_TAG_W-1-:CACHE_WAVE_W]];
        joined[mshr][port] = (alloc_valid && (alloc_mshr == MSHR_W'(mshr)) ||
                              merge_valid && (merge_mshr == MSHR_W'(mshr))) &&
            (waiter_port == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      filling <= '0;
      closed  <= '0;
      current <= '0;
    end else begin
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        logic [PORTS-1:0] left;
        left = pending[mshr] & ~(delivered[mshr] | errored[mshr] | dropped[mshr]);

        // A dropped waiter closes its fill, and a fill left without waiters is orphaned. A
        // stale fill whose epoch is current again is closed too.
        if (dropped[mshr] != '0 || (filling[mshr] && (left == '0)) ||
            (!current[mshr] && (mshr_key[mshr].epoch == current_epoch))) begin
          closed[mshr] <= 1'b1;
        end
        // A fill ends with its last beat, or as soon as an orphan has no beat left in the
        // accumulator
        if (fill_done_valid && (fill_done_mshr == MSHR_W'(mshr))) begin
          filling[mshr] <= 1'b0;
        end
        if (filling[mshr] && (pending[mshr] == '0) && !acc_busy[mshr] &&
            !(beat_live && (beat_mshr == MSHR_W'(mshr)))) begin
          filling[mshr] <= 1'b0;
        end
        if (epoch_start) begin
          current[mshr] <= 1'b0;
        end
        if (alloc_valid && (alloc_mshr == MSHR_W'(mshr))) begin
          closed[mshr]  <= 1'b0;
          filling[mshr] <= (alloc_plan.beats != '0);
          current[mshr] <= !epoch_start && (alloc_key.epoch == current_epoch);
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (joined[mshr][port]) begin
            left[port] = 1'b1;
            pending_tag[mshr][port] <= waiter.tag;
          end
        end
        pending[mshr] <= left;
      end
    end
  end

  // Entries that hold a current table generation, and the key of the fill that
  // installed each
  always_ff @(posedge clk) begin
    if (!rst_n || epoch_start) begin
      entry_current <= '0;
    end else begin
      if (install_end && current[install_end_mshr]) begin
        entry_current[mshr_entry[install_end_mshr]] <= 1'b1;
        entry_key[mshr_entry[install_end_mshr]]     <= mshr_key[install_end_mshr];
      end
      if (alloc_valid) begin
        entry_current[alloc_entry] <= 1'b0;
      end
    end
  end

  // A hit returns an entry of the current table generation, installed with the lookup's
  // own key
  a_hit_current :
  assert property (@(posedge clk) !started || !rst_n || !hit_valid ||
                   (entry_current[hit_job.entry] &&
                    (entry_key[hit_job.entry] == u_lookup.l2_key)));

  // Lemmas: a valid way holds the key of the fill that installed it, the compare stage's
  // copy of a valid way's tag is up to date, and a fill's locked way carries its key
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    l_entry_valid :
    assert property (@(posedge clk) !started || !rst_n || !u_lookup.valid_q[entry] ||
                     (entry_current[entry] && (u_lookup.tags_q[entry] == entry_key[entry])));
  end

  for (genvar way = 0; way < CACHE_WAYS; way++) begin : g_way
    l_snapshot :
    assert property (@(posedge clk) !started || !rst_n || !u_lookup.l2_valid ||
                     !u_lookup.valid_q[{u_lookup.l2_set, WAY_W'(way)}] ||
                     (u_lookup.l2_tags[way] == u_lookup.tags_q[{u_lookup.l2_set, WAY_W'(way)}]));
  end

  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_lock
    l_locked_key :
    assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                     u_mshr.orphan_q[mshr] ||
                     (u_lookup.tags_q[mshr_entry[mshr]] == mshr_key[mshr]));
  end

  // Lemma: the MSHR's copy of each waiter's tag matches the proof's
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_tag
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      l_tag_copy :
      assert property (@(posedge clk) !started || !rst_n || !pending[mshr][port] ||
                       (u_mshr.waiters_q[mshr][port].tag == pending_tag[mshr][port]));
    end
  end

  // Lemmas: the proof's fill and closed flags match the MSHR's, a busy fill is current
  // exactly when the MSHR has not marked it stale, and only a fill that is still
  // reading and has no waiter left is an orphan
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_state
    l_current :
    assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                     (current[mshr] == !u_mshr.stale_q[mshr]));

    l_fill_copy :
    assert property (@(posedge clk) !started || !rst_n ||
                     (filling[mshr] == (u_mshr.phase_q[mshr] == MSHR_FILL)) &&
                     (!mshr_busy[mshr] ||
                      (closed[mshr] == (u_mshr.closed_q[mshr] || u_mshr.orphan_q[mshr]))));

    l_orphan_filling :
    assert property (@(posedge clk) !started || !rst_n ||
                     (u_mshr.orphan_q[mshr] ==
                      ((u_mshr.phase_q[mshr] == MSHR_FILL) && (mshr_waiting[mshr] == '0))));
  end

  // Lemma: no two open fills share a key
  logic [CACHE_MSHRS-1:0] open_fill;

  assign open_fill = mshr_busy & ~u_mshr.closed_q & ~u_mshr.orphan_q;

  for (genvar first = 0; first < CACHE_MSHRS; first++) begin : g_unique
    for (genvar second = first + 1; second < CACHE_MSHRS; second++) begin : g_other
      l_key_unique :
      assert property (@(posedge clk) !started || !rst_n || !open_fill[first] ||
                       !open_fill[second] || (mshr_key[first] != mshr_key[second]));
    end
  end

  // A waiter joins only a free place, is answered at most once with its own tag, and
  // keeps its MSHR busy and its waiting bit set until answered or dropped
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_mshr
    a_join_free :
    assert property (@(posedge clk) !started || !rst_n ||
                     !(alloc_valid && (alloc_mshr == MSHR_W'(mshr))) ||
                     (pending[mshr] == '0));

    a_held :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((mshr_waiting[mshr] == pending[mshr]) &&
                      ((pending[mshr] == '0) || mshr_busy[mshr])));

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      a_merge_free :
      assert property (@(posedge clk) !started || !rst_n || !joined[mshr][port] ||
                       !pending[mshr][port]);

      a_delivered_once :
      assert property (@(posedge clk) !started || !rst_n || !delivered[mshr][port] ||
                       (pending[mshr][port] &&
                        (mshr_first_waiter[mshr].tag == pending_tag[mshr][port])));

      a_errored_once :
      assert property (@(posedge clk) !started || !rst_n || !errored[mshr][port] ||
                       (pending[mshr][port] &&
                        (error_tag[port] == pending_tag[mshr][port])));
    end

    // A closed or orphaned fill takes no merge and matches no lookup
    a_closed_no_merge :
    assert property (@(posedge clk) !started || !rst_n ||
                     !(merge_valid && (merge_mshr == MSHR_W'(mshr))) || !closed[mshr]);

    a_closed_no_match :
    assert property (@(posedge clk) !started || !rst_n || !u_lookup.mshr_match[mshr] ||
                     !closed[mshr]);

    // A fill closed by the end of its install, in the last cycle too, makes no entry valid
    a_closed_no_install :
    assert property (@(posedge clk) !started || !rst_n ||
                     !(set_valid && (install_end_mshr == MSHR_W'(mshr))) ||
                     (!closed[mshr] && (dropped[mshr] == '0)));

    // A lookup of the current epoch merges only into a fill of the current generation,
    // whatever epochs started since the fill was allocated
    a_merge_current :
    assert property (@(posedge clk) !started || !rst_n ||
                     !(merge_valid && (merge_mshr == MSHR_W'(mshr))) ||
                     (mshr_key[mshr].epoch != current_epoch) || current[mshr]);
  end

  // An orphan with no beat left in the accumulator is idle at the next edge
  logic [CACHE_MSHRS-1:0] releasable;

  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_release
    always_ff @(posedge clk) begin
      releasable[mshr] <= started && rst_n && u_mshr.orphan_q[mshr] && !acc_busy[mshr] &&
          !(beat_live && (beat_mshr == MSHR_W'(mshr)));
    end

    a_orphan_freed :
    assert property (@(posedge clk) !started || !rst_n || !releasable[mshr] || !mshr_busy[mshr]);
  end

  if (!ANSWER) begin : g_tokens
    // A new fill takes a token with no beat asked at the memory or in the request pipeline,
    // so no late beat of a freed fill is counted for it
    a_token_clear :
    assert property (@(posedge clk) !started || !rst_n || !alloc_valid ||
                     ((asked[u_mshr.free_token] == '0) &&
                      !(u_mshr.select_valid && (u_mshr.select_tag.token == u_mshr.free_token)) &&
                      !(u_mshr.stage_valid && (u_mshr.stage_tag.token == u_mshr.free_token)) &&
                      !(mem_req_valid && (issued_tag.token == u_mshr.free_token))));

    // A beat counts for a fill only under the fill's own token, and every beat of that
    // token was asked by the fill
    a_late_dropped :
    assert property (@(posedge clk) !started || !rst_n || !beat_live ||
                     ((u_mshr.phase_q[beat_mshr] == MSHR_FILL) &&
                      (u_mshr.token_q[beat_mshr] == beat_token) &&
                      u_mshr.token_held[beat_token]));

    // Lemmas: each token owes the beats asked at the memory and those of the requests in
    // the pipeline, a busy MSHR's token is its own, and the memory's reads of a held token
    // were asked by its MSHR
    for (genvar token = 0; token < TOKENS; token++) begin : g_owed
      l_owed :
      assert property (@(posedge clk) !started || !rst_n ||
                       ((32'(u_mshr.owed_q[token]) == 32'(asked[token]) +
                         ((u_mshr.select_valid && (u_mshr.select_tag.token == TOKEN_W'(token))) ?
                          32'(u_mshr.select_beats) : 0) +
                         ((u_mshr.stage_valid && (u_mshr.stage_tag.token == TOKEN_W'(token))) ?
                          32'(u_mshr.stage_beats) : 0) +
                         ((mem_req_valid && (issued_tag.token == TOKEN_W'(token))) ?
                          32'(mem_req_beats) : 0)) &&
                        (32'(u_mshr.owed_q[token]) <= GROUP_ATTRS * CACHE_ENTRY_WORDS)));
    end

    for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_token_owner
      l_token_range :
      assert property (@(posedge clk) !started || !rst_n || (32'(u_mshr.token_q[mshr]) < TOKENS));

      l_asked_owner :
      assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                       (asked[u_mshr.token_q[mshr]] == '0) ||
                       (asked_mshr[u_mshr.token_q[mshr]] == MSHR_W'(mshr)));

      // Lemma: a fill that reads has received, owes or has picked every beat of the rows
      // it picked
      l_fill_beats :
      assert property (@(posedge clk) !started || !rst_n ||
                       (u_mshr.phase_q[mshr] != MSHR_FILL) ||
                       ((32'(u_mshr.received_q[mshr]) + 32'(u_mshr.owed_q[u_mshr.token_q[mshr]]) +
                         ((u_mshr.pick_valid && (u_mshr.pick_mshr == MSHR_W'(mshr))) ?
                          32'(mshr_plan[mshr].row_beats) : 0)) ==
                        32'(u_mshr.requested_q[mshr]) * 32'(mshr_plan[mshr].row_beats)));

      l_plan :
      assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                       ((32'(mshr_plan[mshr].beats) ==
                         32'(mshr_plan[mshr].rows) * 32'(mshr_plan[mshr].row_beats)) &&
                        ((mshr_plan[mshr].row_beats != '0) || (mshr_plan[mshr].rows == '0))));

      l_plan_size :
      assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                       ((32'(mshr_plan[mshr].rows) <= GROUP_ATTRS) &&
                        (32'(mshr_plan[mshr].row_beats) <= CACHE_ENTRY_WORDS)));

      l_requested :
      assert property (@(posedge clk) !started || !rst_n ||
                       (u_mshr.phase_q[mshr] != MSHR_FILL) ||
                       ((u_mshr.requested_q[mshr] <= mshr_plan[mshr].rows) &&
                        (u_mshr.received_q[mshr] <= mshr_plan[mshr].beats) &&
                        (mshr_plan[mshr].beats != '0)));

      l_stage_owner :
      assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                       ((!u_mshr.select_valid ||
                         (u_mshr.select_tag.token != u_mshr.token_q[mshr]) ||
                         (u_mshr.select_tag.mshr == MSHR_W'(mshr))) &&
                        (!u_mshr.stage_valid ||
                         (u_mshr.stage_tag.token != u_mshr.token_q[mshr]) ||
                         (u_mshr.stage_tag.mshr == MSHR_W'(mshr))) &&
                        (!mem_req_valid || (issued_tag.token != u_mshr.token_q[mshr]) ||
                         (issued_tag.mshr == MSHR_W'(mshr)))));

      l_pick_busy :
      assert property (@(posedge clk) !started || !rst_n || !u_mshr.pick_valid ||
                       (u_mshr.phase_q[u_mshr.pick_mshr] == MSHR_FILL));

      for (genvar other = mshr + 1; other < CACHE_MSHRS; other++) begin : g_other
        l_token_unique :
        assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                         !mshr_busy[other] || (u_mshr.token_q[mshr] != u_mshr.token_q[other]));
      end
    end

    l_stage_size :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((!u_mshr.select_valid || ((u_mshr.select_beats != '0) &&
                                                (32'(u_mshr.select_beats) <= CACHE_ENTRY_WORDS))) &&
                      (!u_mshr.stage_valid || ((u_mshr.stage_beats != '0) &&
                                               (32'(u_mshr.stage_beats) <= CACHE_ENTRY_WORDS))) &&
                      (!mem_req_valid || ((mem_req_beats != '0) &&
                                          (32'(mem_req_beats) <= CACHE_ENTRY_WORDS)))));

    // Reach a late beat while its MSHR reads again under another token
    c_late_beat :
    cover property (@(posedge clk) started && rst_n && beat_valid && !beat_live &&
                    (u_mshr.phase_q[beat_mshr] == MSHR_FILL));
  end

  // Every waiter answered within a bound, once the environment answers within its own
  if (ANSWER) begin : g_answer
    localparam int unsigned AgeWidth = $clog2(ANSWER_BOUND + 2);
    localparam int unsigned FillWidth = $clog2(FILL_LIMIT + 1);
    localparam int unsigned StallWidth = $clog2(STALL_LIMIT + 2);

    // Limit fills to a few beats
    m_fill_beats :
    assume property (@(posedge clk) !alloc_valid || (alloc_plan.beats <= FILL_BEATS));

    // Memory: a fill's read ends, with data or an error, within FILL_LIMIT cycles
    logic [CACHE_MSHRS-1:0][FillWidth-1:0] fill_age;

    for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_fill
      always_ff @(posedge clk) begin
        if (!rst_n || (alloc_valid && (alloc_mshr == MSHR_W'(mshr)))) begin
          fill_age[mshr] <= '0;
        end else if ((u_mshr.phase_q[mshr] == MSHR_FILL) && (fill_age[mshr] != FILL_LIMIT)) begin
          fill_age[mshr] <= fill_age[mshr] + 1'b1;
        end
      end

      m_fill_ends :
      assume property (@(posedge clk) !started || !rst_n ||
                       (u_mshr.phase_q[mshr] != MSHR_FILL) || (fill_age[mshr] != FILL_LIMIT) ||
                       (fill_done_valid && (fill_done_mshr == MSHR_W'(mshr))));
    end

    // Sequencer, hit queue and error answers: none waits more than STALL_LIMIT cycles
    // while it has work
    logic [CACHE_MSHRS-1:0] waiting_any;
    logic [PORTS+3:0] stall_work;
    logic [PORTS+3:0] stall_serve;
    logic [PORTS+3:0][StallWidth-1:0] stall;

    assign stall_work[0]  = (hit_count != '0);
    assign stall_serve[0] = hit_take;
    assign stall_work[1]  = (install_ready != '0) && !installing;
    assign stall_serve[1] = install_start;
    assign stall_work[2]  = installing;
    assign stall_serve[2] = install_end;
    assign stall_work[3]  = ((deliver_ready & waiting_any) != '0);
    assign stall_serve[3] = deliver_take;

    for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_waiting
      assign waiting_any[mshr] = (mshr_waiting[mshr] != '0);
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_error_work
      assign stall_work[4+port]  = error_valid[port];
      assign stall_serve[4+port] = error_take[port];
    end

    for (genvar index = 0; index < PORTS + 4; index++) begin : g_stall
      always_ff @(posedge clk) begin
        if (!rst_n || !stall_work[index] || stall_serve[index]) begin
          stall[index] <= '0;
        end else begin
          stall[index] <= stall[index] + 1'b1;
        end
      end

      m_stall :
      assume property (@(posedge clk) !started || !rst_n || !stall_work[index] ||
                       stall_serve[index] || (stall[index] < STALL_LIMIT));
    end

    // Lemmas: the hit queue holds no more than its depth, hits queued before an
    // allocation are still in it, and the counters stay within their limits
    l_hit_count :
    assert property (@(posedge clk) !started || !rst_n || (hit_count <= HIT_QUEUE_DEPTH));

    for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_barrier
      l_barrier :
      assert property (@(posedge clk) !started || !rst_n || !mshr_busy[mshr] ||
                       (u_mshr.barrier_q[mshr] <= hit_count));

      l_fill_age :
      assert property (@(posedge clk) !started || !rst_n || (fill_age[mshr] <= FILL_LIMIT));
    end

    for (genvar index = 0; index < PORTS + 4; index++) begin : g_stall_limit
      l_stall :
      assert property (@(posedge clk) !started || !rst_n || (stall[index] <= STALL_LIMIT));
    end

    // Cycles each waiter has been pending, from the cycle after it joined
    logic [CACHE_MSHRS-1:0][PORTS-1:0][AgeWidth-1:0] age;

    for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_age
      for (genvar port = 0; port < PORTS; port++) begin : g_port
        always_ff @(posedge clk) begin
          if (!rst_n || joined[mshr][port]) begin
            age[mshr][port] <= '0;
          end else if (pending[mshr][port] && (age[mshr][port] != ANSWER_BOUND + 1)) begin
            age[mshr][port] <= age[mshr][port] + 1'b1;
          end
        end

        // Lemma: a waiter of a fill that still reads joined no earlier than its allocation
        l_age_fill :
        assert property (@(posedge clk) !started || !rst_n || !pending[mshr][port] ||
                         (u_mshr.phase_q[mshr] != MSHR_FILL) ||
                         (age[mshr][port] <= fill_age[mshr]));

        // A waiter is answered or dropped within ANSWER_BOUND cycles
        a_answered :
        assert property (@(posedge clk) !started || !rst_n || !pending[mshr][port] ||
                         (age[mshr][port] < ANSWER_BOUND));

        // Reach an error answer and, on the last port, which is delivered last, a
        // delivery at the bound, to show the environment allows them
        c_error_answer :
        cover property (@(posedge clk) started && rst_n && errored[mshr][port]);

        if (port == PORTS - 1) begin : g_last
          c_late_delivery :
          cover property (@(posedge clk) started && rst_n && delivered[mshr][port] &&
                          (age[mshr][port] == ANSWER_BOUND - 1));
        end
      end
    end
  end

endmodule
