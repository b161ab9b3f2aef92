// Memory model write port

module tb_cmd_proc_write_port
  import pgn_pkg::*;
  import tb_cmd_proc_pkg::*;
#(
    parameter int MIN_LATENCY   = 3,
    parameter int MAX_LATENCY   = 30,
    parameter int READY_PERCENT = 70
) (
    input logic clk,
    input logic rst_n,
    pgn_mem_wr_if.server wr
);

  typedef struct {
    beat_t                addr;
    int                   beats;
    int                   received;
    logic [MEM_TAG_W-1:0] tag;
    axi_resp_e            resp;
  } request_t;

  typedef struct {
    logic [MEM_TAG_W-1:0] tag;
    axi_resp_e            resp;
    longint               ready_cycle;
  } response_t;

  request_t    requests  [$];
  response_t   responses [$];
  longint      cycle;
  int unsigned seed;
  write_log_t  entry;
  beat_t       beat;
  axi_resp_e   resp;
  int          candidates[$];
  int          pick;

  initial begin
    seed = 104729;
    void'($value$plusargs("seed=%d", seed));
    seed = seed * 17 + 5;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr.req_ready <= 1'b0;
      wr.data_ready <= 1'b0;
      wr.done_valid <= 1'b0;
      wr.error_valid <= 1'b0;
      wr.done_tag <= '0;
      wr.done_wave <= '0;
      wr.done_resp <= RESP_OKAY;
      wr.done_beat <= '0;
      requests.delete();
      responses.delete();
      cycle = 0;
    end else begin
      cycle++;

      // Requests, then their data beats in order
      if (wr.req_valid && wr.req_ready) begin
        request_t request;
        request.addr = beat_t'(wr.req_addr);
        request.beats = int'(wr.req_beats);
        request.received = 0;
        request.tag = wr.req_tag;
        request.resp = RESP_OKAY;
        requests.push_back(request);
      end

      if (wr.data_valid && wr.data_ready) begin
        if (requests.size() == 0) begin
          $error("write port: data beat without a request");
        end else begin
          beat = requests[0].addr + beat_t'(requests[0].received);
          resp = access_resp(beat, 1'b1);
          if (resp == RESP_OKAY) begin
            memory_write(beat, wr.data, wr.data_strb);
          end
          entry.addr = beat;
          entry.data = wr.data;
          entry.strb = wr.data_strb;
          entry.tag  = requests[0].tag;
          entry.resp = resp;
          entry.done = 1'b0;
          write_log.push_back(entry);
          if (resp > requests[0].resp) begin
            requests[0].resp = resp;
          end
          requests[0].received++;
          if (wr.data_last != (requests[0].received == requests[0].beats)) begin
            $error("write port: data_last does not mark the request's last beat");
          end
          if (requests[0].received == requests[0].beats) begin
            response_t response;
            response.tag = requests[0].tag;
            response.resp = requests[0].resp;
            response.ready_cycle = cycle + MIN_LATENCY +
                random_next(seed) % (MAX_LATENCY - MIN_LATENCY + 1);
            responses.push_back(response);
            requests.delete(0);
          end
        end
      end

      wr.req_ready   <= (random_next(seed) % 100) < READY_PERCENT;
      wr.data_ready  <= (requests.size() != 0) && ((random_next(seed) % 100) < READY_PERCENT);

      // One response a cycle, any one whose latency has passed
      wr.done_valid  <= 1'b0;
      wr.error_valid <= 1'b0;
      candidates.delete();
      foreach (responses[index]) begin
        if (responses[index].ready_cycle <= cycle) begin
          candidates.push_back(index);
        end
      end
      if (candidates.size() != 0) begin
        pick = candidates[random_next(seed)%candidates.size()];
        wr.done_valid <= 1'b1;
        // A one-beat write fails on its only response, so its error comes with its completion
        wr.error_valid <= responses[pick].resp inside {RESP_SLVERR, RESP_DECERR};
        wr.done_tag <= responses[pick].tag;
        wr.done_resp <= responses[pick].resp;
        entry.addr = '0;
        entry.data = '0;
        entry.strb = '0;
        entry.tag  = responses[pick].tag;
        entry.resp = responses[pick].resp;
        entry.done = 1'b1;
        write_log.push_back(entry);
        responses.delete(pick);
      end
    end
  end

endmodule
