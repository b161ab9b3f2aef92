// Feature memory queue properties

module fv_fbuf_queue #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             pop,
    input logic             mark
);

  localparam int unsigned Capacity = 2;
  localparam int unsigned OccupancyWidth = 2;

  logic                                 in_ready;
  logic [               1:0]            valid;
  logic [               1:0][WIDTH-1:0] entry;
  logic                                 push;
  logic                                 take;
  logic [OccupancyWidth-1:0]            occupancy;
  logic                                 marked;
  logic [         WIDTH-1:0]            marked_data;
  logic [OccupancyWidth-1:0]            ahead;
  // Starts low in a proof, and the first reset sets it
  logic                                 started = 1'b0;

  pgn_feature_buf_queue #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .pop(pop),
      .valid(valid),
      .entry(entry)
  );

  assign push = in_valid && in_ready;
  assign take = pop && valid[0];

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Count the entries held and follow one marked entry to the head. A clear drops
  // everything, the request taken in its cycle included.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      occupancy <= '0;
      marked    <= 1'b0;
      ahead     <= '0;
    end else begin
      occupancy <= occupancy + OccupancyWidth'(push) - OccupancyWidth'(take);
      if (marked && take) begin
        if (ahead == '0) begin
          marked <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end else if (!marked && mark && push) begin
        marked      <= 1'b1;
        marked_data <= in_data;
        ahead       <= occupancy - OccupancyWidth'(take);
      end
    end
  end

  // The marked entry reaches the head after those ahead of it, with its own data
  a_order_and_data :
  assert property (@(posedge clk) !started || !rst_n || !(marked && ahead == '0) ||
                   (valid[0] && (entry[0] == marked_data)));

  // The valid places match the entries held, head first
  a_occupancy :
  assert property (@(posedge clk) !started || !rst_n ||
                   (valid == ((occupancy == 2'd2) ? 2'b11 : (occupancy == 2'd1) ? 2'b01 : 2'b00)));

  // No entry beyond the capacity, and ready whenever there is room
  a_capacity :
  assert property (@(posedge clk) !started || !rst_n || (occupancy <= Capacity));
  a_ready_when_room :
  assert property (@(posedge clk) !started || !rst_n || (occupancy == Capacity) || in_ready);

  // Nothing is taken in reset
  a_reset_not_ready :
  assert property (@(posedge clk) !started || rst_n || !in_ready);

endmodule
