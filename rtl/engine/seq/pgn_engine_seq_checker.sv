// Engine sequencer checker

module pgn_engine_seq_checker
  import pgn_pkg::*;
#(
    parameter int unsigned WAVES = 4,
    parameter int unsigned UNITS = 16,
    parameter int unsigned UNIT_WIDTH = 4,
    localparam int unsigned ContextWidth = $clog2(WAVES)
) (
    input logic clk,
    input logic rst_n,
    input logic done_valid,
    input logic done_ready,
    input graph_done_t done,
    input logic wave_valid,
    input logic wave_ready,
    input logic [GRAPHS_PER_WAVE-1:0] graph_valid,
    input logic [2:0] state[WAVES],
    input logic [WAVES-1:0][GRAPHS_PER_WAVE-1:0] reported,
    input logic [WAVES-1:0][GRAPHS_PER_WAVE-1:0] done_pending,
    input logic [WAVES-1:0][MAX_REGIONS-1:0] region_held,
    input logic [UNIT_WIDTH-1:0] region_unit[WAVES][MAX_REGIONS],
    input logic [2:0] wpn[WAVES],
    input logic [UNITS-1:0] busy_units,
    input logic [1:0] table_busy,
    input logic [1:0] gvec_busy,
    input logic [WAVES-1:0] gvec_held,
    input logic [WAVES-1:0] expire,
    input logic [WAVES-1:0] counting,
    input logic [WAVES-1:0] armed,
    input logic [WAVES-1:0][GRAPHS_PER_WAVE-1:0] live,
    input logic queue_push,
    input logic [GRAPHS_PER_WAVE-1:0] load_live,
    input err_code_e load_code[GRAPHS_PER_WAVE],
    input logic [PROGRAM_SLOTS-1:0] slot_failed,
    input logic [WAVES-1:0] prog_slot,
    input logic [WAVES-1:0][GRAPHS_PER_WAVE-1:0] context_valid,
    input logic [WAVES-1:0] taken,
    input logic [WAVES-1:0][GRAPHS_PER_WAVE-1:0] done_pick,
    input logic [WAVES-1:0] retire_now,
    input logic [WAVES-1:0] ended,
    input logic load_end,
    input logic [ContextWidth-1:0] load_context
);

  // Context states as the sequencer numbers them
  localparam logic [2:0] Free = 3'd0;
  localparam logic [2:0] Load = 3'd1;
  localparam logic [2:0] Queued = 3'd2;
  localparam logic [2:0] Compute = 3'd3;
  localparam logic [2:0] Drain = 3'd5;

  logic        [UNITS-1:0] held_units;
  int unsigned             loading;
  int unsigned             computing;
  int unsigned             draining;
  int unsigned             tables;
  int unsigned             vectors;

  always_comb begin
    held_units = '0;
    loading    = 0;
    computing  = 0;
    draining   = 0;
    tables     = 0;
    vectors    = 0;
    for (int unsigned c = 0; c < WAVES; c++) begin
      for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
        if (region_held[c][r]) begin
          held_units = held_units | (((UNITS'(1) << wpn[c]) - 1'b1) << region_unit[c][r]);
        end
      end
      loading += int'(state[c] == Load);
      computing += int'(state[c] == Compute);
      draining += int'(state[c] == Drain);
      tables += int'((state[c] == Load) || (state[c] == Queued) || (state[c] == Compute));
      vectors += int'(gvec_held[c]);
    end
  end

  // Completions hold while they wait
  a_done_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      done_valid && !done_ready |=> done_valid && $stable(
      done
  ));

  // The engine takes waves of one or two graphs
  a_wave_graphs :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      wave_valid && wave_ready |-> graph_valid != '0);

  // A completion is queued only for a graph that has its code
  for (genvar c = 0; c < WAVES; c++) begin : g_context
    a_pending_reported :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (done_pending[c] & ~reported[c]) == '0);

    a_expire_in_use :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) expire[c] |-> state[c] != Free);

    // A live wave counts only against an armed watchdog, so it finishes or faults within
    // its bound. The bound takes a few cycles after dispatch to compute.
    int unsigned load_age;
    always_ff @(posedge clk) begin
      if (!rst_n || state[c] != Load) load_age <= 0;
      else if (load_age < 8) load_age <= load_age + 1;
    end

    // A wave of a failed job that has not reached compute ends within two cycles of the flag
    int unsigned failed_age;
    always_ff @(posedge clk) begin
      if (!rst_n || !slot_failed[prog_slot[c]] || (live[c] == '0) ||
          !((state[c] == Load) || (state[c] == Queued))) begin
        failed_age <= 0;
      end else if (failed_age < 8) begin
        failed_age <= failed_age + 1;
      end
    end

    a_failed_wave_ends :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) failed_age <= 2);

    // An ended wave takes no load result
    a_ended_no_load :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        ended[c] && load_end |-> load_context != ContextWidth'(c));

    // Exactly one completion leaves for each graph of a wave
    logic [GRAPHS_PER_WAVE-1:0] sent;
    always_ff @(posedge clk) begin
      if (!rst_n || taken[c]) begin
        sent <= '0;
      end else begin
        sent <= sent | done_pick[c];
      end
    end

    a_done_once :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        (done_pick[c] & (sent | ~context_valid[c])) == '0);

    a_done_every_graph :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        retire_now[c] |-> sent == context_valid[c]);

    a_counting_armed :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        counting[c] && (live[c] != '0) && ((state[c] != Load) || (load_age >= 6)) && !expire[c] |-> armed[c]);
  end

  // A wave queues for compute only with a graph that loaded cleanly
  a_queue_clean_graph :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      queue_push |-> (load_live[0] && (load_code[0] == ERR_NONE)) ||
      (load_live[1] && (load_code[1] == ERR_NONE)));

  // One wave loads, one computes and one drains
  a_one_load :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) loading <= 1);

  a_one_compute :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) computing <= 1);

  a_one_drain :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) draining <= 1);

  // The allocator's units are exactly the regions the waves hold, and the shared buffers
  // are held by as many waves as are marked busy
  a_regions_match :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) busy_units == held_units);

  a_tables_match :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $countones(table_busy) == tables);

  a_vectors_match :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $countones(gvec_busy) == vectors);

endmodule

bind pgn_engine_seq pgn_engine_seq_checker #(
    .WAVES(Waves),
    .UNITS(Units),
    .UNIT_WIDTH(UnitWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .done_valid(dispatch.done_valid),
    .done_ready(dispatch.done_ready),
    .done(dispatch.done),
    .wave_valid(dispatch.wave_valid),
    .wave_ready(dispatch.wave_ready),
    .graph_valid(dispatch.wave.graph_valid),
    .state('{state[0], state[1], state[2], state[3]}),
    .reported(reported),
    .done_pending(done_pending),
    .region_held(region_held),
    .region_unit(region_unit),
    .wpn(
    '{
        region_wpn[prog_slot[0]],
        region_wpn[prog_slot[1]],
        region_wpn[prog_slot[2]],
        region_wpn[prog_slot[3]]
    }
    ),
    .busy_units(u_regions.busy_units),
    .table_busy(table_busy),
    .gvec_busy(gvec_busy),
    .gvec_held(gvec_held),
    .expire(expire),
    .counting(watchdog_run),
    .armed(u_watchdog.armed),
    .live(live),
    .queue_push(compute_queue_push),
    .load_live(live[load_context]),
    .load_code(load_code),
    .slot_failed(job.slot_failed),
    .prog_slot(prog_slot),
    .context_valid(graph_valid),
    .taken(taken),
    .done_pick(done_pick),
    .retire_now(retire_now),
    .ended(ended),
    .load_end(load_end),
    .load_context(load_context)
);
