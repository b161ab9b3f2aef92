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

  // Beats asked for and not yet answered, by client and tag. A client asks with a tag
  // that none of its requests in flight holds.
  localparam int unsigned Tags = 1 << MEM_TAG_W;
  localparam int unsigned OpenWidth = 4;

  logic [RD_CLIENTS-1:0][Tags-1:0][OpenWidth-1:0] open_beats;

  always_ff @(posedge clk) begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (!rst_n) begin
          open_beats[client][tag] <= '0;
        end else begin
          open_beats[client][tag] <= open_beats[client][tag] +
              ((req_valid[client] && req_ready[client] && (next_tag[client] == MEM_TAG_W'(tag))) ?
               OpenWidth'(req_beats[client]) : '0) -
              OpenWidth'(rsp_valid[client] && (rsp_tag == MEM_TAG_W'(tag)));
        end
      end
    end
  end

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_fresh
    m_tag_fresh :
    assume property (@(posedge clk) !started || !rst_n || !req_valid[client] ||
                     (open_beats[client][next_tag[client]] == '0));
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

  // Lemmas. Every ID is free, waits in the address register, is open at the memory, or
  // has its last beat in the first response stage. The open beats of each client and tag
  // are those that the splitter, the address register, the memory and the two response
  // stages still hold, and the marked beat is held once until it is answered.
  localparam int unsigned PageWidth = $clog2(4096 / BEAT_BYTES);
  localparam int unsigned ArWidth = AXI_ID_W + BEAT_ADDR_W + LenWidth;
  // Sums of beat counts, wide enough for every place and count in the proof
  localparam int unsigned Wide = 8;

  // Burst size at a beat address, from the page end, the request end and the burst limit
  function automatic logic [MEM_REQ_BEATS_W-1:0] burst_size(
      input logic [PageWidth-1:0] offset, input logic [MEM_REQ_BEATS_W-1:0] remaining);
    logic [MEM_REQ_BEATS_W-1:0] room;
    logic [MEM_REQ_BEATS_W-1:0] run;
    room = MEM_REQ_BEATS_W'(4096 / BEAT_BYTES) - MEM_REQ_BEATS_W'(offset);
    run  = (remaining < room) ? remaining : room;
    return (run > MEM_REQ_BEATS_W'(MAX_BURST_BEATS)) ? MEM_REQ_BEATS_W'(MAX_BURST_BEATS) : run;
  endfunction

  // Beat inside a range of places
  function automatic logic covers(input logic [Wide-1:0] first, input logic [Wide-1:0] count,
                                  input logic [MEM_REQ_BEATS_W-1:0] beat);
    return (Wide'(beat) >= first) && (Wide'(beat) < first + count);
  endfunction

  logic [   ArWidth-1:0]                      ar_out_entry;
  logic [   ArWidth-1:0]                      ar_skid_entry;
  logic                                       ar_out_valid;
  logic                                       ar_skid_valid;
  logic [       Ids-1:0]                      id_free;
  logic [       Ids-1:0]                      in_skid;
  logic [       Ids-1:0][       LenWidth-1:0] skid_len;
  logic [       Ids-1:0][          Lanes-1:0] skid_addr;
  logic [       Ids-1:0]                      released;
  logic [       Ids-1:0]                      at_stage;
  logic [       Ids-1:0][    ClientWidth-1:0] route_client;
  logic [       Ids-1:0][      MEM_TAG_W-1:0] route_tag;
  logic [       Ids-1:0][         WAVE_W-1:0] route_wave;
  logic [       Ids-1:0][      BeatWidth-1:0] route_beat;
  logic [       Ids-1:0][       LenWidth-1:0] route_count;
  logic [       Ids-1:0]                      route_marked;
  logic [RD_CLIENTS-1:0]                      pending;
  logic [RD_CLIENTS-1:0][      MEM_TAG_W-1:0] split_tag;
  logic [RD_CLIENTS-1:0][    BEAT_ADDR_W-1:0] split_addr;
  logic [RD_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] split_remaining;
  logic [RD_CLIENTS-1:0][      BeatWidth-1:0] split_beat;
  logic [RD_CLIENTS-1:0][         WAVE_W-1:0] split_wave;
  logic [RD_CLIENTS-1:0][MEM_REQ_BEATS_W-1:0] split_burst;
  logic                                       split_marked;
  logic                                       r_valid;
  logic [  AXI_ID_W-1:0]                      r_id;
  logic [ BeatWidth-1:0]                      r_beat;

  assign ar_out_entry = u_dut.u_ar.out_data;
  assign ar_skid_entry = u_dut.u_ar.skid_data;
  assign ar_out_valid = u_dut.u_ar.out_valid;
  assign ar_skid_valid = u_dut.u_ar.skid_valid;
  assign id_free = u_dut.u_ids.free;
  assign r_valid = u_dut.r_valid_q;
  assign r_id = u_dut.r_id_q;
  assign r_beat = u_dut.r_beat;
  assign split_marked  = marked && pending[marked_client] && (split_tag[marked_client] == marked_tag);

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_split_view
    assign pending[client]         = u_dut.pending[client];
    assign split_tag[client]       = u_dut.split_tag[client];
    assign split_addr[client]      = u_dut.split_addr[client];
    assign split_remaining[client] = u_dut.split_remaining[client];
    assign split_beat[client]      = u_dut.split_beat[client];
    assign split_wave[client]      = u_dut.split_wave[client];
    assign split_burst[client]     = MEM_REQ_BEATS_W'(u_dut.burst_beats[client]);
  end

  for (genvar id = 0; id < Ids; id++) begin : g_id_view
    logic out_here;
    logic skid_here;

    assign out_here = ar_out_valid && (ar_out_entry[ArWidth-1-:AXI_ID_W] == AXI_ID_W'(id));
    assign skid_here = ar_skid_valid && (ar_skid_entry[ArWidth-1-:AXI_ID_W] == AXI_ID_W'(id));
    assign in_skid[id] = out_here || skid_here;
    assign skid_len[id] = out_here ? ar_out_entry[LenWidth-1:0] : ar_skid_entry[LenWidth-1:0];
    assign skid_addr[id] = out_here ? ar_out_entry[LenWidth+:Lanes] : ar_skid_entry[LenWidth+:Lanes];
    assign at_stage[id] = r_valid && (r_id == AXI_ID_W'(id));
    assign released[id] = at_stage[id] && u_dut.r_last_q;
    assign route_client[id] = u_dut.route_client[id];
    assign route_tag[id] = u_dut.route_tag[id];
    assign route_wave[id] = u_dut.route_wave[id];
    assign route_beat[id] = u_dut.route_beat[id];
    assign route_count[id] = u_dut.route_count[id];
    assign route_marked[id] = marked && !id_free[id] && (route_client[id] == marked_client) &&
        (route_tag[id] == marked_tag);
  end

  // Open beats of every client and tag, and copies of the marked beat in flight
  logic            counts_match;
  logic [Wide-1:0] marked_held;

  always_comb begin
    counts_match = 1'b1;
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        logic [Wide-1:0] total;
        total = Wide'(u_dut.rsp_valid_q[client] && (rsp_tag == MEM_TAG_W'(tag)));
        if (pending[client] && (split_tag[client] == MEM_TAG_W'(tag))) begin
          total += Wide'(split_remaining[client]);
        end
        for (int unsigned id = 0; id < Ids; id++) begin
          if ((route_client[id] == ClientWidth'(client)) && (route_tag[id] == MEM_TAG_W'(tag))) begin
            if (in_skid[id]) begin
              total += Wide'(skid_len[id]) + Wide'(1);
            end
            if (active[id]) begin
              total += Wide'(burst_len[id]) - Wide'(burst_count[id]) + Wide'(1);
            end
            if (at_stage[id]) begin
              total += Wide'(1);
            end
          end
        end
        if (total != Wide'(open_beats[client][tag])) begin
          counts_match = 1'b0;
        end
      end
    end

    marked_held = Wide'(marked_answer && (MEM_REQ_BEATS_W'(rsp_beat) == marked_beat));
    if (split_marked && covers(
            Wide'(split_beat[marked_client]), Wide'(split_remaining[marked_client]), marked_beat
        )) begin
      marked_held += Wide'(1);
    end
    for (int unsigned id = 0; id < Ids; id++) begin
      if (route_marked[id]) begin
        if (in_skid[id] && covers(
                Wide'(route_beat[id]), Wide'(skid_len[id]) + Wide'(1), marked_beat
            )) begin
          marked_held += Wide'(1);
        end
        if (active[id] && covers(
                Wide'(route_beat[id]) + Wide'(burst_count[id]),
                Wide'(burst_len[id]) - Wide'(burst_count[id]) + Wide'(1),
                marked_beat
            )) begin
          marked_held += Wide'(1);
        end
        if (at_stage[id] && (MEM_REQ_BEATS_W'(r_beat) == marked_beat)) begin
          marked_held += Wide'(1);
        end
      end
    end
  end

  l_counts :
  assert property (@(posedge clk) !started || !rst_n || counts_match);

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_client_lemma
    for (genvar tag = 0; tag < Tags; tag++) begin : g_tag
      l_open_bound :
      assert property (@(posedge clk) !started || !rst_n ||
                       (open_beats[client][tag] <= OpenWidth'(MAX_BEATS)));
    end

    // A splitter holds a request of the proof's size and has its next burst sized
    l_split :
    assert property (@(posedge clk) !started || !rst_n || !pending[client] ||
                     ((split_remaining[client] != '0) &&
                      (split_remaining[client] <= MEM_REQ_BEATS_W'(MAX_BEATS)) &&
                      (split_burst[client] ==
                       burst_size(
        split_addr[client][PageWidth-1:0], split_remaining[client]
    ))));
  end

  // The full flag copies the skid's, and the two places hold different IDs
  l_address_register :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((u_dut.ar_full == ar_skid_valid) &&
                    (!ar_skid_valid || (ar_out_valid &&
                                        (ar_out_entry[ArWidth-1-:AXI_ID_W] !=
                                         ar_skid_entry[ArWidth-1-:AXI_ID_W])))));

  // Each ID's place, and its beat count against the memory's
  for (genvar id = 0; id < Ids; id++) begin : g_id_lemma
    l_id_use :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((!id_free[id] == (in_skid[id] || active[id] || released[id])) &&
                      (id_free[id] || (32'(route_client[id]) < RD_CLIENTS)) &&
                      (!in_skid[id] || (!active[id] && !at_stage[id] && (route_count[id] == '0))) &&
                      (!at_stage[id] || (u_dut.r_last_q ?
                                         (!active[id] && (route_count[id] == burst_len[id])) :
                                         active[id])) &&
                      (!active[id] || ((burst_count[id] <= burst_len[id]) &&
                                       (Wide'(route_count[id]) + Wide'(at_stage[id]) ==
                                        Wide'(burst_count[id]))))));

    // The marked request's bursts lie inside it, at their places' addresses
    l_marked_route :
    assert property (@(posedge clk) !started || !rst_n || !route_marked[id] ||
                     ((route_wave[id] == marked_wave) &&
                      (!in_skid[id] ||
                       ((skid_addr[id] == marked_addr + Lanes'(route_beat[id])) &&
                        (Wide'(route_beat[id]) + Wide'(skid_len[id]) < Wide'(marked_beats)))) &&
                      (!active[id] ||
                       ((burst_addr[id] == marked_addr + Lanes'(route_beat[id])) &&
                        (Wide'(route_beat[id]) + Wide'(burst_len[id]) < Wide'(marked_beats)))) &&
                      (!at_stage[id] ||
                       ((burst_addr[id] == marked_addr + Lanes'(route_beat[id])) &&
                        (Wide'(route_beat[id]) + Wide'(route_count[id]) < Wide'(marked_beats))))));
  end

  // The first response stage holds the data of its beat's address
  l_stage_data :
  assert property (@(posedge clk) !started || !rst_n || !r_valid ||
                   (u_dut.r_data_q[Lanes-1:0] == burst_addr[r_id] + Lanes'(route_count[r_id])));

  // The marked request's splitter
  l_marked_split :
  assert property (@(posedge clk) !started || !rst_n || !split_marked ||
                   ((split_addr[marked_client][Lanes-1:0] ==
                     marked_addr + Lanes'(split_beat[marked_client])) &&
                    (Wide'(split_beat[marked_client]) + Wide'(split_remaining[marked_client]) ==
                     Wide'(marked_beats)) && (split_wave[marked_client] == marked_wave)));

  l_marked_size :
  assert property (@(posedge clk) !started || !rst_n || !marked ||
                   ((marked_beats != '0) && (marked_beats <= MEM_REQ_BEATS_W'(MAX_BEATS)) &&
                    (32'(marked_client) < RD_CLIENTS)));

  l_marked_held :
  assert property (@(posedge clk) !started || !rst_n || !marked ||
                   (Wide'(marked_seen) + marked_held == Wide'(marked_beat < marked_beats)));

  // Nothing is held once the quiet count starts
  l_quiet :
  assert property (@(posedge clk) !started || !rst_n || (quiet == '0) ||
                   ((pending == '0) && (active == '0) && !ar_out_valid && !ar_skid_valid &&
                    !r_valid && ((quiet == 2'd1) || (u_dut.rsp_valid_q == '0))));

endmodule
