// Memory engine read path checker

module pgn_mem_read_checker
  import pgn_pkg::*;
#(
    parameter  int unsigned CLIENTS     = RD_CLIENTS,
    localparam int unsigned ClientWidth = $clog2(CLIENTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        CLIENTS-1:0] req_valid,
    input logic [        CLIENTS-1:0] req_ready,
    input logic [    BEAT_ADDR_W-1:0] req_addr     [CLIENTS],
    input logic [MEM_REQ_BEATS_W-1:0] req_beats    [CLIENTS],
    input logic [      MEM_TAG_W-1:0] req_tag      [CLIENTS],
    input logic [         WAVE_W-1:0] req_wave     [CLIENTS],
    input logic [        CLIENTS-1:0] rsp_valid,
    input logic [       AXI_ID_W-1:0] m_axi_arid,
    input logic [     AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [      AXI_LEN_W-1:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic [                1:0] m_axi_arburst,
    input logic [                3:0] m_axi_arcache,
    input logic [                2:0] m_axi_arprot,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [       AXI_ID_W-1:0] m_axi_rid,
    input logic [     AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic                       issue,
    input logic [    ClientWidth-1:0] issue_client,
    input logic [       AXI_ID_W-1:0] issue_id,
    input logic [                4:0] wbuf_held
);

  localparam int unsigned ReadIds = 1 << AXI_ID_W;
  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;
  localparam int unsigned ByteShift = $clog2(BEAT_BYTES);
  localparam logic [AXI_LEN_W-1:0] LenLimit = AXI_LEN_W'(MAX_BURST_BEATS - 1);
  localparam logic [6:0] PageLimit = 7'(PageBeats);
  localparam logic [MEM_REQ_BEATS_W-1:0] BeatsLimit = MEM_REQ_BEATS_W'(MEM_MAX_REQ_BEATS);
  localparam logic [2:0] BeatSize = 3'(ByteShift);
  localparam int unsigned RequestWidth = BEAT_ADDR_W + MEM_REQ_BEATS_W + MEM_TAG_W + WAVE_W;
  localparam logic [4:0] HeldLimit = 5'(WBUF_READ_LIMIT);

  logic                                      ar_take;
  logic                                      r_take;
  logic [                               6:0] ar_page_end;
  logic                                      ar_fixed;
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W+11:0] ar_payload;
  logic [                               4:0] held_by_wbuf;
  logic [                       ReadIds-1:0] outstanding;
  logic [                       ReadIds-1:0] wbuf_owned;
  logic [                     AXI_LEN_W-1:0] burst_len    [ReadIds];
  logic [                       AXI_LEN_W:0] burst_count  [ReadIds];
  int                                        client_beats [CLIENTS];
  logic                                      last_taken_q;
  logic [                      AXI_ID_W-1:0] last_id_q;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign ar_page_end = 7'(m_axi_araddr[11:ByteShift]) + 7'(m_axi_arlen);
  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  assign ar_fixed = m_axi_araddr[ByteShift-1:0] == '0 && m_axi_arsize == BeatSize &&
      m_axi_arburst == 2'b01;

  // Handshakes hold until accepted. A wait is taken only out of reset, because after a
  // one-cycle reset the next edge would compare with the values from before the reset.
  a_ar_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rst_n && m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));

  // Compare with a registered copy, because Verilator mis-samples $stable on these words
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    logic [RequestWidth-1:0] request_word;
    logic [RequestWidth-1:0] request_word_q;
    logic                    request_held_q;

    assign request_word = {req_addr[client], req_beats[client], req_tag[client], req_wave[client]};

    always_ff @(posedge clk) begin
      request_word_q <= request_word;
      if (!rst_n) begin
        request_held_q <= 1'b0;
      end else begin
        request_held_q <= req_valid[client] && !req_ready[client];
      end
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) request_held_q |-> req_valid[client] && request_word == request_word_q);

    a_req_beats :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) req_valid[client] |-> req_beats[client] != '0 && req_beats[client] <= BeatsLimit);

    // Never deliver more beats than the client asked for
    a_client_beats :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) client_beats[client] >= 0);
  end

  // Burst shape
  a_ar_len :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_axi_arvalid |-> m_axi_arlen <= LenLimit);

  a_ar_page :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) m_axi_arvalid |-> ar_page_end < PageLimit);

  a_ar_fixed :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) m_axi_arvalid |-> ar_fixed);

  // ID ownership
  a_ar_id_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) ar_take |-> !outstanding[m_axi_arid]);

  a_r_id_outstanding :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) r_take |-> outstanding[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) r_take |-> m_axi_rlast == (burst_count[m_axi_rid] == (AXI_LEN_W + 1)'(burst_len[m_axi_rid])));

  a_wbuf_count :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) wbuf_held == held_by_wbuf);

  a_wbuf_limit :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) held_by_wbuf <= HeldLimit);

  // Response side
  a_rsp_onehot :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(rsp_valid));

  a_rready_high :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $past(rst_n) |-> m_axi_rready);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_rready && req_ready == '0 && rsp_valid == '0);

  // Track outstanding IDs, their lengths and owners. The weight-buffer share is
  // released a cycle after the last beat, as the engine registers the beat first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding  <= '0;
      wbuf_owned   <= '0;
      last_taken_q <= 1'b0;
    end else begin
      last_taken_q <= r_take && m_axi_rlast;
      last_id_q    <= m_axi_rid;
      if (last_taken_q) begin
        wbuf_owned[last_id_q] <= 1'b0;
      end
      if (ar_take) begin
        outstanding[m_axi_arid] <= 1'b1;
        burst_len[m_axi_arid]   <= m_axi_arlen;
        burst_count[m_axi_arid] <= '0;
      end
      if (issue) begin
        wbuf_owned[issue_id] <= (issue_client == ClientWidth'(RD_CLIENT_WBUF));
      end
      if (r_take) begin
        burst_count[m_axi_rid] <= burst_count[m_axi_rid] + 1'b1;
        if (m_axi_rlast) begin
          outstanding[m_axi_rid] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    held_by_wbuf = '0;
    for (int id = 0; id < ReadIds; id++) begin
      held_by_wbuf += 5'(wbuf_owned[id]);
    end
  end

  // Beats asked for and not yet delivered, per client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        client_beats[client] <= 0;
      end
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        client_beats[client] <= client_beats[client] +
            ((req_valid[client] && req_ready[client]) ? int'(req_beats[client]) : 0) -
            int'(rsp_valid[client]);
      end
    end
  end

endmodule

bind pgn_mem_read pgn_mem_read_checker #(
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
    .rsp_valid(rsp_valid),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .issue(issue),
    .issue_client(grant_index),
    .issue_id(free_id),
    .wbuf_held(wbuf_held)
);
