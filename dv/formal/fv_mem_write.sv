// Memory engine write path properties

module fv_mem_write
  import pgn_pkg::*;
#(
    // Burst rules (0), or the completion of the marked request (1)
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
  localparam int unsigned BeatWidth = MEM_REQ_BEATS_W - 1;

  logic      [     WR_CLIENTS-1:0]                req_ready;
  logic      [    BEAT_ADDR_W-1:0]                req_addr_array [WR_CLIENTS];
  logic      [MEM_REQ_BEATS_W-1:0]                req_beats_array[WR_CLIENTS];
  logic      [      MEM_TAG_W-1:0]                req_tag_array  [WR_CLIENTS];
  logic      [         WAVE_W-1:0]                req_wave_array [WR_CLIENTS];
  logic      [     WR_CLIENTS-1:0]                data_ready;
  logic      [         WORD_W-1:0]                data_array     [WR_CLIENTS];
  logic      [         STRB_W-1:0]                strb_array     [WR_CLIENTS];
  logic      [     WR_CLIENTS-1:0]                done_valid;
  logic      [     WR_CLIENTS-1:0]                error_valid;
  logic      [      MEM_TAG_W-1:0]                done_tag;
  logic      [         WAVE_W-1:0]                done_wave;
  axi_resp_e                                      done_resp;
  logic      [      BeatWidth-1:0]                done_beat;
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
      .error_valid(error_valid),
      .done_tag(done_tag),
      .done_wave(done_wave),
      .done_resp(done_resp),
      .done_beat(done_beat),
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
  logic                                      marked_burst;
  logic [    ClientWidth-1:0]                marked_client;
  logic [      MEM_TAG_W-1:0]                marked_tag;
  logic [         WAVE_W-1:0]                marked_wave;
  logic [    BEAT_ADDR_W-1:0]                marked_addr;
  logic [MEM_REQ_BEATS_W-1:0]                marked_beats;
  logic [MEM_REQ_BEATS_W-1:0]                marked_issued;
  logic [            Ids-1:0]                marked_open;
  // First error response to return, the first beat of its burst, and the first beat of
  // each marked burst within the request
  logic [                1:0]                marked_error;
  logic [      BeatWidth-1:0]                marked_error_beat;
  logic [            Ids-1:0][BeatWidth-1:0] marked_beat_of;
  logic [                1:0]                marked_seen;
  logic                                      marked_done;
  logic                                      marked_error_report;
  // The marked request's first error response, taken one, two and three cycles ago
  logic [                2:0]                error_delay;
  // The marked request's response taken in the last cycle
  logic                                      marked_answer;
  logic [     CountWidth-1:0]                quiet;

  assign marked_burst = aw_take && awaddr[ByteShift+MarkBit];
  assign marked_done = marked && done_valid[marked_client] && (done_tag == marked_tag);
  assign marked_error_report = marked && error_valid[marked_client] && (done_tag == marked_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_delay <= '0;
    end else begin
      error_delay <= {
        error_delay[1:0], marked && b_take && marked_open[bid] && bresp[1] && !marked_error[1]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked        <= 1'b0;
      marked_answer <= 1'b0;
    end else begin
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (mark_request[client] && req_ready[client]) begin
          marked            <= 1'b1;
          marked_client     <= ClientWidth'(client);
          marked_tag        <= next_tag[client];
          marked_wave       <= req_wave[client];
          marked_addr       <= req_addr[client];
          marked_beats      <= req_beats[client];
          marked_issued     <= '0;
          marked_open       <= '0;
          marked_error      <= RESP_OKAY;
          marked_error_beat <= '0;
          marked_seen       <= '0;
          marked_answer     <= 1'b0;
        end
      end
      if (marked) begin
        marked_answer <= b_take && marked_open[bid];
        if (b_take && marked_open[bid]) begin
          marked_open[bid] <= 1'b0;
          if (bresp[1] && !marked_error[1]) begin
            marked_error      <= bresp;
            marked_error_beat <= marked_beat_of[bid];
          end
        end
        if (marked_burst) begin
          marked_open[awid]    <= 1'b1;
          marked_beat_of[awid] <= BeatWidth'(marked_issued);
          marked_issued        <= marked_issued + MEM_REQ_BEATS_W'(awlen) + 1'b1;
        end
        if (marked_done && (marked_seen != 2'd3)) begin
          marked_seen <= marked_seen + 1'b1;
        end
      end
    end
  end

  // Tags of each client's requests that have not completed. A client asks with a tag
  // that none of its requests in flight holds.
  logic [WR_CLIENTS-1:0][(1 << MEM_TAG_W)-1:0] open_tags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_tags <= '0;
    end else begin
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (done_valid[client]) begin
          open_tags[client][done_tag] <= 1'b0;
        end
        if (req_valid[client] && req_ready[client]) begin
          open_tags[client][next_tag[client]] <= 1'b1;
        end
      end
    end
  end

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_fresh
    m_tag_fresh :
    assume property (@(posedge clk) !req_valid[client] || !open_tags[client][next_tag[client]]);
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

  if (PART == 1) begin : g_done_lemma
    localparam int unsigned PendingWidth = $clog2(MEM_MAX_REQ_BEATS / MAX_BURST_BEATS + 2);

    // Lemma view of the ID pool, the address register, the request records and the
    // response pipeline
    logic [            Ids-1:0]                   id_free;
    logic [            Ids-1:0]                   id_first;
    logic [            Ids-1:0][    AXI_ID_W-1:0] owner;
    logic [            Ids-1:0][ ClientWidth-1:0] record_client;
    logic [            Ids-1:0][   MEM_TAG_W-1:0] record_tag;
    logic [            Ids-1:0][      WAVE_W-1:0] record_wave;
    logic [            Ids-1:0][PendingWidth-1:0] record_pending;
    logic [            Ids-1:0]                   record_open;
    logic [            Ids-1:0][             1:0] record_error;
    logic [            Ids-1:0][   BeatWidth-1:0] record_beat;
    logic [            Ids-1:0][   BeatWidth-1:0] burst_beat;
    logic [            Ids-1:0]                   in_skid;
    logic [            Ids-1:0]                   in_use;
    logic [            Ids-1:0]                   live;
    logic [            Ids-1:0]                   marked_record;
    logic [        AwWidth-1:0]                   aw_out_entry;
    logic [       AXI_ID_W-1:0]                   out_id;
    logic [       AXI_ID_W-1:0]                   skid_id;
    logic                                         out_marked;
    logic                                         skid_marked;
    logic [MEM_REQ_BEATS_W-1:0]                   skid_beats;
    logic [     WR_CLIENTS-1:0]                   held_marked;
    logic                                         split_marked;
    logic                                         done_now;
    logic [                1:0]                   error_seen;
    logic [      BeatWidth-1:0]                   beat_seen;

    assign id_free = u_dut.u_ids.free;
    assign id_first = u_dut.burst_first;
    assign record_open = u_dut.record_open;
    assign aw_out_entry = u_dut.u_aw.out_data;
    assign out_id = aw_out_entry[AwWidth-1-:AXI_ID_W];
    assign skid_id = aw_skid_entry[AwWidth-1-:AXI_ID_W];
    assign out_marked = u_dut.u_aw.out_valid && aw_out_entry[LenWidth+MarkBit];
    assign skid_marked = u_dut.u_aw.skid_valid && aw_skid_entry[LenWidth+MarkBit];
    assign skid_beats   = (out_marked ? MEM_REQ_BEATS_W'(aw_out_entry[LenWidth-1:0]) + 1'b1 : '0) +
        (skid_marked ? MEM_REQ_BEATS_W'(aw_skid_entry[LenWidth-1:0]) + 1'b1 : '0);
    assign split_marked = u_dut.split_active && u_dut.split_addr[MarkBit];
    assign done_now = u_dut.done_valid_q[marked_client] && (u_dut.done_tag == marked_tag);

    for (genvar id = 0; id < Ids; id++) begin : g_id
      assign owner[id] = u_dut.burst_owner[id];
      assign record_client[id] = u_dut.record_client[id];
      assign record_tag[id] = u_dut.record_tag[id];
      assign record_wave[id] = u_dut.record_wave[id];
      assign record_pending[id] = u_dut.record_pending[id];
      assign record_error[id] = u_dut.record_error[id];
      assign record_beat[id] = u_dut.record_beat[id];
      assign burst_beat[id] = u_dut.burst_beat[id];
      assign in_skid[id] = (u_dut.u_aw.out_valid && (out_id == AXI_ID_W'(id))) ||
          (u_dut.u_aw.skid_valid && (skid_id == AXI_ID_W'(id)));
      assign in_use[id] = in_skid[id] || active[id] ||
          (u_dut.b_valid_q && (u_dut.b_id_q == AXI_ID_W'(id)));
      assign live[id] = id_first[id] && ((record_pending[id] != '0) || record_open[id]);
      assign marked_record[id] = marked && live[id] && (record_client[id] == marked_client) &&
          (record_tag[id] == marked_tag);
    end

    logic [WR_CLIENTS-1:0][    BEAT_ADDR_W-1:0] held_addr;
    logic [WR_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] held_beats;
    logic [WR_CLIENTS-1:0][      MEM_TAG_W-1:0] held_tag;
    logic [WR_CLIENTS-1:0][         WAVE_W-1:0] held_wave;
    logic [WR_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] held_burst;

    for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_held
      assign held_addr[client]   = u_dut.held_addr[client];
      assign held_beats[client]  = u_dut.held_beats[client];
      assign held_tag[client]    = u_dut.held_tag[client];
      assign held_wave[client]   = u_dut.held_wave[client];
      assign held_burst[client]  = MEM_REQ_BEATS_W'(u_dut.held_burst[client]);
      assign held_marked[client] = u_dut.pending[client] && held_addr[client][MarkBit];
    end

    // Bursts each record counts, open tags, and requests in flight with distinct tags
    logic [Ids-1:0][31:0] record_bursts;
    logic                 tags_open;
    logic                 records_distinct;
    logic                 requests_distinct;

    always_comb begin
      tags_open        = !u_dut.split_active || open_tags[u_dut.split_client][u_dut.split_tag];
      records_distinct = 1'b1;
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (u_dut.pending[client] && !open_tags[client][held_tag[client]]) begin
          tags_open = 1'b0;
        end
      end
      for (int unsigned record = 0; record < Ids; record++) begin
        record_bursts[record] = 32'(u_dut.b2_valid && (u_dut.b2_record == AXI_ID_W'(record)));
        for (int unsigned id = 0; id < Ids; id++) begin
          record_bursts[record] += 32'(in_use[id] && (owner[id] == AXI_ID_W'(record)));
          if ((id != record) && live[id] && live[record] &&
              (record_client[id] == record_client[record]) &&
              (record_tag[id] == record_tag[record])) begin
            records_distinct = 1'b0;
          end
        end
        if (live[record] && !open_tags[record_client[record]][record_tag[record]]) begin
          tags_open = 1'b0;
        end
      end

      // A held request, the request being split and the open records of other requests
      requests_distinct = records_distinct;
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (u_dut.pending[client]) begin
          if (u_dut.split_active && (u_dut.split_client == ClientWidth'(client)) &&
              (u_dut.split_tag == held_tag[client])) begin
            requests_distinct = 1'b0;
          end
          for (int unsigned record = 0; record < Ids; record++) begin
            if (live[record] && (record_client[record] == ClientWidth'(client)) &&
                (record_tag[record] == held_tag[client])) begin
              requests_distinct = 1'b0;
            end
          end
        end
      end
      for (int unsigned record = 0; record < Ids; record++) begin
        if (u_dut.split_active && live[record] && (record_client[record] == u_dut.split_client) &&
            (record_tag[record] == u_dut.split_tag) &&
            (u_dut.split_first || (u_dut.split_record != AXI_ID_W'(record)))) begin
          requests_distinct = 1'b0;
        end
      end
    end

    // First error response of the marked request's bursts in the response stages, oldest
    // first: the record, the second stage, then the first
    always_comb begin
      error_seen = RESP_OKAY;
      beat_seen  = '0;
      for (int unsigned id = 0; id < Ids; id++) begin
        if (marked_record[id] && record_error[id][1]) begin
          error_seen = record_error[id];
          beat_seen  = record_beat[id];
        end
      end
      if (!error_seen[1] && u_dut.b2_valid && marked_record[u_dut.b2_record] &&
          u_dut.b2_resp[1]) begin
        error_seen = u_dut.b2_resp;
        beat_seen  = u_dut.b2_beat;
      end
      if (!error_seen[1] && marked_answer && u_dut.b_resp_q[1]) begin
        error_seen = u_dut.b_resp_q;
        beat_seen  = burst_beat[u_dut.b_id_q];
      end
    end

    // Each marked burst knows its first beat within the request
    logic beats_known;

    always_comb begin
      beats_known = (!split_marked ||
                     (u_dut.split_beat == BeatWidth'(marked_issued + skid_beats))) &&
          (!out_marked || (burst_beat[out_id] ==
                           BeatWidth'(aw_out_entry[LenWidth+:BEAT_ADDR_W] - marked_addr))) &&
          (!skid_marked || (burst_beat[skid_id] ==
                            BeatWidth'(aw_skid_entry[LenWidth+:BEAT_ADDR_W] - marked_addr))) &&
          (!marked_answer || (burst_beat[u_dut.b_id_q] == marked_beat_of[u_dut.b_id_q]));
      for (int unsigned id = 0; id < Ids; id++) begin
        if (marked_open[id] && (burst_beat[id] != marked_beat_of[id])) begin
          beats_known = 1'b0;
        end
        if (marked_record[id] && (record_error[id] == RESP_EXOKAY)) begin
          beats_known = 1'b0;
        end
      end
    end

    l_marked_beats :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     beats_known);

    // The subordinate model's data queue holds exactly the open bursts still awaiting
    // data, each once
    logic model_queue;

    always_comb begin
      model_queue = (32'(data_count) <= Ids);
      for (int unsigned id = 0; id < Ids; id++) begin
        logic queued;
        queued = 1'b0;
        for (int unsigned place = 0; place < Ids; place++) begin
          if ((32'(place) < 32'(data_count)) && (data_queue[place] == AXI_ID_W'(id))) begin
            if (queued) begin
              model_queue = 1'b0;
            end
            queued = 1'b1;
          end
        end
        if (queued != (active[id] && !data_done[id])) begin
          model_queue = 1'b0;
        end
      end
    end

    l_model_queue :
    assert property (@(posedge clk) !started || !rst_n || model_queue);

    // Each ID is free, carries a burst, or holds an open request record
    for (genvar id = 0; id < Ids; id++) begin : g_pool
      l_id_use :
      assert property (@(posedge clk) !started || !rst_n ||
                       ((!id_free[id] == (in_use[id] || live[id])) &&
                        (!in_skid[id] || !active[id]) && (!data_done[id] || active[id]) &&
                        (!in_use[id] || (live[owner[id]] &&
                                         (!id_first[id] || (owner[id] == AXI_ID_W'(id))))) &&
                        (!record_open[id] || id_first[id])));

      // A record counts its bursts in use and the one in the second response stage
      l_record_count :
      assert property (@(posedge clk) !started || !rst_n || !live[id] ||
                       (32'(record_pending[id]) == record_bursts[id]));

      l_record_open :
      assert property (@(posedge clk) !started || !rst_n ||
                       (record_open[id] == (u_dut.split_active && !u_dut.split_first &&
                                            (u_dut.split_record == AXI_ID_W'(id)))));
    end

    // Held and split requests keep to the proof's request size and their side of the
    // mark bit
    logic requests_narrow;

    always_comb begin
      requests_narrow = !u_dut.split_active ||
          ((u_dut.split_remaining <= MAX_BEATS) &&
           ({1'b0, u_dut.split_addr[MarkBit-1:0]} + (MarkBit + 1)'(u_dut.split_remaining) <=
            (MarkBit + 1)'(1 << MarkBit)));
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (u_dut.pending[client] &&
            ((held_beats[client] == '0) || (held_beats[client] > MAX_BEATS) ||
             (held_burst[client] !=
              burst_size(
                held_addr[client][PageWidth-1:0], held_beats[client]
            )) || ({1'b0, held_addr[client][MarkBit-1:0]} + (MarkBit + 1)'(held_beats[client]) >
                   (MarkBit + 1)'(1 << MarkBit)))) begin
          requests_narrow = 1'b0;
        end
      end
    end

    l_requests_narrow :
    assert property (@(posedge clk) !started || !rst_n || requests_narrow);

    l_address_register :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((!u_dut.u_aw.skid_valid || (u_dut.u_aw.out_valid && (out_id != skid_id))) &&
                      (!u_dut.b_valid_q || (!active[u_dut.b_id_q] && !in_skid[u_dut.b_id_q])) &&
                      (!u_dut.b2_valid || live[u_dut.b2_record])));

    l_split :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.split_active ||
                     ((u_dut.split_remaining != '0) &&
                      (MEM_REQ_BEATS_W'(u_dut.burst_beats) ==
                       burst_size(
        u_dut.split_addr[PageWidth-1:0], u_dut.split_remaining
    )) && (u_dut.split_first || ((record_client[u_dut.split_record] == u_dut.split_client) &&
                                 (record_tag[u_dut.split_record] == u_dut.split_tag) &&
                                 (record_wave[u_dut.split_record] == u_dut.split_wave)))));

    // The marked request's size, and the beats issued so far
    l_marked_size :
    assert property (@(posedge clk) !started || !rst_n || !marked ||
                     ((marked_beats != '0) && (marked_beats <= MAX_BEATS) && marked_addr[MarkBit] &&
                      ({1'b0, marked_addr[MarkBit-1:0]} + (MarkBit + 1)'(marked_beats) <=
                       (MarkBit + 1)'(1 << MarkBit)) &&
                      (32'(marked_issued) + 32'(skid_beats) <= 32'(marked_beats))));

    // Every burst in the address register or open that still awaits data at the
    // subordinate is either in the order queue or has its last beat in the data register
    logic [31:0] last_beats;

    assign last_beats = 32'(u_dut.u_w.out_valid && u_dut.u_w.out_data[0]) +
        32'(u_dut.u_w.skid_valid && u_dut.u_w.skid_data[0]);

    l_order_count :
    assert property (@(posedge clk) !started || !rst_n ||
                     (!u_dut.u_w.skid_valid || u_dut.u_w.out_valid) &&
                     (32'(u_dut.u_order.count) + last_beats ==
                      32'($countones(
        (in_skid | active) & ~data_done
    ))));

    // Only the marked request carries the mark bit
    l_mark_only :
    assert property (@(posedge clk) !started || !rst_n || !marked ||
                     ((held_marked & ~(WR_CLIENTS'(1) << marked_client)) == '0));

    // Before the mark nothing carries the mark bit
    l_unmarked :
    assert property (@(posedge clk) !started || !rst_n || marked ||
                     ((held_marked == '0) && !split_marked && !out_marked && !skid_marked));

    // The marked request is held, being split, recorded or completing, in one place
    l_marked_held :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     !held_marked[marked_client] ||
                     ((held_tag[marked_client] == marked_tag) &&
                      (held_wave[marked_client] == marked_wave) &&
                      (held_addr[marked_client] == marked_addr) &&
                      (held_beats[marked_client] == marked_beats) && !split_marked &&
                      (marked_record == '0) && (marked_issued == '0) && !out_marked &&
                      !skid_marked && (marked_open == '0) && !marked_answer));

    l_marked_split :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     !split_marked ||
                     ((u_dut.split_client == marked_client) && (u_dut.split_tag == marked_tag) &&
                      (u_dut.split_wave == marked_wave) &&
                      (u_dut.split_addr ==
                       marked_addr + BEAT_ADDR_W'(marked_issued + skid_beats)) &&
                      (32'(u_dut.split_remaining) + 32'(marked_issued) + 32'(skid_beats) ==
                       32'(marked_beats)) &&
                      (u_dut.split_first ? ((marked_record == '0) && (marked_issued == '0) &&
                                            (skid_beats == '0) && (marked_open == '0) &&
                                            !marked_answer) :
                       marked_record[u_dut.split_record])));

    l_marked_where :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     (held_marked[marked_client] || split_marked || (marked_record != '0) ||
                      done_now) && ((marked_record & (marked_record - 1'b1)) == '0) &&
                     (split_marked || ((marked_record == '0) ||
                                       (32'(marked_issued) + 32'(skid_beats) ==
                                        32'(marked_beats)))));

    for (genvar id = 0; id < Ids; id++) begin : g_record_wave
      l_marked_record :
      assert property (@(posedge clk) !started || !rst_n || !marked_record[id] ||
                       (record_wave[id] == marked_wave));
    end

    // The address register holds the marked bursts in order
    l_marked_bursts :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     ((!out_marked || (aw_out_entry[LenWidth+:BEAT_ADDR_W] ==
                                       marked_addr + BEAT_ADDR_W'(marked_issued))) &&
                      (!skid_marked || (aw_skid_entry[LenWidth+:BEAT_ADDR_W] ==
                                        (out_marked ? aw_out_entry[LenWidth+:BEAT_ADDR_W] +
                                         BEAT_ADDR_W'(aw_out_entry[LenWidth-1:0]) + 1'b1 :
                                         marked_addr + BEAT_ADDR_W'(marked_issued))))));

    // Every burst in use belongs to the marked request's record exactly when the proof
    // counts it as the marked request's
    for (genvar id = 0; id < Ids; id++) begin : g_owner
      l_burst_owner :
      assert property (@(posedge clk) !started || !rst_n || !in_use[id] ||
                       (marked_record[owner[id]] ==
                        (marked && (marked_seen == '0) &&
                         (marked_open[id] ||
                          (u_dut.u_aw.out_valid && (out_id == AXI_ID_W'(id)) && out_marked) ||
                          (u_dut.u_aw.skid_valid && (skid_id == AXI_ID_W'(id)) && skid_marked) ||
                          (marked_answer && (u_dut.b_id_q == AXI_ID_W'(id)))))));

      l_marked_open :
      assert property (@(posedge clk) !started || !rst_n || !marked || !marked_open[id] ||
                       (active[id] && (marked_seen == '0)));
    end

    l_marked_answer :
    assert property (@(posedge clk) !started || !rst_n || !marked || !marked_answer ||
                     (u_dut.b_valid_q && (marked_seen == '0)));

    // The first error so far, and the completion under way
    l_marked_error :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     done_now || ((marked_error == error_seen) &&
                                  (!marked_error[1] || (marked_error_beat == beat_seen))));

    // The marked request's first error response in the response stages
    logic record_failed;
    logic b2_failed;

    always_comb begin
      record_failed = 1'b0;
      for (int unsigned id = 0; id < Ids; id++) begin
        if (marked_record[id] && record_error[id][1]) begin
          record_failed = 1'b1;
        end
      end
    end

    assign b2_failed = u_dut.b2_valid && marked_record[u_dut.b2_record] && u_dut.b2_resp[1];

    l_error_delay :
    assert property (@(posedge clk) !started || !rst_n || (!marked && (error_delay == '0)) ||
                     (marked && (error_delay[0] == ((marked_seen == '0) && marked_answer &&
                                          u_dut.b_resp_q[1] && !record_failed && !b2_failed)) &&
                      (error_delay[1] == ((marked_seen == '0) && b2_failed && !record_failed)) &&
                      (!error_delay[2] || ((marked_seen == '0) && marked_error[1] &&
                                           (u_dut.done_resp == axi_resp_e'(marked_error)) &&
                                           (u_dut.done_beat == marked_error_beat)))));

    l_marked_done_now :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     !done_now ||
                     ((u_dut.done_wave == marked_wave) &&
                      (u_dut.done_resp == axi_resp_e'(marked_error)) &&
                      (u_dut.done_beat == (marked_error[1] ? marked_error_beat : '0)) &&
                      (marked_issued == marked_beats) && (marked_open == '0) &&
                      !held_marked[marked_client] && !split_marked && (marked_record == '0) &&
                      !out_marked && !skid_marked && !marked_answer));

    l_marked_gone :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen == '0) ||
                     (!done_now && !held_marked[marked_client] && !split_marked &&
                      (marked_record == '0) && !out_marked && !skid_marked &&
                      (marked_open == '0) && !marked_answer &&
                      !(u_dut.pending[marked_client] &&
                        (held_tag[marked_client] == marked_tag)) &&
                      !(u_dut.split_active && (u_dut.split_client == marked_client) &&
                        (u_dut.split_tag == marked_tag))));

    // Requests of the marked client in flight hold tags that the proof counts as open,
    // and only the marked request holds the marked tag
    l_tags_open :
    assert property (@(posedge clk) !started || !rst_n || (tags_open && requests_distinct));

    l_marked_unique :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen != '0) ||
                     ((!(u_dut.pending[marked_client] &&
                         (held_tag[marked_client] == marked_tag)) ||
                       held_marked[marked_client]) &&
                      (!(u_dut.split_active && (u_dut.split_client == marked_client) &&
                         (u_dut.split_tag == marked_tag)) || split_marked) &&
                      records_distinct));
  end

  if (PART == 1) begin : g_done
    // The marked bursts cover the marked request in address order
    a_burst_marked :
    assert property (@(posedge clk) !started || !rst_n || !marked_burst ||
                     (marked && (awaddr[ByteShift+:BEAT_ADDR_W] == marked_addr +
                                 BEAT_ADDR_W'(marked_issued)) &&
                      (marked_issued + MEM_REQ_BEATS_W'(awlen) < marked_beats)));

    // The completion comes after every marked burst is answered, and it carries the
    // request's wave and the first error response to return with its burst's first beat
    a_done_matches :
    assert property (@(posedge clk) !started || !rst_n || !marked_done ||
                     ((done_wave == marked_wave) && (marked_issued == marked_beats) &&
                      (marked_open == '0) && (done_resp == axi_resp_e'(marked_error)) &&
                      (done_beat == (marked_error[1] ? marked_error_beat : '0))));

    // The marked request's first error is reported exactly three cycles after its response,
    // so reports keep the order in which the error responses returned, with the request's
    // wave and the first beat of the failed burst
    a_error_report :
    assert property (@(posedge clk) !started || !rst_n || !marked ||
                     ((marked_error_report == error_delay[2]) &&
                      (!marked_error_report ||
                       ((done_wave == marked_wave) && (done_resp == axi_resp_e'(marked_error)) &&
                        (done_beat == marked_error_beat)))));

    // Completed no more than once, and exactly once when everything has drained
    a_done_once :
    assert property (@(posedge clk) !started || !rst_n || !marked || (marked_seen <= 2'd1));

    a_done_given :
    assert property (@(posedge clk) !started || !rst_n || !marked || (quiet != '1) ||
                     (marked_seen == 2'd1));
  end

endmodule
