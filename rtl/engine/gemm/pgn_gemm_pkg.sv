// GEMM unit definitions

package pgn_gemm_pkg;
  import pgn_pkg::*;

  localparam int unsigned GEMM_KSTEP_W = $clog2(MAX_WPN);

  // Row item carried from issue to the output queue
  typedef struct packed {
    logic [NODE_W-1:0]       row;
    logic                    graph;
    logic [GEMM_KSTEP_W-1:0] kstep;
    logic [CHUNK_IDX_W-1:0]  group;
    logic [NODE_W-1:0]       acc_index;
    logic                    fresh;
    logic                    emit;
    logic                    first_of_tile;
    logic                    group_last;
    logic                    load;
  } gemm_item_t;

  // The entry holds the node rather than the address, so the queue stays in flops
  typedef struct packed {
    logic [NODE_W-1:0]      node;
    logic                   graph;
    logic [CHUNK_IDX_W-1:0] group;
    logic                   group_last;
    logic [CHUNK_W-1:0]     chunk;
  } gemm_out_entry_t;

endpackage
