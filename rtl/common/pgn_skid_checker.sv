// Skid buffer checker

module pgn_skid_checker #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  // Handshakes
  a_handshake_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ));

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  a_in_valid_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) in_valid && !in_ready |=> in_valid);

  a_in_data_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) in_valid && !in_ready |=> $stable(
      in_data
  ));

  a_out_valid_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_valid && !out_ready |=> out_valid);

  a_out_data_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_valid && !out_ready |=> $stable(
      out_data
  ));

  // The skid register fills only behind a stalled output
  a_skid_behind_output :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) skid_valid |-> out_valid);

  a_ready_while_skid_empty :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_ready == !skid_valid);

endmodule

bind pgn_skid pgn_skid_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .skid_valid(skid_valid)
);
