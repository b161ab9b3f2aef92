// Encoding cache miss status registers

module pgn_enc_cache_mshr
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter  int unsigned PORTS          = NUM_ENGINES,
    parameter  int unsigned TOKENS         = FILL_TOKENS,
    localparam int unsigned PortIndexWidth = $clog2(PORTS)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Allocation and merge
    input  logic                                                  alloc_valid,
    input  logic          [         MSHR_W-1:0]                   alloc_mshr,
    input  logic          [        ENTRY_W-1:0]                   alloc_entry,
    input  cache_key_t                                            alloc_key,
    input  fill_plan_t                                            alloc_plan,
    input  logic                                                  merge_valid,
    input  logic          [         MSHR_W-1:0]                   merge_mshr,
    input  logic          [         PORT_W-1:0]                   waiter_port,
    input  waiter_t                                               waiter,
    // Epoch
    input  logic          [        EPOCH_W-1:0]                   current_epoch,
    input  logic                                                  epoch_start,
    // Hit queue
    input  logic          [    HIT_COUNT_W-1:0]                   hit_count,
    input  logic                                                  hit_pop,
    // Waves that expired, per port
    input  logic          [          PORTS-1:0][    WAVE_IDS-1:0] wave_dead,
    // State
    output logic          [    CACHE_MSHRS-1:0]                   mshr_busy,
    output logic          [    CACHE_MSHRS-1:0]                   mshr_free,
    output logic          [    CACHE_MSHRS-1:0]                   mshr_closed,
    output logic          [    CACHE_MSHRS-1:0]                   mshr_mergeable,
    output cache_key_t    [    CACHE_MSHRS-1:0]                   mshr_key,
    output fill_plan_t    [    CACHE_MSHRS-1:0]                   mshr_plan,
    output logic          [    CACHE_MSHRS-1:0][     ENTRY_W-1:0] mshr_entry,
    output logic          [    CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiting,
    output logic          [    CACHE_MSHRS-1:0][      PORT_W-1:0] mshr_first_port,
    output waiter_t       [    CACHE_MSHRS-1:0]                   mshr_first_waiter,
    output logic          [        ENTRIES-1:0]                   entry_locked,
    output logic          [    CACHE_MSHRS-1:0]                   install_ready,
    output logic          [    CACHE_MSHRS-1:0]                   deliver_ready,
    // Memory read requests
    output logic                                                  mem_req_valid,
    input  logic                                                  mem_req_ready,
    output logic          [    BEAT_ADDR_W-1:0]                   mem_req_addr,
    output logic          [MEM_REQ_BEATS_W-1:0]                   mem_req_beats,
    output logic          [      MEM_TAG_W-1:0]                   mem_req_tag,
    // Response beats, of a current fill or late
    input  logic                                                  arrive_valid,
    input  fill_tag_t                                             arrive_tag,
    input  logic          [     ACC_BEAT_W-1:0]                   arrive_beat,
    input  axi_resp_e                                             arrive_resp,
    output logic                                                  arrive_live,
    output logic                                                  beat_final,
    input  logic          [    CACHE_MSHRS-1:0]                   acc_busy,
    input  logic                                                  fill_done_valid,
    input  logic          [         MSHR_W-1:0]                   fill_done_mshr,
    // Sequencer
    input  logic                                                  install_start,
    input  logic          [         MSHR_W-1:0]                   install_start_mshr,
    input  logic                                                  install_end,
    input  logic          [         MSHR_W-1:0]                   install_end_mshr,
    input  logic                                                  deliver_take,
    input  logic          [         MSHR_W-1:0]                   deliver_take_mshr,
    output logic                                                  set_valid,
    output logic          [        ENTRY_W-1:0]                   set_valid_entry,
    // Error responses
    output logic          [          PORTS-1:0]                   error_valid,
    output logic          [          PORTS-1:0][WAITER_TAG_W-1:0] error_tag,
    output cache_status_e [          PORTS-1:0]                   error_status,
    output logic          [          PORTS-1:0][ BEAT_ADDR_W-1:0] error_addr,
    input  logic          [          PORTS-1:0]                   error_take
);

  // State
  mshr_phase_e [ CACHE_MSHRS-1:0]                   phase_q;
  logic        [ CACHE_MSHRS-1:0]                   stale_q;
  logic        [ CACHE_MSHRS-1:0]                   orphan_q;
  logic        [ CACHE_MSHRS-1:0]                   closed_q;
  logic        [ CACHE_MSHRS-1:0]                   expiring;
  logic        [ CACHE_MSHRS-1:0]                   reused;
  logic        [ CACHE_MSHRS-1:0]                   installable;
  axi_resp_e   [ CACHE_MSHRS-1:0]                   first_error_q;
  logic        [ CACHE_MSHRS-1:0][      ROWS_W-1:0] requested_q;
  logic        [ CACHE_MSHRS-1:0][FILL_BEATS_W-1:0] received_q;
  logic        [ CACHE_MSHRS-1:0][ HIT_COUNT_W-1:0] barrier_q;
  logic        [ CACHE_MSHRS-1:0][       PORTS-1:0] waiting_q;
  waiter_t     [ CACHE_MSHRS-1:0][       PORTS-1:0] waiters_q;
  cache_key_t  [ CACHE_MSHRS-1:0]                   key_q;
  fill_plan_t  [ CACHE_MSHRS-1:0]                   plan_q;
  logic        [ CACHE_MSHRS-1:0][     ENTRY_W-1:0] entry_q;

  // Read tokens and the beats each still owes
  logic        [ CACHE_MSHRS-1:0][     TOKEN_W-1:0] token_q;
  logic        [      TOKENS-1:0][FILL_BEATS_W-1:0] owed_q;
  logic        [      TOKENS-1:0]                   token_held;
  logic        [      TOKENS-1:0]                   token_open;
  logic        [     TOKEN_W-1:0]                   free_token;
  logic                                             token_available;
  logic        [ CACHE_MSHRS-1:0]                   releasing;

  // First failed beat of each fill
  logic        [ CACHE_MSHRS-1:0][ BEAT_ADDR_W-1:0] failed_addr_q;
  logic                                             failed_first;
  logic                                             fault_valid;
  logic        [      MSHR_W-1:0]                   fault_mshr;
  logic        [ BEAT_ADDR_W-1:0]                   fault_base;
  logic        [      CODE_W-1:0]                   fault_code;
  logic        [ ROW_BEATS_W-1:0]                   fault_row_beats;
  logic        [  ACC_BEAT_W-1:0]                   fault_beat;
  logic                                             fault_sum_valid;
  logic        [      MSHR_W-1:0]                   fault_sum_mshr;
  logic        [ BEAT_ADDR_W-1:0]                   fault_sum_base;
  logic        [ROW_OFFSET_W-1:0]                   fault_sum_offset;

  // Error beat selection
  logic        [       PORTS-1:0][      MSHR_W-1:0] error_mshr;

  // Request issue
  logic        [ CACHE_MSHRS-1:0]                   issue_want;
  logic        [ CACHE_MSHRS-1:0]                   issue_grant;
  logic                                             issue_valid;
  logic        [      MSHR_W-1:0]                   issue_mshr;
  logic                                             out_can_load;
  logic                                             stage_can_load;
  logic                                             select_can_load;
  logic                                             pick_can_load;
  logic                                             pick_valid;
  logic                                             pick_drop;
  logic                                             select_load;
  logic        [      MSHR_W-1:0]                   pick_mshr;
  logic        [   ROW_SEL_W-1:0]                   pick_row;
  logic                                             select_valid;
  logic        [ BEAT_ADDR_W-1:0]                   select_base;
  logic        [      CODE_W-1:0]                   select_code;
  logic        [ ROW_BEATS_W-1:0]                   select_beats;
  fill_tag_t                                        select_tag;
  logic                                             stage_valid;
  logic        [ BEAT_ADDR_W-1:0]                   stage_base;
  logic        [ROW_OFFSET_W-1:0]                   stage_offset;
  logic        [ ROW_BEATS_W-1:0]                   stage_beats;
  fill_tag_t                                        stage_tag;

  // A beat counts only for the fill that still reads under its token. Beats of a freed
  // fill, whose MSHR may be reading again under another token, are dropped.
  assign arrive_live = arrive_valid && (phase_q[arrive_tag.mshr] == MSHR_FILL) &&
      (token_q[arrive_tag.mshr] == arrive_tag.token);
  assign beat_final = (received_q[arrive_tag.mshr] + 1'b1) == plan_q[arrive_tag.mshr].beats;

  // Per MSHR state
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_mshr
    logic              alloc_here;
    logic              merge_here;
    logic              beat_here;
    logic              done_here;
    logic [ PORTS-1:0] taken;
    logic [ PORTS-1:0] expired;
    logic [ PORTS-1:0] waiting_next;
    logic [ PORTS-1:0] first_waiting;
    logic [PORT_W-1:0] first_port;

    assign alloc_here = alloc_valid && (alloc_mshr == MSHR_W'(mshr));
    assign merge_here = merge_valid && (merge_mshr == MSHR_W'(mshr));
    assign beat_here = arrive_live && (arrive_tag.mshr == MSHR_W'(mshr));
    assign done_here = fill_done_valid && (fill_done_mshr == MSHR_W'(mshr));

    // Find the lowest waiting port, which the next delivery answers. It is kept
    // here from registers so that a delivery grant does not pass through a port
    // search on its way back into the waiting bits.
    assign first_waiting = waiting_q[mshr] & (~waiting_q[mshr] + 1'b1);

    always_comb begin
      first_port = '0;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (waiting_q[mshr][port]) begin
          first_port = PORT_W'(port);
        end
      end
    end

    assign mshr_first_port[mshr]   = first_port;
    assign mshr_first_waiter[mshr] = waiters_q[mshr][first_port];

    // Waiters answered this cycle
    always_comb begin
      taken = '0;
      if (deliver_take && (deliver_take_mshr == MSHR_W'(mshr))) begin
        taken = first_waiting;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (error_take[port] && (error_mshr[port] == MSHR_W'(mshr))) begin
          taken[port] = 1'b1;
        end

        // Drop a waiter whose wave has expired
        if (wave_dead[port][waiters_q[mshr][port].tag[WAITER_TAG_W-1-:CACHE_WAVE_W]]) begin
          taken[port] = 1'b1;
        end
      end
      waiting_next = waiting_q[mshr] & ~taken;
      if (merge_here) begin
        waiting_next[waiter_port[PortIndexWidth-1:0]] = 1'b1;
      end
    end

    // Find the waiters whose wave has expired. This stays out of the block above, which
    // takes this cycle's merge, so that the lookup's match never loops back through it.
    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        expired[port] = waiting_q[mshr][port] &&
            wave_dead[port][waiters_q[mshr][port].tag[WAITER_TAG_W-1-:CACHE_WAVE_W]];
      end
    end

    assign expiring[mshr] = (expired != '0);

    // A stale fill whose epoch has come round again must not take lookups of the new
    // generation, which carry the same epoch but read another table
    assign reused[mshr] = stale_q[mshr] && (key_q[mshr].epoch == current_epoch);

    // Free an orphan once none of its beats is left in the accumulator pipeline. Its read
    // may never return, and a late answer is dropped by its token.
    assign releasing[mshr] = orphan_q[mshr] && !acc_busy[mshr] && !beat_here;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_q[mshr]     <= MSHR_IDLE;
        stale_q[mshr]     <= 1'b0;
        orphan_q[mshr]    <= 1'b0;
        closed_q[mshr]    <= 1'b0;
        first_error_q[mshr]     <= RESP_OKAY;
        requested_q[mshr] <= '0;
        received_q[mshr]  <= '0;
        barrier_q[mshr]   <= '0;
        waiting_q[mshr]   <= '0;
      end else if (alloc_here) begin
        phase_q[mshr] <= (alloc_plan.beats == '0) ? MSHR_COMPLETE : MSHR_FILL;
        stale_q[mshr] <= epoch_start || (alloc_key.epoch != current_epoch);
        orphan_q[mshr] <= 1'b0;
        closed_q[mshr] <= 1'b0;
        first_error_q[mshr] <= RESP_OKAY;
        requested_q[mshr] <= '0;
        received_q[mshr] <= '0;
        barrier_q[mshr] <= hit_count - HIT_COUNT_W'(hit_pop);
        waiting_q[mshr] <= '0;
        waiting_q[mshr][waiter_port[PortIndexWidth-1:0]] <= 1'b1;
      end else begin
        if (epoch_start) begin
          stale_q[mshr] <= 1'b1;
        end
        if (issue_grant[mshr]) begin
          requested_q[mshr] <= requested_q[mshr] + 1'b1;
        end

        // Count beats and keep the first error, whose beat the failed address names
        if (beat_here) begin
          received_q[mshr] <= received_q[mshr] + 1'b1;
          if ((first_error_q[mshr] == RESP_OKAY) &&
              (arrive_resp == RESP_SLVERR || arrive_resp == RESP_DECERR)) begin
            first_error_q[mshr] <= arrive_resp;
          end
        end

        // Hits queued before the allocation drain ahead of the install
        if (hit_pop && barrier_q[mshr] != '0) begin
          barrier_q[mshr] <= barrier_q[mshr] - 1'b1;
        end

        waiting_q[mshr] <= waiting_next;

        // Close the fill to lookups once a waiter's wave has gone, as its read may never
        // return, or once its epoch is reused
        if (expiring[mshr] || reused[mshr]) begin
          closed_q[mshr] <= 1'b1;
        end

        // A fill left without waiters matches no lookup and reads no further row
        if ((phase_q[mshr] == MSHR_FILL) && (waiting_next == '0)) begin
          orphan_q[mshr] <= 1'b1;
        end

        // Phase
        if (done_here && (orphan_q[mshr] || (waiting_next == '0))) begin
          phase_q[mshr]  <= MSHR_IDLE;
          orphan_q[mshr] <= 1'b0;
        end else if (done_here) begin
          phase_q[mshr] <= (first_error_q[mshr] == RESP_SLVERR || first_error_q[mshr] == RESP_DECERR) ?
              MSHR_ERROR : MSHR_COMPLETE;
        end else if (releasing[mshr]) begin
          phase_q[mshr]  <= MSHR_IDLE;
          orphan_q[mshr] <= 1'b0;
        end else if (install_start && (install_start_mshr == MSHR_W'(mshr))) begin
          phase_q[mshr] <= MSHR_INSTALL;
        end else if (install_end && (install_end_mshr == MSHR_W'(mshr))) begin
          phase_q[mshr] <= MSHR_DELIVER;
        end else if ((phase_q[mshr] == MSHR_DELIVER || phase_q[mshr] == MSHR_ERROR) &&
                     waiting_next == '0) begin
          phase_q[mshr] <= MSHR_IDLE;
        end
      end
    end

    // Key, plan, entry and word windows
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        key_q[mshr]   <= alloc_key;
        plan_q[mshr]  <= alloc_plan;
        entry_q[mshr] <= alloc_entry;
      end
      if (alloc_here || merge_here) begin
        waiters_q[mshr][waiter_port] <= waiter;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        token_q[mshr] <= '0;
      end else if (alloc_here) begin
        token_q[mshr] <= free_token;
      end
    end

    assign mshr_busy[mshr] = (phase_q[mshr] != MSHR_IDLE);
    assign mshr_free[mshr] = !mshr_busy[mshr] && token_available;
    assign mshr_closed[mshr] = closed_q[mshr] || expiring[mshr] || reused[mshr] || orphan_q[mshr];
    assign mshr_mergeable[mshr] = !mshr_closed[mshr] && ((phase_q[mshr] == MSHR_FILL) ||
        (phase_q[mshr] == MSHR_COMPLETE) || (phase_q[mshr] == MSHR_INSTALL));
    assign install_ready[mshr] = (phase_q[mshr] == MSHR_COMPLETE) && (barrier_q[mshr] == '0);
    // A fill whose last waiter was dropped during its install delivers nothing, because
    // the first-port pick would otherwise answer port 0 with a stale tag
    assign deliver_ready[mshr] = (phase_q[mshr] == MSHR_DELIVER) && (waiting_q[mshr] != '0);
    assign issue_want[mshr] = (phase_q[mshr] == MSHR_FILL) && !orphan_q[mshr] &&
        (requested_q[mshr] < plan_q[mshr].rows);
  end

  // Tokens held by busy MSHRs
  always_comb begin
    token_held = '0;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (mshr_busy[mshr]) begin
        token_held[token_q[mshr]] = 1'b1;
      end
    end
  end

  for (genvar token = 0; token < TOKENS; token++) begin : g_token
    logic asked;
    logic answered;

    assign token_open[token] = !token_held[token] && (owed_q[token] == '0);

    // Count beats asked of the memory and not yet returned
    assign asked = select_load && (token_q[pick_mshr] == TOKEN_W'(token));
    assign answered = arrive_valid && (arrive_tag.token == TOKEN_W'(token));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[token] <= '0;
      end else begin
        owed_q[token] <= owed_q[token] + (asked ? FILL_BEATS_W'(plan_q[pick_mshr].row_beats) : '0) -
            FILL_BEATS_W'(answered);
      end
    end
  end

  // Lowest open token, for the next allocation
  always_comb begin
    free_token = '0;
    for (int token = TOKENS - 1; token >= 0; token--) begin
      if (token_open[token]) begin
        free_token = TOKEN_W'(token);
      end
    end
  end

  assign token_available = (token_open != '0);

  if ($bits(fill_tag_t) > MEM_TAG_W) begin : g_tag_width
    $error("fill tag of %0d bits does not fit the memory tag", $bits(fill_tag_t));
  end

  assign mshr_key = key_q;
  assign mshr_plan = plan_q;
  assign mshr_entry = entry_q;
  assign mshr_waiting = waiting_q;

  // Ways with a fill pending. An orphan never installs, so its way is free at once.
  always_comb begin
    entry_locked = '0;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (mshr_busy[mshr] && !orphan_q[mshr]) begin
        entry_locked[entry_q[mshr]] = 1'b1;
      end
    end
  end

  // Install of a current, open fill makes its entry valid. A fill closed by the end of
  // its install, in the last cycle too, writes its words only to answer its own waiters,
  // because a lookup of its key may already have taken a new fill in another way.
  assign installable = ~stale_q & ~mshr_closed;
  assign set_valid = install_end && installable[install_end_mshr] && !epoch_start;
  assign set_valid_entry = entry_q[install_end_mshr];

  // Error beats, from the lowest failed MSHR that waits on the port
  for (genvar port = 0; port < PORTS; port++) begin : g_error
    always_comb begin
      error_valid[port] = 1'b0;
      error_mshr[port]  = '0;
      for (int mshr = CACHE_MSHRS - 1; mshr >= 0; mshr--) begin
        if (phase_q[mshr] == MSHR_ERROR && waiting_q[mshr][port]) begin
          error_valid[port] = 1'b1;
          error_mshr[port]  = MSHR_W'(mshr);
        end
      end
    end

    assign error_tag[port] = waiters_q[error_mshr[port]][port].tag;
    assign error_status[port] = (first_error_q[error_mshr[port]] == RESP_DECERR) ? CACHE_DECERR :
        CACHE_SLVERR;
    assign error_addr[port] = failed_addr_q[error_mshr[port]];
  end

  // Address of a fill's first failed beat: row base, then code times row size plus the
  // beat, then the sum. It is written before the fill's last beat leaves the accumulator.
  assign failed_first = arrive_live && (first_error_q[arrive_tag.mshr] == RESP_OKAY) &&
      (arrive_resp == RESP_SLVERR || arrive_resp == RESP_DECERR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid     <= 1'b0;
      fault_sum_valid <= 1'b0;
    end else begin
      fault_valid     <= failed_first;
      fault_sum_valid <= fault_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (failed_first) begin
      fault_mshr      <= arrive_tag.mshr;
      fault_base      <= plan_q[arrive_tag.mshr].row_base[arrive_tag.row];
      fault_code      <= key_q[arrive_tag.mshr].codes[arrive_tag.row];
      fault_row_beats <= plan_q[arrive_tag.mshr].row_beats;
      fault_beat      <= arrive_beat;
    end
    if (fault_valid) begin
      fault_sum_mshr <= fault_mshr;
      fault_sum_base <= fault_base;
      fault_sum_offset <= ROW_OFFSET_W'(fault_code) * ROW_OFFSET_W'(fault_row_beats) +
          ROW_OFFSET_W'(fault_beat);
    end
    if (fault_sum_valid) begin
      failed_addr_q[fault_sum_mshr] <= fault_sum_base + BEAT_ADDR_W'(fault_sum_offset);
    end
  end

  // Request pipeline: pick, row select, row offset, row address. A stage moves on
  // when the next one is empty or is emptying into the one after it, which is seen
  // from registers alone, so req_ready reaches only the request register.
  assign out_can_load    = !mem_req_valid || mem_req_ready;
  assign stage_can_load  = !stage_valid || !mem_req_valid;
  assign select_can_load = !select_valid || !stage_valid;
  assign pick_can_load   = !pick_valid || select_can_load;

  pgn_rr_arb #(
      .N(CACHE_MSHRS)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_want & {CACHE_MSHRS{pick_can_load}}),
      .hold(1'b0),
      .grant(issue_grant),
      .grant_valid(issue_valid),
      .grant_index(issue_mshr)
  );

  // Register the pick. A pick of an orphan being freed is dropped, since the next fill
  // of the MSHR would otherwise read its row.
  assign pick_drop   = pick_valid && releasing[pick_mshr];
  assign select_load = select_can_load && pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else if (pick_can_load) begin
      pick_valid <= issue_valid;
    end else if (pick_drop) begin
      pick_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_can_load && issue_valid) begin
      pick_mshr <= issue_mshr;
      pick_row  <= ROW_SEL_W'(requested_q[issue_mshr]);
    end
  end

  // Select the row's code, base and size
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else if (select_can_load) begin
      select_valid <= pick_valid;
    end else if (stage_can_load) begin
      select_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_can_load && pick_valid) begin
      select_base  <= plan_q[pick_mshr].row_base[pick_row];
      select_code  <= key_q[pick_mshr].codes[pick_row];
      select_beats <= plan_q[pick_mshr].row_beats;
      select_tag   <= '{token: token_q[pick_mshr], mshr: pick_mshr, row: pick_row};
    end
  end

  // Row offset in beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (stage_can_load) begin
      stage_valid <= select_valid;
    end else if (out_can_load) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_can_load && select_valid) begin
      stage_base   <= select_base;
      stage_offset <= ROW_OFFSET_W'(select_code) * ROW_OFFSET_W'(select_beats);
      stage_beats  <= select_beats;
      stage_tag    <= select_tag;
    end
  end

  // Row address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
    end else if (out_can_load) begin
      mem_req_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_can_load && stage_valid) begin
      mem_req_addr  <= stage_base + BEAT_ADDR_W'(stage_offset);
      mem_req_beats <= MEM_REQ_BEATS_W'(stage_beats);
      mem_req_tag   <= MEM_TAG_W'(stage_tag);
    end
  end

endmodule
