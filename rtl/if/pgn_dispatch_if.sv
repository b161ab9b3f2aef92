// Wave dispatch and graph completion

interface pgn_dispatch_if;
  import pgn_pkg::*;

  logic              wave_valid;
  logic              wave_ready;
  wave_t             wave;
  logic              done_valid;
  logic              done_ready;
  graph_done_t       done;
  logic              idle;
  logic        [9:0] mac_count;
  logic              barrier_idle;

  modport command(
      output wave_valid,
      input wave_ready,
      output wave,
      input done_valid,
      output done_ready,
      input done,
      input idle,
      input mac_count,
      input barrier_idle
  );

  modport engine(
      input wave_valid,
      output wave_ready,
      input wave,
      output done_valid,
      input done_ready,
      output done,
      output idle,
      output mac_count,
      output barrier_idle
  );

  modport monitor(
      input wave_valid,
      input wave_ready,
      input wave,
      input done_valid,
      input done_ready,
      input done,
      input idle,
      input mac_count,
      input barrier_idle
  );
endinterface
