// GEMM to scatter staging port

interface pgn_stage_if;
  import pgn_pkg::*;

  // One output chunk of a node, the last of its column group marked
  logic                   wr_valid;
  logic                   wr_ready;
  logic [     NODE_W-1:0] wr_node;
  logic [CHUNK_IDX_W-1:0] wr_chunk;
  logic                   wr_last;
  logic [    CHUNK_W-1:0] wr_data;

  modport writer(
      output wr_valid,
      input wr_ready,
      output wr_node,
      output wr_chunk,
      output wr_last,
      output wr_data
  );

  modport buffer(
      input wr_valid,
      output wr_ready,
      input wr_node,
      input wr_chunk,
      input wr_last,
      input wr_data
  );

  modport monitor(
      input wr_valid,
      input wr_ready,
      input wr_node,
      input wr_chunk,
      input wr_last,
      input wr_data
  );
endinterface
