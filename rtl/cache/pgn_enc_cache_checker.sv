// Encoding cache checker

module pgn_enc_cache_checker
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter  int unsigned PORTS          = NUM_ENGINES,
    parameter  int unsigned RESPONSE_LIMIT = 100000,
    localparam int unsigned PortIndexWidth = $clog2(PORTS)
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    // Engine ports
    input logic           [          PORTS-1:0]                   req_valid,
    input logic           [          PORTS-1:0]                   req_ready,
    input cache_request_t [          PORTS-1:0]                   request,
    input logic           [          PORTS-1:0]                   rsp_valid,
    input response_meta_t [          PORTS-1:0]                   rsp_meta,
    // Memory requests
    input logic                                                   mem_req_valid,
    input logic                                                   mem_req_ready,
    input logic           [    BEAT_ADDR_W-1:0]                   mem_req_addr,
    input logic           [MEM_REQ_BEATS_W-1:0]                   mem_req_beats,
    input logic           [      MEM_TAG_W-1:0]                   mem_req_tag,
    // MSHRs
    input logic                                                   alloc_valid,
    input logic           [         MSHR_W-1:0]                   alloc_mshr,
    input logic                                                   merge_valid,
    input logic           [         MSHR_W-1:0]                   merge_mshr,
    input logic                                                   refuse_valid,
    input logic           [    CACHE_MSHRS-1:0]                   mshr_busy,
    input logic           [    CACHE_MSHRS-1:0]                   mshr_mergeable,
    input cache_key_t     [    CACHE_MSHRS-1:0]                   mshr_key,
    input logic           [    CACHE_MSHRS-1:0][     ENTRY_W-1:0] mshr_entry,
    input mshr_phase_e    [    CACHE_MSHRS-1:0]                   mshr_phase,
    input logic           [    CACHE_MSHRS-1:0]                   mshr_orphan,
    input logic           [    CACHE_MSHRS-1:0]                   mshr_closed,
    input waiter_t        [    CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiters,
    input logic           [          PORTS-1:0]                   kill_valid,
    input logic           [          PORTS-1:0][CACHE_WAVE_W-1:0] kill_wave,
    input logic           [    CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiting,
    input logic                                                   beat_valid,
    input logic           [         MSHR_W-1:0]                   beat_mshr,
    // Read tokens and the accumulator
    input logic           [    CACHE_MSHRS-1:0]                   mshr_free,
    input logic           [    CACHE_MSHRS-1:0][     TOKEN_W-1:0] mshr_token,
    input logic           [        TOKEN_W-1:0]                   free_token,
    input logic           [    FILL_TOKENS-1:0][FILL_BEATS_W-1:0] owed,
    input logic           [    FILL_TOKENS-1:0]                   token_held,
    input logic                                                   arrive_valid,
    input fill_tag_t                                              arrive_tag,
    input logic                                                   pick_valid,
    input logic           [         MSHR_W-1:0]                   pick_mshr,
    input logic                                                   select_valid,
    input fill_tag_t                                              select_tag,
    input logic                                                   stage_valid,
    input fill_tag_t                                              stage_tag,
    input logic           [    CACHE_MSHRS-1:0]                   acc_busy,
    input logic                                                   acc_write,
    input logic           [         MSHR_W-1:0]                   acc_write_mshr,
    input logic                                                   install_end,
    input logic           [         MSHR_W-1:0]                   install_end_mshr,
    input logic                                                   set_valid,
    input logic           [        ENTRY_W-1:0]                   set_valid_entry,
    // Entries
    input logic           [        ENTRIES-1:0]                   entry_valid,
    input cache_key_t     [        ENTRIES-1:0]                   entry_tag,
    input logic           [        EPOCH_W-1:0]                   current_epoch,
    input logic                                                   epoch_start,
    // Hit queue
    input logic                                                   hit_push,
    input logic           [        ENTRY_W-1:0]                   hit_push_entry,
    input logic                                                   hit_pop,
    input logic           [        ENTRY_W-1:0]                   hit_pop_entry,
    input logic           [    HIT_COUNT_W-1:0]                   hit_count,
    // Data RAM use
    input logic                                                   install_start,
    input logic           [         MSHR_W-1:0]                   install_start_mshr,
    input logic           [        ENTRY_W-1:0]                   install_start_entry,
    input logic                                                   install_write,
    input logic                                                   install_read,
    input logic                                                   install_read_grant,
    input logic                                                   read_issue,
    input logic           [    DATA_ADDR_W-1:0]                   job_base,
    input logic           [         PORT_W-1:0]                   job_port,
    input logic           [   WAITER_TAG_W-1:0]                   job_tag,
    input logic           [   CACHE_WORD_W-1:0]                   job_word,
    input logic           [  ENTRY_WORDS_W-1:0]                   job_entry_words,
    // Perf pulses
    input logic                                                   lookup_event,
    input logic                                                   hit_event,
    input logic                                                   miss_event,
    input logic                                                   merge_event
);

  localparam int unsigned Tags = 2 ** WAITER_TAG_W;
  localparam int unsigned Bases = 2 ** DATA_ADDR_W;

  // Longest phase bound of the watchdog, for a wave of 64 nodes and two graphs of
  // MAX_EDGES edges, the longest program and the largest memory term
  localparam longint unsigned WaveItems = 2 * MAX_NODES + 2 * MAX_EDGES;
  localparam longint unsigned MemTermMax = (64'd1 << WDOG_MEM_TERM_W) - 1;
  localparam longint unsigned LoadBound = WaveItems * (MemTermMax / 4) + 4 * MemTermMax;
  localparam longint unsigned ComputeBound =
      2 * WDOG_CHUNK_ITEM_CYCLES * WaveItems * MAX_PASSES * MAX_WPN + MAX_LAYERS * MemTermMax;

  // A lookup that waits on a table read ends when the read returns or its wave expires.
  // The wave's count pauses while it waits behind another wave or at the barrier, so the
  // wait is held to twice the longest bound, not to RESPONSE_LIMIT.
  localparam longint unsigned FillWaitLimit =
      2 * ((LoadBound > ComputeBound) ? LoadBound : ComputeBound);

  // Engine port handshakes. Antecedents also require rst_n, so that no attempt
  // starts in the last cycle of a reset.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_no_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !req_ready[port]);

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) req_ready[port] |-> req_valid[port]);

    a_request_held :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rst_n && req_valid[port] && !req_ready[port] |=> req_valid[port] && $stable(
        request[port]
    ));

    a_valid_known :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown(rsp_valid[port]));

    a_response_known :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rsp_valid[port] |-> !$isunknown(
        rsp_meta[port]
    ));

    // A beat without data ends its response
    a_single_beat_last :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rsp_valid[port] &&
        rsp_meta[port].status != CACHE_OK |-> rsp_meta[port].last && !rsp_meta[port].hit);

    // Words of one response follow each other in order
    a_words_contiguous :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rst_n && rsp_valid[port] && rsp_meta[port].status == CACHE_OK && !rsp_meta[port].last |=>
        rsp_valid[port] && rsp_meta[port].status == CACHE_OK && rsp_meta[port].tag == $past(
        rsp_meta[port].tag
    ) && rsp_meta[port].hit == $past(
        rsp_meta[port].hit
    ) && rsp_meta[port].word == $past(
        rsp_meta[port].word
    ) + 1'b1);
  end

  // Memory request handshake
  a_mem_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mem_req_valid);

  a_mem_request_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      {mem_req_addr, mem_req_beats, mem_req_tag}
  ));

  a_mem_request_size :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) mem_req_valid |-> mem_req_beats != '0 && 32'(mem_req_beats) <= CACHE_ENTRY_WORDS);

  // MSHR allocation and merge
  a_alloc_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) alloc_valid |-> !mshr_busy[alloc_mshr]);

  a_merge_busy :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) merge_valid |-> mshr_busy[merge_mshr] && mshr_mergeable[merge_mshr]);

  a_one_outcome :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !(alloc_valid && merge_valid) && !(alloc_valid && hit_push) && !(merge_valid && hit_push));

  a_beat_for_fill :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) beat_valid |-> mshr_phase[beat_mshr] == MSHR_FILL);

  // Busy MSHRs that still match lookups differ in key, and those that will install
  // differ in way
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned first = 0; first < CACHE_MSHRS; first++) begin
        for (int unsigned second = first + 1; second < CACHE_MSHRS; second++) begin
          if (mshr_busy[first] && mshr_busy[second]) begin
            a_key_unique :
            assert (mshr_closed[first] || mshr_closed[second] ||
                    (mshr_key[first] != mshr_key[second]))
            else $error("MSHRs %0d and %0d hold the same key", first, second);
            a_way_unique :
            assert (mshr_orphan[first] || mshr_orphan[second] ||
                    (mshr_entry[first] != mshr_entry[second]))
            else $error("MSHRs %0d and %0d fill the same way", first, second);
          end
        end
      end
    end
  end

  // A way given up by an orphan and taken by another fill
  logic orphan_way_taken;

  always_comb begin
    orphan_way_taken = 1'b0;
    for (int unsigned first = 0; first < CACHE_MSHRS; first++) begin
      for (int unsigned second = 0; second < CACHE_MSHRS; second++) begin
        if (mshr_busy[first] && mshr_orphan[first] && mshr_busy[second] &&
            !mshr_orphan[second] && (mshr_entry[first] == mshr_entry[second])) begin
          orphan_way_taken = 1'b1;
        end
      end
    end
  end

  // Every valid entry belongs to the current epoch
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        a_valid_epoch :
        assert (!entry_valid[entry] || entry_tag[entry].epoch == current_epoch)
        else
          $error(
              "entry %0d is valid with epoch %0d, epoch is %0d",
              entry,
              entry_tag[entry].epoch,
              current_epoch
          );
      end
    end
  end

  // No key, epoch included, is held in two valid ways of one set
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned set = 0; set < CACHE_SETS; set++) begin
        for (int unsigned first = 0; first < CACHE_WAYS; first++) begin
          for (int unsigned second = first + 1; second < CACHE_WAYS; second++) begin
            a_key_one_way :
            assert (!entry_valid[set*CACHE_WAYS+first] || !entry_valid[set*CACHE_WAYS+second] ||
                    (entry_tag[set*CACHE_WAYS+first] != entry_tag[set*CACHE_WAYS+second]))
            else $error("ways %0d and %0d of set %0d hold the same key", first, second, set);
          end
        end
      end
    end
  end

  // The lookup reserves hit queue room before it grants a request
  a_hit_queue_room :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) hit_push |-> 32'(hit_count) < HIT_QUEUE_DEPTH || hit_pop);

  // The data RAM port serves one read or one install write a cycle
  a_data_port :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(read_issue && install_write));

  // Cases the tests must reach
  c_merge :
  cover property (@(posedge clk) disable iff ($sampled(!rst_n)) merge_valid);

  c_refuse_all_busy :
  cover property (@(posedge clk) disable iff ($sampled(!rst_n)) refuse_valid && mshr_busy == '1);

  // An orphaned fill has no waiter, takes no merge and is never installed
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_orphan
    a_orphan_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        mshr_orphan[mshr] |-> (mshr_waiting[mshr] == '0) && (mshr_phase[mshr] == MSHR_FILL));
  end

  a_orphan_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> !mshr_orphan[merge_mshr]);

  a_orphan_no_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_start |-> !mshr_orphan[install_start_mshr]);

  c_orphan :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_orphan != '0);

  // An orphan is closed to lookups
  a_orphan_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_orphan & ~mshr_closed) == '0);

  // Once the wave of one waiter has been killed, the MSHR takes no merge until it is
  // allocated again, whatever its other waiters
  logic [CACHE_MSHRS-1:0] waiter_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiter_killed <= '0;
    end else begin
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        if (alloc_valid && (alloc_mshr == MSHR_W'(mshr))) begin
          waiter_killed[mshr] <= 1'b0;
        end else begin
          for (int unsigned port = 0; port < PORTS; port++) begin
            if (mshr_busy[mshr] && mshr_waiting[mshr][port] && kill_valid[port] &&
                (mshr_waiters[mshr][port].tag[WAITER_TAG_W-1-:CACHE_WAVE_W] == kill_wave[port]))
            begin
              waiter_killed[mshr] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // An orphan with no beat left in the accumulator is freed at the next edge
  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_release
    a_orphan_freed :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rst_n && mshr_orphan[mshr] && !acc_busy[mshr] &&
        !(beat_valid && beat_mshr == MSHR_W'(mshr)) |=> !mshr_busy[mshr] && !mshr_orphan[mshr]);
  end

  // Tokens of freed fills that still owe beats
  logic [FILL_TOKENS-1:0] token_late;

  always_comb begin
    for (int unsigned token = 0; token < FILL_TOKENS; token++) begin
      token_late[token] = !token_held[token] && (owed[token] != '0);
    end
  end

  c_alloc_with_late_reads :
  cover property (@(posedge clk) disable iff ($sampled(!rst_n)) alloc_valid && token_late != '0);

  a_killed_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> !waiter_killed[merge_mshr]);

  // Nor does it make its entry valid, since a new fill of its key may already hold another
  // way. Only the install's end sets a valid bit, in the fill's own way.
  a_killed_no_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_end && waiter_killed[install_end_mshr] |-> !set_valid);

  c_killed_install :
  cover property (@(posedge clk) disable iff (!rst_n)
      install_end && waiter_killed[install_end_mshr]);

  c_closed_with_waiters :
  cover property (@(posedge clk) disable iff (!rst_n)
      (mshr_closed & ~mshr_orphan & mshr_busy) != '0);

  c_orphan_way_taken :
  cover property (@(posedge clk) disable iff (!rst_n) orphan_way_taken);

  c_epoch_with_fills :
  cover property (@(posedge clk) disable iff ($sampled(!rst_n)) epoch_start && mshr_busy != '0);

  c_install_read_waits :
  cover property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) install_read && !install_read_grant);

  // The bookkeeping below models the expected state for the assertions, so it
  // updates its variables in order within the cycle.
  /* verilator lint_off BLKSEQ */
  // Hits queued on each entry. A fill may take a way whose hits still wait,
  // but it installs only after they have been read.
  int unsigned queued_hits[ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        queued_hits[entry] = 0;
      end
    end else begin
      if (install_start) begin
        a_install_after_hits :
        assert (queued_hits[install_start_entry] == 0)
        else
          $error(
              "install into entry %0d with %0d hits of its old key queued",
              install_start_entry,
              queued_hits[install_start_entry]
          );
      end
      if (hit_pop) begin
        queued_hits[hit_pop_entry]--;
      end
      if (hit_push) begin
        queued_hits[hit_push_entry]++;
      end
    end
  end

  // Perf pulses
  a_perf_outcome :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) lookup_event == (hit_event || miss_event) && !(hit_event && miss_event) &&
      (merge_event -> miss_event));

  // Ports with a waiter on a fill whose table read has not returned
  logic [PORTS-1:0] fill_wait;

  always_comb begin
    fill_wait = '0;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (mshr_phase[mshr] == MSHR_FILL) begin
        fill_wait = fill_wait | mshr_waiting[mshr];
      end
    end
  end

  // Requests outstanding on each port and tag, with their epochs
  int unsigned outstanding[PORTS][Tags];
  logic [EPOCH_W-1:0] request_epoch[PORTS][Tags];
  int unsigned quiet_cycles[PORTS];
  longint unsigned fill_wait_cycles[PORTS];
  int unsigned open_requests[PORTS];
  int unsigned dropped[PORTS][Tags];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        for (int unsigned tag = 0; tag < Tags; tag++) begin
          outstanding[port][tag] = 0;
          dropped[port][tag] = 0;
        end
        quiet_cycles[port] = 0;
        fill_wait_cycles[port] = 0;
        open_requests[port] = 0;
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        // One response per accepted request
        if (rsp_valid[port] && rsp_meta[port].last) begin
          a_response_requested :
          assert ((outstanding[port][rsp_meta[port].tag] != 0) ||
                  (dropped[port][rsp_meta[port].tag] != 0))
          else
            $error(
                "port %0d answered tag %0d with no request outstanding", port, rsp_meta[port].tag
            );
          if (outstanding[port][rsp_meta[port].tag] != 0) begin
            outstanding[port][rsp_meta[port].tag]--;
            open_requests[port]--;
          end else if (dropped[port][rsp_meta[port].tag] != 0) begin
            dropped[port][rsp_meta[port].tag]--;
          end
        end

        // Requests of an expired wave may never be answered, and a late answer is allowed
        if (kill_valid[port]) begin
          for (int unsigned tag = 0; tag < Tags; tag++) begin
            if ((WAITER_TAG_W'(tag) >> CACHE_TAG_W) == WAITER_TAG_W'(kill_wave[port])) begin
              dropped[port][tag] += outstanding[port][tag];
              open_requests[port] -= outstanding[port][tag];
              outstanding[port][tag] = 0;
            end
          end
        end
        if (req_valid[port] && req_ready[port]) begin
          outstanding[port][request[port].tag]++;
          open_requests[port]++;
          request_epoch[port][request[port].tag] = request[port].epoch;
        end

        // Progress while requests are open, with its own limit while one waits on a table read
        if (rsp_valid[port] || open_requests[port] == 0 || fill_wait[port]) begin
          quiet_cycles[port] = 0;
        end else begin
          quiet_cycles[port]++;
        end
        if (rsp_valid[port] || open_requests[port] == 0 || !fill_wait[port]) begin
          fill_wait_cycles[port] = 0;
        end else begin
          fill_wait_cycles[port]++;
        end
        a_progress :
        assert (quiet_cycles[port] < RESPONSE_LIMIT)
        else $error("port %0d has waited %0d cycles for a response", port, quiet_cycles[port]);
        a_fill_progress :
        assert (fill_wait_cycles[port] < FillWaitLimit)
        else
          $error("port %0d has waited %0d cycles for a table read", port, fill_wait_cycles[port]);
      end
    end
  end

  // Epoch of the data held in each entry's words, set when an install writes
  // them. A response never reads words of another epoch than its request's.
  logic [EPOCH_W-1:0] installing_epoch;
  logic [EPOCH_W-1:0] data_epoch[Bases];

  always @(posedge clk) begin
    if (install_start) begin
      installing_epoch <= mshr_key[install_start_mshr].epoch;
    end
    if (install_write) begin
      data_epoch[job_base] <= installing_epoch;
    end
    if (rst_n && read_issue && job_word < job_entry_words) begin
      a_read_epoch :
      assert (data_epoch[job_base] == request_epoch[job_port[PortIndexWidth-1:0]][job_tag])
      else
        $error(
            "port %0d tag %0d reads data of epoch %0d for a request of epoch %0d",
            job_port,
            job_tag,
            data_epoch[job_base],
            request_epoch[job_port[PortIndexWidth-1:0]][job_tag]
        );
    end
  end

  // Beats asked of the memory and not yet returned, by token. A new fill takes a token
  // that has none, at the memory or in the request pipeline, so the late beats of a
  // freed fill are told apart from its own.
  int unsigned asked[FILL_TOKENS];
  fill_tag_t issued_tag;

  assign issued_tag = fill_tag_t'(mem_req_tag[$bits(fill_tag_t)-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned token = 0; token < FILL_TOKENS; token++) begin
        asked[token] = 0;
      end
    end else begin
      if (alloc_valid) begin
        a_token_clear :
        assert (asked[free_token] == 0 && owed[free_token] == '0 &&
                !(select_valid && select_tag.token == free_token) &&
                !(stage_valid && stage_tag.token == free_token) &&
                !(mem_req_valid && issued_tag.token == free_token))
        else
          $error(
              "MSHR %0d takes token %0d with %0d beats still asked",
              alloc_mshr,
              free_token,
              asked[free_token]
          );
        for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
          a_token_own :
          assert (!mshr_busy[mshr] || mshr_token[mshr] != free_token)
          else $error("MSHR %0d takes token %0d of MSHR %0d", alloc_mshr, free_token, mshr);
        end
      end
      if (arrive_valid) begin
        a_beat_asked :
        assert (asked[arrive_tag.token] != 0)
        else $error("beat for token %0d, which asked for none", arrive_tag.token);
        if (asked[arrive_tag.token] != 0) begin
          asked[arrive_tag.token]--;
        end
      end
      if (mem_req_valid && mem_req_ready) begin
        asked[issued_tag.token] += 32'(mem_req_beats);
      end
    end
  end

  // A row picked for a read belongs to a fill that still holds its MSHR
  a_pick_busy :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) pick_valid |-> mshr_busy[pick_mshr]);

  // Token of each beat in the accumulator pipeline. Only a fill still reading, under the
  // beat's own token, has its accumulator written.
  logic [2:0][TOKEN_W-1:0] beat_token;

  always_ff @(posedge clk) begin
    beat_token <= {beat_token[1:0], arrive_tag.token};
  end

  a_accumulate_own :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) acc_write |-> mshr_phase[acc_write_mshr] == MSHR_FILL &&
      mshr_token[acc_write_mshr] == beat_token[2]);

  // An allocation takes an idle MSHR, and a token is always free
  a_alloc_free_token :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) ((mshr_free & mshr_busy) == '0) && (mshr_free == ~mshr_busy));

  c_late_beat :
  cover property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) arrive_valid && mshr_phase[arrive_tag.mshr] == MSHR_FILL &&
      mshr_token[arrive_tag.mshr] != arrive_tag.token);

  /* verilator lint_on BLKSEQ */

endmodule

bind pgn_enc_cache pgn_enc_cache_checker #(
    .PORTS(PORTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(port_req_valid),
    .req_ready(port_req_ready),
    .request(port_request),
    .rsp_valid(port_rsp_valid),
    .rsp_meta(port_rsp_meta),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req_addr(mem.req_addr),
    .mem_req_beats(mem.req_beats),
    .mem_req_tag(mem.req_tag),
    .alloc_valid(alloc_valid),
    .alloc_mshr(alloc_mshr),
    .merge_valid(merge_valid),
    .merge_mshr(merge_mshr),
    .refuse_valid(refuse_valid),
    .mshr_busy(mshr_busy),
    .mshr_mergeable(mshr_mergeable),
    .mshr_key(mshr_key),
    .mshr_entry(mshr_entry),
    .mshr_phase(u_mshr.phase_q),
    .mshr_orphan(u_mshr.orphan_q),
    .mshr_closed(mshr_closed),
    .mshr_waiters(u_mshr.waiters_q),
    .kill_valid(kill_valid),
    .kill_wave(kill_wave),
    .mshr_waiting(mshr_waiting),
    .beat_valid(u_fill.p0_live),
    .beat_mshr(u_fill.p0_mshr),
    .mshr_free(mshr_free),
    .mshr_token(u_mshr.token_q),
    .free_token(u_mshr.free_token),
    .owed(u_mshr.owed_q),
    .token_held(u_mshr.token_held),
    .arrive_valid(arrive_valid),
    .arrive_tag(arrive_tag),
    .pick_valid(u_mshr.pick_valid),
    .pick_mshr(u_mshr.pick_mshr),
    .select_valid(u_mshr.select_valid),
    .select_tag(u_mshr.select_tag),
    .stage_valid(u_mshr.stage_valid),
    .stage_tag(u_mshr.stage_tag),
    .acc_busy(acc_busy),
    .acc_write(u_fill.p3_valid),
    .acc_write_mshr(u_fill.p3_addr[ACC_BEAT_W+:MSHR_W]),
    .install_end(install_end),
    .install_end_mshr(install_end_mshr),
    .set_valid(set_valid),
    .set_valid_entry(set_valid_entry),
    .entry_valid(u_lookup.valid_q),
    .entry_tag(u_lookup.tags_q),
    .current_epoch(current_epoch),
    .epoch_start(epoch_start),
    .hit_push(hit_valid),
    .hit_push_entry(hit_job.entry),
    .hit_pop(hit_pop),
    .hit_pop_entry(u_seq.queue_job.entry),
    .hit_count(hit_count),
    .install_start(install_start),
    .install_start_mshr(install_start_mshr),
    .install_start_entry(mshr_entry[install_start_mshr]),
    .install_write(u_seq.i3_valid),
    .install_read(install_read),
    .install_read_grant(install_read_grant),
    .read_issue(u_seq.read_issue),
    .job_base(u_seq.job_base),
    .job_port(u_seq.job_port),
    .job_tag(u_seq.job_tag),
    .job_word(u_seq.job_word),
    .job_entry_words(u_seq.job_entry_words),
    .lookup_event(lookup_event),
    .hit_event(hit_event),
    .miss_event(miss_event),
    .merge_event(merge_event)
);
