// Memory engine testbench shared state

package tb_mem_engine_pkg;
  import pgn_pkg::*;

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [STRB_W-1:0] strb_t;

  // Address map in beats: one region per client, reads and writes apart
  localparam int unsigned REGION_SHIFT = 14;
  localparam int unsigned REGION_BEATS = 1 << REGION_SHIFT;
  localparam beat_addr_t READ_BASE = 42'h2A5_4000_0000;
  localparam beat_addr_t WRITE_BASE = 42'h15A_8000_0000;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;

  // Pages of a region that answer with an error, some only in part
  localparam logic [7:0] SLVERR_PAGE = 8'h45;
  localparam logic [7:0] SLVERR_PART_PAGE = 8'h46;
  localparam logic [7:0] DECERR_PAGE = 8'h9A;
  localparam logic [7:0] DECERR_PART_PAGE = 8'h9B;
  // Beats 32 to 47 of this page answer DECERR and beats 48 to 63 SLVERR
  localparam logic [7:0] MIXED_PAGE = 8'h70;
  // Beats 16 to 31 of this page answer SLVERR, and beats 32 to 47 of the next page DECERR
  localparam logic [7:0] REORDER_PAGE = 8'h72;

  // Small deterministic generator, so both simulators draw the same traffic
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h632B_E59B_D9B4_E019;
      if (state == 0) begin
        state = 1;
      end
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) begin
        return 0;
      end
      value = next() >> 32;
      return int'(value % longint'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function word_t word();
      word_t value;
      for (int lane = 0; lane < WORD_W / 64; lane++) begin
        value[lane*64+:64] = next();
      end
      return value;
    endfunction
  endclass

  // Run settings, changed by the test sequence between phases
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  bit fixed_latency = 1'b0;
  int unsigned latency_max = 400;
  int unsigned latency_fixed = 200;
  int unsigned latency_short_percent = 0;
  int unsigned ar_stall_percent = 0;
  int unsigned aw_stall_percent = 0;
  int unsigned w_stall_percent = 0;
  int unsigned b_gap_percent = 0;
  int unsigned r_gap_percent = 0;
  int unsigned interleave_percent = 50;
  bit read_enable[RD_CLIENTS];
  bit write_enable[WR_CLIENTS];
  bit read_stream[RD_CLIENTS];
  bit write_stream[WR_CLIENTS];
  int unsigned stream_skew = 0;
  bit drop_read_armed = 1'b0;
  int unsigned drop_read_client = 0;
  bit read_dropped = 1'b0;
  int unsigned dropped_id = 0;
  int unsigned client_gap_percent = 20;
  int unsigned data_gap_percent = 10;
  bit release_request_read[RD_CLIENTS];
  bit release_request_write[WR_CLIENTS];
  int unsigned release_accepted = 0;
  int unsigned read_outstanding_max = 6;
  int unsigned write_outstanding_max = 4;

  // Write bursts answered with an error, by first beat address, in the order their
  // responses returned
  longint unsigned write_errors_returned = 0;
  longint unsigned write_error_order[beat_addr_t];
  axi_resp_e write_error_resp[beat_addr_t];
  // Return order of the last error response reported to a write client, and the failed
  // requests that completed while a request reported earlier was still open
  longint write_error_reported = -1;
  longint unsigned write_errors_overtaken = 0;

  // A write of the mixed page whose bursts of one code the memory answers late, and
  // writes of the reorder pages whose OKAY bursts of the first page it answers late
  axi_resp_e mixed_late_resp = RESP_OKAY;
  bit reorder_late = 1'b0;
  int unsigned directed_writes_armed = 0;
  int unsigned directed_write_client = 0;
  beat_addr_t directed_write_addr = '0;
  int unsigned directed_writes_done = 0;
  axi_resp_e directed_done_resp = RESP_OKAY;
  int unsigned directed_done_beat = 0;
  int unsigned directed_errors = 0;
  beat_addr_t directed_first_error_addr = '0;
  axi_resp_e directed_first_error_resp = RESP_OKAY;

  // Counts kept by the clients
  int unsigned read_pending[RD_CLIENTS];
  int unsigned write_pending[WR_CLIENTS];
  longint unsigned client_read_beats[RD_CLIENTS];
  longint unsigned client_write_beats[WR_CLIENTS];
  longint unsigned reads_done = 0;
  longint unsigned read_beats_checked = 0;
  longint unsigned read_error_beats = 0;
  longint unsigned writes_done = 0;
  longint unsigned write_error_requests = 0;
  longint unsigned writes_lost_to_reset = 0;
  longint unsigned reads_lost_to_reset = 0;

  // Memory contents, and the image the write clients expect
  word_t memory[beat_addr_t];
  word_t shadow[beat_addr_t];

  function automatic void report_error(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Contents of a word never written
  function automatic word_t pattern(beat_addr_t addr);
    word_t value;
    longint unsigned mix;
    for (int lane = 0; lane < WORD_W / 64; lane++) begin
      mix = 64'(addr) * 64'h0000_0100_0000_01B3 + 64'(lane) * 64'h9E37_79B9_7F4A_7C15;
      mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
      value[lane*64+:64] = mix ^ (mix >> 31);
    end
    return value;
  endfunction

  function automatic word_t read_word(beat_addr_t addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return pattern(addr);
  endfunction

  function automatic word_t expected_word(beat_addr_t addr);
    if (shadow.exists(addr)) begin
      return shadow[addr];
    end
    return pattern(addr);
  endfunction

  function automatic word_t merge(word_t old_word, word_t new_word, strb_t strobe);
    word_t value = old_word;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      if (strobe[byte_index]) begin
        value[byte_index*8+:8] = new_word[byte_index*8+:8];
      end
    end
    return value;
  endfunction

  // Response of one beat, by address
  function automatic axi_resp_e beat_resp(beat_addr_t addr);
    logic [7:0] page;
    logic [5:0] offset;
    page   = addr[REGION_SHIFT-1:6];
    offset = addr[5:0];
    if (page == DECERR_PAGE || (page == DECERR_PART_PAGE && offset[5:3] == 3'd5)) begin
      return RESP_DECERR;
    end
    if (page == SLVERR_PAGE || (page == SLVERR_PART_PAGE && offset[5:4] == 2'd1)) begin
      return RESP_SLVERR;
    end
    if (page == MIXED_PAGE && offset[5]) begin
      return offset[4] ? RESP_SLVERR : RESP_DECERR;
    end
    if (page == REORDER_PAGE && offset[5:4] == 2'd1) begin
      return RESP_SLVERR;
    end
    if (page == REORDER_PAGE + 1'b1 && offset[5:4] == 2'd2) begin
      return RESP_DECERR;
    end
    return RESP_OKAY;
  endfunction

  function automatic axi_resp_e worse(axi_resp_e first, axi_resp_e second);
    return (second > first) ? second : first;
  endfunction

  function automatic beat_addr_t read_region(int unsigned client);
    return READ_BASE + beat_addr_t'(client) * REGION_BEATS;
  endfunction

  function automatic beat_addr_t write_region(int unsigned client);
    return WRITE_BASE + beat_addr_t'(client) * REGION_BEATS;
  endfunction

  // Read client that owns an address, or -1
  function automatic int read_owner(beat_addr_t addr);
    if (addr < READ_BASE || addr >= READ_BASE + beat_addr_t'(RD_CLIENTS) * REGION_BEATS) begin
      return -1;
    end
    return int'((addr - READ_BASE) >> REGION_SHIFT);
  endfunction

  // Start of a random request inside a window, often near a page edge or an error page
  function automatic int unsigned pick_offset(tb_rng rng, int unsigned window);
    int unsigned kind = rng.below(100);
    int unsigned offset;
    if (kind < 15) begin
      offset = (rng.below(window / PAGE_BEATS) + 1) * PAGE_BEATS - 1 - rng.below(20);
    end else if (kind < 25) begin
      offset = 32'(rng.chance(50) ? SLVERR_PAGE : DECERR_PAGE) * PAGE_BEATS - 40 + rng.below(150);
    end else begin
      offset = rng.below(window);
    end
    return offset % window;
  endfunction

  function automatic int unsigned pick_beats(tb_rng rng);
    int unsigned kind = rng.below(100);
    if (kind < 35) begin
      return MEM_MAX_REQ_BEATS;
    end else if (kind < 50) begin
      return MAX_BURST_BEATS;
    end else if (kind < 70) begin
      return 1 + rng.below(4);
    end
    return 1 + rng.below(MEM_MAX_REQ_BEATS);
  endfunction

endpackage
