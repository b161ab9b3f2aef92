// Pass control from the sequencer

interface pgn_pass_if;
  import pgn_pkg::*;

  logic                            start;
  pass_ctx_t                       ctx;
  logic      [      CHUNK_IDX_W:0] upstream_chunks;
  logic                            busy;
  logic                            done;
  logic      [      CHUNK_IDX_W:0] chunks_done;
  logic      [      CHUNK_IDX_W:0] chunks_written;
  logic      [GRAPHS_PER_WAVE-1:0] overflow;

  modport sequencer(
      output start,
      output ctx,
      output upstream_chunks,
      input busy,
      input done,
      input chunks_done,
      input chunks_written,
      input overflow
  );

  modport unit(
      input start,
      input ctx,
      input upstream_chunks,
      output busy,
      output done,
      output chunks_done,
      output chunks_written,
      output overflow
  );

  modport monitor(
      input start,
      input ctx,
      input upstream_chunks,
      input busy,
      input done,
      input chunks_done,
      input chunks_written,
      input overflow
  );
endinterface
