// Layer barrier checker

module pgn_cmd_barrier_checker
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENGINES-1:0] grant,
    input logic [ENGINES-1:0] grant_now,
    input logic [ENGINES-1:0] blocked,
    input logic [ENGINES-1:0] image_ready,
    input logic [ENGINES-1:0] holding,
    input logic [ENGINES-1:0] layer_done
);

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    // A grant needs the image, and no active engine of the job too far behind now
    a_grant_resident :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) grant_now[engine] |-> image_ready[engine]);

    a_grant_not_blocked :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) grant_now[engine] |-> !blocked[engine]);

    a_grant_pulse :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) grant[engine] |=> !grant[engine]);

    // An engine ends only a layer it was granted
    a_done_after_grant :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) layer_done[engine] |-> holding[engine]);
  end

endmodule

bind pgn_cmd_barrier pgn_cmd_barrier_checker #(
    .ENGINES(ENGINES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .grant_now(grant_now),
    .blocked(blocked),
    .image_ready(image_ready),
    .holding(holding),
    .layer_done(layer_done)
);
