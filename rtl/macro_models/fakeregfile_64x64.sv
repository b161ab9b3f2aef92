// ASAP7 fakeregfile_64x64 model

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory[64];
  logic read_valid;

  // Write the bits that the mask selects
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read old data
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else if (read_valid) begin
      rdata_out <= 'x;
    end
  end

  // Drop the data one cycle after the read, as the macro does not hold it
  always_ff @(posedge rclk) begin
    read_valid <= ren_in;
  end

endmodule
