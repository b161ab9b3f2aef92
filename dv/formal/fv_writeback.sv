// Write-back slot bound properties

module fv_writeback
  import pgn_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         start,
    input logic [         WAVE_W-1:0]                   start_wave,
    input logic                                         start_graph_out,
    input logic [                2:0]                   start_wpn,
    input logic [                7:0]                   start_out_width,
    input logic [    FEAT_ADDR_W-1:0]                   start_base,
    input logic                                         start_gvec_buf,
    input logic [GRAPHS_PER_WAVE-1:0]                   start_live,
    input logic [GRAPHS_PER_WAVE-1:0][      NODE_W-1:0] start_node_base,
    input logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] start_nodes,
    input logic [GRAPHS_PER_WAVE-1:0][ BEAT_ADDR_W-1:0] start_out_addr,
    input logic                                         stop,
    input logic                                         flush,
    input logic [         WAVE_W-1:0]                   flush_wave,
    input logic                                         req_ready,
    input logic                                         data_ready,
    input logic                                         done_valid,
    input logic                                         error_valid,
    input logic [      MEM_TAG_W-1:0]                   done_tag,
    input logic [         WAVE_W-1:0]                   done_wave,
    input logic [                1:0]                   done_resp,
    input logic [MEM_REQ_BEATS_W-2:0]                   done_beat,
    input logic                                         fbuf_req_ready,
    input logic                                         fbuf_rsp_valid,
    input logic                                         gvec_req_ready,
    input logic                                         gvec_rsp_valid
);

  localparam int unsigned Waves = 1 << WAVE_W;
  localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN);
  // Sizes and ends are compared one bit wider, so a slot at the top of memory does not wrap
  localparam int unsigned WideWidth = BEAT_ADDR_W + 1;

  logic busy;
  logic data_done;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] graph_complete;
  err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] graph_code;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] graph_offset;
  // Starts low in a proof, and the first reset sets it
  logic started = 1'b0;

  pgn_fbuf_if fbuf_rd ();
  pgn_fbuf_if gvec_rd ();
  pgn_mem_wr_if wr ();

  assign fbuf_rd.req_ready = fbuf_req_ready;
  assign fbuf_rd.rsp_valid = fbuf_rsp_valid;
  assign fbuf_rd.rsp_data  = '0;
  assign gvec_rd.req_ready = gvec_req_ready;
  assign gvec_rd.rsp_valid = gvec_rsp_valid;
  assign gvec_rd.rsp_data  = '0;
  assign wr.req_ready      = req_ready;
  assign wr.data_ready     = data_ready;
  assign wr.done_valid     = done_valid;
  assign wr.error_valid    = error_valid;
  assign wr.done_tag       = done_tag;
  assign wr.done_wave      = done_wave;
  assign wr.done_resp      = axi_resp_e'(done_resp);
  assign wr.done_beat      = done_beat;

  pgn_writeback u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_wave(start_wave),
      .start_graph_out(start_graph_out),
      .start_wpn(start_wpn),
      .start_out_width(start_out_width),
      .start_base(start_base),
      .start_gvec_buf(start_gvec_buf),
      .start_live(start_live),
      .start_node_base(start_node_base),
      .start_nodes(start_nodes),
      .start_out_addr(start_out_addr),
      .stop(stop),
      .flush(flush),
      .flush_wave(flush_wave),
      .busy(busy),
      .data_done(data_done),
      .graph_complete(graph_complete),
      .graph_code(graph_code),
      .graph_offset(graph_offset),
      .fbuf_rd(fbuf_rd),
      .gvec_rd(gvec_rd),
      .wr(wr)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // A wave starts on an idle write-back, with an output width and node counts that
  // the program and descriptor checks allow
  m_start_idle :
  assume property (@(posedge clk) !start || !busy);

  m_out_width :
  assume property (@(posedge clk) !start ||
                   ((start_out_width != '0) && (start_out_width <= 8'(MAX_FEATURES))));

  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_nodes
    m_nodes :
    assume property (@(posedge clk) !start ||
                     ((start_nodes[graph] != '0) &&
                      (start_nodes[graph] <= NODE_COUNT_W'(MAX_NODES))));
  end

  // Slot of each graph from its output address, node count and output width
  logic                                      wave_live;
  logic [         WAVE_W-1:0]                wave;
  logic [GRAPHS_PER_WAVE-1:0]                live;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] slot_start;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] slot_size;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] written;
  logic [                3:0]                words_per_node;
  logic                                      request_take;
  logic                                      request_graph;
  logic [      WideWidth-1:0]                request_start;
  logic [      WideWidth-1:0]                request_end;

  assign words_per_node = 4'((9'(start_out_width) + 9'd31) >> 5);
  assign request_take   = wr.req_valid && wr.req_ready;
  assign request_graph  = wr.req_tag[0];
  assign request_start  = WideWidth'(wr.req_addr);
  assign request_end    = WideWidth'(wr.req_addr) + WideWidth'(wr.req_beats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wave_live <= 1'b0;
    end else if (start) begin
      wave_live <= 1'b1;
      wave      <= start_wave;
      live      <= start_live;
      for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        slot_start[graph] <= WideWidth'(start_out_addr[graph]);
        slot_size[graph] <= start_graph_out ? WideWidth'(words_per_node) :
            WideWidth'(start_nodes[graph]) * WideWidth'(words_per_node);
        written[graph] <= '0;
      end
    end else if (request_take) begin
      written[request_graph] <= written[request_graph] + WideWidth'(wr.req_beats);
    end
  end

  // A request belongs to a live graph of the wave being written, continues its graph's
  // earlier requests and ends inside the graph's slot
  a_request_live :
  assert property (@(posedge clk) !started || !rst_n || !wr.req_valid ||
                   (wave_live && busy && live[request_graph] && (wr.req_wave == wave)));

  a_request_in_slot :
  assert property (@(posedge clk) !started || !rst_n || !wr.req_valid ||
                   ((request_start == slot_start[request_graph] + written[request_graph]) &&
                    (wr.req_beats != '0) &&
                    (request_end <= slot_start[request_graph] + slot_size[request_graph])));

  // Lemmas: the write-back's own copy of the wave matches the harness's. The request
  // state is read as its encoding, in which idle is zero.
  logic [2:0] request_state;

  assign request_state = u_dut.request_state;

  l_active_state :
  assert property (@(posedge clk) !started || !rst_n || (busy == (request_state != 3'd0)));

  l_wave_copy :
  assert property (@(posedge clk) !started || !rst_n || !busy ||
                   (wave_live && (u_dut.wave == wave) && (u_dut.live == live)));

  // Lemmas: slot registers, and the request being formed continues its graph's writes
  logic sized;
  logic ended;
  logic forming;

  assign sized   = (request_state != 3'd0) && (request_state != 3'd1);
  assign ended   = sized && (request_state != 3'd2);
  assign forming = (request_state == 3'd4) || (request_state == 3'd5);

  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_lemma
    l_slot_copy :
    assert property (@(posedge clk) !started || !rst_n || !busy ||
                     ((WideWidth'(u_dut.out_addr[graph]) == slot_start[graph]) &&
                      (!sized || (WideWidth'(u_dut.total[graph]) == slot_size[graph])) &&
                      (!ended || (u_dut.slot_end[graph] ==
                                  u_dut.out_addr[graph] + BEAT_ADDR_W'(u_dut.total[graph])))));
  end

  l_offset :
  assert property (@(posedge clk) !started || !rst_n || !(forming || (request_state == 3'd3)) ||
                   ((u_dut.address_graph == u_dut.request_graph) &&
                    (WideWidth'(u_dut.request_offset) == written[u_dut.request_graph]) &&
                    (u_dut.request_graph || (written[1] == '0))));

  l_request :
  assert property (@(posedge clk) !started || !rst_n || !forming ||
                   ((u_dut.request_addr == u_dut.out_addr[u_dut.request_graph] +
                     BEAT_ADDR_W'(u_dut.request_offset)) && (u_dut.request_beats != '0) &&
                    (u_dut.request_offset + u_dut.request_beats <=
                     u_dut.total[u_dut.request_graph]) &&
                    ((request_state != 3'd5) ||
                     (u_dut.request_end == u_dut.request_addr +
                      BEAT_ADDR_W'(u_dut.request_beats)))));

  // A request in its check or issue state belongs to a live graph
  l_request_live :
  assert property (@(posedge clk) !started || !rst_n ||
                   !((request_state == 3'd4) || (request_state == 3'd5)) ||
                   live[u_dut.request_graph]);

endmodule
