// Write-back slot bound checker

module pgn_writeback_slot_checker
  import pgn_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         start,
    input logic [         WAVE_W-1:0]                   start_wave,
    input logic                                         start_graph_out,
    input logic [                7:0]                   start_out_width,
    input logic [GRAPHS_PER_WAVE-1:0]                   start_live,
    input logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] start_nodes,
    input logic [GRAPHS_PER_WAVE-1:0][ BEAT_ADDR_W-1:0] start_out_addr,
    input logic                                         busy,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input logic [    BEAT_ADDR_W-1:0]                   req_addr,
    input logic [MEM_REQ_BEATS_W-1:0]                   req_beats,
    input logic [      MEM_TAG_W-1:0]                   req_tag,
    input logic [         WAVE_W-1:0]                   req_wave
);

  // Sizes and ends are compared one bit wider, so a slot at the top of memory does not wrap
  localparam int unsigned WideWidth = BEAT_ADDR_W + 1;

  logic [         WAVE_W-1:0]                wave;
  logic [GRAPHS_PER_WAVE-1:0]                live;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] slot_start;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] slot_size;
  logic [GRAPHS_PER_WAVE-1:0][WideWidth-1:0] written;
  logic [                3:0]                words_per_node;
  logic                                      request_graph;
  logic [      WideWidth-1:0]                request_start;
  logic [      WideWidth-1:0]                request_end;

  assign words_per_node = 4'((9'(start_out_width) + 9'd31) >> 5);
  assign request_graph  = req_tag[0];
  assign request_start  = WideWidth'(req_addr);
  assign request_end    = WideWidth'(req_addr) + WideWidth'(req_beats);

  // Slot of each graph from its output address, node count and output width
  always_ff @(posedge clk) begin
    if (start) begin
      wave <= start_wave;
      live <= start_live;
      for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        slot_start[graph] <= WideWidth'(start_out_addr[graph]);
        slot_size[graph] <= start_graph_out ? WideWidth'(words_per_node) :
            WideWidth'(start_nodes[graph]) * WideWidth'(words_per_node);
        written[graph] <= '0;
      end
    end else if (req_valid && req_ready) begin
      written[request_graph] <= written[request_graph] + WideWidth'(req_beats);
    end
  end

  // A request belongs to a live graph of the wave being written
  a_request_live :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) req_valid |-> busy && live[request_graph] && (req_wave == wave));

  // It continues its graph's earlier requests and ends inside the graph's own slot
  a_request_in_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) req_valid |-> (request_start == slot_start[request_graph] + written[request_graph]) &&
      (req_beats != '0) && (request_end <= slot_start[request_graph] + slot_size[request_graph]));

endmodule

bind pgn_writeback pgn_writeback_slot_checker u_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_wave(start_wave),
    .start_graph_out(start_graph_out),
    .start_out_width(start_out_width),
    .start_live(start_live),
    .start_nodes(start_nodes),
    .start_out_addr(start_out_addr),
    .busy(busy),
    .req_valid(wr.req_valid),
    .req_ready(wr.req_ready),
    .req_addr(wr.req_addr),
    .req_beats(wr.req_beats),
    .req_tag(wr.req_tag),
    .req_wave(wr.req_wave)
);
