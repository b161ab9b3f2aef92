// Memory engine model

module tb_engine_mem
  import pgn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          pgn_mem_rd_if.server rd,
          pgn_mem_wr_if.server wr
);

  typedef struct {
    logic [BEAT_ADDR_W-1:0] addr;
    int unsigned first;
    int unsigned length;
    int unsigned sent;
    logic [MEM_TAG_W-1:0] tag;
    logic [WAVE_W-1:0] wave;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [BEAT_ADDR_W-1:0] addr;
    int unsigned beats;
    logic [MEM_TAG_W-1:0] tag;
    logic [WAVE_W-1:0] wave;
  } write_t;

  typedef struct {
    longint unsigned due;
    logic [MEM_TAG_W-1:0] tag;
    logic [WAVE_W-1:0] wave;
  } completion_t;

  logic [WORD_W-1:0] store[logic [BEAT_ADDR_W-1:0]];
  bit written[logic [BEAT_ADDR_W-1:0]];
  burst_t bursts[$];
  write_t writes[$];
  completion_t completions[$];
  longint unsigned cycle = 0;
  int current = -1;
  int unsigned beat_index = 0;
  int unsigned read_beats = 0;
  int unsigned write_beats = 0;
  int unsigned errors = 0;
  int unsigned max_latency = 400;

  // Store a little-endian 16-bit value at a byte address
  function automatic void put16(input longint unsigned address, input int unsigned value);
    logic [BEAT_ADDR_W-1:0] beat;
    int unsigned lane;
    beat = BEAT_ADDR_W'(address >> 6);
    lane = (address & 63) / 2;
    if (!store.exists(beat)) store[beat] = '0;
    store[beat][lane*16+:16] = 16'(value);
  endfunction

  initial begin
    rd.req_ready = 0;
    rd.rsp_valid = 0;
    rd.rsp_data = '0;
    rd.rsp_tag = '0;
    rd.rsp_wave = '0;
    rd.rsp_beat = '0;
    rd.rsp_last = 0;
    rd.rsp_resp = RESP_OKAY;
    wr.req_ready = 0;
    wr.data_ready = 0;
    wr.done_valid = 0;
    wr.error_valid = 0;
    wr.done_tag = '0;
    wr.done_wave = '0;
    wr.done_resp = RESP_OKAY;
    wr.done_beat = '0;
  end

  always @(posedge clk) begin
    cycle++;

    // Reset abandons every transfer in flight
    if (!rst_n) begin
      bursts.delete();
      writes.delete();
      completions.delete();
      current = -1;
      beat_index = 0;
    end

    // Reads: split at 16 beats and 4 KiB, each burst after its own latency
    if (rst_n && rd.req_valid && rd.req_ready) begin
      int unsigned done;
      done = 0;
      while (done < rd.req_beats) begin
        burst_t burst;
        logic [BEAT_ADDR_W-1:0] address;
        int unsigned room;
        address = rd.req_addr + BEAT_ADDR_W'(done);
        room = 64 - (address % 64);
        burst.addr = address;
        burst.first = done;
        burst.length = rd.req_beats - done;
        if (burst.length > 16) burst.length = 16;
        if (burst.length > room) burst.length = room;
        burst.sent = 0;
        burst.tag  = rd.req_tag;
        burst.wave = rd.req_wave;
        burst.due  = cycle + $urandom_range(max_latency, 1);
        bursts.push_back(burst);
        done += burst.length;
      end
    end

    // Writes
    if (rst_n && wr.req_valid && wr.req_ready) begin
      write_t item;
      item.addr  = wr.req_addr;
      item.beats = wr.req_beats;
      item.tag   = wr.req_tag;
      item.wave  = wr.req_wave;
      writes.push_back(item);
    end
    if (rst_n && wr.data_valid && wr.data_ready) begin
      if (writes.size() == 0) begin
        errors++;
        $display("ERROR %0t: memory model: write data without a request", $time);
      end else begin
        store[writes[0].addr+BEAT_ADDR_W'(beat_index)]   = wr.data;
        written[writes[0].addr+BEAT_ADDR_W'(beat_index)] = 1;
        write_beats++;
        beat_index++;
        if (wr.data_last !== (beat_index == writes[0].beats)) begin
          errors++;
          $display("ERROR %0t: memory model: data_last wrong", $time);
        end
        if (beat_index == writes[0].beats) begin
          completion_t done;
          write_t item;
          item = writes.pop_front();
          beat_index = 0;
          done.due = cycle + $urandom_range(max_latency, 1);
          done.tag = item.tag;
          done.wave = item.wave;
          completions.push_back(done);
        end
      end
    end

    #1;
    rd.req_ready  = rst_n && ($urandom_range(99) < 70);
    wr.req_ready  = rst_n && ($urandom_range(99) < 70);
    wr.data_ready = rst_n && ($urandom_range(99) < 80);

    // One read beat a cycle, bursts in any order
    rd.rsp_valid  = 0;
    rd.rsp_last   = 0;
    if (current < 0) begin
      for (int i = 0; i < bursts.size(); i++) begin
        if (bursts[i].due <= cycle) begin
          current = i;
          break;
        end
      end
    end
    if (current >= 0 && $urandom_range(99) < 90) begin
      burst_t burst;
      burst = bursts[current];
      rd.rsp_valid = 1;
      rd.rsp_data = store.exists(burst.addr + BEAT_ADDR_W'(burst.sent)) ?
          store[burst.addr+BEAT_ADDR_W'(burst.sent)] : '0;
      rd.rsp_tag = burst.tag;
      rd.rsp_wave = burst.wave;
      rd.rsp_beat = (MEM_REQ_BEATS_W - 1)'(burst.first + burst.sent);
      rd.rsp_resp = RESP_OKAY;
      read_beats++;
      bursts[current].sent++;
      if (bursts[current].sent == burst.length) begin
        rd.rsp_last = 1;
        bursts.delete(current);
        current = -1;
      end
    end

    // Write completions
    wr.done_valid = 0;
    for (int i = 0; i < completions.size(); i++) begin
      if (completions[i].due <= cycle) begin
        wr.done_valid = 1;
        wr.done_tag   = completions[i].tag;
        wr.done_wave  = completions[i].wave;
        wr.done_resp  = RESP_OKAY;
        completions.delete(i);
        break;
      end
    end
  end

endmodule
