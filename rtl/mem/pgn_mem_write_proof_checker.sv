// Memory engine write completion checker

module pgn_mem_write_proof_checker
  import pgn_pkg::*;
#(
    parameter int unsigned CLIENTS      = WR_CLIENTS,
    // Cycles a completion may take after the last response of its request
    parameter int unsigned DONE_LATENCY = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        CLIENTS-1:0] req_valid,
    input logic [        CLIENTS-1:0] req_ready,
    input logic [MEM_REQ_BEATS_W-1:0] req_beats    [CLIENTS],
    input logic [      MEM_TAG_W-1:0] req_tag      [CLIENTS],
    input logic [         WAVE_W-1:0] req_wave     [CLIENTS],
    input logic [        CLIENTS-1:0] data_valid,
    input logic [        CLIENTS-1:0] data_ready,
    input logic [        CLIENTS-1:0] done_valid,
    input logic [        CLIENTS-1:0] error_valid,
    input logic [      MEM_TAG_W-1:0] done_tag,
    input logic [         WAVE_W-1:0] done_wave,
    input logic [                1:0] done_resp,
    input logic [MEM_REQ_BEATS_W-2:0] done_beat,
    input logic [       AXI_ID_W-1:0] m_axi_awid,
    input logic [      AXI_LEN_W-1:0] m_axi_awlen,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [       AXI_ID_W-1:0] m_axi_bid,
    input logic [                1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready
);

  localparam int unsigned WriteIds = 1 << AXI_ID_W;

  typedef logic [WAVE_W+MEM_TAG_W-1:0] tag_t;

  // Open requests of each client by wave and tag, because a client may use one tag in
  // two waves: size, beats not yet in a burst, bursts awaiting their response, the first
  // error response with its burst's first beat, and cycles since the last response
  int unsigned                open_wave     [ CLIENTS] [tag_t];
  int unsigned                open_beats    [ CLIENTS] [tag_t];
  int unsigned                open_left     [ CLIENTS] [tag_t];
  int unsigned                open_bursts   [ CLIENTS] [tag_t];
  int unsigned                open_error    [ CLIENTS] [tag_t];
  int unsigned                open_beat     [ CLIENTS] [tag_t];
  int unsigned                open_waited   [ CLIENTS] [tag_t];
  bit                         open_reported [ CLIENTS] [tag_t];
  // Tags of each client whose beats are not all in bursts, in request order
  tag_t                       filling       [ CLIENTS] [    $];
  // Bursts on the address channel and clients of the data beats, in order
  int unsigned                aw_ids        [       $];
  int unsigned                aw_beats      [       $];
  int unsigned                beat_client   [       $];
  // Requests whose first error response has returned and is not yet reported, in the
  // order those responses returned
  int unsigned                error_client  [       $];
  tag_t                       error_tag     [       $];
  // Request of each burst in flight, by ID
  logic        [WriteIds-1:0] burst_live;
  int unsigned                burst_client  [WriteIds];
  tag_t                       burst_tag     [WriteIds];
  int unsigned                burst_beat    [WriteIds];
  logic                       pairing_error;
  logic                       report_error;
  logic                       matched;
  logic                       late;
  logic        [ CLIENTS-1:0] done_expected;
  int unsigned                client;
  int unsigned                length;
  tag_t                       owner;
  tag_t                       done_key;
  tag_t                       request_key;

  assign done_key = {done_wave, done_tag};

  // Match each completion with an open request of its client whose bursts are all answered,
  // and whose error, if any, was reported before or with it
  always_comb begin
    for (int index = 0; index < CLIENTS; index++) begin
      done_expected[index] = 1'b0;
      if (open_wave[index].exists(done_key)) begin
        done_expected[index] = (open_left[index][done_key] == 0) &&
            (open_bursts[index][done_key] == 0) &&
            (open_error[index][done_key] == int'(done_resp)) &&
            (open_beat[index][done_key] == int'(done_beat));
        if (open_error[index][done_key] != int'(RESP_OKAY) && !error_valid[index] &&
            !open_reported[index][done_key]) begin
          done_expected[index] = 1'b0;
        end
      end
    end
  end

  // Step the model with blocking assignments, because a request can be completed and a
  // new one with its tag taken in one cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < CLIENTS; index++) begin
        open_wave[index].delete();
        open_beats[index].delete();
        open_left[index].delete();
        open_bursts[index].delete();
        open_error[index].delete();
        open_beat[index].delete();
        open_waited[index].delete();
        open_reported[index].delete();
        filling[index].delete();
      end
      aw_ids.delete();
      aw_beats.delete();
      beat_client.delete();
      error_client.delete();
      error_tag.delete();
      burst_live    = '0;
      pairing_error = 1'b0;
      report_error  = 1'b0;
      late          = 1'b0;
    end else begin
      // Match each error report with the oldest error response not yet reported
      for (int index = 0; index < CLIENTS; index++) begin
        if (error_valid[index]) begin
          matched = (error_client.size() != 0) && open_wave[index].exists(done_key);
          if (matched) begin
            matched = (error_client[0] == index) && (error_tag[0] == done_key) &&
                (open_error[index][done_key] == int'(done_resp)) &&
                (open_beat[index][done_key] == int'(done_beat));
          end
          if (!matched) begin
            report_error = 1'b1;
          end else begin
            open_reported[index][done_key] = 1'b1;
            void'(error_client.pop_front());
            void'(error_tag.pop_front());
          end
        end
      end

      // Close completed requests
      for (int index = 0; index < CLIENTS; index++) begin
        if (done_valid[index] && open_wave[index].exists(done_key)) begin
          open_wave[index].delete(done_key);
          open_beats[index].delete(done_key);
          open_left[index].delete(done_key);
          open_bursts[index].delete(done_key);
          open_error[index].delete(done_key);
          open_beat[index].delete(done_key);
          open_waited[index].delete(done_key);
          open_reported[index].delete(done_key);
        end
      end

      // Count the wait of each request whose bursts are all answered
      for (int index = 0; index < CLIENTS; index++) begin
        if (open_wave[index].first(owner) != 0) begin
          do begin
            if (open_left[index][owner] == 0 && open_bursts[index][owner] == 0) begin
              open_waited[index][owner]++;
              if (open_waited[index][owner] > DONE_LATENCY) begin
                late = 1'b1;
              end
            end
          end while (open_wave[index].next(
              owner
          ) != 0);
        end
      end

      // Open new requests
      for (int index = 0; index < CLIENTS; index++) begin
        if (req_valid[index] && req_ready[index]) begin
          request_key = {req_wave[index], req_tag[index]};
          if (open_wave[index].exists(request_key)) begin
            pairing_error = 1'b1;
          end
          open_wave[index][request_key] = int'(req_wave[index]);
          open_beats[index][request_key] = int'(req_beats[index]);
          open_left[index][request_key] = int'(req_beats[index]);
          open_bursts[index][request_key] = 0;
          open_error[index][request_key] = int'(RESP_OKAY);
          open_beat[index][request_key] = 0;
          open_waited[index][request_key] = 0;
          open_reported[index][request_key] = 1'b0;
          filling[index].push_back(request_key);
        end
      end

      // Answer bursts
      if (m_axi_bvalid && m_axi_bready) begin
        if (!burst_live[m_axi_bid] || !open_bursts[burst_client[m_axi_bid]].exists(
                burst_tag[m_axi_bid]
            )) begin
          pairing_error = 1'b1;
        end else begin
          client = burst_client[m_axi_bid];
          owner  = burst_tag[m_axi_bid];
          open_bursts[client][owner]--;
          if (m_axi_bresp[1] && (open_error[client][owner] == int'(RESP_OKAY))) begin
            open_error[client][owner] = int'(m_axi_bresp);
            open_beat[client][owner]  = burst_beat[m_axi_bid];
            error_client.push_back(client);
            error_tag.push_back(owner);
          end
        end
        burst_live[m_axi_bid] = 1'b0;
      end

      // Note bursts and data beats in the order they pass
      if (m_axi_awvalid && m_axi_awready) begin
        aw_ids.push_back(int'(m_axi_awid));
        aw_beats.push_back(int'(m_axi_awlen) + 1);
      end
      for (int index = 0; index < CLIENTS; index++) begin
        if (data_valid[index] && data_ready[index]) begin
          beat_client.push_back(index);
        end
      end

      // Give each burst whose data has been taken to the oldest unfinished request of
      // the client that sent the data
      while (aw_ids.size() != 0 && beat_client.size() >= aw_beats[0]) begin
        length = aw_beats[0];
        client = beat_client[0];
        for (int beat = 0; beat < int'(length); beat++) begin
          if (beat_client[0] != client) begin
            pairing_error = 1'b1;
          end
          void'(beat_client.pop_front());
        end
        if (filling[client].size() == 0) begin
          pairing_error = 1'b1;
        end else begin
          owner = filling[client][0];
          burst_beat[aw_ids[0]] = open_beats[client][owner] - open_left[client][owner];
          if (open_left[client][owner] < length) begin
            pairing_error = 1'b1;
            open_left[client][owner] = 0;
          end else begin
            open_left[client][owner] -= length;
          end
          open_bursts[client][owner]++;
          if (open_left[client][owner] == 0) begin
            void'(filling[client].pop_front());
          end
          burst_live[aw_ids[0]]   = 1'b1;
          burst_client[aw_ids[0]] = client;
          burst_tag[aw_ids[0]]    = owner;
        end
        void'(aw_ids.pop_front());
        void'(aw_beats.pop_front());
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Bursts are formed from one client's data and fit the request they serve
  a_bursts_paired :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !pairing_error);

  // A completion names an open request of its client with its wave, after every burst
  // of the request has its response, and with the first error response to return and
  // the first beat of its burst
  for (genvar index = 0; index < CLIENTS; index++) begin : g_client
    a_done_expected :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) done_valid[index] |-> done_expected[index]);
  end

  // Each request's first error is reported once, at the latest with its completion, and
  // the reports follow the order in which the error responses returned
  a_errors_in_order :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !report_error);

  // Every request completes within the latency of its last response
  a_done_in_time :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !late);

endmodule

bind pgn_mem_write pgn_mem_write_proof_checker #(
    .CLIENTS(CLIENTS)
) u_proof_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_beats(req_beats),
    .req_tag(req_tag),
    .req_wave(req_wave),
    .data_valid(data_valid),
    .data_ready(data_ready),
    .done_valid(done_valid),
    .error_valid(error_valid),
    .done_tag(done_tag),
    .done_wave(done_wave),
    .done_resp(done_resp),
    .done_beat(done_beat),
    .m_axi_awid(m_axi_awid),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
