// Window checker

module pgn_cmd_window_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic  [WINDOW_DEPTH-1:0] valid,
    input logic                     insert_take,
    input logic  [WINDOW_DEPTH-1:0] insert_select,
    input logic                     form,
    input logic  [WINDOW_DEPTH-1:0] largest,
    input logic  [WINDOW_DEPTH-1:0] partner,
    input logic                     partner_found,
    input logic                     hold,
    input logic                     wave_pending,
    input wave_t                    wave,
    input logic  [     ENGINES-1:0] wave_valid,
    input logic  [     ENGINES-1:0] wave_ready
);

  // Entries
  a_insert_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) insert_take |-> $onehot(
      insert_select
  ) && ((insert_select & valid) == '0));

  a_form_from_window :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) form |-> $onehot(
      largest
  ) && ((largest & ~valid) == '0) && (!partner_found || ($onehot(
      partner
  ) && ((partner & ~valid) == '0) && ((partner & largest) == '0))));

  // A formed wave fits one engine
  logic pair_fits;
  assign pair_fits =
      ((NODE_COUNT_W + 1)'(wave.graphs[0].num_nodes) + wave.graphs[1].num_nodes <=
       (NODE_COUNT_W + 1)'(MAX_NODES)) &&
      ((EDGE_COUNT_W + 1)'(wave.graphs[0].num_edges) + wave.graphs[1].num_edges <=
       (EDGE_COUNT_W + 1)'(MAX_EDGES)) &&
      ((SLOT_COUNT_W + 1)'(wave.graphs[0].num_slots) + wave.graphs[1].num_slots <=
       (SLOT_COUNT_W + 1)'(MAX_SLOTS));

  a_wave_fits :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) wave_pending |-> wave.graph_valid[0] && (!wave.graph_valid[1] || pair_fits));

  a_wave_stable :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !form |=> $stable(wave));

  // Dispatch
  a_one_engine :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(wave_valid));

  a_offer_ready :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (wave_valid & ~wave_ready) == '0);

  a_hold_stops :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) hold |-> !form && (wave_valid == '0));

endmodule

bind pgn_cmd_window pgn_cmd_window_checker #(
    .ENGINES(ENGINES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .insert_take(insert_take),
    .insert_select(insert_select),
    .form(form),
    .largest(largest),
    .partner(partner),
    .partner_found(partner_found),
    .hold(hold),
    .wave_pending(wave_pending),
    .wave(wave),
    .wave_valid(wave_valid),
    .wave_ready(wave_ready)
);
