// MPU function stage checker

module pgn_mpu_func_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            advance,
    input logic            hold,
    input logic            leaving,
    input logic            executed,
    input logic            uniform,
    input logic [LANE_W:0] received,
    input logic            feed,
    input logic [LANE_W:0] fed,
    input logic [LANE_W:0] needed
);

  // Every lane result has returned before its item leaves the stage
  a_results_back :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    leaving && executed && advance |-> received == (uniform ? (LANE_W + 1)'(1) :
                                                    (LANE_W + 1)'(NUM_LANES)));

  // The ring waits while lanes remain to be fed
  a_hold_until_fed :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) hold |-> feed && fed + 1'b1 < needed);

  a_no_extra_lanes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) feed |-> fed < needed);

endmodule

bind pgn_mpu_func pgn_mpu_func_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .hold(hold),
    .leaving(carrier_valid[CARRIER-1]),
    .executed(last.execute),
    .uniform(last.uniform),
    .received(last.received),
    .feed(feed),
    .fed(entry_fed),
    .needed(entry_needed)
);
