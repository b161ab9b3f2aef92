// Write-back checker

module pgn_writeback_checker
  import pgn_pkg::*;
#(
    parameter int unsigned WAVES = 4,
    parameter int unsigned OUTSTANDING_WIDTH = 4
) (
    input logic                                                                   clk,
    input logic                                                                   rst_n,
    input logic                                                                   start,
    input logic                                                                   busy,
    input logic                                                                   req_valid,
    input logic                                                                   req_ready,
    input logic [    BEAT_ADDR_W-1:0]                                             req_addr,
    input logic [MEM_REQ_BEATS_W-1:0]                                             req_beats,
    input logic [      MEM_TAG_W-1:0]                                             req_tag,
    input logic                                                                   data_valid,
    input logic                                                                   data_ready,
    input logic [         WORD_W-1:0]                                             data,
    input logic                                                                   data_last,
    input logic                                                                   refuse,
    input logic                                                                   fifo_push,
    input logic                                                                   fifo_in_ready,
    input logic                                                                   fbuf_rsp_valid,
    input logic                                                                   gvec_rsp_valid,
    input logic                                                                   flight_response,
    input logic                                                                   flight_gvec,
    input logic                                                                   done_valid,
    input logic                                                                   error_valid,
    input logic [         WAVE_W-1:0]                                             done_wave,
    input logic                                                                   done_graph,
    input logic [          WAVES-1:0][GRAPHS_PER_WAVE-1:0][OUTSTANDING_WIDTH-1:0] outstanding,
    input logic                                                                   request_graph,
    input logic                                                                   address_graph,
    input logic                                                                   requesting,
    input logic                                                                   count_current
);

  // The current graph's count of requested beats follows the request offset
  a_count_current :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) requesting |-> count_current);

  // The address datapath's copy of the request graph
  a_address_graph :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) address_graph == request_graph);

  // Requests and data hold while they wait
  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_tag
  ));

  a_data_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      data_valid && !data_ready |=> data_valid && $stable(
      data
  ) && $stable(
      data_last
  ));

  a_request_size :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      req_valid |-> (req_beats != '0) && (32'(req_beats) <= MEM_MAX_REQ_BEATS));

  // Addresses come from the graph's own slot, so the bounds check never refuses one
  a_never_refused :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !refuse);

  a_start_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) start |-> !busy);

  // Read data arrives exactly when expected and always has room
  a_fbuf_response :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      fbuf_rsp_valid == (flight_response && !flight_gvec));

  a_gvec_response :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      gvec_rsp_valid == (flight_response && flight_gvec));

  a_fifo_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) fifo_push |-> fifo_in_ready);

  // A completion of the wave's current life answers a request of its wave and graph
  a_completion_owned :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      done_valid |-> outstanding[done_wave][done_graph] != '0);

  // So does an error, which never comes after its request's completion
  a_error_owned :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      error_valid |-> outstanding[done_wave][done_graph] != '0);

endmodule

bind pgn_writeback pgn_writeback_checker #(
    .WAVES(Waves),
    .OUTSTANDING_WIDTH(OutstandingWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .busy(busy),
    .req_valid(wr.req_valid),
    .req_ready(wr.req_ready),
    .req_addr(wr.req_addr),
    .req_beats(wr.req_beats),
    .req_tag(wr.req_tag),
    .data_valid(wr.data_valid),
    .data_ready(wr.data_ready),
    .data(wr.data),
    .data_last(wr.data_last),
    .refuse(refuse),
    .fifo_push(flight_response),
    .fifo_in_ready(fifo_in_ready),
    .fbuf_rsp_valid(fbuf_rd.rsp_valid),
    .gvec_rsp_valid(gvec_rd.rsp_valid),
    .flight_response(flight_response && flight_valid),
    .flight_gvec(flight_gvec),
    .done_valid(wr.done_valid && (done_life == life[wr.done_wave])),
    .error_valid(wr.error_valid && (done_life == life[wr.done_wave])),
    .done_wave(wr.done_wave),
    .done_graph(done_graph),
    .outstanding(outstanding),
    .request_graph(request_graph),
    .address_graph(address_graph),
    .requesting(request_state inside {REQ_FORM, REQ_CHECK, REQ_ISSUE}),
    .count_current(requested[request_graph] == request_offset)
);
