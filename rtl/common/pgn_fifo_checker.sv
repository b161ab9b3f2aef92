// FIFO checker

module pgn_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit PASS_THROUGH = 1'b0,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  logic push;
  logic pop;
  logic [CountWidth-1:0] next_count;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Expected occupancy after this cycle
  always_comb begin
    next_count = count;
    if (push && !pop) begin
      next_count = count + 1'b1;
    end else if (pop && !push) begin
      next_count = count - 1'b1;
    end
  end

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

  // Occupancy
  if (2 ** CountWidth - 1 > DEPTH) begin : g_count_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) count <= Full);
  end

  a_count_follows_transfers :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) 1 |=> count == $past(next_count));

  a_out_valid_needs_data :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) out_valid |-> count != '0);

  // Ready never waits for out_ready unless passing through
  if (PASS_THROUGH) begin : g_pass_through
    a_in_ready :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) in_ready == (count != Full || pop));
  end else begin : g_registered_ready
    a_in_ready :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_ready == (count != Full));
  end

endmodule

bind pgn_fifo pgn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PASS_THROUGH(PASS_THROUGH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);

bind pgn_fifo_flops pgn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PASS_THROUGH(PASS_THROUGH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
