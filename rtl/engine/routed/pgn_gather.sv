// Gather unit

module pgn_gather
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input agg_e                   aggregator,
    input logic             [5:0] agg_shift,
          pgn_agg_if.gather       agg
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam int unsigned Entries = 2 * LOCAL_NODES;
  localparam int unsigned EntryWidth = LOCAL_W + 1;
  localparam int unsigned SquareWidth = 2 * DATA_W - 1;
  localparam int unsigned LowWidth = 24;
  localparam int unsigned HighWidth = SUMSQ_W - LowWidth;
  localparam int unsigned SerialDepth = 2;

  typedef logic [EntryWidth-1:0] entry_t;

  // Accumulators per node and chunk parity
  logic   [  Entries-1:0]                                          occupied;
  logic   [  Entries-1:0][           NUM_LANES-1:0][    SUM_W-1:0] sum_store;
  logic   [  Entries-1:0][           NUM_LANES-1:0][ LowWidth-1:0] low_store;
  logic   [  Entries-1:0][           NUM_LANES-1:0][HighWidth-1:0] high_store;

  // Input stage
  logic                                                            in_valid;
  logic                                                            in_finish;
  entry_t                                                          in_entry;
  logic   [  CHUNK_W-1:0]                                          in_data;
  logic   [   DATA_W-1:0]                                          in_inv;

  // Sum stage
  logic                                                            sum_valid;
  logic                                                            sum_finish;
  logic                                                            sum_first;
  entry_t                                                          sum_entry;
  logic   [NUM_LANES-1:0][         SquareWidth-1:0]                sum_square;
  logic   [NUM_LANES-1:0][               SUM_W-1:0]                sum_snapshot;
  logic   [   DATA_W-1:0]                                          sum_inv;
  logic   [NUM_LANES-1:0][               SUM_W-1:0]                sum_next;
  logic                                                            in_first;

  // Low square stage
  logic                                                            low_valid;
  logic                                                            low_finish;
  logic                                                            low_first;
  entry_t                                                          low_entry;
  logic   [NUM_LANES-1:0][SquareWidth-LowWidth-1:0]                low_upper;
  logic   [NUM_LANES-1:0]                                          low_carry;
  logic   [NUM_LANES-1:0][               SUM_W-1:0]                low_sum;
  logic   [NUM_LANES-1:0][            LowWidth-1:0]                low_snapshot;
  logic   [   DATA_W-1:0]                                          low_inv;
  logic   [NUM_LANES-1:0][              LowWidth:0]                low_next;

  // High square stage
  logic                                                            high_valid;
  entry_t                                                          high_entry;
  logic   [NUM_LANES-1:0][               SUM_W-1:0]                high_sum;
  logic   [NUM_LANES-1:0][             SUMSQ_W-1:0]                high_sumsq;
  logic   [   DATA_W-1:0]                                          high_inv;
  logic   [NUM_LANES-1:0][           HighWidth-1:0]                high_next;

  // Finish
  logic                                                            serial_mode;
  logic                                                            serial_in_valid;
  logic                                                            serial_rsp_valid;
  entry_t                                                          serial_rsp_entry;
  logic   [  CHUNK_W-1:0]                                          serial_rsp_data;
  logic                                                            serial_rsp_overflow;
  logic                                                            direct_valid;
  entry_t                                                          direct_entry;
  logic   [  CHUNK_W-1:0]                                          direct_data;
  logic                                                            direct_overflow;

  assign serial_mode = (aggregator == AGG_MEAN) || (aggregator == AGG_STD);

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

  // Sum, minimum or maximum, read and written in the same cycle
  assign in_first = !occupied[in_entry];

  always_comb begin
    logic signed [DATA_W-1:0] message;
    logic signed [ SUM_W-1:0] held;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      message = in_data[DATA_W*lane+:DATA_W];
      held = sum_store[in_entry][lane];
      if (in_first) begin
        sum_next[lane] = SUM_W'(message);
      end else begin
        case (aggregator)
          AGG_MIN: sum_next[lane] = (SUM_W'(message) < held) ? SUM_W'(message) : held;
          AGG_MAX: sum_next[lane] = (SUM_W'(message) > held) ? SUM_W'(message) : held;
          default: sum_next[lane] = held + SUM_W'(message);
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else if (in_valid) begin
      occupied[in_entry] <= !in_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_finish) begin
      sum_store[in_entry] <= sum_next;
    end
  end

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
      sum_inv    <= in_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sum_square[lane] <= SquareWidth'($signed(
            in_data[DATA_W*lane+:DATA_W]
        ) * $signed(
            in_data[DATA_W*lane+:DATA_W]
        ));
        sum_snapshot[lane] <= in_first ? '0 : sum_store[in_entry][lane];
      end
    end
  end

  // Low part of the sum of squares
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      low_next[lane] = (sum_first ? '0 : {1'b0, low_store[sum_entry][lane]}) +
          {1'b0, sum_square[lane][LowWidth-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid && !sum_finish) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        low_store[sum_entry][lane] <= low_next[lane][LowWidth-1:0];
      end
    end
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
      low_entry  <= sum_entry;
      low_sum    <= sum_snapshot;
      low_inv    <= sum_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        low_upper[lane]    <= sum_square[lane][SquareWidth-1:LowWidth];
        low_carry[lane]    <= low_next[lane][LowWidth];
        low_snapshot[lane] <= sum_first ? '0 : low_store[sum_entry][lane];
      end
    end
  end

  // High part of the sum of squares
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      high_next[lane] = (low_first ? '0 : high_store[low_entry][lane]) +
          HighWidth'(low_upper[lane]) + HighWidth'(low_carry[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid && !low_finish) begin
      high_store[low_entry] <= high_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_valid <= 1'b0;
    end else begin
      high_valid <= low_valid && low_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid && low_finish) begin
      high_entry <= low_entry;
      high_sum   <= low_sum;
      high_inv   <= low_inv;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        high_sumsq[lane] <= {low_first ? '0 : high_store[low_entry][lane], low_snapshot[lane]};
      end
    end
  end

  // Sum, minimum and maximum finish at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid <= 1'b0;
    end else begin
      direct_valid <= high_valid && !serial_mode;
    end
  end

  always_ff @(posedge clk) begin
    logic [DATA_W:0] lane_result;
    logic            overflow;
    if (high_valid && !serial_mode) begin
      overflow = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (aggregator == AGG_SUM) begin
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

  // Mean and standard deviation finish one lane a cycle
  assign serial_in_valid = high_valid && serial_mode;

  pgn_gather_finish #(
      .DEPTH(SerialDepth)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .deviation(aggregator == AGG_STD),
      .agg_shift(agg_shift),
      .in_valid(serial_in_valid),
      .in_entry(high_entry),
      .in_inv(high_inv),
      .in_sum(high_sum),
      .in_sumsq(high_sumsq),
      .out_valid(serial_rsp_valid),
      .out_entry(serial_rsp_entry),
      .out_data(serial_rsp_data),
      .out_overflow(serial_rsp_overflow)
  );

  // Respond in request order
  assign agg.rsp_valid = direct_valid || serial_rsp_valid;
  assign agg.rsp_node = direct_valid ? direct_entry[LOCAL_W-1:0] : serial_rsp_entry[LOCAL_W-1:0];
  assign agg.rsp_parity = direct_valid ? direct_entry[LOCAL_W] : serial_rsp_entry[LOCAL_W];
  assign agg.rsp_data = direct_valid ? direct_data : serial_rsp_data;
  assign agg.rsp_overflow = direct_valid ? direct_overflow : serial_rsp_overflow;
  assign agg.rsp_sqrt = !direct_valid && (aggregator == AGG_STD);

endmodule
