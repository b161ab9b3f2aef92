// MPU to gather port

interface pgn_agg_if
  import pgn_pkg::*;
#(
    parameter int unsigned MPUS = NUM_MPUS
);

  localparam int unsigned LocalWidth = $clog2(MAX_NODES / MPUS);

  // Message result to accumulate
  logic                  msg_valid;
  logic [LocalWidth-1:0] msg_node;
  logic                  msg_parity;
  logic [   CHUNK_W-1:0] msg_data;

  // Request for a node's aggregate, never in the same cycle as a message
  logic                  fin_valid;
  logic [LocalWidth-1:0] fin_node;
  logic                  fin_parity;
  logic [    DATA_W-1:0] fin_inv;

  // Aggregate, in request order
  logic                  rsp_valid;
  logic [LocalWidth-1:0] rsp_node;
  logic                  rsp_parity;
  logic [   CHUNK_W-1:0] rsp_data;
  logic                  rsp_overflow;
  logic                  rsp_sqrt;

  modport mpu(
      output msg_valid,
      output msg_node,
      output msg_parity,
      output msg_data,
      output fin_valid,
      output fin_node,
      output fin_parity,
      output fin_inv,
      input rsp_valid,
      input rsp_node,
      input rsp_parity,
      input rsp_data,
      input rsp_overflow,
      input rsp_sqrt
  );

  modport gather(
      input msg_valid,
      input msg_node,
      input msg_parity,
      input msg_data,
      input fin_valid,
      input fin_node,
      input fin_parity,
      input fin_inv,
      output rsp_valid,
      output rsp_node,
      output rsp_parity,
      output rsp_data,
      output rsp_overflow,
      output rsp_sqrt
  );

  modport monitor(
      input msg_valid,
      input msg_node,
      input msg_parity,
      input msg_data,
      input fin_valid,
      input fin_node,
      input fin_parity,
      input fin_inv,
      input rsp_valid,
      input rsp_node,
      input rsp_parity,
      input rsp_data,
      input rsp_overflow,
      input rsp_sqrt
  );
endinterface
