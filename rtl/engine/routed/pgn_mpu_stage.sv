// MPU function stage

module pgn_mpu_stage
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
  import pgn_func_table_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  op_t           [      MSG_OPS-1:0] msg_ops,
    input  logic          [         PC_W-1:0] msg_len,
    input  logic          [      MSG_OPS-1:0] msg_uniform,
    input  op_t           [      UPD_OPS-1:0] upd_ops,
    input  logic          [         PC_W-1:0] upd_len,
    input  logic          [      UPD_OPS-1:0] upd_uniform,
    input  operand_bank_t                     bank,
    input  logic                              node_valid,
    input  logic          [      CHUNK_W-1:0] node_piece,
    input  logic          [SCALAR_WORD_W-1:0] node_scalar,
    output logic          [       OP_SLOTS:0] stage_at,
    input  mpu_item_t                         in_item,
    output mpu_item_t                         out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam int unsigned Depth = FUNC_LATENCY;

  // Place in the ring
  logic                             msg_stage;
  logic                             upd_stage;
  logic          [   PC_W-1:0]      stage_pc;
  logic          [ OP_SLOTS:0]      stage_next;

  // Operand B of a table op is not read
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                              op;
  logic          [CHUNK_W-1:0]      operand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             execute;
  operand_bank_t                    stage_bank;
  mpu_item_t                        entered;

  // Items beside the function unit, one place for each of its stages
  logic          [  Depth-1:0]      delay_valid;
  mpu_item_t                        delay_item    [Depth];
  logic          [  Depth-1:0]      delay_execute;
  logic          [  Depth-1:0][1:0] delay_dst;

  // Function unit results. Results keep item order, so the tag and the valid bit are
  // read by the checker only.
  logic signed   [ DATA_W-1:0]      unit_y;
  logic                             unit_overflow;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             unit_valid;
  logic          [        0:0]      unit_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Merged result
  mpu_item_t                        finished;
  mpu_item_t                        written;
  logic                             out_valid;
  mpu_item_t                        out_data;

  // Find the first lane-uniform table op, of the messages if they have one
  always_comb begin
    msg_stage = 1'b0;
    upd_stage = 1'b0;
    stage_pc  = '0;
    for (int pc = UPD_OPS - 1; pc >= 0; pc--) begin
      if ((PC_W'(pc) < upd_len) && op_is_table(upd_ops[pc].opcode) && upd_uniform[pc]) begin
        upd_stage = 1'b1;
        stage_pc  = PC_W'(pc);
      end
    end
    for (int pc = MSG_OPS - 1; pc >= 0; pc--) begin
      if ((PC_W'(pc) < msg_len) && op_is_table(msg_ops[pc].opcode) && msg_uniform[pc]) begin
        msg_stage = 1'b1;
        stage_pc  = PC_W'(pc);
      end
    end
  end

  // Place the stage where that op falls on an item's first trip, or on the trip it reaches
  // the op after four ALU ops a trip, so that a sequence of four ALU ops and the table op
  // makes one trip
  always_comb begin
    logic [PC_W-1:0] place;
    place = stage_pc;
    if (place > PC_W'(2 * OP_SLOTS)) begin
      place = place - PC_W'(2 * OP_SLOTS);
    end else if (place > PC_W'(OP_SLOTS)) begin
      place = place - PC_W'(OP_SLOTS);
    end
    for (int slot = 0; slot <= OP_SLOTS; slot++) begin
      stage_next[slot] = (msg_stage || upd_stage) && (place == PC_W'(slot));
    end
  end

  // Switch the stage with the pass settings, which change only while the MPU is empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_at <= '0;
    end else begin
      stage_at <= stage_next;
    end
  end

  assign op = in_item.op;

  // Take lane-uniform table ops only, and leave every other op for the slots or the side queue
  assign execute = in_item.valid && !in_item.sqrt && in_item.active && op_is_table(
      op.opcode
  ) && op_uniform(
      in_item, msg_uniform, upd_uniform
  );

  // Select operand A, with the node operands of a new item as the register file returns them
  always_comb begin
    stage_bank = bank;
    stage_bank.node_piece = node_piece;
    stage_bank.node_scalar = node_scalar;
  end

  assign operand = operand_value(in_item, in_item.select_a, stage_bank);

  // A new item keeps its node operands from here on, and an update item its scalar word
  always_comb begin
    entered = in_item;
    if (node_valid) begin
      entered.dst = node_piece;
      entered.dsc = node_scalar;
      if (in_item.update) begin
        entered.scalar = node_scalar;
      end
    end
  end

  // Evaluate lane 0, which holds the value of every lane
  pgn_func_unit #(
      .TAG_WIDTH(1)
  ) u_func (
      .clk(clk),
      .rst_n(rst_n),
      .advance(1'b1),
      .in_valid(execute),
      .in_func(func_e'(op.opcode[1:0] - 2'd3)),
      .in_x(operand[DATA_W-1:0]),
      .in_tag(1'b0),
      .out_valid(unit_valid),
      .out_y(unit_y),
      .out_overflow(unit_overflow),
      .out_tag(unit_tag)
  );

  // Carry every item beside the unit, whether or not it uses it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[Depth-2:0], in_item.valid};
    end
  end

  always_ff @(posedge clk) begin
    delay_item[0]    <= entered;
    delay_execute[0] <= execute;
    delay_dst[0]     <= op.dst;
    for (int place = 1; place < Depth; place++) begin
      delay_item[place]    <= delay_item[place-1];
      delay_execute[place] <= delay_execute[place-1];
      delay_dst[place]     <= delay_dst[place-1];
    end
  end

  // Broadcast the result into the destination temporary and look up the next op
  always_comb begin
    finished = delay_item[Depth-1];
    finished.valid = delay_valid[Depth-1];
    if (delay_execute[Depth-1]) begin
      finished.pc = delay_item[Depth-1].pc + 1'b1;
      for (int temp = 0; temp < 4; temp++) begin
        if (delay_dst[Depth-1] == 2'(temp)) finished.temps[temp] = {NUM_LANES{unit_y}};
      end
      finished.overflow = delay_item[Depth-1].overflow || unit_overflow;
    end
    written = with_op(finished, msg_ops, msg_len, upd_ops, upd_len);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= delay_valid[Depth-1];
    end
  end

  always_ff @(posedge clk) begin
    out_data <= written;
  end

  always_comb begin
    out_item = out_data;
    out_item.valid = out_valid;
  end

endmodule
