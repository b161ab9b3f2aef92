// Routing tables and degree scalars

module pgn_edge_tables
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             start,
    input  logic                                                             cancel,
    input  logic                                                             load_buf,
    input  logic                                                             apply_valid,
    input  table_edge_t                                                      apply_edge,
    input  logic                                                             fault_clear,
    input  logic        [    MAX_NODES-1:0]                                  clear_nodes,
    input  logic        [    MAX_SLOTS-1:0]                                  clear_slots,
    input  logic                                                             scalar_start,
    input  logic        [    MAX_NODES-1:0]                                  scalar_nodes,
    output logic                                                             busy,
    input  logic                                                             row_req_valid,
    input  logic                                                             row_req_buf,
    input  logic        [       NODE_W-1:0]                                  row_req_node,
    output logic                                                             row_rsp_valid,
    output logic        [    MAX_NODES-1:0][CODE_ENTRY_W-1:0]                row_rsp_codes,
    output logic        [              1:0][   MAX_SLOTS-1:0][MAX_NODES-1:0] slot_sources,
    output logic                                                             scalar_init_valid,
    output logic                                                             scalar_init_buf,
    output logic        [       NODE_W-1:0]                                  scalar_init_node,
    output logic        [SCALAR_WORD_W-1:0]                                  scalar_init_word
);

  typedef logic [MAX_NODES-1:0][CODE_ENTRY_W-1:0] code_row_t;

  // Row being assembled
  logic                                       row_open;
  logic        [   NODE_W-1:0]                row_source;
  code_row_t                                  row_entries;
  logic                                       row_write;
  logic        [          1:0][MAX_NODES-1:0] row_valid;
  logic        [MAX_NODES-1:0][ DEGREE_W-1:0] in_degree;

  // Row reads
  logic                                       read_valid;
  logic                                       read_row_valid;
  code_row_t                                  ram_rdata;

  // Scalar initialisation
  logic        [MAX_NODES-1:0]                scalar_left;
  logic                                       pick_valid;
  logic        [   NODE_W-1:0]                pick_node;
  logic                                       lookup_valid;
  logic        [   NODE_W-1:0]                lookup_node;
  logic        [ DEGREE_W-1:0]                lookup_degree;
  logic                                       scalar_valid;
  logic        [   NODE_W-1:0]                scalar_node;
  logic        [ DEGREE_W-1:0]                scalar_degree;
  logic signed [   DATA_W-1:0]                inv_sqrt;
  logic signed [   DATA_W-1:0]                inv;
  logic signed [   DATA_W-1:0]                log1p;
  logic                                       next_valid;
  logic        [   NODE_W-1:0]                next_node;

  // Write the open row when the source changes or the graph ends
  assign row_write = apply_valid && row_open && (apply_edge.last || (apply_edge.source != row_source));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open    <= 1'b0;
      row_source  <= '0;
      row_entries <= '0;
    end else if (start || cancel) begin
      row_open <= 1'b0;
    end else if (apply_valid) begin
      if (apply_edge.last) begin
        row_open <= 1'b0;
      end else begin
        row_open   <= 1'b1;
        row_source <= apply_edge.source;
        if (row_write || !row_open) begin
          row_entries <= '0;
        end
        row_entries[apply_edge.destination] <= {1'b1, apply_edge.slot};
      end
    end
  end

  pgn_ram_1r1w #(
      .WORDS(CODE_ROWS),
      .WIDTH(CODE_ROW_W)
  ) u_code_matrix (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (row_req_valid),
      .raddr({row_req_buf, row_req_node}),
      .rdata(ram_rdata),
      .wen  (row_write),
      .waddr({load_buf, row_source}),
      .wdata(row_entries)
  );

  // Written rows, sources of each slot and in-degrees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid    <= '0;
      slot_sources <= '0;
      in_degree    <= '0;
    end else if (start) begin
      row_valid[load_buf]    <= '0;
      slot_sources[load_buf] <= '0;
      in_degree              <= '0;
    end else begin
      if (row_write) begin
        row_valid[load_buf][row_source] <= 1'b1;
      end
      if (apply_valid && !apply_edge.last) begin
        slot_sources[load_buf][apply_edge.slot][apply_edge.source] <= 1'b1;
        in_degree[apply_edge.destination] <= in_degree[apply_edge.destination] + 1'b1;
      end
      if (fault_clear) begin
        row_valid[load_buf] <= row_valid[load_buf] & ~clear_nodes;
        for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
          if (clear_slots[slot]) begin
            slot_sources[load_buf][slot] <= '0;
          end
        end
        for (int unsigned node = 0; node < MAX_NODES; node++) begin
          if (clear_nodes[node]) begin
            in_degree[node] <= '0;
          end
        end
      end
    end
  end

  // Row read, rows not written in this load read as empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid     <= 1'b0;
      read_row_valid <= 1'b0;
      row_rsp_valid  <= 1'b0;
    end else begin
      read_valid     <= row_req_valid;
      read_row_valid <= row_req_valid && row_valid[row_req_buf][row_req_node];
      row_rsp_valid  <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      row_rsp_codes <= read_row_valid ? ram_rdata : '0;
    end
  end

  // Lowest node still to initialise
  always_comb begin
    next_valid = (scalar_left != '0);
    next_node  = '0;
    for (int signed node = MAX_NODES - 1; node >= 0; node--) begin
      if (scalar_left[node]) begin
        next_node = NODE_W'(node);
      end
    end
  end

  // One node a cycle through the degree table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scalar_left  <= '0;
      pick_valid   <= 1'b0;
      lookup_valid <= 1'b0;
      scalar_valid <= 1'b0;
    end else if (cancel) begin
      scalar_left  <= '0;
      pick_valid   <= 1'b0;
      lookup_valid <= 1'b0;
      scalar_valid <= 1'b0;
    end else begin
      if (scalar_start) begin
        scalar_left <= scalar_nodes;
      end else if (next_valid) begin
        scalar_left[next_node] <= 1'b0;
      end
      pick_valid   <= next_valid && !scalar_start;
      lookup_valid <= pick_valid;
      scalar_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_node     <= next_node;
    lookup_node   <= pick_node;
    lookup_degree <= in_degree[pick_node];
    scalar_node   <= lookup_node;
    scalar_degree <= lookup_degree;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_degree_rom u_degree_rom (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (lookup_valid),
      .in_degree   (lookup_degree),
      .out_valid   (),
      .out_inv_sqrt(inv_sqrt),
      .out_inv     (inv),
      .out_log1p   (log1p)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scalar_init_valid = scalar_valid;
  assign scalar_init_buf = load_buf;
  assign scalar_init_node = scalar_node;
  assign scalar_init_word = {DATA_W'(scalar_degree), log1p, inv, inv_sqrt};

  assign busy = (scalar_left != '0) || pick_valid || lookup_valid || scalar_valid;

endmodule
