// Encoding cache generation and waiter checker

module pgn_enc_cache_proof_checker
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter int unsigned PORTS = NUM_ENGINES
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           epoch_start,
    input logic       [    EPOCH_W-1:0]                   current_epoch,
    input logic                                           alloc_valid,
    input logic       [     MSHR_W-1:0]                   alloc_mshr,
    input logic       [    ENTRY_W-1:0]                   alloc_entry,
    input cache_key_t                                     alloc_key,
    input fill_plan_t                                     alloc_plan,
    input logic                                           merge_valid,
    input logic       [     MSHR_W-1:0]                   merge_mshr,
    input logic       [     PORT_W-1:0]                   waiter_port,
    input waiter_t                                        waiter,
    input logic                                           hit_valid,
    input logic       [    ENTRY_W-1:0]                   hit_entry,
    input cache_key_t                                     hit_key,
    input logic       [CACHE_MSHRS-1:0]                   mshr_match,
    input logic       [CACHE_MSHRS-1:0]                   mshr_busy,
    input cache_key_t [CACHE_MSHRS-1:0]                   mshr_key,
    input logic       [CACHE_MSHRS-1:0][     ENTRY_W-1:0] mshr_entry,
    input logic       [CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiting,
    input logic       [CACHE_MSHRS-1:0][      PORT_W-1:0] mshr_first_port,
    input waiter_t    [CACHE_MSHRS-1:0]                   mshr_first_waiter,
    input logic       [      PORTS-1:0][    WAVE_IDS-1:0] wave_dead,
    input logic                                           fill_done_valid,
    input logic       [     MSHR_W-1:0]                   fill_done_mshr,
    input logic                                           install_end,
    input logic       [     MSHR_W-1:0]                   install_end_mshr,
    input logic                                           set_valid,
    input logic                                           deliver_take,
    input logic       [     MSHR_W-1:0]                   deliver_take_mshr,
    input logic       [      PORTS-1:0]                   error_take,
    input logic       [      PORTS-1:0][      MSHR_W-1:0] error_mshr,
    input logic       [      PORTS-1:0][WAITER_TAG_W-1:0] error_tag
);

  // Waiters by MSHR and port, with the tag of each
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
        errored[mshr][port] = error_take[port] && (error_mshr[port] == MSHR_W'(mshr));
        dropped[mshr][port] = pending[mshr][port] &&
            wave_dead[port][pending_tag[mshr][port][WAITER_TAG_W-1-:CACHE_WAVE_W]];
        joined[mshr][port] = (alloc_valid && (alloc_mshr == MSHR_W'(mshr)) ||
                              merge_valid && (merge_mshr == MSHR_W'(mshr))) &&
            (waiter_port == PORT_W'(port));
      end
    end
  end

  // Close a fill when a waiter is dropped or none is left while it reads, or when it is
  // stale and its epoch is current again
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
        if (dropped[mshr] != '0 || (filling[mshr] && (left == '0)) ||
            (!current[mshr] && (mshr_key[mshr].epoch == current_epoch))) begin
          closed[mshr] <= 1'b1;
        end
        if (fill_done_valid && (fill_done_mshr == MSHR_W'(mshr))) begin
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

  // Entries of the current table generation, with the key of the fill that installed each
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

  // A hit returns an entry of the current generation, installed with the lookup's own key
  a_hit_current :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) hit_valid |-> entry_current[hit_entry] && (entry_key[hit_entry] == hit_key));

  for (genvar mshr = 0; mshr < CACHE_MSHRS; mshr++) begin : g_mshr
    // A fill is taken only when no waiter is left on it
    a_join_free :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) alloc_valid && (alloc_mshr == MSHR_W'(mshr)) |-> pending[mshr] == '0);

    // A waiter keeps its waiting bit and its MSHR until it is answered or dropped
    a_held :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) mshr_waiting[mshr] == pending[mshr] && (pending[mshr] == '0 || mshr_busy[mshr]));

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      a_merge_free :
      assert property (@(posedge clk) disable iff ($sampled(
          !rst_n
      )) joined[mshr][port] |-> !pending[mshr][port]);

      // Each waiter is answered at most once, with its own tag
      a_delivered_once :
      assert property (@(posedge clk) disable iff ($sampled(
          !rst_n
      )) delivered[mshr][port] |-> pending[mshr][port] &&
          mshr_first_waiter[mshr].tag == pending_tag[mshr][port]);

      a_errored_once :
      assert property (@(posedge clk) disable iff ($sampled(
          !rst_n
      )) errored[mshr][port] |-> pending[mshr][port] && error_tag[port] == pending_tag[mshr][port]);
    end

    // A closed or orphaned fill takes no merge and matches no lookup
    a_closed_no_merge :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) merge_valid && (merge_mshr == MSHR_W'(mshr)) |-> !closed[mshr]);

    a_closed_no_match :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) mshr_match[mshr] |-> !closed[mshr]);

    // A fill closed by the end of its install, in the last cycle too, makes no entry valid
    a_closed_no_install :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) set_valid && (install_end_mshr == MSHR_W'(mshr)) |-> !closed[mshr] && (dropped[mshr] == '0));

    // A lookup of the current epoch merges only into a fill of the current generation,
    // whatever epochs started since the fill was allocated
    a_merge_current :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) merge_valid && (merge_mshr == MSHR_W'(mshr)) &&
        (mshr_key[mshr].epoch == current_epoch) |-> current[mshr]);
  end

endmodule

bind pgn_enc_cache pgn_enc_cache_proof_checker #(
    .PORTS(PORTS)
) u_proof_checker (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_start(epoch_start),
    .current_epoch(current_epoch),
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
    .hit_entry(hit_job.entry),
    .hit_key(u_lookup.l2_key),
    .mshr_match(u_lookup.mshr_match),
    .mshr_busy(mshr_busy),
    .mshr_key(mshr_key),
    .mshr_entry(mshr_entry),
    .mshr_waiting(mshr_waiting),
    .mshr_first_port(mshr_first_port),
    .mshr_first_waiter(mshr_first_waiter),
    .wave_dead(wave_dead),
    .fill_done_valid(fill_done_valid),
    .fill_done_mshr(fill_done_mshr),
    .install_end(install_end),
    .install_end_mshr(install_end_mshr),
    .set_valid(set_valid),
    .deliver_take(deliver_take),
    .deliver_take_mshr(deliver_take_mshr),
    .error_take(error_take),
    .error_mshr(u_mshr.error_mshr),
    .error_tag(error_tag)
);
