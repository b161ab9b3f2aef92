// Scatter to MPU multicast port

interface pgn_mcast_if
  import pgn_pkg::*;
#(
    parameter int unsigned MPUS = NUM_MPUS
);

  localparam int unsigned LocalNodes = MAX_NODES / MPUS;
  localparam int unsigned LocalWidth = $clog2(LocalNodes);

  // Queue entries, sent only against a credit
  logic                     item_valid;
  logic                     item_marker;
  logic [   LocalNodes-1:0] item_targets;
  logic [ EDGE_ROUND_W-1:0] item_round;
  logic                     item_parity;
  logic [  CHUNK_IDX_W-1:0] item_chunk;
  logic [      CHUNK_W-1:0] item_src;
  logic [SCALAR_WORD_W-1:0] item_ssc;
  logic                     credit;

  // Edge piece of a round
  logic                     edge_valid;
  logic [ EDGE_ROUND_W-1:0] edge_round;
  logic [      CHUNK_W-1:0] edge_data;

  // Destination piece and scalar word of a node
  logic                     dst_valid;
  logic                     dst_parity;
  logic [   LocalWidth-1:0] dst_node;
  logic [      CHUNK_W-1:0] dst_data;
  logic [SCALAR_WORD_W-1:0] dst_scalar;
  logic [       DATA_W-1:0] dst_inv;

  // Progress reported back
  logic                     retire;
  logic [ EDGE_ROUND_W-1:0] retire_round;
  logic                     chunk_done;
  logic                     chunk_done_parity;

  modport scatter(
      output item_valid,
      output item_marker,
      output item_targets,
      output item_round,
      output item_parity,
      output item_chunk,
      output item_src,
      output item_ssc,
      input credit,
      output edge_valid,
      output edge_round,
      output edge_data,
      output dst_valid,
      output dst_parity,
      output dst_node,
      output dst_data,
      output dst_scalar,
      output dst_inv,
      input retire,
      input retire_round,
      input chunk_done,
      input chunk_done_parity
  );

  modport mpu(
      input item_valid,
      input item_marker,
      input item_targets,
      input item_round,
      input item_parity,
      input item_chunk,
      input item_src,
      input item_ssc,
      output credit,
      input edge_valid,
      input edge_round,
      input edge_data,
      input dst_valid,
      input dst_parity,
      input dst_node,
      input dst_data,
      input dst_scalar,
      input dst_inv,
      output retire,
      output retire_round,
      output chunk_done,
      output chunk_done_parity
  );

  modport monitor(
      input item_valid,
      input item_marker,
      input item_targets,
      input item_round,
      input item_parity,
      input item_chunk,
      input item_src,
      input item_ssc,
      input credit,
      input edge_valid,
      input edge_round,
      input edge_data,
      input dst_valid,
      input dst_parity,
      input dst_node,
      input dst_data,
      input dst_scalar,
      input dst_inv,
      input retire,
      input retire_round,
      input chunk_done,
      input chunk_done_parity
  );
endinterface
