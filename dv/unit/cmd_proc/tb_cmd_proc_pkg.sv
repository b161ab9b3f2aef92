// Command processor testbench definitions

package tb_cmd_proc_pkg;
  import pgn_pkg::*;

  typedef logic [WORD_W-1:0] word_t;
  typedef longint unsigned beat_t;

  // Xorshift generator, so every simulator draws the same stimulus from a seed
  function automatic int unsigned random_next(ref int unsigned state);
    if (state == 0) state = 32'h1234_5678;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // Memory, by beat address

  word_t memory[beat_t];

  function automatic word_t memory_read(beat_t beat);
    if (memory.exists(beat)) begin
      return memory[beat];
    end
    return {8{64'(beat) ^ 64'h5A5A_0000_C3C3_0000}};
  endfunction

  function automatic void memory_write(beat_t beat, word_t data, logic [STRB_W-1:0] strb);
    word_t value;
    value = memory_read(beat);
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      if (strb[lane]) begin
        value[lane*8+:8] = data[lane*8+:8];
      end
    end
    memory[beat] = value;
  endfunction

  // Address ranges with error responses or extra read latency
  typedef struct {
    beat_t     first;
    beat_t     last;
    axi_resp_e resp;
    bit        write;
    int        extra_latency;
  } region_t;

  region_t regions[$];

  function automatic void add_region(beat_t first, beat_t last, axi_resp_e resp, bit write,
                                     int extra_latency);
    region_t region;
    region.first = first;
    region.last = last;
    region.resp = resp;
    region.write = write;
    region.extra_latency = extra_latency;
    regions.push_back(region);
  endfunction

  function automatic axi_resp_e access_resp(beat_t beat, bit write);
    foreach (regions[index]) begin
      if (regions[index].write == write && beat >= regions[index].first &&
          beat <= regions[index].last && regions[index].resp != RESP_OKAY) begin
        return regions[index].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic int extra_latency(beat_t beat);
    foreach (regions[index]) begin
      if (!regions[index].write && beat >= regions[index].first &&
          beat <= regions[index].last) begin
        return regions[index].extra_latency;
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Port logs, read by the scoreboard every cycle

  typedef struct {
    int                   port;
    beat_t                addr;
    int                   beats;
    logic [MEM_TAG_W-1:0] tag;
    bit                   failed;
  } read_log_t;

  typedef struct {
    beat_t                addr;
    word_t                data;
    logic [STRB_W-1:0]    strb;
    logic [MEM_TAG_W-1:0] tag;
    axi_resp_e            resp;
    bit                   done;
  } write_log_t;

  typedef struct {
    int    engine;
    wave_t wave;
    logic [PROGRAM_SLOTS-1:0][EPOCH_W-1:0] slot_epoch;
  } wave_log_t;

  typedef struct {
    int          engine;
    int          graph_id;
    graph_done_t done;
  } done_log_t;

  read_log_t read_log[$];
  write_log_t write_log[$];
  wave_log_t wave_log[$];
  done_log_t done_log[$];

  // --------------------------------------------------------------------------
  // Job and graph plans

  // Offset of a job without a timed fault, outside the -1 to 1 cycles tested
  localparam int NO_TIMED_FAULT = 99;

  typedef struct {
    int              ring;
    logic [31:0]     job_id;
    logic [31:0]     generation;
    beat_t           entry_beat;
    beat_t           program_addr;
    beat_t           table_addr;
    beat_t           desc_addr;
    beat_t           output_base;
    beat_t           status_base;
    beat_t           weight_base;
    logic [31:0]     output_stride;
    int              graph_count;
    int              first_graph;
    program_header_t header;
    word_t           passes[MAX_PASSES];
    word_t           table_words[4];
    err_code_e       expected_code;
    int              weight_fail_layer;
    int              expected_epoch;
    bit              accepted;
    // Outcome
    bit              taken;
    int              take_order;
    bit              completed;
    err_code_e       completion_code;
    int              completion_faulted;
    int              records_written;
    int              records_done;
    int              records_faulted;
    bit              any_dispatched;
    int              dispatched_graphs;
    int              held_at_failure;
    int              recorded_at_failure;
    int              faulted_at_failure;
    bit              failure_seen;
    bit              failed_early;
    bit              poison_entry;
    bit              poison_header;
    bit              poison_passes;
    bit              poison_table;
    bit              abandoned;
    // Image failure and an engine fault timed against it
    beat_t           fail_beat;
    longint          fail_time;
    int              load_cycles;
    int              timed_offset;
    int              timed_graph;
    longint          timed_time;
    bit              strict_codes;
    int              weight_bus_engines;
    int              timed_engine;
  } job_plan_t;

  typedef struct {
    int          job;
    int          index;
    graph_desc_t desc;
    err_code_e   check_code;
    logic [31:0] check_detail;
    err_code_e   engine_code;
    bit          fault_at_load;
    bit          desc_bus;
    bit          read;
    bit          dispatched;
    bit          reported;
    bit          overflow;
    int          records;
    err_code_e   record_code;
    bit          record_overflow;
    bit          ended;
    err_code_e   done_code;
    logic [31:0] done_detail;
  } graph_plan_t;

  job_plan_t jobs[$];
  graph_plan_t graphs[$];
  int graph_by_rowptr[beat_t];

  // Waves that the engine models ended because their slot failed
  int queued_waves_ended = 0;
  int loading_waves_ended = 0;

  // Window checks fail here, with the reason
  int check_errors = 0;

endpackage
