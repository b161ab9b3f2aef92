// GEMM accumulators

module pgn_gemm_acc
  import pgn_pkg::*;
#(
    // The parameter takes the package's name and defaults to its value
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TREES = pgn_pkg::NUM_TREES,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned SUM_WIDTH = 37,
    parameter int unsigned ACC_WIDTH = 45
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Read stage, two cycles ahead of the sums
    input  logic                        read_valid,
    input  logic        [   NODE_W-1:0] read_index,
    input  logic                        read_fresh,
    input  logic                        read_write,
    // Accumulate stage
    input  logic signed [SUM_WIDTH-1:0] sums      [NUM_TREES],
    // Sums of emitting items, one cycle after the sums
    output logic signed [ACC_WIDTH-1:0] emitted   [NUM_TREES]
);

  localparam int unsigned RowWidth = NUM_TREES * ACC_WIDTH;

  // Item state from the read stage to the last forwarding source
  typedef struct packed {
    logic              valid;
    logic              fresh;
    logic              write;
    logic [NODE_W-1:0] index;
  } entry_t;

  entry_t                      compare_entry;
  entry_t                      accumulate_entry;
  entry_t                      result_entry;
  // The fresh flag is not needed past the accumulate stage
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                      older_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        forward_result;
  logic                        forward_older;
  logic                        forward_oldest;
  logic                        ram_read;
  logic        [ RowWidth-1:0] ram_rdata;
  logic        [ RowWidth-1:0] ram_wdata;
  logic                        ram_write;
  logic signed [ACC_WIDTH-1:0] result           [NUM_TREES];
  logic signed [ACC_WIDTH-1:0] older_result     [NUM_TREES];
  logic signed [ACC_WIDTH-1:0] oldest_result    [NUM_TREES];

  // Read the entry unless the item starts it afresh
  assign ram_read = read_valid && !read_fresh;

  // Track the items behind the read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_entry    <= '0;
      accumulate_entry <= '0;
      result_entry     <= '0;
      older_entry      <= '0;
    end else begin
      compare_entry <= '{
          valid: read_valid,
          fresh: read_fresh,
          write: read_write,
          index: read_index
      };
      accumulate_entry <= compare_entry;
      result_entry <= accumulate_entry;
      older_entry <= result_entry;
    end
  end

  // Pick the forwarding source one cycle early. The three items ahead have
  // not reached the RAM by the time this item's read returns.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_result <= 1'b0;
      forward_older  <= 1'b0;
      forward_oldest <= 1'b0;
    end else begin
      forward_result <= accumulate_entry.valid && accumulate_entry.write &&
          (accumulate_entry.index == compare_entry.index);
      forward_older <= result_entry.valid && result_entry.write &&
          (result_entry.index == compare_entry.index);
      forward_oldest <= older_entry.valid && older_entry.write &&
          (older_entry.index == compare_entry.index);
    end
  end

  // Accumulate
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    logic signed [ACC_WIDTH-1:0] stored;
    logic signed [ACC_WIDTH-1:0] base;

    assign stored = ram_rdata[tree*ACC_WIDTH+:ACC_WIDTH];

    always_comb begin
      if (accumulate_entry.fresh) begin
        base = '0;
      end else if (forward_result) begin
        base = result[tree];
      end else if (forward_older) begin
        base = older_result[tree];
      end else if (forward_oldest) begin
        base = oldest_result[tree];
      end else begin
        base = stored;
      end
    end

    always_ff @(posedge clk) begin
      result[tree]        <= base + ACC_WIDTH'(sums[tree]);
      older_result[tree]  <= result[tree];
      oldest_result[tree] <= older_result[tree];
    end

    // Hold the sums that leave for rounding in registers of their own, which
    // keeps the scale multipliers off the loaded result bits
    always_ff @(posedge clk) begin
      if (accumulate_entry.valid && !accumulate_entry.write) begin
        emitted[tree] <= base + ACC_WIDTH'(sums[tree]);
      end
    end

    assign ram_wdata[tree*ACC_WIDTH+:ACC_WIDTH] = result[tree];
  end

  // Write back every result that a later item of the entry reads
  assign ram_write = result_entry.valid && result_entry.write;

  pgn_ram_1r1w #(
      .WORDS(MAX_NODES),
      .WIDTH(RowWidth),
      .OUTPUT_REG(1'b1)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (ram_read),
      .raddr(read_index),
      .rdata(ram_rdata),
      .wen  (ram_write),
      .waddr(result_entry.index),
      .wdata(ram_wdata)
  );

endmodule
