// Routing tables read port

interface pgn_route_if;
  import pgn_pkg::*;

  logic                                                      row_req_valid;
  logic                                                      row_req_buf;
  logic [       NODE_W-1:0]                                  row_req_node;
  logic                                                      row_rsp_valid;
  logic [    MAX_NODES-1:0][CODE_ENTRY_W-1:0]                row_rsp_codes;
  logic [              1:0][   MAX_SLOTS-1:0]                slot_present;
  logic [              1:0][   MAX_SLOTS-1:0][MAX_NODES-1:0] slot_sources;
  logic                                                      piece_req_valid;
  logic                                                      piece_req_buf;
  logic [       SLOT_W-1:0]                                  piece_req_slot;
  logic [  CHUNK_IDX_W-1:0]                                  piece_req_chunk;
  logic                                                      piece_rsp_valid;
  logic [      CHUNK_W-1:0]                                  piece_rsp_data;
  logic                                                      scalar_init_valid;
  logic                                                      scalar_init_buf;
  logic [       NODE_W-1:0]                                  scalar_init_node;
  logic [SCALAR_WORD_W-1:0]                                  scalar_init_word;

  modport reader(
      output row_req_valid,
      output row_req_buf,
      output row_req_node,
      input row_rsp_valid,
      input row_rsp_codes,
      input slot_present,
      input slot_sources,
      output piece_req_valid,
      output piece_req_buf,
      output piece_req_slot,
      output piece_req_chunk,
      input piece_rsp_valid,
      input piece_rsp_data,
      input scalar_init_valid,
      input scalar_init_buf,
      input scalar_init_node,
      input scalar_init_word
  );

  modport tables(
      input row_req_valid,
      input row_req_buf,
      input row_req_node,
      output row_rsp_valid,
      output row_rsp_codes,
      output slot_present,
      output slot_sources,
      input piece_req_valid,
      input piece_req_buf,
      input piece_req_slot,
      input piece_req_chunk,
      output piece_rsp_valid,
      output piece_rsp_data,
      output scalar_init_valid,
      output scalar_init_buf,
      output scalar_init_node,
      output scalar_init_word
  );

  modport monitor(
      input row_req_valid,
      input row_req_buf,
      input row_req_node,
      input row_rsp_valid,
      input row_rsp_codes,
      input slot_present,
      input slot_sources,
      input piece_req_valid,
      input piece_req_buf,
      input piece_req_slot,
      input piece_req_chunk,
      input piece_rsp_valid,
      input piece_rsp_data,
      input scalar_init_valid,
      input scalar_init_buf,
      input scalar_init_node,
      input scalar_init_word
  );
endinterface
