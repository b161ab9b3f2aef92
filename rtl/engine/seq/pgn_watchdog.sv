// Per-wave watchdog

module pgn_watchdog
  import pgn_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned CHUNK_ITEM_CYCLES = WDOG_CHUNK_ITEM_CYCLES,
    localparam int unsigned ContextWidth = $clog2(CONTEXTS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Cycles allowed per dependent memory round trip
    input  logic [WDOG_MEM_TERM_W-1:0] mem_term,
    // Bounds of a wave, given at dispatch
    input  logic                       arm,
    input  logic [   ContextWidth-1:0] arm_context,
    input  logic [   NODE_COUNT_W-1:0] arm_nodes,
    input  logic [   EDGE_COUNT_W-1:0] arm_edges,
    input  logic [         PASS_W-1:0] arm_passes,
    input  logic [          LAYER_W:0] arm_layers,
    input  logic [                2:0] arm_wpn,
    // Phase changes, counting and expiry of each wave
    input  logic [       CONTEXTS-1:0] start_compute,
    input  logic [       CONTEXTS-1:0] start_drain,
    input  logic [       CONTEXTS-1:0] run,
    input  logic [       CONTEXTS-1:0] disarm,
    output logic [       CONTEXTS-1:0] expire
);

  // Each phase has its own bound, with items = nodes + edges + 64 and M the memory term:
  //
  //   load        items x floor(M / 4) + 4 x M
  //   compute     items x passes x 2 x wpn x CHUNK_ITEM_CYCLES + layers x M
  //   write-back  items x floor(M / 4) + 4 x M
  //
  // A pass has at most 2 x wpn chunks, and a chunk runs a message sequence per edge and an
  // update sequence per node on one MPU in the worst case (a star graph), at 16 cycles per
  // op when every op is a table function. The 64 extra items cover the GEMM tiles and the
  // per-chunk drain. A quarter round trip per item covers a node or edge whose encoding
  // lookups all miss and are refused behind other engines' fills. The load and the
  // write-back take four dependent round trips each, and the slot fetch of a layer one.
  localparam int unsigned BoundWidth = 32;
  localparam int unsigned ItemWidth = EDGE_COUNT_W + 1;
  localparam int unsigned PerItemWidth = 24;
  localparam int unsigned Stages = 4;
  localparam int unsigned LowItemWidth = ItemWidth / 2;
  localparam int unsigned PartWidth = ItemWidth - LowItemWidth + WDOG_MEM_TERM_W - 2;

  logic                       stage_valid   [  Stages];
  logic [   ContextWidth-1:0] stage_context [  Stages];
  logic [      ItemWidth-1:0] items         [       2];
  logic [                7:0] pass_chunks;
  logic [   PerItemWidth-1:0] pass_cycles;
  logic [WDOG_MEM_TERM_W-3:0] quarter;
  logic [      PartWidth-1:0] memory_low;
  logic [      PartWidth-1:0] memory_high;
  logic [     BoundWidth-1:0] trips         [       3];
  logic [     BoundWidth-1:0] layer_term    [       3];
  logic [     BoundWidth-1:0] compute_items;
  logic [     BoundWidth-1:0] memory_items;
  logic [     BoundWidth-1:0] memory_bound;
  logic [     BoundWidth-1:0] compute_bound;
  logic [     BoundWidth-1:0] compute_kept  [CONTEXTS];
  logic [     BoundWidth-1:0] drain_kept    [CONTEXTS];
  logic [     BoundWidth-1:0] remaining     [CONTEXTS];
  logic [       CONTEXTS-1:0] armed;

  // Stage 1: items, chunk passes and the memory terms
  always_ff @(posedge clk) begin
    items[0]      <= ItemWidth'(arm_nodes) + ItemWidth'(arm_edges) + ItemWidth'(MAX_NODES);
    pass_chunks   <= 8'(arm_passes) * 8'({arm_wpn, 1'b0});
    quarter       <= mem_term[WDOG_MEM_TERM_W-1:2];
    trips[0]      <= BoundWidth'(mem_term) << 2;
    layer_term[0] <= BoundWidth'(arm_layers) * BoundWidth'(mem_term);
  end

  // Stage 2: cycles per item and pass, and the memory product of each half of the items
  always_ff @(posedge clk) begin
    pass_cycles   <= PerItemWidth'(pass_chunks) * PerItemWidth'(CHUNK_ITEM_CYCLES);
    memory_low    <= PartWidth'(items[0][LowItemWidth-1:0]) * PartWidth'(quarter);
    memory_high   <= PartWidth'(items[0][ItemWidth-1:LowItemWidth]) * PartWidth'(quarter);
    items[1]      <= items[0];
    trips[1]      <= trips[0];
    layer_term[1] <= layer_term[0];
  end

  // Stage 3: item products
  always_ff @(posedge clk) begin
    compute_items <= BoundWidth'(items[1]) * BoundWidth'(pass_cycles);
    memory_items  <= BoundWidth'(memory_low) + (BoundWidth'(memory_high) << LowItemWidth);
    trips[2]      <= trips[1];
    layer_term[2] <= layer_term[1];
  end

  // Stage 4: phase bounds
  always_ff @(posedge clk) begin
    compute_bound <= compute_items + layer_term[2];
    memory_bound  <= memory_items + trips[2];
  end

  // Track which wave each stage belongs to
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= '{default: 1'b0};
      stage_context <= '{default: '0};
    end else begin
      stage_valid[0]   <= arm;
      stage_context[0] <= arm_context;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        stage_valid[stage]   <= stage_valid[stage-1];
        stage_context[stage] <= stage_context[stage-1];
      end
    end
  end

  // Counters, loaded with a phase bound and counted down while the wave runs
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    logic bounds_here;
    assign bounds_here = stage_valid[Stages-1] && (stage_context[Stages-1] == ContextWidth'(c));

    always_ff @(posedge clk) begin
      if (bounds_here) begin
        compute_kept[c] <= compute_bound;
        drain_kept[c]   <= memory_bound;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed[c]     <= 1'b0;
        remaining[c] <= '0;
        expire[c]    <= 1'b0;
      end else begin
        expire[c] <= 1'b0;
        if (disarm[c]) begin
          armed[c] <= 1'b0;
        end else if (bounds_here) begin
          armed[c]     <= 1'b1;
          remaining[c] <= memory_bound;
        end else if (armed[c] && start_compute[c]) begin
          remaining[c] <= compute_kept[c];
        end else if (armed[c] && start_drain[c]) begin
          remaining[c] <= drain_kept[c];
        end else if (armed[c] && run[c]) begin
          if (remaining[c] == '0) begin
            armed[c]  <= 1'b0;
            expire[c] <= 1'b1;
          end else begin
            remaining[c] <= remaining[c] - 1'b1;
          end
        end
      end
    end
  end

endmodule
