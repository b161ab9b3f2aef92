// Graph completion queue

module pgn_seq_done
  import pgn_pkg::*;
#(
    parameter int unsigned WAVES = 4,
    localparam int unsigned Items = WAVES * GRAPHS_PER_WAVE,
    localparam int unsigned IndexWidth = $clog2(Items)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [WAVES-1:0][GRAPHS_PER_WAVE-1:0] pending,
    output logic        [WAVES-1:0][GRAPHS_PER_WAVE-1:0] pick,
    input  logic        [WAVES-1:0]                      prog_slot,
    input  logic        [     31:0]                      graph_index[WAVES][GRAPHS_PER_WAVE],
    input  err_code_e                                    code       [WAVES][GRAPHS_PER_WAVE],
    input  logic        [WAVES-1:0][GRAPHS_PER_WAVE-1:0] overflow,
    input  logic        [     31:0]                      detail     [WAVES][GRAPHS_PER_WAVE],
    output logic                                         done_valid,
    input  logic                                         done_ready,
    output graph_done_t                                  done
);

  logic [     Items-1:0] request;
  logic [     Items-1:0] grant;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;
  logic                  load;
  logic [IndexWidth-2:0] wave;
  logic                  graph;

  // Refill the output register whenever it is empty or taken
  assign load = !done_valid || done_ready;

  for (genvar w = 0; w < WAVES; w++) begin : g_wave
    for (genvar g = 0; g < GRAPHS_PER_WAVE; g++) begin : g_graph
      assign request[w*GRAPHS_PER_WAVE+g] = pending[w][g];
      assign pick[w][g] = load && grant[w*GRAPHS_PER_WAVE+g];
    end
  end

  pgn_rr_arb #(
      .N(Items)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .hold(!load),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign wave  = grant_index[IndexWidth-1:1];
  assign graph = grant_index[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (load) begin
      done_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && grant_valid) begin
      done.prog_slot   <= prog_slot[wave];
      done.graph_index <= graph_index[wave][graph];
      done.code        <= code[wave][graph];
      done.overflow    <= overflow[wave][graph];
      done.detail      <= detail[wave][graph];
    end
  end

endmodule
