// Memory engine model for the encoding cache testbench

module tb_enc_cache_memory
  import pgn_pkg::*;
  import tb_enc_cache_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           pgn_mem_rd_if.server rd,
    // Behaviour
    input  int unsigned         min_latency,
    input  int unsigned         max_latency,
    input  int unsigned         ready_percent,
    input  int unsigned         gap_percent,
    // Counts
    output int unsigned         requests,
    output int unsigned         beats
);

  localparam int unsigned MaxBursts = 32;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;

  typedef struct {
    longint unsigned      addr;
    int unsigned          first;
    int unsigned          length;
    int unsigned          sent;
    logic [MEM_TAG_W-1:0] tag;
    longint unsigned      due;
    bit                   held;
    bit                   late;
  } burst_t;

  burst_t          bursts              [$];
  longint unsigned cycle;

  // The first hold_count bursts that touch beats hold_low to hold_high never answer
  int unsigned     hold_count = 0;
  longint unsigned hold_low = 0;
  longint unsigned hold_high = 0;

  // Setting hold_release answers the held bursts from the next cycle on
  bit              hold_release = 1'b0;

  // Beats answered for bursts that were held
  int unsigned     late_beats = 0;

  // Split a request into bursts of up to 16 beats within a 4 KiB page
  task automatic accept_request(input longint unsigned addr, input int unsigned length,
                                input logic [MEM_TAG_W-1:0] tag);
    int unsigned done;
    done = 0;
    while (done < length) begin
      burst_t      burst;
      int unsigned room;
      room = PageBeats - int'((addr + done) % PageBeats);
      burst.addr = addr + done;
      burst.first = done;
      burst.length = (length - done < BurstBeats) ? length - done : BurstBeats;
      if (burst.length > room) begin
        burst.length = room;
      end
      burst.sent = 0;
      burst.tag  = tag;
      burst.due  = cycle + min_latency + $urandom_range(max_latency - min_latency);
      burst.held = 1'b0;
      burst.late = 1'b0;
      if (hold_count > 0 && burst.addr < hold_high && burst.addr + burst.length > hold_low) begin
        burst.due  = '1;
        burst.held = 1'b1;
        burst.late = 1'b1;
        hold_count--;
      end
      bursts.push_back(burst);
      done += burst.length;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      cycle <= 0;
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
      requests <= 0;
      beats <= 0;
    end else begin
      int              ready_count;
      int              pick;
      int              chosen;
      longint unsigned beat_addr;
      cycle <= cycle + 1;

      // Release the held bursts
      if (hold_release) begin
        foreach (bursts[index]) begin
          if (bursts[index].held) begin
            bursts[index].due  = cycle + 1;
            bursts[index].held = 1'b0;
          end
        end
        hold_release = 1'b0;
      end

      // Requests
      if (rd.req_valid && rd.req_ready) begin
        if (rd.req_beats == 0 || rd.req_beats > 64) begin
          $error("memory: request of %0d beats", rd.req_beats);
        end
        accept_request(rd.req_addr, rd.req_beats, rd.req_tag);
        requests <= requests + 1;
      end
      rd.req_ready <= (bursts.size() < MaxBursts - 4) && ($urandom_range(99) < ready_percent);

      // One beat of a due burst, beats of a burst in order, bursts in any order
      ready_count = 0;
      foreach (bursts[index]) begin
        if (bursts[index].due <= cycle) begin
          ready_count++;
        end
      end
      rd.rsp_valid <= 1'b0;
      if (ready_count != 0 && $urandom_range(99) >= gap_percent) begin
        pick   = $urandom_range(ready_count - 1);
        chosen = -1;
        foreach (bursts[index]) begin
          if (chosen < 0 && bursts[index].due <= cycle) begin
            if (pick == 0) begin
              chosen = index;
            end
            pick--;
          end
        end
        beat_addr = bursts[chosen].addr + bursts[chosen].sent;
        rd.rsp_valid <= 1'b1;
        rd.rsp_data <= memory_word(beat_addr);
        rd.rsp_tag <= bursts[chosen].tag;
        rd.rsp_wave <= '0;
        rd.rsp_beat <= 6'(bursts[chosen].first + bursts[chosen].sent);
        rd.rsp_resp <= beat_resp(beat_addr);
        rd.rsp_last <= (bursts[chosen].sent + 1 == bursts[chosen].length);
        beats <= beats + 1;
        if (bursts[chosen].late) begin
          late_beats++;
        end
        bursts[chosen].sent++;
        if (bursts[chosen].sent == bursts[chosen].length) begin
          bursts.delete(chosen);
        end
      end
    end
  end

endmodule
