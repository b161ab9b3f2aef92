// Routed block checker

module pgn_routed_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter int unsigned MPUS = NUM_MPUS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   busy,
    input logic                   done,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [FEAT_ADDR_W-1:0] out_addr,
    input logic [            1:0] out_half,
    input logic [     WORD_W-1:0] out_wdata,
    input logic                   gvec_valid,
    input logic                   gvec_ready,
    input logic [FEAT_ADDR_W-1:0] gvec_addr,
    input logic [     WORD_W-1:0] gvec_wdata,
    input logic                   scalar_idle,
    input logic [       MPUS-1:0] mpu_out_valid
);

  // A pass starts only while the block is idle, and ends with nothing left to write
  a_start_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) start |-> !busy);

  a_done_drained :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) done |-> scalar_idle && mpu_out_valid == '0 && !out_valid && !gvec_valid);

  // Writes hold while the memory waits
  a_out_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_valid && !out_ready |=> out_valid && $stable(
      {out_addr, out_half, out_wdata}
  ));

  a_gvec_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) gvec_valid && !gvec_ready |=> gvec_valid && $stable(
      {gvec_addr, gvec_wdata}
  ));

endmodule

bind pgn_routed pgn_routed_checker #(
    .MPUS(MPUS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctrl.start),
    .busy(ctrl.busy),
    .done(ctrl.done),
    .out_valid(out_wr.req_valid),
    .out_ready(out_wr.req_ready),
    .out_addr(out_wr.req_addr),
    .out_half(out_wr.req_half),
    .out_wdata(out_wr.req_wdata),
    .gvec_valid(gvec_wr.req_valid),
    .gvec_ready(gvec_wr.req_ready),
    .gvec_addr(gvec_wr.req_addr),
    .gvec_wdata(gvec_wr.req_wdata),
    .scalar_idle(scalar_idle),
    .mpu_out_valid(out_valid)
);
