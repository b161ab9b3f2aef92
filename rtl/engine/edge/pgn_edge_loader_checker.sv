// Graph array loader checker

module pgn_edge_loader_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     cancel,
    input logic [         RING_W:0] ring_used,
    input logic                     landing_valid,
    input logic [       RING_W-1:0] landing_position,
    input logic [   RING_BEATS-1:0] ring_valid,
    input logic                     read_fire,
    input logic [       RING_W-1:0] head,
    input logic                     beat_valid,
    input logic                     beat_ready,
    input logic                     request_active,
    input logic                     request_array_done,
    input logic [ARRAY_BEATS_W-1:0] request_beats
);

  // A request that leaves its array unfinished is a full one
  a_request_full :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) request_active && !request_array_done |-> request_beats == ARRAY_BEATS_W'(LOAD_REQ_BEATS));

  // No more beats in flight than the ring holds
  a_ring_bound :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) ring_used <= (RING_W + 1)'(RING_BEATS));

  // Each position lands once before it is read
  a_land_once :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) landing_valid && !start && !cancel |-> !ring_valid[landing_position]);

  a_read_landed :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_fire |-> ring_valid[head]);

  // Beats are only taken when offered
  a_beat_offered :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) beat_ready |-> beat_valid);

endmodule

bind pgn_edge_loader pgn_edge_loader_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .cancel(cancel),
    .ring_used(ring_used),
    .landing_valid(landing_valid),
    .landing_position(landing_position),
    .ring_valid(ring_valid),
    .read_fire(read_fire),
    .head(head),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .request_active(request_active),
    .request_array_done(request_array_done),
    .request_beats(request_beats)
);
