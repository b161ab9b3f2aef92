// GEMM accumulators

module pgn_gemm_acc
  import pgn_pkg::*;
#(
    // The parameter takes the package's name and defaults to its value
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NUM_TREES  = pgn_pkg::NUM_TREES,
    /* verilator lint_on VARHIDDEN */
    parameter  int unsigned SUM_WIDTH  = 37,
    parameter  int unsigned ACC_WIDTH  = 45,
    parameter  int unsigned LOAD_WIDTH = 39,
    localparam int unsigned WordWidth  = ACC_WIDTH + 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Read stage, two cycles ahead of the sums
    input  logic                         read_valid,
    input  logic        [    NODE_W-1:0] read_index,
    input  logic                         read_fresh,
    input  logic                         read_write,
    input  logic                         read_load,
    // Accumulate stage, with the start values that replace the sums of a load item
    input  logic signed [ SUM_WIDTH-1:0] sums      [NUM_TREES],
    input  logic signed [LOAD_WIDTH-1:0] loads     [NUM_TREES],
    // Sums of emitting items, one cycle after the sums, as words of three parts
    output logic        [ WordWidth-1:0] emitted   [NUM_TREES]
);

  // An accumulator is held in three parts of PartWidth bits, and each lower
  // part keeps the carry out of its last addition. The carries join the part
  // above in the next addition, which keeps every carry chain within one part.
  localparam int unsigned Parts = 3;
  localparam int unsigned PartWidth = ACC_WIDTH / Parts;
  localparam int unsigned RowWidth = NUM_TREES * WordWidth;
  localparam int unsigned AddendWidth = (LOAD_WIDTH > SUM_WIDTH) ? LOAD_WIDTH : SUM_WIDTH;

  typedef struct packed {
    logic [PartWidth-1:0] top;
    logic [PartWidth:0]   middle;
    logic [PartWidth:0]   low;
  } word_t;

  // Item state from the read stage to the last forwarding source
  typedef struct packed {
    logic              valid;
    logic              fresh;
    logic              write;
    logic              load;
    logic [NODE_W-1:0] index;
  } entry_t;

  // Source of the accumulate stage's base
  typedef struct packed {
    logic load;
    logic fresh;
    logic result;
    logic older;
    logic oldest;
  } select_t;

  // Refuse sums that do not reach the top part
  if (ACC_WIDTH % Parts != 0 || SUM_WIDTH <= 2 * PartWidth || AddendWidth > ACC_WIDTH) begin : g_size
    $error(
        "pgn_gemm_acc: %0d-bit sums, %0d-bit loads, %0d-bit accumulators",
        SUM_WIDTH,
        LOAD_WIDTH,
        ACC_WIDTH
    );
  end

  entry_t                compare_entry;
  entry_t                accumulate_entry;
  entry_t                result_entry;
  // The fresh flag is not needed past the accumulate stage
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                older_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  forward_result;
  logic                  forward_older;
  logic                  forward_oldest;
  logic                  ram_read;
  logic   [RowWidth-1:0] ram_rdata;
  logic   [RowWidth-1:0] ram_wdata;
  logic                  ram_write;
  word_t                 result           [NUM_TREES];
  word_t                 older_result     [NUM_TREES];
  word_t                 oldest_result    [NUM_TREES];

  // Add a sum to the parts, each with the carry of the part below
  function automatic word_t accumulate(input word_t base, input logic signed [AddendWidth-1:0] sum);
    word_t total;
    total.low = (PartWidth + 1)'(base.low[PartWidth-1:0]) + (PartWidth + 1)'(sum[PartWidth-1:0]);
    total.middle = (PartWidth + 1)'(base.middle[PartWidth-1:0]) +
        (PartWidth + 1)'(sum[2*PartWidth-1:PartWidth]) + (PartWidth + 1)'(base.low[PartWidth]);
    total.top = base.top + PartWidth'($signed(sum[AddendWidth-1:2*PartWidth])) +
        PartWidth'(base.middle[PartWidth]);
    return total;
  endfunction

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
          load: read_load,
          index: read_index
      };
      accumulate_entry <= compare_entry;
      result_entry <= accumulate_entry;
      older_entry <= result_entry;
    end
  end

  // Pick the forwarding source one cycle early. The three items ahead have
  // not reached the RAM by the time this item's read returns.
  assign forward_result = accumulate_entry.valid && accumulate_entry.write &&
      (accumulate_entry.index == compare_entry.index);
  assign forward_older = result_entry.valid && result_entry.write &&
      (result_entry.index == compare_entry.index);
  assign forward_oldest = older_entry.valid && older_entry.write &&
      (older_entry.index == compare_entry.index);

  // Accumulate
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    (* keep *)
    select_t                       select;
    word_t                         stored;
    word_t                         base;
    logic signed [AddendWidth-1:0] addend;
    word_t                         total;

    // Register the choice in each tree, so that a register drives only one
    // tree's multiplexers, and keep synthesis from merging the copies
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        select <= '0;
      end else begin
        select <= '{
            load: compare_entry.load,
            fresh: compare_entry.fresh,
            result: forward_result,
            older: forward_older,
            oldest: forward_oldest
        };
      end
    end

    assign stored = ram_rdata[tree*WordWidth+:WordWidth];

    always_comb begin
      if (select.fresh) begin
        base = '0;
      end else if (select.result) begin
        base = result[tree];
      end else if (select.older) begin
        base = older_result[tree];
      end else if (select.oldest) begin
        base = oldest_result[tree];
      end else begin
        base = stored;
      end
    end

    // A load item starts the entry from its aligned old value, and its sums are unused
    assign addend = select.load ? loads[tree] : AddendWidth'(sums[tree]);
    assign total  = accumulate(base, addend);

    always_ff @(posedge clk) begin
      result[tree]        <= total;
      older_result[tree]  <= result[tree];
      oldest_result[tree] <= older_result[tree];
    end

    // Hold the sums that leave for rounding in registers of their own, which
    // keeps the scale multipliers off the loaded result bits
    always_ff @(posedge clk) begin
      if (accumulate_entry.valid && !accumulate_entry.write) begin
        emitted[tree] <= total;
      end
    end

    assign ram_wdata[tree*WordWidth+:WordWidth] = result[tree];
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
