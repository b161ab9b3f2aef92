// Credit counter properties

module fv_credit #(
    parameter int unsigned CREDITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic give
);

  localparam int unsigned CountWidth = $clog2(CREDITS + 1);

  logic                  available;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] outstanding;
  // Starts low in a proof, and the first reset sets it
  logic                  started = 1'b0;

  pgn_credit #(
      .CREDITS(CREDITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .take(take),
      .give(give),
      .available(available),
      .count(count)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Take only an available credit and give back only one that is out
  m_take_available :
  assume property (@(posedge clk) !take || available);
  m_give_outstanding :
  assume property (@(posedge clk) !give || (outstanding != '0) || take);

  // Count the credits out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CountWidth'(take) - CountWidth'(give);
    end
  end

  // Credits out and credits held always add up to the total
  a_conserved :
  assert property (@(posedge clk) !started || !rst_n ||
                   (CountWidth'(count + outstanding) == CountWidth'(CREDITS)));
  a_available :
  assert property (@(posedge clk) !started || !rst_n || (available == (count != '0)));

endmodule
