// Memory engine write port

interface pgn_mem_wr_if;
  import pgn_pkg::*;

  // Request
  logic                            req_valid;
  logic                            req_ready;
  logic      [    BEAT_ADDR_W-1:0] req_addr;
  logic      [MEM_REQ_BEATS_W-1:0] req_beats;
  logic      [      MEM_TAG_W-1:0] req_tag;
  logic      [         WAVE_W-1:0] req_wave;

  // Data, in request order
  logic                            data_valid;
  logic                            data_ready;
  logic      [         WORD_W-1:0] data;
  logic      [         STRB_W-1:0] data_strb;
  logic                            data_last;

  // Completion, one per request, and error, one per failed request as its first error
  // response returns. Neither is stalled by the client, and both take the fields below.
  logic                            done_valid;
  logic                            error_valid;
  logic      [      MEM_TAG_W-1:0] done_tag;
  logic      [         WAVE_W-1:0] done_wave;
  axi_resp_e                       done_resp;
  // First beat of the burst whose error response came first
  logic      [MEM_REQ_BEATS_W-2:0] done_beat;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_tag,
      output req_wave,
      output data_valid,
      input data_ready,
      output data,
      output data_strb,
      output data_last,
      input done_valid,
      input error_valid,
      input done_tag,
      input done_wave,
      input done_resp,
      input done_beat
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input req_wave,
      input data_valid,
      output data_ready,
      input data,
      input data_strb,
      input data_last,
      output done_valid,
      output error_valid,
      output done_tag,
      output done_wave,
      output done_resp,
      output done_beat
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input req_wave,
      input data_valid,
      input data_ready,
      input data,
      input data_strb,
      input data_last,
      input done_valid,
      input error_valid,
      input done_tag,
      input done_wave,
      input done_resp,
      input done_beat
  );
endinterface
