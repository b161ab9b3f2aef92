// Layer barrier checker

module pgn_cmd_barrier_checker
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES,
    parameter int unsigned POSITION_W = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [      ENGINES-1:0]                     grant,
    input logic [      ENGINES-1:0]                     grant_now,
    input logic [      ENGINES-1:0]                     blocked,
    input logic [      ENGINES-1:0]                     image_ready,
    input logic [      ENGINES-1:0]                     holding,
    input logic [      ENGINES-1:0]                     waiting,
    input logic [      ENGINES-1:0]                     capture,
    input logic [      ENGINES-1:0]                     layer_done,
    input logic [      ENGINES-1:0]                     slot,
    input logic [      ENGINES-1:0][       LAYER_W-1:0] layer,
    input logic [      ENGINES-1:0][    POSITION_W-1:0] base,
    input logic [      ENGINES-1:0][    POSITION_W-1:0] position,
    input logic [PROGRAM_SLOTS-1:0][BARRIER_LEAD_W-1:0] lead,
    input logic [PROGRAM_SLOTS-1:0]                     open_valid,
    input logic [PROGRAM_SLOTS-1:0][    POSITION_W-1:0] open_base,
    input logic [PROGRAM_SLOTS-1:0][    POSITION_W-1:0] next_base,
    input logic [PROGRAM_SLOTS-1:0][         LAYER_W:0] num_layers,
    input logic                                         accept,
    input logic                                         accept_slot
);

  logic [ENGINES-1:0] active;
  logic [ENGINES-1:0] beyond;
  logic [ENGINES-1:0] slowest;

  assign active = waiting | holding;

  // Distance of every engine from the other active engines of its job
  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      beyond[engine]  = 1'b0;
      slowest[engine] = 1'b1;
      for (int unsigned other = 0; other < ENGINES; other++) begin
        logic        [POSITION_W-1:0] distance;
        logic signed [  POSITION_W:0] ahead;
        distance = position[engine] - position[other];
        ahead = $signed({distance[POSITION_W-1], distance});
        if (other != engine && active[other] && slot[other] == slot[engine]) begin
          if (ahead > $signed((POSITION_W + 1)'(lead[slot[engine]]))) beyond[engine] = 1'b1;
          if (ahead > '0) slowest[engine] = 1'b0;
        end
      end
    end
  end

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

    // No grant lies beyond the lead of the slowest active engine of the job
    a_grant_within_lead :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) grant_now[engine] |-> !beyond[engine]);

    // A position is the base of the engine's round plus its layer
    a_position :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) active[engine] |-> (position[engine] == base[engine] + POSITION_W'(layer[engine])));

    // A waiting engine with its image, within the lead, is granted as soon as no request
    // has just been captured
    a_grant_in_time :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) waiting[engine] && $past(
        waiting[engine] && image_ready[engine] && !beyond[engine] && capture == '0
    ) |-> grant_now[engine]);

    // The slowest active engine of a job is granted once its image is resident
    a_slowest_granted :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) waiting[engine] && $past(
        waiting[engine] && image_ready[engine] && slowest[engine] && capture == '0
    ) |-> grant_now[engine]);
  end

  for (genvar job_slot = 0; job_slot < PROGRAM_SLOTS; job_slot++) begin : g_slot
    // The next round's base is one round of the job's layers past the open round's
    a_next_base :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) open_valid[job_slot] |->
        (next_base[job_slot] == open_base[job_slot] + POSITION_W'(num_layers[job_slot])));
  end

  // A job enters only a slot that no active engine still uses, so a lead never changes
  // under a waiting or granted engine
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_accept
    a_accept_free_slot :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) accept |-> !(active[engine] && slot[engine] == accept_slot));
  end

endmodule

bind pgn_cmd_barrier pgn_cmd_barrier_checker #(
    .ENGINES(ENGINES),
    .POSITION_W(POSITION_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .grant_now(grant_now),
    .blocked(blocked),
    .image_ready(image_ready),
    .holding(holding),
    .waiting(waiting),
    .capture(capture),
    .layer_done(layer_done),
    .slot(slot),
    .layer(layer),
    .base(base),
    .position(position),
    .lead(lead),
    .open_valid(open_valid),
    .open_base(open_base),
    .next_base(next_base),
    .num_layers(num_layers),
    .accept(accept),
    .accept_slot(accept_slot)
);
