// Watchdog properties

module fv_watchdog
  import pgn_pkg::*;
#(
    parameter int unsigned CONTEXTS = 2,
    parameter int unsigned CHUNK_ITEM_CYCLES = WDOG_CHUNK_ITEM_CYCLES,
    // Largest inputs of the bound arithmetic part
    parameter int unsigned MAX_COUNT = 1,
    parameter int unsigned MAX_MEM_TERM = 5,
    // Part of the proof: 0 the bound arithmetic, 1 the counting against the bounds
    parameter int unsigned PART = 0,
    localparam int unsigned ContextWidth = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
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
    input logic [       CONTEXTS-1:0] disarm
);

  // Cycles from an arm to the bounds taking effect
  localparam int unsigned Stages = 4;

  logic [CONTEXTS-1:0] expire;
  // Starts low in a proof, and the first reset sets it
  logic                started = 1'b0;

  pgn_watchdog #(
      .CONTEXTS(CONTEXTS),
      .CHUNK_ITEM_CYCLES(CHUNK_ITEM_CYCLES)
  ) u_dut (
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
      .expire(expire)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Small inputs, which keep the multipliers within the solver's reach
  m_small :
  assume property (@(posedge clk) (arm_nodes <= MAX_COUNT) && (arm_edges <= MAX_COUNT) &&
                   (arm_passes <= MAX_COUNT) && (arm_layers <= MAX_COUNT) &&
                   (arm_wpn <= MAX_COUNT) && (mem_term <= MAX_MEM_TERM));
  m_context :
  assume property (@(posedge clk) 32'(arm_context) < CONTEXTS);

  // Phase bounds of a wave, from the formula that the specification gives
  logic [63:0] items;
  logic [63:0] formula_load;
  logic [63:0] formula_compute;

  assign items = 64'(arm_nodes) + 64'(arm_edges) + 64'(MAX_NODES);
  assign formula_load = items * 64'(mem_term / 4) + 64'(mem_term) * 4;
  assign formula_compute = items * 64'(arm_passes) * 64'(arm_wpn) * 64'(2 * CHUNK_ITEM_CYCLES) +
      64'(arm_layers) * 64'(mem_term);

  // Carry the bounds of each arm to the cycle they take effect
  logic [Stages-1:0]                   pipe_valid;
  logic [Stages-1:0][ContextWidth-1:0] pipe_context;
  logic [Stages-1:0][            63:0] pipe_load;
  logic [Stages-1:0][            63:0] pipe_compute;
  logic [      63:0]                   arrived_load;
  logic [      63:0]                   arrived_compute;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid[0]   <= arm;
      pipe_context[0] <= arm_context;
      pipe_load[0]    <= formula_load;
      pipe_compute[0] <= formula_compute;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        pipe_valid[stage]   <= pipe_valid[stage-1];
        pipe_context[stage] <= pipe_context[stage-1];
        pipe_load[stage]    <= pipe_load[stage-1];
        pipe_compute[stage] <= pipe_compute[stage-1];
      end
    end
  end

  if (PART == 0) begin : g_bounds
    // The bounds that arrive are the formula's for the inputs of their arm
    assign arrived_load    = pipe_load[Stages-1];
    assign arrived_compute = pipe_compute[Stages-1];

    a_load_bound :
    assert property (@(posedge clk) !started || !rst_n || !pipe_valid[Stages-1] ||
                     (64'(u_dut.memory_bound) == arrived_load));
    a_compute_bound :
    assert property (@(posedge clk) !started || !rst_n || !pipe_valid[Stages-1] ||
                     (64'(u_dut.compute_bound) == arrived_compute));
  end else begin : g_counting
    // Take the bounds as the design computes them, which the proof leaves free, so the
    // counting is proved for every bound and without the multipliers
    assign arrived_load    = 64'(u_dut.memory_bound);
    assign arrived_compute = 64'(u_dut.compute_bound);
  end

  // Count the run cycles of each phase against its bound. A wave that runs one cycle
  // past the bound must fault, and no wave faults sooner.
  logic [CONTEXTS-1:0]       armed;
  logic [CONTEXTS-1:0]       due;
  logic [CONTEXTS-1:0][31:0] runs;
  logic [CONTEXTS-1:0][31:0] bound;
  logic [CONTEXTS-1:0][31:0] kept_compute;
  logic [CONTEXTS-1:0][31:0] kept_drain;
  logic [CONTEXTS-1:0]       arriving;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    assign arriving[c] = pipe_valid[Stages-1] && (pipe_context[Stages-1] == ContextWidth'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed[c] <= 1'b0;
        due[c]   <= 1'b0;
      end else begin
        due[c] <= 1'b0;
        if (disarm[c]) begin
          armed[c] <= 1'b0;
        end else if (arriving[c]) begin
          armed[c]        <= 1'b1;
          runs[c]         <= '0;
          bound[c]        <= 32'(arrived_load);
          kept_compute[c] <= 32'(arrived_compute);
          kept_drain[c]   <= 32'(arrived_load);
        end else if (armed[c] && start_compute[c]) begin
          runs[c]  <= '0;
          bound[c] <= kept_compute[c];
        end else if (armed[c] && start_drain[c]) begin
          runs[c]  <= '0;
          bound[c] <= kept_drain[c];
        end else if (armed[c] && run[c]) begin
          if (runs[c] == bound[c]) begin
            armed[c] <= 1'b0;
            due[c]   <= 1'b1;
          end else begin
            runs[c] <= runs[c] + 1'b1;
          end
        end
      end
    end

    if (PART == 1) begin : g_check
      a_no_early_fault :
      assert property (@(posedge clk) !started || !rst_n || !expire[c] || due[c]);

      a_fault_in_bound :
      assert property (@(posedge clk) !started || !rst_n || !due[c] || expire[c]);

      // Lemmas that let induction close: the design's count and kept bounds follow the
      // model's
      l_armed :
      assert property (@(posedge clk) !started || !rst_n || (armed[c] == u_dut.armed[c]));
      l_runs :
      assert property (@(posedge clk) !started || !rst_n || !armed[c] || (runs[c] <= bound[c]));
      l_remaining :
      assert property (@(posedge clk) !started || !rst_n || !armed[c] ||
                       (33'(u_dut.u_remaining.words[c]) + 33'(runs[c]) == 33'(bound[c])));
      l_kept :
      assert property (@(posedge clk) !started || !rst_n || !armed[c] ||
                       ((u_dut.u_compute_kept.words[c] == kept_compute[c]) &&
                        (u_dut.u_drain_kept.words[c] == kept_drain[c])));
    end
  end

endmodule

// Per-context registers that the counting lemmas read
bind pgn_watchdog fv_storage #(
    .WORDS(CONTEXTS),
    .WIDTH(32)
) u_remaining (.storage(remaining));

bind pgn_watchdog fv_storage #(
    .WORDS(CONTEXTS),
    .WIDTH(32)
) u_compute_kept (.storage(compute_kept));

bind pgn_watchdog fv_storage #(
    .WORDS(CONTEXTS),
    .WIDTH(32)
) u_drain_kept (.storage(drain_kept));
