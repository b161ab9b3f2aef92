// MPU function stage

module pgn_mpu_table
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
  import pgn_func_table_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  operand_bank_t bank,
    input  mpu_item_t     in_item,
    output mpu_item_t     out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam logic [2:0] TargetX = 3'd4;
  localparam int unsigned Stages = FUNC_LATENCY;

  typedef struct packed {
    logic       table_op;
    logic [2:0] target;
  } table_state_t;

  // Table op of the arriving item
  logic                                     table_op;
  func_e                                    func;
  table_state_t                             in_state;
  logic         [  CHUNK_W-1:0]             operand;

  // Items beside the function units
  logic         [   Stages-1:0]             stage_valid;
  mpu_item_t    [   Stages-1:0]             stage_item;
  table_state_t [   Stages-1:0]             stage_state;

  // Lane results. The valid bits are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NUM_LANES-1:0]             lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_LANES-1:0][DATA_W-1:0] lane_y;
  logic         [NUM_LANES-1:0]             lane_overflow;

  // Decode the table op. A square root of an aggregate replaces x, and any other table
  // op writes its destination temporary.
  assign table_op = in_item.valid && (in_item.sqrt || (in_item.active && op_is_table(
      in_item.op.opcode
  )));

  always_comb begin
    in_state.table_op = table_op;
    in_state.target = TargetX;
    func = FUNC_SQRT;
    operand = in_item.x;
    if (!in_item.sqrt) begin
      in_state.target = {1'b0, in_item.op.dst};
      func = func_e'(in_item.op.opcode[1:0] - 2'd3);
      operand = operand_value(in_item, in_item.select_a, bank);
    end
  end

  // Evaluate every lane at once
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    /* verilator lint_off PINCONNECTEMPTY */
    pgn_func_unit #(
        .TAG_WIDTH(1)
    ) u_func (
        .clk         (clk),
        .rst_n       (rst_n),
        .advance     (1'b1),
        .in_valid    (table_op),
        .in_func     (func),
        .in_x        (operand[lane*DATA_W+:DATA_W]),
        .in_tag      (1'b0),
        .out_valid   (lane_valid[lane]),
        .out_y       (lane_y[lane]),
        .out_overflow(lane_overflow[lane]),
        .out_tag     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Carry each item for the units' latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], in_item.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_item  <= {stage_item[Stages-2:0], in_item};
    stage_state <= {stage_state[Stages-2:0], in_state};
  end

  // Merge the results into the leaving item
  always_comb begin
    out_item = stage_item[Stages-1];
    out_item.valid = stage_valid[Stages-1];
    if (stage_state[Stages-1].table_op) begin
      if (stage_state[Stages-1].target == TargetX) begin
        out_item.x    = lane_y;
        out_item.sqrt = 1'b0;
      end else begin
        out_item.temps[stage_state[Stages-1].target[1:0]] = lane_y;
        out_item.pc = stage_item[Stages-1].pc + 1'b1;
      end
      out_item.overflow = stage_item[Stages-1].overflow || (lane_overflow != '0);
    end
  end

endmodule
