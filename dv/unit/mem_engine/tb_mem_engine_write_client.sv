// Memory engine write client model

module tb_mem_engine_write_client
  import pgn_pkg::*;
  import tb_mem_engine_pkg::*;
(
    input int unsigned client,
    input logic clk,
    input logic rst_n,
    input logic rst_n_next,
    pgn_mem_wr_if.client port
);

  localparam int unsigned SlotBeats = 2 * MEM_MAX_REQ_BEATS;
  localparam int unsigned Slots = REGION_BEATS / SlotBeats;
  localparam int unsigned StreamWindow = REGION_BEATS - MEM_MAX_REQ_BEATS;

  typedef struct {
    beat_addr_t      addr;
    int unsigned     beats;
    logic [1:0]      wave;
    int              slot;
    axi_resp_e       expected;
    bit              directed;
    bit              reported;
    longint          error_order;
    longint unsigned start;
  } request_t;

  tb_rng           rng;
  request_t        pending       [int unsigned];
  int unsigned     data_order    [    $];
  int unsigned     data_index;
  bit              slot_busy     [Slots];
  request_t        offered;
  word_t           offered_data  [    $];
  strb_t           offered_strobe[    $];
  word_t           data_of       [int unsigned] [$];
  strb_t           strobe_of     [int unsigned] [$];
  int unsigned     offered_tag;
  bit              offering;
  bit              sending;
  bit              release_probe;
  int unsigned     next_tag;
  int unsigned     stream_offset;
  longint unsigned completed;

  initial begin
    port.req_valid = 1'b0;
    port.data_valid = 1'b0;
    offering = 1'b0;
    sending = 1'b0;
    release_probe = 1'b0;
    data_index = 0;
    next_tag = client * 131;
    stream_offset = 0;
    completed = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_busy[slot] = 1'b0;
    end
  end

  function automatic int unsigned free_tag();
    do begin
      next_tag = (next_tag + 1) % (1 << MEM_TAG_W);
    end while (pending.exists(
        next_tag
    ));
    return next_tag;
  endfunction

  function automatic strb_t pick_strobe();
    int unsigned kind = rng.below(100);
    strb_t       strobe;
    if (kind < 60) begin
      return '1;
    end else if (kind < 65) begin
      return '0;
    end
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      strobe[byte_index] = (kind < 90) ? rng.chance(50) : rng.chance(10);
    end
    return strobe;
  endfunction

  // Pick a slot no request of this client is writing, often one with an error page
  function automatic int pick_slot();
    int slot;
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (rng.chance(12)) begin
        slot = int'(32'(rng.chance(50) ? SLVERR_PAGE : DECERR_PAGE) * PAGE_BEATS / SlotBeats) +
            int'(rng.below(2));
      end else begin
        slot = int'(rng.below(Slots));
      end
      if (!slot_busy[slot]) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Offer a new request on the port, the directed one first when it is armed
  task automatic offer();
    int slot = -1;
    offered.directed = 1'b0;
    if (directed_writes_armed != 0 && client == directed_write_client) begin
      directed_writes_armed--;
      offered.directed = 1'b1;
      offered.beats = MEM_MAX_REQ_BEATS;
      offered.addr = directed_write_addr;
      directed_write_addr += MEM_MAX_REQ_BEATS;
    end else if (write_stream[client]) begin
      offered.beats = MEM_MAX_REQ_BEATS;
      offered.addr  = write_region(client) + beat_addr_t'(stream_offset);
      stream_offset = (stream_offset + MEM_MAX_REQ_BEATS) % StreamWindow;
    end else begin
      slot = pick_slot();
      if (slot < 0) begin
        port.req_valid <= 1'b0;
        return;
      end
      slot_busy[slot] = 1'b1;
      offered.beats = pick_beats(rng);
      offered.addr = write_region(client) + beat_addr_t'(slot * SlotBeats) +
          beat_addr_t'(rng.below(SlotBeats - offered.beats + 1));
    end
    offered.slot = slot;
    offered.wave = 2'(rng.below(4));
    offered.expected = RESP_OKAY;
    offered_data.delete();
    offered_strobe.delete();
    for (int unsigned beat = 0; beat < offered.beats; beat++) begin
      offered_data.push_back(rng.word());
      offered_strobe.push_back(pick_strobe());
      offered.expected = worse(offered.expected, beat_resp(offered.addr + beat_addr_t'(beat)));
    end
    offered_tag = free_tag();
    offering = 1'b1;
    port.req_valid <= 1'b1;
    port.req_addr  <= offered.addr;
    port.req_beats <= MEM_REQ_BEATS_W'(offered.beats);
    port.req_tag   <= MEM_TAG_W'(offered_tag);
    port.req_wave  <= offered.wave;
  endtask

  // Return order and beat of the first error response to return among a request's bursts
  // so far, or -1
  function automatic longint first_error(input request_t request, output axi_resp_e resp,
                                         output int unsigned beat);
    longint first_order = -1;
    resp = RESP_OKAY;
    beat = 0;
    for (int unsigned offset = 0; offset < request.beats; offset++) begin
      beat_addr_t addr = request.addr + beat_addr_t'(offset);
      if (write_error_order.exists(
              addr
          ) && (first_order < 0 || longint'(write_error_order[addr]) < first_order)) begin
        first_order = longint'(write_error_order[addr]);
        resp = write_error_resp[addr];
        beat = offset;
      end
    end
    return first_order;
  endfunction

  // Check an error report against the first error response of its request, and against
  // the reports before it, which must name error responses that returned earlier
  task automatic take_error();
    int unsigned tag = int'(port.done_tag);
    longint      order;
    axi_resp_e   resp;
    int unsigned beat;
    if (!pending.exists(tag)) begin
      report_error($sformatf("write client %0d: error for unknown tag %0d", client, tag));
      return;
    end
    if (pending[tag].reported) begin
      report_error($sformatf("write client %0d tag %0d: second error report", client, tag));
    end
    order = first_error(pending[tag], resp, beat);
    pending[tag].reported = 1'b1;
    pending[tag].error_order = order;
    if (pending[tag].directed) begin
      if (directed_errors == 0) begin
        directed_first_error_addr = pending[tag].addr + beat_addr_t'(port.done_beat);
        directed_first_error_resp = port.done_resp;
      end
      directed_errors++;
    end
    if (order < 0 || port.done_resp !== resp ||
        port.done_beat !== (MEM_REQ_BEATS_W - 1)'(beat) || port.done_wave !== pending[tag].wave) begin
      report_error($sformatf(
                   "write client %0d tag %0d: error %0d at beat %0d, expected %0d at beat %0d",
                   client,
                   tag,
                   port.done_resp,
                   port.done_beat,
                   resp,
                   beat
                   ));
    end
    if (order >= 0 && order <= write_error_reported) begin
      report_error($sformatf(
                   "write client %0d tag %0d: error response %0d reported after response %0d",
                   client,
                   tag,
                   order,
                   write_error_reported
                   ));
    end
    if (order > write_error_reported) begin
      write_error_reported = order;
    end
  endtask

  // Apply a finished request to the expected image and compare the memory
  task automatic take_done();
    int unsigned tag = int'(port.done_tag);
    request_t    request;
    longint unsigned first_order;
    axi_resp_e   first_resp;
    int unsigned first_beat;
    if (!pending.exists(tag)) begin
      report_error($sformatf("write client %0d: done for unknown tag %0d", client, tag));
      return;
    end
    request = pending[tag];
    for (int position = 0; position < data_order.size(); position++) begin
      if (data_order[position] == tag) begin
        report_error($sformatf(
                     "write client %0d tag %0d: done before all data was sent", client, tag));
      end
    end
    if (port.done_wave !== request.wave) begin
      report_error($sformatf(
                   "write client %0d tag %0d: wave %0d, expected %0d",
                   client,
                   tag,
                   port.done_wave,
                   request.wave
                   ));
    end
    // The completion names the burst whose error response returned first
    first_order = '1;
    first_resp  = RESP_OKAY;
    first_beat  = 0;
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      beat_addr_t addr = request.addr + beat_addr_t'(beat);
      if (write_error_order.exists(addr)) begin
        if (write_error_order[addr] < first_order) begin
          first_order = write_error_order[addr];
          first_resp  = write_error_resp[addr];
          first_beat  = beat;
        end
        write_error_order.delete(addr);
        write_error_resp.delete(addr);
      end
    end
    if ((first_resp == RESP_OKAY) != (request.expected == RESP_OKAY)) begin
      report_error($sformatf(
                   "write client %0d tag %0d: worst beat %0d, first burst error %0d",
                   client,
                   tag,
                   request.expected,
                   first_resp
                   ));
    end
    if (port.done_resp !== first_resp ||
        (first_resp != RESP_OKAY && port.done_beat !== (MEM_REQ_BEATS_W - 1)'(first_beat))) begin
      report_error($sformatf(
                   "write client %0d tag %0d: resp %0d beat %0d, expected %0d beat %0d",
                   client,
                   tag,
                   port.done_resp,
                   port.done_beat,
                   first_resp,
                   first_beat
                   ));
    end
    if (request.directed) begin
      directed_writes_done++;
      directed_done_resp = port.done_resp;
      directed_done_beat = int'(port.done_beat);
    end
    if (request.expected != RESP_OKAY) begin
      write_error_requests++;
    end
    if (first_resp != RESP_OKAY && !request.reported) begin
      report_error($sformatf("write client %0d tag %0d: error never reported", client, tag));
    end
    // Count a failed request that completes while one whose error returned before its own
    // is still open
    if (first_resp != RESP_OKAY) begin
      foreach (pending[other]) begin
        if (other != tag && pending[other].reported &&
            pending[other].error_order < request.error_order) begin
          write_errors_overtaken++;
          break;
        end
      end
    end
    for (int unsigned beat = 0; beat < request.beats; beat++) begin
      beat_addr_t addr = request.addr + beat_addr_t'(beat);
      if (beat_resp(addr) == RESP_OKAY) begin
        shadow[addr] = merge(expected_word(addr), data_of[tag][beat], strobe_of[tag][beat]);
      end
      if (read_word(addr) !== expected_word(addr)) begin
        report_error($sformatf(
                     "write client %0d tag %0d beat %0d: memory differs at beat address %h",
                     client,
                     tag,
                     beat,
                     addr
                     ));
      end
    end
    if (request.slot >= 0) begin
      slot_busy[request.slot] = 1'b0;
    end
    pending.delete(tag);
    data_of.delete(tag);
    strobe_of.delete(tag);
    completed++;
    writes_done++;
  endtask

  // Present the next data beat in request order
  task automatic send_beat();
    request_t request;
    if (data_order.size() == 0 || rng.chance(data_gap_percent)) begin
      sending = 1'b0;
      port.data_valid <= 1'b0;
      return;
    end
    request = pending[data_order[0]];
    sending = 1'b1;
    port.data_valid <= 1'b1;
    port.data <= data_of[data_order[0]][data_index];
    port.data_strb <= strobe_of[data_order[0]][data_index];
    port.data_last <= (data_index + 1 == request.beats);
  endtask

  always @(posedge clk) begin
    if (rng == null) begin
      rng = new(64'(seed) * 373 + 64'(client) * 104729 + 3);
    end
    if (!rst_n) begin
      // Whatever landed before the reset becomes the expected contents
      foreach (pending[tag]) begin
        for (int unsigned beat = 0; beat < pending[tag].beats; beat++) begin
          beat_addr_t addr;
          addr = pending[tag].addr + beat_addr_t'(beat);
          if (memory.exists(addr)) begin
            shadow[addr] = memory[addr];
          end
        end
      end
      writes_lost_to_reset += longint'(pending.size() + int'(offering));
      pending.delete();
      data_of.delete();
      strobe_of.delete();
      data_order.delete();
      data_index = 0;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_busy[slot] = 1'b0;
      end
      offering = 1'b0;
      sending  = 1'b0;
      port.req_valid  <= 1'b0;
      port.data_valid <= 1'b0;

      // Offer a request in the first cycle after reset when asked to
      if (rst_n_next && release_request_write[client]) begin
        release_request_write[client] = 1'b0;
        release_probe = 1'b1;
        offer();
      end
    end else begin
      if (port.error_valid) begin
        take_error();
      end
      if (port.done_valid) begin
        take_done();
      end

      // Request handshake
      if (offering && port.req_ready) begin
        offered.start = cycle;
        offered.reported = 1'b0;
        pending[offered_tag] = offered;
        data_of[offered_tag] = offered_data;
        strobe_of[offered_tag] = offered_strobe;
        data_order.push_back(offered_tag);
        offering = 1'b0;
        if (release_probe) begin
          release_accepted++;
        end
      end else if (release_probe) begin
        report_error($sformatf(
                     "write client %0d: request not taken in the first cycle after reset", client));
      end
      release_probe = 1'b0;

      if (!offering) begin
        if ((directed_writes_armed != 0 && client == directed_write_client) ||
            (write_enable[client] && pending.size() < write_outstanding_max && !rng.chance(
                client_gap_percent
            ))) begin
          offer();
        end else begin
          port.req_valid <= 1'b0;
        end
      end

      // Data handshake
      if (sending && port.data_ready) begin
        client_write_beats[client]++;
        data_index++;
        if (data_index == pending[data_order[0]].beats) begin
          void'(data_order.pop_front());
          data_index = 0;
        end
        sending = 1'b0;
      end
      if (!sending) begin
        send_beat();
      end
    end
    write_pending[client] = pending.size() + int'(offering);
  end

endmodule
