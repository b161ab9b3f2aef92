// Program slot checker

module pgn_cmd_slots_checker
  import pgn_pkg::*;
#(
    parameter int unsigned INFLIGHT_W = 7
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     accept,
    input logic                                     accept_slot,
    input logic [PROGRAM_SLOTS-1:0]                 slot_busy,
    input logic [PROGRAM_SLOTS-1:0][INFLIGHT_W-1:0] inflight,
    input logic                                     dispatched,
    input logic                                     dispatched_slot,
    input logic                                     done_taken,
    input logic                                     done_slot
);

  // A graph leaves only after it entered
  a_no_underflow :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) done_taken |-> (inflight[done_slot] != '0) || (dispatched && dispatched_slot == done_slot));

  // A job enters only a slot its predecessor has left
  logic [PROGRAM_SLOTS-1:0] slot_busy_q;
  always_ff @(posedge clk) begin
    slot_busy_q <= slot_busy;
  end

  a_accept_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) accept |-> !slot_busy_q[accept_slot]);

endmodule

bind pgn_cmd_slots pgn_cmd_slots_checker #(
    .INFLIGHT_W(InflightW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .accept_slot(accept_slot),
    .slot_busy(slot_busy),
    .inflight(inflight),
    .dispatched(dispatched),
    .dispatched_slot(dispatched_slot),
    .done_taken(done_taken),
    .done_slot(done_slot)
);
