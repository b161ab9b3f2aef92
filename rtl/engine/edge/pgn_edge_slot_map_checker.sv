// Slot map checker

module pgn_edge_slot_map_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      start,
    input logic                                      lookup_valid,
    input logic                                      allocate,
    input logic                                      hit,
    input logic [      MAX_SLOTS-1:0]                match,
    input logic [         SLOT_W-1:0]                new_slot,
    input logic                                      lookup_graph,
    input logic [GRAPHS_PER_WAVE-1:0][MAX_SLOTS-1:0] range_mask,
    input logic                                      load_buf,
    input logic [                1:0][MAX_SLOTS-1:0] slot_present
);

  // A new slot lies in the graph's own range and is free
  a_allocate_in_range :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) allocate |-> range_mask[lookup_graph][new_slot] && !slot_present[load_buf][new_slot]);

  // A combination matches at most one slot
  a_single_match :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) lookup_valid && hit |-> $onehot(
      match
  ));

  // Present slots of a graph never leave its range
  a_present_in_ranges :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !start |-> (slot_present[load_buf] & ~(range_mask[0] | range_mask[1])) == '0);

endmodule

bind pgn_edge_slot_map pgn_edge_slot_map_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .lookup_valid(lookup_valid),
    .allocate(allocate),
    .hit(hit),
    .match(match),
    .new_slot(new_slot),
    .lookup_graph(lookup_graph),
    .range_mask(range_mask),
    .load_buf(load_buf),
    .slot_present(slot_present)
);
