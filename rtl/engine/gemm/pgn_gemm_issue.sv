// GEMM row issue

module pgn_gemm_issue
  import pgn_pkg::*;
  import pgn_gemm_pkg::*;
#(
    // The parameters take the package's names and default to its values
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MACS_PER_TREE = pgn_pkg::MACS_PER_TREE,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned TILE_COUNT_W  = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Pass
    input  logic                           setup,
    input  logic                           run,
    input  logic                           pass_acc,
    input  logic                           pass_gvec,
    input  logic       [ NODE_COUNT_W-1:0] pass_split,
    input  logic       [              2:0] pass_wpn,
    input  logic       [              7:0] pass_in_width,
    input  logic       [              7:0] pass_out_width,
    input  logic       [  FEAT_ADDR_W-1:0] pass_in_base,
    input  logic       [  FEAT_ADDR_W-1:0] pass_out_base,
    input  logic       [       NODE_W-1:0] setup_row,
    input  logic       [       NODE_W-1:0] row_first,
    input  logic       [       NODE_W-1:0] row_last,
    input  logic       [       NODE_W-1:0] graph_first     [GRAPHS_PER_WAVE],
    input  logic       [       NODE_W-1:0] graph_last      [GRAPHS_PER_WAVE],
    input  logic       [ GEMM_KSTEP_W-1:0] last_kstep,
    input  logic       [    CHUNK_IDX_W:0] in_chunks,
    input  logic                           pooling,
    // Flow control
    input  logic       [    CHUNK_IDX_W:0] upstream_chunks,
    input  logic       [ TILE_COUNT_W-1:0] tiles_received,
    input  logic                           credit_available,
    input  logic                           in_req_ready,
    // Issued row
    output gemm_item_t                     issue_item,
    output logic       [MACS_PER_TREE-1:0] issue_mask,
    output logic                           accept,
    output logic                           tile_ready,
    output logic                           loading,
    output logic       [  CHUNK_IDX_W-1:0] group,
    // Feature read
    output logic                           in_req_valid,
    output logic       [  FEAT_ADDR_W-1:0] in_req_addr,
    output logic       [              1:0] in_req_half,
    output logic       [              9:0] mac_count
);

  localparam int unsigned GroupCountW = CHUNK_IDX_W + 1;
  localparam int unsigned MacCountW = 10;

  logic [NODE_W-1:0] row;
  logic [GEMM_KSTEP_W-1:0] kstep;
  logic [TILE_COUNT_W-1:0] tile;
  logic row_graph;
  logic row_is_last;
  logic kstep_is_first;
  logic kstep_is_last;
  logic first_of_graph;
  logic last_of_graph;
  logic [GroupCountW-1:0] kstep_chunks;
  logic upstream_ready;
  logic issue_valid;
  logic [FEAT_ADDR_W-1:0] row_offset;
  logic [FEAT_ADDR_W-1:0] read_base;
  logic [FEAT_ADDR_W-1:0] read_word;
  logic [5:0] kstep_lanes;
  logic [4:0] group_lanes;

  // Describe the item at the issue counters
  assign row_graph      = pass_gvec ? row[0] : (NODE_COUNT_W'(row) >= pass_split);
  assign row_is_last    = row == row_last;
  assign kstep_is_first = kstep == '0;
  assign kstep_is_last  = kstep == last_kstep;
  assign first_of_graph = row == graph_first[row_graph];
  assign last_of_graph  = row == graph_last[row_graph];
  assign row_offset     = FEAT_ADDR_W'(row) * FEAT_ADDR_W'(pass_wpn);

  // In an accumulating pass each column group starts with one load item a row, which
  // reads the row's old output chunk and writes its accumulator in place of the first
  // k-step
  always_comb begin
    issue_item.row = row;
    issue_item.graph = row_graph;
    issue_item.kstep = kstep;
    issue_item.group = group;
    issue_item.acc_index = pooling ? NODE_W'(row_graph) : row;
    issue_item.fresh = loading || (kstep_is_first && !pass_acc && (!pooling || first_of_graph));
    issue_item.emit = !loading && kstep_is_last && (!pooling || last_of_graph);
    issue_item.first_of_tile = !loading && (row == row_first);
    issue_item.group_last = !loading && kstep_is_last && row_is_last;
    issue_item.load = loading;
  end

  // Rows of k-step c read chunks 2c and 2c + 1, which a pass still running before this one
  // may be writing. Rows that emit also wait until that pass is over, because it may still
  // read the output region.
  assign kstep_chunks = ({1'b0, kstep, 1'b1} + 1'b1 < in_chunks) ? {1'b0, kstep, 1'b1} + 1'b1 :
      in_chunks;
  // A load item of group g waits until that pass has written chunk g, in case it writes
  // the output region.
  assign upstream_ready = loading ? (upstream_chunks > GroupCountW'(group)) :
      (upstream_chunks >= kstep_chunks) &&
      (!issue_item.emit || (upstream_chunks == GroupCountW'(MAX_CHUNKS)));

  // Issue one row a cycle once its tile and input are in and its output has room
  assign tile_ready = tiles_received > tile;
  assign issue_valid = run && (loading || tile_ready) && upstream_ready &&
      (!issue_item.emit || credit_available);
  assign in_req_valid = issue_valid && !pass_gvec;
  assign read_base = loading ? pass_out_base : pass_in_base;
  assign read_word = loading ? FEAT_ADDR_W'(group[CHUNK_IDX_W-1:1]) : FEAT_ADDR_W'(kstep);
  assign in_req_addr = read_base + row_offset + read_word;
  assign in_req_half = !loading ? 2'b11 : group[0] ? 2'b10 : 2'b01;
  assign accept = issue_valid && (pass_gvec || in_req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row     <= '0;
      loading <= 1'b0;
      kstep   <= '0;
      group   <= '0;
      tile    <= '0;
    end else if (setup) begin
      row     <= setup_row;
      loading <= pass_acc;
      kstep   <= '0;
      group   <= '0;
      tile    <= '0;
    end else if (accept) begin
      if (row_is_last) begin
        row <= row_first;
        if (loading) begin
          loading <= 1'b0;
        end else begin
          tile <= tile + 1'b1;
          if (kstep_is_last) begin
            kstep   <= '0;
            group   <= group + 1'b1;
            loading <= pass_acc;
          end else begin
            kstep <= kstep + 1'b1;
          end
        end
      end else begin
        row <= row + 1'b1;
      end
    end
  end

  // Count the useful MACs of each accepted row
  assign kstep_lanes = (pass_in_width - {kstep, 5'd0} >= 8'd32) ? 6'd32 :
      6'(pass_in_width - {kstep, 5'd0});
  assign group_lanes = (pass_out_width - {group, 4'd0} >= 8'd16) ? 5'd16 :
      5'(pass_out_width - {group, 4'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_count <= '0;
    end else if (accept && !loading) begin
      mac_count <= MacCountW'(kstep_lanes) * MacCountW'(group_lanes);
    end else begin
      mac_count <= '0;
    end
  end

  // Features at and beyond in_width read as zero, since a region may hold stale chunks
  // there, and a load item feeds the trees nothing
  always_comb begin
    for (int lane = 0; lane < MACS_PER_TREE; lane++) begin
      issue_mask[lane] = !loading && (6'(lane) < kstep_lanes);
    end
  end

endmodule
