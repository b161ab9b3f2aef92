// Encoding cache engine port

interface pgn_enc_if;
  import pgn_pkg::*;

  logic                                          req_valid;
  logic                                          req_ready;
  logic                                          req_kind;
  logic                                          req_prog_slot;
  logic          [      EPOCH_W-1:0]             req_epoch;
  logic          [      GROUP_W-1:0]             req_group;
  logic          [  GROUP_ATTRS-1:0][CODE_W-1:0] req_codes;
  logic          [ CACHE_WORD_W-1:0]             req_word_offset;
  logic          [CACHE_COUNT_W-1:0]             req_word_count;
  logic          [  CACHE_TAG_W-1:0]             req_tag;
  logic          [ CACHE_WAVE_W-1:0]             req_wave;
  logic                                          rsp_valid;
  logic          [  CACHE_TAG_W-1:0]             rsp_tag;
  logic          [ CACHE_WAVE_W-1:0]             rsp_wave;
  cache_status_e                                 rsp_status;
  logic                                          rsp_hit;
  logic          [ CACHE_WORD_W-1:0]             rsp_word;
  logic                                          rsp_last;
  logic          [       WORD_W-1:0]             rsp_data;
  logic                                          rsp_overflow;
  // Failed read's beat address, with an error status
  logic          [  BEAT_ADDR_W-1:0]             rsp_addr;
  // Waiters of an expired wave, dropped
  logic                                          kill_valid;
  logic          [ CACHE_WAVE_W-1:0]             kill_wave;

  modport engine(
      output req_valid,
      input req_ready,
      output req_kind,
      output req_prog_slot,
      output req_epoch,
      output req_group,
      output req_codes,
      output req_word_offset,
      output req_word_count,
      output req_tag,
      output req_wave,
      input rsp_valid,
      input rsp_tag,
      input rsp_wave,
      input rsp_status,
      input rsp_hit,
      input rsp_word,
      input rsp_last,
      input rsp_data,
      input rsp_overflow,
      input rsp_addr,
      output kill_valid,
      output kill_wave
  );

  modport cache(
      input req_valid,
      output req_ready,
      input req_kind,
      input req_prog_slot,
      input req_epoch,
      input req_group,
      input req_codes,
      input req_word_offset,
      input req_word_count,
      input req_tag,
      input req_wave,
      output rsp_valid,
      output rsp_tag,
      output rsp_wave,
      output rsp_status,
      output rsp_hit,
      output rsp_word,
      output rsp_last,
      output rsp_data,
      output rsp_overflow,
      output rsp_addr,
      input kill_valid,
      input kill_wave
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_kind,
      input req_prog_slot,
      input req_epoch,
      input req_group,
      input req_codes,
      input req_word_offset,
      input req_word_count,
      input req_tag,
      input req_wave,
      input rsp_valid,
      input rsp_tag,
      input rsp_wave,
      input rsp_status,
      input rsp_hit,
      input rsp_word,
      input rsp_last,
      input rsp_data,
      input rsp_overflow,
      input rsp_addr,
      input kill_valid,
      input kill_wave
  );
endinterface
