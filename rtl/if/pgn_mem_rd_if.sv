// Memory engine read port

interface pgn_mem_rd_if;
  import pgn_pkg::*;

  // Request
  logic                            req_valid;
  logic                            req_ready;
  logic      [    BEAT_ADDR_W-1:0] req_addr;
  logic      [MEM_REQ_BEATS_W-1:0] req_beats;
  logic      [      MEM_TAG_W-1:0] req_tag;
  logic      [         WAVE_W-1:0] req_wave;

  // Response, never stalled by the client
  logic                            rsp_valid;
  logic      [         WORD_W-1:0] rsp_data;
  logic      [      MEM_TAG_W-1:0] rsp_tag;
  logic      [         WAVE_W-1:0] rsp_wave;
  logic      [MEM_REQ_BEATS_W-2:0] rsp_beat;
  logic                            rsp_last;
  axi_resp_e                       rsp_resp;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_tag,
      output req_wave,
      input rsp_valid,
      input rsp_data,
      input rsp_tag,
      input rsp_wave,
      input rsp_beat,
      input rsp_last,
      input rsp_resp
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input req_wave,
      output rsp_valid,
      output rsp_data,
      output rsp_tag,
      output rsp_wave,
      output rsp_beat,
      output rsp_last,
      output rsp_resp
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input req_wave,
      input rsp_valid,
      input rsp_data,
      input rsp_tag,
      input rsp_wave,
      input rsp_beat,
      input rsp_last,
      input rsp_resp
  );
endinterface
