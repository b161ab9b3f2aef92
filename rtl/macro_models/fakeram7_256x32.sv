// ASAP7 fakeram7_256x32 model

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] memory[256];
  logic read_valid;

  // Write the whole word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read old data
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else if (read_valid) begin
      rd_out <= 'x;
    end
  end

  // Drop the data one cycle after the read, as the macro does not hold it
  always_ff @(posedge clk) begin
    read_valid <= ce_in && !we_in;
  end

endmodule
