// MPU function side queue checker

module pgn_mpu_func_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic              feed,
    input logic [  SIDE_W:0] stored,
    input logic [  SIDE_W:0] unfed,
    input logic              unit_valid,
    input logic [SIDE_W-1:0] result_entry,
    input logic [SIDE_W-1:0] head,
    input logic [SIDE_W-1:0] feed_ptr
);

  logic [SIDE_W-1:0] result_offset;

  assign result_offset = result_entry - head;

  // Credits keep the side queue from overflowing
  a_side_no_overflow :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) push |-> stored < (SIDE_W + 1)'(SIDE_DEPTH));

  a_side_no_underflow :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pop |-> stored != '0);

  a_fed_within_stored :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) unfed <= stored);

  a_feed_has_entry :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) feed |-> unfed != '0);

  // Results return to an entry that is stored and already fed
  a_result_to_fed_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) unit_valid |-> stored != '0 &&
      {1'b0, result_offset} < stored - unfed + (SIDE_W + 1)'(feed && result_entry == feed_ptr));

endmodule

bind pgn_mpu_func pgn_mpu_func_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .feed(feed),
    .stored(stored),
    .unfed(unfed),
    .unit_valid(unit_valid),
    .result_entry(result_entry),
    .head(head),
    .feed_ptr(feed_ptr)
);
