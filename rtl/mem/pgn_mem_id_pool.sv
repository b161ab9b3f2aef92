// AXI ID free list

module pgn_mem_id_pool #(
    parameter  int unsigned IDS     = 32,
    localparam int unsigned IdWidth = $clog2(IDS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               take,
    output logic               available,
    output logic [IdWidth-1:0] free_id,
    input  logic [    IDS-1:0] release_mask
);

  logic [IDS-1:0] free;
  logic [IDS-1:0] take_mask;

  // Lowest free ID
  always_comb begin
    free_id = '0;
    for (int index = IDS - 1; index >= 0; index--) begin
      if (free[index]) begin
        free_id = IdWidth'(index);
      end
    end
  end

  assign available = (free != '0);

  // Decode the taken ID
  always_comb begin
    for (int index = 0; index < IDS; index++) begin
      take_mask[index] = take && (free_id == IdWidth'(index));
    end
  end

  // Free vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= '1;
    end else begin
      free <= (free & ~take_mask) | release_mask;
    end
  end

endmodule
