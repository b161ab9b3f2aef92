// Per-wave watchdog

module pgn_watchdog
  import pgn_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned CHUNK_ITEM_CYCLES = 16 * (MSG_OPS + UPD_OPS),
    parameter int unsigned LOAD_ITEM_CYCLES = 8192,
    parameter int unsigned MEMORY_CYCLES = 40960,
    localparam int unsigned ContextWidth = $clog2(CONTEXTS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Bound of a wave, given at dispatch
    input  logic                    arm,
    input  logic [ContextWidth-1:0] arm_context,
    input  logic [NODE_COUNT_W-1:0] arm_nodes,
    input  logic [EDGE_COUNT_W-1:0] arm_edges,
    input  logic [      PASS_W-1:0] arm_passes,
    input  logic [       LAYER_W:0] arm_layers,
    input  logic [             2:0] arm_wpn,
    // Counting and expiry of each wave
    input  logic [    CONTEXTS-1:0] run,
    input  logic [    CONTEXTS-1:0] disarm,
    output logic [    CONTEXTS-1:0] expire
);

  // The bound, in cycles, is
  //
  //   items x (passes x 2 x wpn x CHUNK_ITEM_CYCLES + LOAD_ITEM_CYCLES)
  //     + (layers + 8) x MEMORY_CYCLES
  //
  // with items = nodes + edges + 64. A pass has at most 2 x wpn chunks, and each chunk
  // runs a message sequence per edge and an update sequence per node on one MPU in the
  // worst case (a star graph), at 16 cycles per op when every op is a table function,
  // so CHUNK_ITEM_CYCLES = 16 x (MSG_OPS + UPD_OPS). The 64 extra items cover the GEMM
  // tiles and the per-chunk pipeline drain. LOAD_ITEM_CYCLES covers the load and the
  // write-back of one node or edge when every encoding lookup misses and is refused
  // behind other engines' fills. MEMORY_CYCLES is one dependent memory round trip at 400
  // cycles of latency queued behind a whole weight ring prefetch (16,384 beats) and the
  // loads and write-backs of the other engines, doubled. The load takes four round trips,
  // the write-back four and the slot fetch of each layer one.
  localparam int unsigned BoundWidth = 32;
  localparam int unsigned ItemWidth = EDGE_COUNT_W + 1;
  localparam int unsigned PerItemWidth = 24;

  logic                    stage_valid  [       4];
  logic [ContextWidth-1:0] stage_context[       4];
  logic [   ItemWidth-1:0] items        [       3];
  logic [             7:0] pass_chunks;
  logic [PerItemWidth-1:0] pass_cycles;
  logic [PerItemWidth-1:0] per_item;
  logic [  BoundWidth-1:0] memory_term  [       4];
  logic [  BoundWidth-1:0] item_term;
  logic [  BoundWidth-1:0] bound;
  logic [  BoundWidth-1:0] remaining    [CONTEXTS];
  logic [    CONTEXTS-1:0] armed;

  // Stage 1: items, chunk passes and the memory term
  always_ff @(posedge clk) begin
    items[0]       <= ItemWidth'(arm_nodes) + ItemWidth'(arm_edges) + ItemWidth'(MAX_NODES);
    pass_chunks    <= 8'(arm_passes) * 8'({arm_wpn, 1'b0});
    memory_term[0] <= BoundWidth'(arm_layers + (LAYER_W + 1)'(8)) * MEMORY_CYCLES;
  end

  // Stage 2: cycles per item
  always_ff @(posedge clk) begin
    pass_cycles    <= PerItemWidth'(pass_chunks) * PerItemWidth'(CHUNK_ITEM_CYCLES);
    items[1]       <= items[0];
    memory_term[1] <= memory_term[0];
  end

  // Stage 3
  always_ff @(posedge clk) begin
    per_item       <= pass_cycles + PerItemWidth'(LOAD_ITEM_CYCLES);
    items[2]       <= items[1];
    memory_term[2] <= memory_term[1];
  end

  // Stage 4
  always_ff @(posedge clk) begin
    item_term      <= BoundWidth'(items[2]) * BoundWidth'(per_item);
    memory_term[3] <= memory_term[2];
  end

  assign bound = item_term + memory_term[3];

  // Track which wave each stage belongs to
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= '{default: 1'b0};
      stage_context <= '{default: '0};
    end else begin
      stage_valid[0]   <= arm;
      stage_context[0] <= arm_context;
      for (int unsigned stage = 1; stage < 4; stage++) begin
        stage_valid[stage]   <= stage_valid[stage-1];
        stage_context[stage] <= stage_context[stage-1];
      end
    end
  end

  // Counters, loaded with the bound and counted down while the wave runs
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed[c]     <= 1'b0;
        remaining[c] <= '0;
        expire[c]    <= 1'b0;
      end else begin
        expire[c] <= 1'b0;
        if (disarm[c]) begin
          armed[c] <= 1'b0;
        end else if (stage_valid[3] && (stage_context[3] == ContextWidth'(c))) begin
          armed[c]     <= 1'b1;
          remaining[c] <= bound;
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
