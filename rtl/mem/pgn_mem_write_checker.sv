// Memory engine write path checker

module pgn_mem_write_checker
  import pgn_pkg::*;
#(
    parameter int unsigned CLIENTS = WR_CLIENTS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        CLIENTS-1:0] req_valid,
    input logic [        CLIENTS-1:0] req_ready,
    input logic [    BEAT_ADDR_W-1:0] req_addr      [      CLIENTS],
    input logic [MEM_REQ_BEATS_W-1:0] req_beats     [      CLIENTS],
    input logic [      MEM_TAG_W-1:0] req_tag       [      CLIENTS],
    input logic [         WAVE_W-1:0] req_wave      [      CLIENTS],
    input logic [        CLIENTS-1:0] data_valid,
    input logic [        CLIENTS-1:0] data_ready,
    input logic [         WORD_W-1:0] data          [      CLIENTS],
    input logic [         STRB_W-1:0] data_strb     [      CLIENTS],
    input logic [        CLIENTS-1:0] data_last,
    input logic [        CLIENTS-1:0] done_valid,
    input logic [        CLIENTS-1:0] error_valid,
    input logic [                1:0] done_resp,
    input logic [MEM_REQ_BEATS_W-2:0] done_beat,
    input logic [       AXI_ID_W-1:0] m_axi_awid,
    input logic [     AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [      AXI_LEN_W-1:0] m_axi_awlen,
    input logic [                2:0] m_axi_awsize,
    input logic [                1:0] m_axi_awburst,
    input logic [                3:0] m_axi_awcache,
    input logic [                2:0] m_axi_awprot,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [     AXI_DATA_W-1:0] m_axi_wdata,
    input logic [         STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [       AXI_ID_W-1:0] m_axi_bid,
    input logic [                1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic                       answer_valid,
    input logic [       AXI_ID_W-1:0] answer_record,
    input logic [                2:0] record_pending[1 << AXI_ID_W]
);

  localparam int unsigned WriteIds = 1 << AXI_ID_W;
  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;
  localparam int unsigned ByteShift = $clog2(BEAT_BYTES);
  localparam logic [AXI_LEN_W-1:0] LenLimit = AXI_LEN_W'(MAX_BURST_BEATS - 1);
  localparam logic [6:0] PageLimit = 7'(PageBeats);
  localparam logic [MEM_REQ_BEATS_W-1:0] BeatsLimit = MEM_REQ_BEATS_W'(MEM_MAX_REQ_BEATS);
  localparam logic [2:0] BeatSize = 3'(ByteShift);
  localparam int unsigned RequestWidth = BEAT_ADDR_W + MEM_REQ_BEATS_W + MEM_TAG_W + WAVE_W;
  localparam int unsigned DataWidth = WORD_W + STRB_W + 1;

  logic                                             aw_take;
  logic                                             w_take;
  logic                                             b_take;
  logic        [                               6:0] aw_page_end;
  logic                                             aw_fixed;
  logic        [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W+11:0] aw_payload;
  logic        [                      WriteIds-1:0] outstanding;
  logic        [                      WriteIds-1:0] data_done;
  int unsigned                                      aw_lengths   [      $];
  int unsigned                                      aw_ids       [      $];
  int unsigned                                      w_lengths    [      $];
  int unsigned                                      w_beats;
  int unsigned                                      request_beats[CLIENTS] [$];
  int unsigned                                      data_count   [CLIENTS];
  int                                               requests_open[CLIENTS];

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign aw_page_end = 7'(m_axi_awaddr[11:ByteShift]) + 7'(m_axi_awlen);
  assign aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  assign aw_fixed = m_axi_awaddr[ByteShift-1:0] == '0 && m_axi_awsize == BeatSize &&
      m_axi_awburst == 2'b01;

  // Handshakes hold until accepted. A wait is taken only out of reset, because after a
  // one-cycle reset the next edge would compare with the values from before the reset.
  a_aw_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Compare with a registered copy, because Verilator mis-samples $stable on these words
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    logic [RequestWidth-1:0] request_word;
    logic [RequestWidth-1:0] request_word_q;
    logic                    request_held_q;
    logic [   DataWidth-1:0] data_word;
    logic [   DataWidth-1:0] data_word_q;
    logic                    data_held_q;

    assign request_word = {req_addr[client], req_beats[client], req_tag[client], req_wave[client]};
    assign data_word = {data[client], data_strb[client], data_last[client]};

    always_ff @(posedge clk) begin
      request_word_q <= request_word;
      data_word_q    <= data_word;
      if (!rst_n) begin
        request_held_q <= 1'b0;
        data_held_q    <= 1'b0;
      end else begin
        request_held_q <= req_valid[client] && !req_ready[client];
        data_held_q    <= data_valid[client] && !data_ready[client];
      end
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) request_held_q |-> req_valid[client] && request_word == request_word_q);

    a_data_stable :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) data_held_q |-> data_valid[client] && data_word == data_word_q);

    a_req_beats :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) req_valid[client] |-> req_beats[client] != '0 && req_beats[client] <= BeatsLimit);

    // Never complete more requests than were taken
    a_done_count :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) requests_open[client] >= 0);
  end

  // Burst shape
  a_aw_len :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_axi_awvalid |-> m_axi_awlen <= LenLimit);

  a_aw_page :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_axi_awvalid |-> aw_page_end < PageLimit);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_axi_awvalid |-> aw_fixed);

  // ID ownership
  a_aw_id_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) aw_take |-> !outstanding[m_axi_awid]);

  a_b_id_outstanding :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) b_take |-> outstanding[m_axi_bid] && data_done[m_axi_bid]);

  // A response always finds its request record open
  a_record_live :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) answer_valid |-> record_pending[answer_record] != '0);

  // Response side
  a_done_onehot :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(done_valid));

  // A completion gives OKAY at beat 0, or an error with the first beat of its burst
  a_done_resp :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) done_valid != '0 |-> done_resp[1] || (done_resp == RESP_OKAY && done_beat == '0));

  a_error_onehot :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(error_valid));

  // An error report gives SLVERR or DECERR, and a completion in the same cycle is its own
  a_error_resp :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) error_valid != '0 |-> done_resp[1] && (done_valid == '0 || done_valid == error_valid));

  a_bready_high :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $past(rst_n) |-> m_axi_bready);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && req_ready == '0 && data_ready == '0 &&
      done_valid == '0 && error_valid == '0);

  // The reference model below steps its queues in order within a cycle, so it
  // uses blocking assignments on purpose
  /* verilator lint_off BLKSEQ */
  // Match each W burst to its address in order and check its length
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding = '0;
      data_done   = '0;
      aw_lengths.delete();
      aw_ids.delete();
      w_lengths.delete();
      w_beats = 0;
    end else begin
      if (b_take) begin
        outstanding[m_axi_bid] = 1'b0;
        data_done[m_axi_bid]   = 1'b0;
      end
      if (aw_take) begin
        outstanding[m_axi_awid] = 1'b1;
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
        aw_ids.push_back(int'(m_axi_awid));
      end
      if (w_take) begin
        w_beats++;
        a_w_burst_length :
        assert (w_beats <= MAX_BURST_BEATS)
        else $error("pgn_mem_write_checker: W burst longer than %0d beats", MAX_BURST_BEATS);
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        a_w_count :
        assert (aw_lengths[0] == w_lengths[0])
        else
          $error(
              "pgn_mem_write_checker: W burst of %0d beats for AWLEN %0d",
              w_lengths[0],
              aw_lengths[0] - 1
          );
        data_done[aw_ids[0]] = 1'b1;
        void'(aw_lengths.pop_front());
        void'(aw_ids.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  // Check data_last against each client's request lengths
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        request_beats[client].delete();
        data_count[client]    = 0;
        requests_open[client] = 0;
      end
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (req_valid[client] && req_ready[client]) begin
          request_beats[client].push_back(int'(req_beats[client]));
          requests_open[client]++;
        end
        if (done_valid[client]) begin
          requests_open[client]--;
        end
        if (data_valid[client] && data_ready[client]) begin
          a_data_requested :
          assert (request_beats[client].size() != 0)
          else $error("pgn_mem_write_checker: client %0d data taken before its request", client);
          if (request_beats[client].size() != 0) begin
            data_count[client]++;
            a_data_last :
            assert (data_last[client] == (data_count[client] == request_beats[client][0]))
            else
              $error(
                  "pgn_mem_write_checker: client %0d data_last %0b on beat %0d of %0d",
                  client,
                  data_last[client],
                  data_count[client],
                  request_beats[client][0]
              );
            if (data_count[client] == request_beats[client][0]) begin
              void'(request_beats[client].pop_front());
              data_count[client] = 0;
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind pgn_mem_write pgn_mem_write_checker #(
    .CLIENTS(CLIENTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_addr(req_addr),
    .req_beats(req_beats),
    .req_tag(req_tag),
    .req_wave(req_wave),
    .data_valid(data_valid),
    .data_ready(data_ready),
    .data(data),
    .data_strb(data_strb),
    .data_last(data_last),
    .done_valid(done_valid),
    .error_valid(error_valid),
    .done_resp(done_resp),
    .done_beat(done_beat),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .answer_valid(b2_valid),
    .answer_record(b2_record),
    .record_pending(record_pending)
);
