// Memory model read port

module tb_cmd_proc_read_port
  import pgn_pkg::*;
  import tb_cmd_proc_pkg::*;
#(
    parameter int PORT = 0,
    parameter int MIN_LATENCY = 3,
    parameter int MAX_LATENCY = 40,
    parameter int READY_PERCENT = 70
) (
    input logic clk,
    input logic rst_n,
    pgn_mem_rd_if.server rd
);

  typedef struct {
    beat_t                addr;
    int                   beats;
    int                   first_beat;
    logic [MEM_TAG_W-1:0] tag;
    longint               ready_cycle;
    axi_resp_e            resp[MAX_BURST_BEATS];
  } burst_t;

  burst_t      burst_queue [$];
  burst_t      active;
  int          active_sent;
  bit          streaming;
  longint      cycle;
  int unsigned seed;
  int          candidates  [$];
  int          pick;
  beat_t       beat;

  initial begin
    seed = 7919 * (PORT + 1);
    void'($value$plusargs("seed=%d", seed));
    seed = seed * 31 + PORT;
  end

  // Split a request as the memory engine does: 16 beats, never across a 4 KiB page
  task automatic accept_request(beat_t addr, int beats, logic [MEM_TAG_W-1:0] tag);
    int        done_beats;
    int        run;
    burst_t    burst;
    read_log_t entry;
    bit        failed;
    failed = 1'b0;
    done_beats = 0;
    while (done_beats < beats) begin
      run = 64 - int'((addr + beat_t'(done_beats)) % 64);
      if (run > beats - done_beats) run = beats - done_beats;
      if (run > 16) run = 16;
      burst.addr = addr + beat_t'(done_beats);
      burst.beats = run;
      burst.first_beat = done_beats;
      burst.tag = tag;
      for (int beat = 0; beat < run; beat++) begin
        burst.resp[beat] = access_resp(addr + beat_t'(done_beats + beat), 1'b0);
      end
      burst.ready_cycle = cycle + MIN_LATENCY +
          random_next(seed) % (MAX_LATENCY - MIN_LATENCY + 1) + extra_latency(burst.addr);
      burst_queue.push_back(burst);
      done_beats += run;
    end
    for (int beat = 0; beat < beats; beat++) begin
      if (access_resp(addr + beat_t'(beat), 1'b0) != RESP_OKAY) begin
        failed = 1'b1;
      end
    end
    entry.port = PORT;
    entry.addr = addr;
    entry.beats = beats;
    entry.tag = tag;
    entry.failed = failed;
    read_log.push_back(entry);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
      rd.rsp_data  <= '0;
      rd.rsp_tag   <= '0;
      rd.rsp_wave  <= '0;
      rd.rsp_beat  <= '0;
      rd.rsp_last  <= 1'b0;
      rd.rsp_resp  <= RESP_OKAY;
      burst_queue.delete();
      streaming = 1'b0;
      cycle = 0;
    end else begin
      cycle++;
      if (rd.req_valid && rd.req_ready) begin
        if (rd.req_beats == 0 || rd.req_beats > MEM_MAX_REQ_BEATS) begin
          $error("read port %0d: request of %0d beats", PORT, rd.req_beats);
        end
        accept_request(beat_t'(rd.req_addr), int'(rd.req_beats), rd.req_tag);
      end
      rd.req_ready <= (random_next(seed) % 100) < READY_PERCENT;

      // Start a burst whose latency has passed, any one of them
      if (!streaming) begin
        candidates.delete();
        foreach (burst_queue[index]) begin
          if (burst_queue[index].ready_cycle <= cycle) begin
            candidates.push_back(index);
          end
        end
        if (candidates.size() != 0) begin
          pick   = candidates[random_next(seed)%candidates.size()];
          active = burst_queue[pick];
          burst_queue.delete(pick);
          active_sent = 0;
          streaming   = 1'b1;
        end
      end

      rd.rsp_valid <= 1'b0;
      rd.rsp_last  <= 1'b0;
      if (streaming) begin
        beat = active.addr + beat_t'(active_sent);
        rd.rsp_valid <= 1'b1;
        rd.rsp_data  <= memory_read(beat);
        rd.rsp_tag   <= active.tag;
        rd.rsp_beat  <= (MEM_REQ_BEATS_W - 1)'(active.first_beat + active_sent);
        rd.rsp_resp  <= active.resp[active_sent];
        rd.rsp_last  <= (active_sent == active.beats - 1);
        active_sent++;
        if (active_sent == active.beats) begin
          streaming = 1'b0;
        end
      end
    end
  end

endmodule
