// Memory engine write path properties

module fv_mem_write
  import pgn_pkg::*;
#(
    // Burst rules and lemmas (0), or the completion of the marked request (1)
    parameter int unsigned PART = 0,
    // Largest request that clients make in the proof
    parameter int unsigned MAX_BEATS = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [WR_CLIENTS-1:0]                      req_valid,
    input logic [WR_CLIENTS-1:0][    BEAT_ADDR_W-1:0] req_addr,
    input logic [WR_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] req_beats,
    input logic [WR_CLIENTS-1:0][         WAVE_W-1:0] req_wave,
    input logic [WR_CLIENTS-1:0]                      data_valid,
    input logic                                       awready,
    input logic                                       wready,
    input logic                                       bvalid,
    input logic [  AXI_ID_W-1:0]                      bid,
    input logic [           1:0]                      bresp
);

  localparam int unsigned ClientWidth = $clog2(WR_CLIENTS);
  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned LenWidth = $clog2(MAX_BURST_BEATS);
  localparam int unsigned ByteShift = $clog2(BEAT_BYTES);
  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;
  localparam int unsigned PageWidth = $clog2(PageBeats);
  // The top beat address bit marks the one request that the proof follows
  localparam int unsigned MarkBit = BEAT_ADDR_W - 1;
  localparam int unsigned CountWidth = 3;

  logic      [     WR_CLIENTS-1:0]                req_ready;
  logic      [    BEAT_ADDR_W-1:0]                req_addr_array [WR_CLIENTS];
  logic      [MEM_REQ_BEATS_W-1:0]                req_beats_array[WR_CLIENTS];
  logic      [      MEM_TAG_W-1:0]                req_tag_array  [WR_CLIENTS];
  logic      [         WAVE_W-1:0]                req_wave_array [WR_CLIENTS];
  logic      [     WR_CLIENTS-1:0]                data_ready;
  logic      [         WORD_W-1:0]                data_array     [WR_CLIENTS];
  logic      [         STRB_W-1:0]                strb_array     [WR_CLIENTS];
  logic      [     WR_CLIENTS-1:0]                done_valid;
  logic      [      MEM_TAG_W-1:0]                done_tag;
  logic      [         WAVE_W-1:0]                done_wave;
  axi_resp_e                                      done_resp;
  logic      [       AXI_ID_W-1:0]                awid;
  logic      [     AXI_ADDR_W-1:0]                awaddr;
  logic      [      AXI_LEN_W-1:0]                awlen;
  logic      [                2:0]                awsize;
  logic      [                1:0]                awburst;
  logic      [                3:0]                awcache;
  logic      [                2:0]                awprot;
  logic                                           awvalid;
  logic      [     AXI_DATA_W-1:0]                wdata;
  logic      [         STRB_W-1:0]                wstrb;
  logic                                           wlast;
  logic                                           wvalid;
  logic                                           bready;
  logic                                           write_beat;
  // Starts low in a proof, and the first reset sets it
  logic                                           started = 1'b0;

  // Clients number their requests, so the tags of a client's requests in flight differ
  logic      [     WR_CLIENTS-1:0][MEM_TAG_W-1:0] next_tag;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_client
    assign req_addr_array[client]  = req_addr[client];
    assign req_beats_array[client] = req_beats[client];
    assign req_tag_array[client]   = next_tag[client];
    assign req_wave_array[client]  = req_wave[client];
    assign data_array[client]      = '0;
    assign strb_array[client]      = '0;
  end

  pgn_mem_write u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr_array),
      .req_beats(req_beats_array),
      .req_tag(req_tag_array),
      .req_wave(req_wave_array),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data(data_array),
      .data_strb(strb_array),
      .data_last('0),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_wave(done_wave),
      .done_resp(done_resp),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .write_beat(write_beat)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Requests name between one beat and the proof's largest request, and stay on their
  // side of the mark bit
  logic marked;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_request
    m_beats :
    assume property (@(posedge clk) !req_valid[client] ||
                     ((req_beats[client] != '0) && (req_beats[client] <= MAX_BEATS)));

    m_no_wrap :
    assume property (@(posedge clk) !req_valid[client] ||
                     ({1'b0, req_addr[client][MarkBit-1:0]} + (MarkBit + 1)'(req_beats[client]) <=
                      (MarkBit + 1)'(1 << MarkBit)));

    m_mark_once :
    assume property (@(posedge clk) !req_valid[client] || !req_addr[client][MarkBit] || !marked);
  end

  logic [WR_CLIENTS-1:0] mark_request;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_mark
    assign mark_request[client] = req_valid[client] && req_addr[client][MarkBit];
  end

  m_mark_one :
  assume property (@(posedge clk) (mark_request & (mark_request - 1'b1)) == '0);

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
      if (!rst_n) begin
        next_tag[client] <= '0;
      end else if (req_valid[client] && req_ready[client]) begin
        next_tag[client] <= next_tag[client] + 1'b1;
      end
    end
  end

  // Subordinate model. It takes a burst's data only after its address, answers a burst
  // only after its last data beat, and answers the IDs in any order.
  logic [          Ids-1:0]               active;
  logic [          Ids-1:0]               data_done;
  logic [          Ids-1:0][LenWidth-1:0] burst_len;
  logic [          Ids-1:0][AXI_ID_W-1:0] data_queue;
  logic [$clog2(Ids+1)-1:0]               data_count;
  logic [     LenWidth-1:0]               beat_count;
  logic                                   aw_take;
  logic                                   w_take;
  logic                                   b_take;
  logic [     AXI_ID_W-1:0]               data_id;

  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign b_take  = bvalid && bready;
  assign data_id = data_queue[0];

  m_data_after_address :
  assume property (@(posedge clk) !wready || (data_count != '0));

  m_answer_written_burst :
  assume property (@(posedge clk) !bvalid || (active[bid] && data_done[bid]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= '0;
      data_done  <= '0;
      data_count <= '0;
      beat_count <= '0;
    end else begin
      if (b_take) begin
        active[bid]    <= 1'b0;
        data_done[bid] <= 1'b0;
      end
      if (w_take) begin
        beat_count <= wlast ? '0 : beat_count + 1'b1;
        if (wlast) begin
          data_done[data_id] <= 1'b1;
        end
      end
      if (aw_take) begin
        active[awid]    <= 1'b1;
        burst_len[awid] <= LenWidth'(awlen);
      end
      // Queue the IDs that await data in address order
      if (w_take && wlast) begin
        for (int unsigned place = 0; place + 1 < Ids; place++) begin
          data_queue[place] <= data_queue[place+1];
        end
        if (aw_take) begin
          data_queue[data_count-1'b1] <= awid;
        end
        data_count <= data_count + aw_take - 1'b1;
      end else if (aw_take) begin
        data_queue[data_count] <= awid;
        data_count <= data_count + 1'b1;
      end
    end
  end

  // Burst size at a beat address, from the page end, the request end and the burst limit
  function automatic logic [MEM_REQ_BEATS_W-1:0] burst_size(
      input logic [PageWidth-1:0] offset, input logic [MEM_REQ_BEATS_W-1:0] remaining);
    logic [MEM_REQ_BEATS_W-1:0] room;
    logic [MEM_REQ_BEATS_W-1:0] run;
    room = MEM_REQ_BEATS_W'(PageBeats) - MEM_REQ_BEATS_W'(offset);
    run  = (remaining < room) ? remaining : room;
    return (run > MEM_REQ_BEATS_W'(MAX_BURST_BEATS)) ? MEM_REQ_BEATS_W'(MAX_BURST_BEATS) : run;
  endfunction

  // Burst fits its page, from its length and the beat address
  function automatic logic in_page(input logic [BEAT_ADDR_W-1:0] beat_addr,
                                   input logic [LenWidth-1:0] len);
    return {1'b0, beat_addr[PageWidth-1:0]} + (PageWidth + 1)'(len) < (PageWidth + 1)'(PageBeats);
  endfunction

  localparam int unsigned AwWidth = AXI_ID_W + BEAT_ADDR_W + LenWidth;

  logic [AwWidth-1:0] aw_skid_entry;

  assign aw_skid_entry = u_dut.u_aw.skid_data;

  if (PART == 0) begin : g_axi
    // Lemmas: the next burst is sized at the splitter's address, and the second place of
    // the address register holds a burst inside its page
    l_split_size :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.split_active ||
                     ((u_dut.split_remaining != '0) &&
                      (MEM_REQ_BEATS_W'(u_dut.burst_beats) ==
                       burst_size(
        u_dut.split_addr[PageWidth-1:0], u_dut.split_remaining
    ))));

    l_aw_skid_page :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.u_aw.skid_valid || in_page(
        aw_skid_entry[LenWidth+:BEAT_ADDR_W], aw_skid_entry[LenWidth-1:0]
    ));

    // Burst rules
    a_id_free :
    assert property (@(posedge clk) !started || !rst_n || !aw_take || !active[awid]);

    a_burst_limit :
    assert property (@(posedge clk) !started || !rst_n || !awvalid ||
                     (awlen < AXI_LEN_W'(MAX_BURST_BEATS)));

    a_burst_in_page :
    assert property (@(posedge clk) !started || !rst_n || !awvalid ||
                     ({1'b0, awaddr[ByteShift+:PageWidth]} + (PageWidth + 1)'(awlen) <
                      (PageWidth + 1)'(PageBeats)));

    a_last_beat :
    assert property (@(posedge clk) !started || !rst_n || !w_take ||
                     (wlast == (beat_count == burst_len[data_id])));
  end

  // Follow the marked request through its bursts and responses
  logic                       marked_burst;
  logic [    ClientWidth-1:0] marked_client;
  logic [      MEM_TAG_W-1:0] marked_tag;
  logic [         WAVE_W-1:0] marked_wave;
  logic [    BEAT_ADDR_W-1:0] marked_addr;
  logic [MEM_REQ_BEATS_W-1:0] marked_beats;
  logic [MEM_REQ_BEATS_W-1:0] marked_issued;
  logic [            Ids-1:0] marked_open;
  logic [                1:0] marked_worst;
  logic [                1:0] marked_seen;
  logic                       marked_done;
  logic [     CountWidth-1:0] quiet;

  assign marked_burst = aw_take && awaddr[ByteShift+MarkBit];
  assign marked_done  = marked && done_valid[marked_client] && (done_tag == marked_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
    end else begin
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (mark_request[client] && req_ready[client]) begin
          marked        <= 1'b1;
          marked_client <= ClientWidth'(client);
          marked_tag    <= next_tag[client];
          marked_wave   <= req_wave[client];
          marked_addr   <= req_addr[client];
          marked_beats  <= req_beats[client];
          marked_issued <= '0;
          marked_open   <= '0;
          marked_worst  <= '0;
          marked_seen   <= '0;
        end
      end
      if (marked) begin
        if (b_take && marked_open[bid]) begin
          marked_open[bid] <= 1'b0;
          if (bresp > marked_worst) begin
            marked_worst <= bresp;
          end
        end
        if (marked_burst) begin
          marked_open[awid] <= 1'b1;
          marked_issued     <= marked_issued + MEM_REQ_BEATS_W'(awlen) + 1'b1;
        end
        if (marked_done && (marked_seen != 2'd3)) begin
          marked_seen <= marked_seen + 1'b1;
        end
      end
    end
  end

  // The marked tag stays unique, so once marked the client makes fewer requests than
  // its tags
  m_tag_unique :
  assume property (@(posedge clk) !marked ||
                   !(req_valid[marked_client] && (next_tag[marked_client] == marked_tag)));

  // Count the cycles with nothing requested, open or in flight
  always_ff @(posedge clk) begin
    if (!rst_n || (active != '0) || awvalid || wvalid || (req_ready != '1) ||
        (req_valid != '0)) begin
      quiet <= '0;
    end else if (quiet != '1) begin
      quiet <= quiet + 1'b1;
    end
  end

  if (PART == 1) begin : g_done
    // The marked bursts cover the marked request in address order
    a_burst_marked :
    assert property (@(posedge clk) !started || !rst_n || !marked_burst ||
                     (marked && (awaddr[ByteShift+:BEAT_ADDR_W] == marked_addr +
                                 BEAT_ADDR_W'(marked_issued)) &&
                      (marked_issued + MEM_REQ_BEATS_W'(awlen) < marked_beats)));

    // The completion comes after every marked burst is answered, and it carries the
    // request's wave and the worst response of its bursts
    a_done_matches :
    assert property (@(posedge clk) !started || !rst_n || !marked_done ||
                     ((done_wave == marked_wave) && (marked_issued == marked_beats) &&
                      (marked_open == '0) && (done_resp == axi_resp_e'(marked_worst))));

    // Completed no more than once, and exactly once when everything has drained
    a_done_once :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen <= 2'd1));

    a_done_given :
    assert property (@(posedge clk) !started || !rst_n || !marked || (quiet != '1) ||
                     (marked_seen == 2'd1));
  end

endmodule
