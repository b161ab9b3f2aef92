// Window ranking and pairing

module pgn_cmd_pair
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window contents, stable while the version holds
    input logic [WINDOW_DEPTH-1:0]                   valid,
    input logic [WINDOW_DEPTH-1:0][NODE_COUNT_W-1:0] nodes,
    input logic [WINDOW_DEPTH-1:0][EDGE_COUNT_W-1:0] edges,
    input logic [WINDOW_DEPTH-1:0][SLOT_COUNT_W-1:0] slots,
    input logic [   VERSION_W-1:0]                   version,

    // Decision for the window of decision_version
    output logic                    decision_valid,
    output logic [   VERSION_W-1:0] decision_version,
    output logic [WINDOW_DEPTH-1:0] largest,
    output logic [WINDOW_DEPTH-1:0] partner,
    output logic                    partner_found
);

  localparam int unsigned Depth = WINDOW_DEPTH;

  // Stage 1: pairwise order by edge count, ties by position
  logic [       Depth-1:0][ Depth-1:0] before_1;
  logic [       Depth-1:0]             valid_1;
  logic [   VERSION_W-1:0]             version_1;

  // Stage 2: rank, 0 for the most edges
  logic [       Depth-1:0][RANK_W-1:0] rank_2;
  logic [       Depth-1:0]             valid_2;
  logic [   VERSION_W-1:0]             version_2;

  // Stage 3: the largest graph and its sizes
  logic [       Depth-1:0]             largest_3;
  logic [       Depth-1:0][RANK_W-1:0] rank_3;
  logic [       Depth-1:0]             valid_3;
  logic [NODE_COUNT_W-1:0]             largest_nodes_3;
  logic [EDGE_COUNT_W-1:0]             largest_edges_3;
  logic [SLOT_COUNT_W-1:0]             largest_slots_3;
  logic [   VERSION_W-1:0]             version_3;

  // Stage 4: graphs that fit beside it
  logic [       Depth-1:0]             fit_4;
  logic [       Depth-1:0][RANK_W-1:0] rank_4;
  logic [       Depth-1:0]             largest_4;
  logic [   VERSION_W-1:0]             version_4;

  // Stage 5: fitting graphs by rank
  logic [       Depth-1:0]             by_rank_5;
  logic [       Depth-1:0]             fit_5;
  logic [       Depth-1:0][RANK_W-1:0] rank_5;
  logic [       Depth-1:0]             largest_5;
  logic [   VERSION_W-1:0]             version_5;

  logic [       Depth-1:0]             largest_select;
  logic [NODE_COUNT_W-1:0]             largest_nodes;
  logic [EDGE_COUNT_W-1:0]             largest_edges;
  logic [SLOT_COUNT_W-1:0]             largest_slots;
  logic [       Depth-1:0]             fit;
  logic [       Depth-1:0]             by_rank;
  logic [      RANK_W-1:0]             best_rank;
  logic [       Depth-1:0]             partner_select;

  // Stage 1
  always_ff @(posedge clk) begin
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      for (int unsigned other = 0; other < Depth; other++) begin
        before_1[graph][other] <= (other != graph) && valid[other] &&
            ((edges[other] > edges[graph]) || ((edges[other] == edges[graph]) && (other < graph)));
      end
    end
  end

  // Occupancy and versions are reset so nothing is decided from the power-up state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= '0;
      valid_2   <= '0;
      valid_3   <= '0;
      largest_3 <= '0;
      fit_4     <= '0;
      largest_4 <= '0;
      fit_5     <= '0;
      largest_5 <= '0;
      version_1 <= '0;
      version_2 <= '0;
      version_3 <= '0;
      version_4 <= '0;
      version_5 <= '0;
    end else begin
      valid_1   <= valid;
      valid_2   <= valid_1;
      valid_3   <= valid_2;
      largest_3 <= largest_select;
      fit_4     <= fit;
      largest_4 <= largest_3;
      fit_5     <= fit_4;
      largest_5 <= largest_4;
      version_1 <= version;
      version_2 <= version_1;
      version_3 <= version_2;
      version_4 <= version_3;
      version_5 <= version_4;
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      rank_2[graph] <= RANK_W'($countones(before_1[graph]));
    end
  end

  // Stage 3
  always_comb begin
    largest_nodes = '0;
    largest_edges = '0;
    largest_slots = '0;
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      largest_select[graph] = valid_2[graph] && (rank_2[graph] == '0);
      if (largest_select[graph]) begin
        largest_nodes |= nodes[graph];
        largest_edges |= edges[graph];
        largest_slots |= slots[graph];
      end
    end
  end

  always_ff @(posedge clk) begin
    rank_3          <= rank_2;
    largest_nodes_3 <= largest_nodes;
    largest_edges_3 <= largest_edges;
    largest_slots_3 <= largest_slots;
  end

  // Stage 4
  always_comb begin
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      fit[graph] = valid_3[graph] && !largest_3[graph] &&
          ((NODE_COUNT_W + 1)'(nodes[graph]) + (NODE_COUNT_W + 1)'(largest_nodes_3) <=
           (NODE_COUNT_W + 1)'(MAX_NODES)) &&
          ((EDGE_COUNT_W + 1)'(edges[graph]) + (EDGE_COUNT_W + 1)'(largest_edges_3) <=
           (EDGE_COUNT_W + 1)'(MAX_EDGES)) &&
          ((SLOT_COUNT_W + 1)'(slots[graph]) + (SLOT_COUNT_W + 1)'(largest_slots_3) <=
           (SLOT_COUNT_W + 1)'(MAX_SLOTS));
    end
  end

  always_ff @(posedge clk) begin
    rank_4 <= rank_3;
  end

  // Stage 5
  always_comb begin
    by_rank = '0;
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      for (int unsigned position = 0; position < Depth; position++) begin
        if (fit_4[graph] && rank_4[graph] == RANK_W'(position)) begin
          by_rank[position] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    by_rank_5 <= by_rank;
    rank_5    <= rank_4;
  end

  // Stage 6: the fitting graph with the fewest edges
  always_comb begin
    best_rank = '0;
    for (int unsigned position = 0; position < Depth; position++) begin
      if (by_rank_5[position]) begin
        best_rank = RANK_W'(position);
      end
    end
    for (int unsigned graph = 0; graph < Depth; graph++) begin
      partner_select[graph] = fit_5[graph] && (rank_5[graph] == best_rank);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision_valid <= 1'b0;
    end else begin
      decision_valid <= (largest_5 != '0);
    end
  end

  always_ff @(posedge clk) begin
    decision_version <= version_5;
    largest          <= largest_5;
    partner          <= partner_select;
    partner_found    <= (by_rank_5 != '0);
  end

endmodule
