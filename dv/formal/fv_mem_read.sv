// Memory engine read path properties

module fv_mem_read
  import pgn_pkg::*;
#(
    // Largest request that clients make in the proof
    parameter int unsigned MAX_BEATS = 9
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [     RD_CLIENTS-1:0]                      req_valid,
    input logic [     RD_CLIENTS-1:0][    BEAT_ADDR_W-1:0] req_addr,
    input logic [     RD_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] req_beats,
    input logic [     RD_CLIENTS-1:0][         WAVE_W-1:0] req_wave,
    input logic                                            arready,
    input logic                                            rvalid,
    input logic [       AXI_ID_W-1:0]                      rid,
    input logic [                1:0]                      rresp,
    input logic                                            mark,
    input logic [MEM_REQ_BEATS_W-1:0]                      mark_beat
);

  localparam int unsigned ClientWidth = $clog2(RD_CLIENTS);
  localparam int unsigned BeatWidth = MEM_REQ_BEATS_W - 1;
  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned LenWidth = $clog2(MAX_BURST_BEATS);
  localparam int unsigned ByteShift = $clog2(BEAT_BYTES);
  // Low beat address bits that the memory model returns as data
  localparam int unsigned Lanes = 4;

  logic      [     RD_CLIENTS-1:0]                req_ready;
  logic      [    BEAT_ADDR_W-1:0]                req_addr_array [RD_CLIENTS];
  logic      [MEM_REQ_BEATS_W-1:0]                req_beats_array[RD_CLIENTS];
  logic      [      MEM_TAG_W-1:0]                req_tag_array  [RD_CLIENTS];
  logic      [         WAVE_W-1:0]                req_wave_array [RD_CLIENTS];
  logic      [     RD_CLIENTS-1:0]                rsp_valid;
  logic      [         WORD_W-1:0]                rsp_data;
  logic      [      MEM_TAG_W-1:0]                rsp_tag;
  logic      [         WAVE_W-1:0]                rsp_wave;
  logic      [      BeatWidth-1:0]                rsp_beat;
  logic                                           rsp_last;
  axi_resp_e                                      rsp_resp;
  logic      [       AXI_ID_W-1:0]                arid;
  logic      [     AXI_ADDR_W-1:0]                araddr;
  logic      [      AXI_LEN_W-1:0]                arlen;
  logic      [                2:0]                arsize;
  logic      [                1:0]                arburst;
  logic      [                3:0]                arcache;
  logic      [                2:0]                arprot;
  logic                                           arvalid;
  logic      [     AXI_DATA_W-1:0]                rdata;
  logic                                           rlast;
  logic                                           rready;
  logic                                           read_beat;
  // Starts low in a proof, and the first reset sets it
  logic                                           started = 1'b0;

  // Clients number their requests, so the tags of a client's requests in flight differ
  logic      [     RD_CLIENTS-1:0][MEM_TAG_W-1:0] next_tag;

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_client
    assign req_addr_array[client]  = req_addr[client];
    assign req_beats_array[client] = req_beats[client];
    assign req_tag_array[client]   = next_tag[client];
    assign req_wave_array[client]  = req_wave[client];
  end

  pgn_mem_read u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr_array),
      .req_beats(req_beats_array),
      .req_tag(req_tag_array),
      .req_wave(req_wave_array),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .rsp_tag(rsp_tag),
      .rsp_wave(rsp_wave),
      .rsp_beat(rsp_beat),
      .rsp_last(rsp_last),
      .rsp_resp(rsp_resp),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .read_beat(read_beat)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Requests name between one beat and the proof's largest request
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_request
    m_beats :
    assume property (@(posedge clk) !req_valid[client] ||
                     ((req_beats[client] != '0) && (req_beats[client] <= MAX_BEATS)));
  end

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      if (!rst_n) begin
        next_tag[client] <= '0;
      end else if (req_valid[client] && req_ready[client]) begin
        next_tag[client] <= next_tag[client] + 1'b1;
      end
    end
  end

  // Memory model. It holds each burst by its ID, answers the bursts in any order and
  // interleaves their beats, and keeps the beats of one ID in order. Each beat returns
  // the low bits of its own beat address as data.
  logic [Ids-1:0]               active;
  logic [Ids-1:0][   Lanes-1:0] burst_addr;
  logic [Ids-1:0][LenWidth-1:0] burst_len;
  logic [Ids-1:0][LenWidth-1:0] burst_count;
  logic                         ar_take;
  logic                         r_take;

  assign ar_take = arvalid && arready;
  assign r_take  = rvalid && rready;
  assign rlast   = burst_count[rid] == burst_len[rid];

  always_comb begin
    rdata = '0;
    rdata[Lanes-1:0] = burst_addr[rid] + Lanes'(burst_count[rid]);
  end

  m_answer_open_burst :
  assume property (@(posedge clk) !rvalid || (active[rid] && rready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else begin
      if (r_take) begin
        if (rlast) begin
          active[rid] <= 1'b0;
        end else begin
          burst_count[rid] <= burst_count[rid] + 1'b1;
        end
      end
      if (ar_take) begin
        active[arid]      <= 1'b1;
        burst_addr[arid]  <= araddr[ByteShift+:Lanes];
        burst_len[arid]   <= LenWidth'(arlen);
        burst_count[arid] <= '0;
      end
    end
  end

  // An ID is reused only after its last beat, so no more than the ID count is open
  a_id_free :
  assert property (@(posedge clk) !started || !rst_n || !ar_take || !active[arid]);

  a_burst_limit :
  assert property (@(posedge clk) !started || !rst_n || !arvalid ||
                   (arlen < AXI_LEN_W'(MAX_BURST_BEATS)));

  // Follow one marked request to its client, and count the answers to one of its beats
  logic                       marked;
  logic [    ClientWidth-1:0] marked_client;
  logic [      MEM_TAG_W-1:0] marked_tag;
  logic [         WAVE_W-1:0] marked_wave;
  logic [          Lanes-1:0] marked_addr;
  logic [MEM_REQ_BEATS_W-1:0] marked_beats;
  logic [MEM_REQ_BEATS_W-1:0] marked_beat;
  logic [                1:0] marked_seen;
  logic                       marked_answer;
  logic [                1:0] quiet;

  assign marked_answer = marked && rsp_valid[marked_client] && (rsp_tag == marked_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
    end else if (!marked) begin
      for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
        if (mark && req_valid[client] && req_ready[client]) begin
          marked        <= 1'b1;
          marked_client <= ClientWidth'(client);
          marked_tag    <= next_tag[client];
          marked_wave   <= req_wave[client];
          marked_addr   <= req_addr[client][Lanes-1:0];
          marked_beats  <= req_beats[client];
          marked_beat   <= mark_beat;
          marked_seen   <= '0;
        end
      end
    end else if (marked_answer && (MEM_REQ_BEATS_W'(rsp_beat) == marked_beat) &&
                 (marked_seen != 2'd3)) begin
      marked_seen <= marked_seen + 1'b1;
    end
  end

  // The marked tag stays unique, so once marked the client makes fewer requests than
  // its tags
  m_tag_unique :
  assume property (@(posedge clk) !marked ||
                   !(req_valid[marked_client] && (next_tag[marked_client] == marked_tag)));

  // Count the cycles with nothing requested, open or in flight
  always_ff @(posedge clk) begin
    if (!rst_n || (active != '0) || arvalid || (req_ready != '1) || (req_valid != '0)) begin
      quiet <= '0;
    end else if (quiet != 2'd3) begin
      quiet <= quiet + 1'b1;
    end
  end

  // An answer with the marked tag is a beat of the marked request, at its place
  a_answer_matches :
  assert property (@(posedge clk) !started || !rst_n || !marked_answer ||
                   ((rsp_wave == marked_wave) && (MEM_REQ_BEATS_W'(rsp_beat) < marked_beats) &&
                    (rsp_data[Lanes-1:0] == marked_addr + Lanes'(rsp_beat))));

  // Answered no more than once, and exactly once when everything has drained
  a_beat_once :
  assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen <= 2'd1));

  a_beat_answered :
  assert property (@(posedge clk) !started || !rst_n || !marked || (quiet != 2'd3) ||
                   (marked_beat >= marked_beats) || (marked_seen == 2'd1));

endmodule
