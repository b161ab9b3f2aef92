// Gather unit

module pgn_gather
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS       = NUM_MPUS,
    localparam int unsigned LocalNodes = MAX_NODES / MPUS,
    localparam int unsigned LocalWidth = $clog2(LocalNodes)
) (
    input logic                   clk,
    input logic                   rst_n,
    input agg_e                   aggregator,
    input logic             [5:0] agg_shift,
          pgn_agg_if.gather       agg
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam int unsigned Entries = 2 * LocalNodes;
  localparam int unsigned EntryWidth = LocalWidth + 1;
  localparam int unsigned SquareWidth = 2 * DATA_W - 1;
  localparam int unsigned LowWidth = 24;
  localparam int unsigned HighWidth = SUMSQ_W - LowWidth;
  localparam int unsigned SerialDepth = 2;
  localparam int unsigned UpperWidth = SUM_W - DATA_W;

  // Stores are given at least the full depth of the narrowest register file macro,
  // because the RAM wrapper indexes a tile with as many address bits as the tile has
  localparam int unsigned StoreWords = (Entries > 32) ? Entries : 32;
  localparam int unsigned StoreAddrWidth = $clog2(StoreWords);

  typedef logic [EntryWidth-1:0] entry_t;

  // Own copies of the pass settings
  agg_e                                             local_aggregator;
  logic   [          5:0]                           local_shift;

  // Entries in use
  logic   [  Entries-1:0]                           occupied;

  // Input stage, which reads the sum store
  logic                                             in_valid;
  logic                                             in_finish;
  entry_t                                           in_entry;
  logic   [  CHUNK_W-1:0]                           in_data;
  logic   [   DATA_W-1:0]                           in_inv;
  logic                                             in_first;

  // Sum stage, which reads the low store
  logic                                             sum_valid;
  logic                                             sum_finish;
  logic                                             sum_first;
  entry_t                                           sum_entry;
  logic   [  CHUNK_W-1:0]                           sum_data;
  logic   [NUM_LANES-1:0][         SquareWidth-1:0] sum_square;
  logic   [   DATA_W-1:0]                           sum_inv;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] sum_read;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] sum_held;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] sum_next;
  logic   [NUM_LANES-1:0]                           sum_lane_first;
  logic   [NUM_LANES-1:0]                           sum_lane_bypass;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] sum_last;

  // Low square stage, which reads the high store
  logic                                             low_valid;
  logic                                             low_finish;
  logic                                             low_first;
  entry_t                                           low_entry;
  logic   [NUM_LANES-1:0][SquareWidth-LowWidth-1:0] low_upper;
  logic   [NUM_LANES-1:0][            LowWidth-1:0] low_square;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] low_sum;
  logic   [   DATA_W-1:0]                           low_inv;
  logic   [NUM_LANES-1:0][            LowWidth-1:0] low_read;
  logic   [NUM_LANES-1:0][            LowWidth-1:0] low_held;
  logic   [NUM_LANES-1:0][              LowWidth:0] low_next;
  logic                                             low_bypass;
  logic   [NUM_LANES-1:0][            LowWidth-1:0] low_last;

  // High square stage
  logic                                             high_valid;
  logic                                             high_finish;
  logic                                             high_first;
  entry_t                                           high_entry;
  logic   [NUM_LANES-1:0][SquareWidth-LowWidth-1:0] high_upper;
  logic   [NUM_LANES-1:0]                           high_carry;
  logic   [NUM_LANES-1:0][               SUM_W-1:0] high_sum;
  logic   [NUM_LANES-1:0][            LowWidth-1:0] high_low;
  logic   [   DATA_W-1:0]                           high_inv;
  logic   [NUM_LANES-1:0][           HighWidth-1:0] high_read;
  logic   [NUM_LANES-1:0][           HighWidth-1:0] high_held;
  logic   [NUM_LANES-1:0][           HighWidth-1:0] high_next;
  logic                                             high_bypass;
  logic   [NUM_LANES-1:0][           HighWidth-1:0] high_last;

  // Finished aggregate
  logic                                             finished;
  logic   [NUM_LANES-1:0][             SUMSQ_W-1:0] finished_sumsq;

  // Finish
  logic                                             serial_mode;
  logic                                             serial_in_valid;
  logic                                             serial_rsp_valid;
  entry_t                                           serial_rsp_entry;
  logic   [  CHUNK_W-1:0]                           serial_rsp_data;
  logic                                             serial_rsp_overflow;
  logic                                             direct_valid;
  entry_t                                           direct_entry;
  logic   [  CHUNK_W-1:0]                           direct_data;
  logic                                             direct_overflow;

  // Copy the pass settings, which change only between passes while the gather is empty
  always_ff @(posedge clk) begin
    local_aggregator <= aggregator;
    local_shift      <= agg_shift;
  end

  assign serial_mode = (local_aggregator == AGG_MEAN) || (local_aggregator == AGG_STD);

  // Take a message or a finish request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= agg.msg_valid || agg.fin_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (agg.msg_valid || agg.fin_valid) begin
      in_finish <= !agg.msg_valid;
      in_entry  <= agg.msg_valid ? {agg.msg_parity, agg.msg_node} : {agg.fin_parity, agg.fin_node};
      in_data   <= agg.msg_data;
      in_inv    <= agg.fin_inv;
    end
  end

  // Open an entry on its first message and close it on the finish request
  assign in_first = !occupied[in_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else if (in_valid) begin
      occupied[in_entry] <= !in_finish;
    end
  end

  // Entry stores, each read one stage before it is updated
  pgn_ram_1r1w #(
      .WORDS(StoreWords),
      .WIDTH(NUM_LANES * SUM_W)
  ) u_sum_store (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (in_valid),
      .raddr(StoreAddrWidth'(in_entry)),
      .rdata(sum_read),
      .wen  (sum_valid && !sum_finish),
      .waddr(StoreAddrWidth'(sum_entry)),
      .wdata(sum_next)
  );

  pgn_ram_1r1w #(
      .WORDS(StoreWords),
      .WIDTH(NUM_LANES * LowWidth)
  ) u_low_store (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (sum_valid),
      .raddr(StoreAddrWidth'(sum_entry)),
      .rdata(low_read),
      .wen  (low_valid && !low_finish),
      .waddr(StoreAddrWidth'(low_entry)),
      .wdata(low_next_word(low_next))
  );

  pgn_ram_1r1w #(
      .WORDS(StoreWords),
      .WIDTH(NUM_LANES * HighWidth)
  ) u_high_store (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (low_valid),
      .raddr(StoreAddrWidth'(low_entry)),
      .rdata(high_read),
      .wen  (high_valid && !high_finish),
      .waddr(StoreAddrWidth'(high_entry)),
      .wdata(high_next)
  );

  // Add a message to a sum. The upper half and its neighbours are formed beside the lower
  // add and picked by its carry, because a carry that ripples through all 32 bits misses
  // the clock. The neighbours are written as logic, not as adds, so that synthesis cannot
  // share one adder among them and put the carry back in front of it.
  function automatic logic [SUM_W-1:0] add_message(input logic [SUM_W-1:0] held,
                                                   input logic [DATA_W-1:0] message);
    logic [      DATA_W:0] low;
    logic [UpperWidth-1:0] upper;
    logic [UpperWidth-1:0] upper_up;
    logic [UpperWidth-1:0] upper_down;
    logic                  ones_below;
    logic                  zeros_below;
    low = {1'b0, held[DATA_W-1:0]} + {1'b0, message};
    upper = held[SUM_W-1:DATA_W];

    // Increment and decrement of the upper half
    ones_below = 1'b1;
    zeros_below = 1'b1;
    for (int index = 0; index < UpperWidth; index++) begin
      upper_up[index]   = upper[index] ^ ones_below;
      upper_down[index] = upper[index] ^ zeros_below;
      ones_below        = ones_below && upper[index];
      zeros_below       = zeros_below && !upper[index];
    end

    case ({
      message[DATA_W-1], low[DATA_W]
    })
      2'b01:   return {upper_up, low[DATA_W-1:0]};
      2'b10:   return {upper_down, low[DATA_W-1:0]};
      default: return {upper, low[DATA_W-1:0]};
    endcase
  endfunction

  // Compare a message with a sum by halves. The upper halves decide unless they are
  // equal, and then the lower halves decide as unsigned numbers.
  function automatic logic message_below(input logic [SUM_W-1:0] held,
                                         input logic [DATA_W-1:0] message);
    logic [UpperWidth-1:0] upper;
    logic [UpperWidth-1:0] extension;
    upper = held[SUM_W-1:DATA_W];
    extension = {UpperWidth{message[DATA_W-1]}};
    if (upper != extension) return $signed(extension) < $signed(upper);
    return message < held[DATA_W-1:0];
  endfunction

  function automatic logic message_above(input logic [SUM_W-1:0] held,
                                         input logic [DATA_W-1:0] message);
    logic [UpperWidth-1:0] upper;
    logic [UpperWidth-1:0] extension;
    upper = held[SUM_W-1:DATA_W];
    extension = {UpperWidth{message[DATA_W-1]}};
    if (upper != extension) return $signed(extension) > $signed(upper);
    return message > held[DATA_W-1:0];
  endfunction

  function automatic logic [NUM_LANES-1:0][LowWidth-1:0] low_next_word(
      input logic [NUM_LANES-1:0][LowWidth:0] value);
    logic [NUM_LANES-1:0][LowWidth-1:0] word;
    for (int lane = 0; lane < NUM_LANES; lane++) word[lane] = value[lane][LowWidth-1:0];
    return word;
  endfunction

  // Square each lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_finish <= in_finish;
      sum_first  <= in_first;
      sum_entry  <= in_entry;
      sum_data   <= in_data;
      sum_inv    <= in_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sum_square[lane] <= SquareWidth
            '($signed(in_data[DATA_W*lane+:DATA_W]) * $signed(in_data[DATA_W*lane+:DATA_W]));
      end
    end
  end

  // Sum, minimum or maximum. A message to the entry written in the cycle before takes
  // that value, because the store returns old data on a read of the word being written.
  // Each lane decides its own bypass select a stage early, and synthesis is kept from
  // merging the copies, because one register driving the multiplexers of all lanes leaves
  // too little of the cycle for the add.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_sum_select
    (* keep *)
    logic lane_first;
    (* keep *)
    logic lane_bypass;

    always_ff @(posedge clk) begin
      if (in_valid) begin
        lane_first  <= in_first;
        lane_bypass <= sum_valid && !sum_finish && (sum_entry == in_entry);
      end
    end

    assign sum_lane_first[lane]  = lane_first;
    assign sum_lane_bypass[lane] = lane_bypass;
  end

  // Merge each message into its entry
  always_comb begin
    logic signed [DATA_W-1:0] message;
    logic signed [ SUM_W-1:0] held;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (sum_lane_first[lane]) begin
        sum_held[lane] = '0;
      end else if (sum_lane_bypass[lane]) begin
        sum_held[lane] = sum_last[lane];
      end else begin
        sum_held[lane] = sum_read[lane];
      end
      message = sum_data[DATA_W*lane+:DATA_W];
      held = sum_held[lane];
      if (sum_lane_first[lane]) begin
        sum_next[lane] = SUM_W'(message);
      end else begin
        case (local_aggregator)
          AGG_MIN: sum_next[lane] = message_below(held, message) ? SUM_W'(message) : held;
          AGG_MAX: sum_next[lane] = message_above(held, message) ? SUM_W'(message) : held;
          default: sum_next[lane] = add_message(held, message);
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_last <= sum_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid <= 1'b0;
    end else begin
      low_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      low_finish <= sum_finish;
      low_first  <= sum_first;
      low_bypass <= low_valid && !low_finish && (low_entry == sum_entry);
      low_entry  <= sum_entry;
      low_sum    <= sum_held;
      low_inv    <= sum_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        low_upper[lane]  <= sum_square[lane][SquareWidth-1:LowWidth];
        low_square[lane] <= sum_square[lane][LowWidth-1:0];
      end
    end
  end

  // Low part of the sum of squares
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (low_first) begin
        low_held[lane] = '0;
      end else if (low_bypass) begin
        low_held[lane] = low_last[lane];
      end else begin
        low_held[lane] = low_read[lane];
      end
      low_next[lane] = {1'b0, low_held[lane]} + {1'b0, low_square[lane]};
    end
  end

  always_ff @(posedge clk) begin
    low_last <= low_next_word(low_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_valid <= 1'b0;
    end else begin
      high_valid <= low_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      high_finish <= low_finish;
      high_first  <= low_first;
      high_bypass <= high_valid && !high_finish && (high_entry == low_entry);
      high_entry  <= low_entry;
      high_sum    <= low_sum;
      high_low    <= low_held;
      high_inv    <= low_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        high_upper[lane] <= low_upper[lane];
        high_carry[lane] <= low_next[lane][LowWidth];
      end
    end
  end

  // High part of the sum of squares
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (high_first) begin
        high_held[lane] = '0;
      end else if (high_bypass) begin
        high_held[lane] = high_last[lane];
      end else begin
        high_held[lane] = high_read[lane];
      end
      high_next[lane] = high_held[lane] + HighWidth'(high_upper[lane]) +
          HighWidth'(high_carry[lane]);
    end
  end

  always_ff @(posedge clk) begin
    high_last <= high_next;
  end

  // Sum, minimum and maximum finish at once
  assign finished = high_valid && high_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid <= 1'b0;
    end else begin
      direct_valid <= finished && !serial_mode;
    end
  end

  always_ff @(posedge clk) begin
    logic [DATA_W:0] lane_result;
    logic            overflow;
    if (finished && !serial_mode) begin
      overflow = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (local_aggregator == AGG_SUM) begin
          lane_result = saturate(RAW_W'($signed(high_sum[lane])));
        end else begin
          lane_result = {1'b0, high_sum[lane][DATA_W-1:0]};
        end
        direct_data[DATA_W*lane+:DATA_W] <= lane_result[DATA_W-1:0];
        overflow |= lane_result[DATA_W];
      end
      direct_entry    <= high_entry;
      direct_overflow <= overflow;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      finished_sumsq[lane] = {high_held[lane], high_low[lane]};
    end
  end

  // Mean and standard deviation finish one lane a cycle
  assign serial_in_valid = finished && serial_mode;

  pgn_gather_finish #(
      .MPUS (MPUS),
      .DEPTH(SerialDepth)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .deviation(local_aggregator == AGG_STD),
      .agg_shift(local_shift),
      .in_valid(serial_in_valid),
      .in_entry(high_entry),
      .in_inv(high_inv),
      .in_sum(high_sum),
      .in_sumsq(finished_sumsq),
      .out_valid(serial_rsp_valid),
      .out_entry(serial_rsp_entry),
      .out_data(serial_rsp_data),
      .out_overflow(serial_rsp_overflow)
  );

  // Respond in request order
  assign agg.rsp_valid = direct_valid || serial_rsp_valid;
  assign agg.rsp_node = direct_valid ? direct_entry[LocalWidth-1:0] : serial_rsp_entry[LocalWidth-1:0];
  assign agg.rsp_parity = direct_valid ? direct_entry[LocalWidth] : serial_rsp_entry[LocalWidth];
  assign agg.rsp_data = direct_valid ? direct_data : serial_rsp_data;
  assign agg.rsp_overflow = direct_valid ? direct_overflow : serial_rsp_overflow;
  assign agg.rsp_sqrt = !direct_valid && (local_aggregator == AGG_STD);

endmodule
