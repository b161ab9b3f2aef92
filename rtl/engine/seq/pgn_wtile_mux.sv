// Weight tile port multiplexer

module pgn_wtile_mux
  import pgn_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8
) (
    input  logic               clk,
    input  logic               rst_n,
           pgn_wtile_if.buffer gemm,
           pgn_wtile_if.buffer routed,
           pgn_wtile_if.engine tile,
    output logic               idle
);

  localparam int unsigned Gemm = 0;
  localparam int unsigned Routed = 1;
  localparam int unsigned CountWidth = $clog2(OUTSTANDING + 1);

  logic [           1:0] request;
  logic [           1:0] grant;
  logic                  grant_valid;
  logic                  grant_index;
  logic                  held;
  logic                  owner_space;
  logic                  owner_push;
  logic                  owner_valid;
  logic                  owner;
  logic [CountWidth-1:0] owner_count;

  // Arbitrate, keeping a request that was not taken on the port until it is
  assign owner_space = (owner_count != CountWidth'(OUTSTANDING));
  assign request[Gemm] = gemm.req_valid && owner_space;
  assign request[Routed] = routed.req_valid && owner_space;

  pgn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .hold(held),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= grant_valid && !tile.req_ready;
    end
  end

  // Forward the granted request
  assign tile.req_valid = grant_valid;
  assign tile.req_tile = grant[Routed] ? routed.req_tile : gemm.req_tile;
  assign gemm.req_ready = rst_n && grant[Gemm] && tile.req_ready;
  assign routed.req_ready = rst_n && grant[Routed] && tile.req_ready;
  assign owner_push = grant_valid && tile.req_ready;

  // Requester of each outstanding request, in order
  pgn_fifo #(
      .WIDTH(1),
      .DEPTH(OUTSTANDING)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(owner_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data(grant_index),
      .out_valid(owner_valid),
      .out_ready(tile.rsp_valid),
      .out_data(owner),
      .count(owner_count)
  );

  assign idle = (owner_count == '0);

  // Return each response to its requester
  assign gemm.rsp_valid = tile.rsp_valid && owner_valid && (owner == 1'(Gemm));
  assign routed.rsp_valid = tile.rsp_valid && owner_valid && (owner == 1'(Routed));
  assign gemm.rsp_tile = tile.rsp_tile;
  assign gemm.rsp_data = tile.rsp_data;
  assign routed.rsp_tile = tile.rsp_tile;
  assign routed.rsp_data = tile.rsp_data;

endmodule
