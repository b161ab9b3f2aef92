// Feature memory request queue

module pgn_feature_buf_queue #(
    parameter int unsigned WIDTH = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    input  logic                  pop,
    output logic [           1:0] valid,
    output logic [1:0][WIDTH-1:0] entry
);

  logic push;

  // Accept while the second place is free, so ready depends on state alone
  assign in_ready = rst_n && !valid[1];
  assign push = in_valid && in_ready;

  // Keep the head in place 0, moving the second entry up when the head leaves. A clear
  // drops both entries and the request taken in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else if (pop && valid[0]) begin
      valid[0] <= valid[1] || push;
      valid[1] <= valid[1] && push;
    end else if (push) begin
      valid[0] <= 1'b1;
      valid[1] <= valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pop && valid[0]) begin
      entry[0] <= valid[1] ? entry[1] : in_data;
      entry[1] <= in_data;
    end else if (push) begin
      if (valid[0]) begin
        entry[1] <= in_data;
      end else begin
        entry[0] <= in_data;
      end
    end
  end

endmodule
