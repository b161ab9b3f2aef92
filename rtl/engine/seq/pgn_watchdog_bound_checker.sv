// Watchdog bound checker

module pgn_watchdog_bound_checker
  import pgn_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4,
    parameter int unsigned CHUNK_ITEM_CYCLES = WDOG_CHUNK_ITEM_CYCLES,
    localparam int unsigned ContextWidth = $clog2(CONTEXTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [WDOG_MEM_TERM_W-1:0] mem_term,
    input logic                       arm,
    input logic [   ContextWidth-1:0] arm_context,
    input logic [   NODE_COUNT_W-1:0] arm_nodes,
    input logic [   EDGE_COUNT_W-1:0] arm_edges,
    input logic [         PASS_W-1:0] arm_passes,
    input logic [          LAYER_W:0] arm_layers,
    input logic [                2:0] arm_wpn,
    input logic [       CONTEXTS-1:0] start_compute,
    input logic [       CONTEXTS-1:0] start_drain,
    input logic [       CONTEXTS-1:0] run,
    input logic [       CONTEXTS-1:0] disarm,
    input logic [       CONTEXTS-1:0] expire,
    input logic [               31:0] memory_bound,
    input logic [               31:0] compute_bound
);

  // Cycles from an arm to its bounds
  localparam int unsigned Stages = 4;

  // Phase bounds from the inputs of an arm
  logic [63:0] items;
  logic [63:0] formula_load;
  logic [63:0] formula_compute;

  assign items = 64'(arm_nodes) + 64'(arm_edges) + 64'(MAX_NODES);
  assign formula_load = items * 64'(mem_term / 4) + 64'(mem_term) * 4;
  assign formula_compute = items * 64'(arm_passes) * 64'(arm_wpn) * 64'(2 * CHUNK_ITEM_CYCLES) +
      64'(arm_layers) * 64'(mem_term);

  // Carry the bounds of each arm to the cycle they arrive
  logic [Stages-1:0]                   pipe_valid;
  logic [Stages-1:0][ContextWidth-1:0] pipe_context;
  logic [Stages-1:0][            63:0] pipe_load;
  logic [Stages-1:0][            63:0] pipe_compute;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid   <= {pipe_valid[Stages-2:0], arm};
      pipe_context <= {pipe_context[Stages-2:0], arm_context};
      pipe_load    <= {pipe_load[Stages-2:0], formula_load};
      pipe_compute <= {pipe_compute[Stages-2:0], formula_compute};
    end
  end

  a_load_bound :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) pipe_valid[Stages-1] |-> (64'(memory_bound) == pipe_load[Stages-1]));

  a_compute_bound :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) pipe_valid[Stages-1] |-> (64'(compute_bound) == pipe_compute[Stages-1]));

  // Count the run cycles of each phase against the bound that arrived. A wave that
  // runs one cycle past its bound faults, and no wave faults sooner.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    logic        arriving;
    logic        armed;
    logic        due;
    logic [31:0] runs;
    logic [31:0] bound;
    logic [31:0] kept_compute;
    logic [31:0] kept_drain;

    assign arriving = pipe_valid[Stages-1] && (pipe_context[Stages-1] == ContextWidth'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed <= 1'b0;
        due   <= 1'b0;
      end else begin
        due <= 1'b0;
        if (disarm[c]) begin
          armed <= 1'b0;
        end else if (arriving) begin
          armed        <= 1'b1;
          runs         <= '0;
          bound        <= memory_bound;
          kept_compute <= compute_bound;
          kept_drain   <= memory_bound;
        end else if (armed && start_compute[c]) begin
          runs  <= '0;
          bound <= kept_compute;
        end else if (armed && start_drain[c]) begin
          runs  <= '0;
          bound <= kept_drain;
        end else if (armed && run[c]) begin
          if (runs == bound) begin
            armed <= 1'b0;
            due   <= 1'b1;
          end else begin
            runs <= runs + 1'b1;
          end
        end
      end
    end

    a_no_early_fault :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) expire[c] |-> due);

    a_fault_in_bound :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) due |-> expire[c]);
  end

endmodule

bind pgn_watchdog pgn_watchdog_bound_checker #(
    .CONTEXTS(CONTEXTS),
    .CHUNK_ITEM_CYCLES(CHUNK_ITEM_CYCLES)
) u_bound_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mem_term(mem_term),
    .arm(arm),
    .arm_context(arm_context),
    .arm_nodes(arm_nodes),
    .arm_edges(arm_edges),
    .arm_passes(arm_passes),
    .arm_layers(arm_layers),
    .arm_wpn(arm_wpn),
    .start_compute(start_compute),
    .start_drain(start_drain),
    .run(run),
    .disarm(disarm),
    .expire(expire),
    .memory_bound(memory_bound),
    .compute_bound(compute_bound)
);
