// Feature memory port

interface pgn_fbuf_if;
  import pgn_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  logic                   req_write;
  logic [FEAT_ADDR_W-1:0] req_addr;
  logic [            1:0] req_half;
  logic [     WORD_W-1:0] req_wdata;
  logic                   rsp_valid;
  logic [     WORD_W-1:0] rsp_data;

  modport client(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_half,
      output req_wdata,
      input rsp_valid,
      input rsp_data
  );

  modport memory(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_half,
      input req_wdata,
      output rsp_valid,
      output rsp_data
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_write,
      input req_addr,
      input req_half,
      input req_wdata,
      input rsp_valid,
      input rsp_data
  );
endinterface
