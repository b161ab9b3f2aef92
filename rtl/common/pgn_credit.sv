// Credit counter

module pgn_credit #(
    parameter int unsigned CREDITS = 4,
    localparam int unsigned CountWidth = $clog2(CREDITS + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  take,
    input  logic                  give,
    output logic                  available,
    output logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(CREDITS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= Full;
    end else if (take && !give) begin
      count <= count - 1'b1;
    end else if (give && !take) begin
      count <= count + 1'b1;
    end
  end

  assign available = (count != '0);

endmodule
