// Memory engine read client model

module tb_mem_engine_read_client
  import pgn_pkg::*;
  import tb_mem_engine_pkg::*;
(
    input int unsigned client,
    input logic clk,
    input logic rst_n,
    input logic rst_n_next,
    pgn_mem_rd_if.client port
);

  localparam int unsigned Window = REGION_BEATS - MEM_MAX_REQ_BEATS;

  typedef struct {
    beat_addr_t      addr;
    int unsigned     beats;
    logic [1:0]      wave;
    logic [63:0]     received;
    logic [63:0]     last_seen;
    longint unsigned start;
  } request_t;

  tb_rng           rng;
  request_t        pending       [int unsigned];
  request_t        offered;
  int unsigned     offered_tag;
  bit              offering;
  bit              release_probe;
  int unsigned     next_tag;
  int unsigned     stream_offset;
  longint unsigned completed;
  longint unsigned latency_total;
  longint unsigned latency_worst;

  initial begin
    port.req_valid = 1'b0;
    offering = 1'b0;
    release_probe = 1'b0;
    next_tag = client * 97;
    stream_offset = 0;
    completed = 0;
    latency_total = 0;
    latency_worst = 0;
  end

  function automatic int unsigned free_tag();
    do begin
      next_tag = (next_tag + 1) % (1 << MEM_TAG_W);
    end while (pending.exists(
        next_tag
    ));
    return next_tag;
  endfunction

  // Offer a new request on the port
  task automatic offer();
    offered.beats = read_stream[client] ? MEM_MAX_REQ_BEATS : pick_beats(rng);
    if (read_stream[client]) begin
      offered.addr  = read_region(client) + beat_addr_t'(stream_offset + stream_skew);
      stream_offset = (stream_offset + MEM_MAX_REQ_BEATS) % Window;
    end else begin
      offered.addr = read_region(client) + beat_addr_t'(pick_offset(rng, Window));
    end
    offered.wave = 2'(rng.below(4));
    offered.received = '0;
    offered.last_seen = '0;
    offered_tag = free_tag();
    offering = 1'b1;
    port.req_valid <= 1'b1;
    port.req_addr  <= offered.addr;
    port.req_beats <= MEM_REQ_BEATS_W'(offered.beats);
    port.req_tag   <= MEM_TAG_W'(offered_tag);
    port.req_wave  <= offered.wave;
  endtask

  // Bursts end where rsp_last was seen, so check their sizes and pages
  function automatic void check_bursts(request_t request, int unsigned tag);
    int unsigned first = 0;
    beat_addr_t  first_page;
    beat_addr_t  last_page;
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      if (request.last_seen[beat]) begin
        first_page = (request.addr + beat_addr_t'(first)) >> 6;
        last_page  = (request.addr + beat_addr_t'(beat)) >> 6;
        if (beat - first + 1 > MAX_BURST_BEATS || first_page != last_page) begin
          report_error($sformatf(
                       "read client %0d tag %0d: burst of beats %0d..%0d", client, tag, first, beat
                       ));
        end
        first = beat + 1;
      end
    end
    if (first != request.beats) begin
      report_error($sformatf("read client %0d tag %0d: no rsp_last on the final beat", client, tag
                   ));
    end
  endfunction

  // Check one response beat against the memory
  task automatic take_beat();
    int unsigned tag = int'(port.rsp_tag);
    int unsigned beat = int'(port.rsp_beat);
    request_t    request;
    beat_addr_t  addr;
    axi_resp_e   resp;
    if (!pending.exists(tag)) begin
      report_error($sformatf("read client %0d: beat %0d for unknown tag %0d", client, beat, tag));
      return;
    end
    request = pending[tag];
    if (port.rsp_wave !== request.wave) begin
      report_error($sformatf(
                   "read client %0d tag %0d: wave %0d, expected %0d",
                   client,
                   tag,
                   port.rsp_wave,
                   request.wave
                   ));
    end
    if (beat >= request.beats) begin
      report_error($sformatf(
                   "read client %0d tag %0d: beat %0d of a %0d-beat request",
                   client,
                   tag,
                   beat,
                   request.beats
                   ));
      return;
    end
    if (request.received[beat]) begin
      report_error($sformatf("read client %0d tag %0d: beat %0d twice", client, tag, beat));
      return;
    end
    addr = request.addr + beat_addr_t'(beat);
    resp = beat_resp(addr);
    if (port.rsp_resp !== resp) begin
      report_error($sformatf(
                   "read client %0d tag %0d beat %0d: resp %0d, expected %0d",
                   client,
                   tag,
                   beat,
                   port.rsp_resp,
                   resp
                   ));
    end else if (resp == RESP_OKAY && port.rsp_data !== expected_word(addr)) begin
      report_error($sformatf(
                   "read client %0d tag %0d beat %0d: data mismatch at beat address %h",
                   client,
                   tag,
                   beat,
                   addr
                   ));
    end
    if (resp != RESP_OKAY) begin
      read_error_beats++;
    end
    read_beats_checked++;
    client_read_beats[client]++;
    request.received[beat]  = 1'b1;
    request.last_seen[beat] = port.rsp_last;
    if (request.received == (64'hFFFF_FFFF_FFFF_FFFF >> (64 - request.beats))) begin
      check_bursts(request, tag);
      latency_total += cycle - request.start;
      if (cycle - request.start > latency_worst) begin
        latency_worst = cycle - request.start;
      end
      pending.delete(tag);
      completed++;
      reads_done++;
    end else begin
      pending[tag] = request;
    end
  endtask

  always @(posedge clk) begin
    if (rng == null) begin
      rng = new(64'(seed) * 131 + 64'(client) * 7919 + 1);
    end
    if (!rst_n) begin
      reads_lost_to_reset += longint'(pending.size() + int'(offering));
      pending.delete();
      offering = 1'b0;
      port.req_valid <= 1'b0;

      // Offer a request in the first cycle after reset when asked to
      if (rst_n_next && release_request_read[client]) begin
        release_request_read[client] = 1'b0;
        release_probe = 1'b1;
        offer();
      end
    end else begin
      if (port.rsp_valid) begin
        take_beat();
      end

      // Request handshake
      if (offering && port.req_ready) begin
        offered.start = cycle;
        pending[offered_tag] = offered;
        offering = 1'b0;
        if (release_probe) begin
          release_accepted++;
        end
      end else if (release_probe) begin
        report_error($sformatf(
                     "read client %0d: request not taken in the first cycle after reset", client));
      end
      release_probe = 1'b0;

      if (!offering) begin
        if (read_enable[client] && pending.size() < read_outstanding_max && !rng.chance(
                client_gap_percent
            )) begin
          offer();
        end else begin
          port.req_valid <= 1'b0;
        end
      end
    end
    read_pending[client] = pending.size() + int'(offering);
  end

endmodule
