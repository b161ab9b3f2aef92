// MPU ALU slot

module pgn_mpu_alu
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  op_t           [      MSG_OPS-1:0] msg_ops,
    input  logic          [         PC_W-1:0] msg_len,
    input  op_t           [      UPD_OPS-1:0] upd_ops,
    input  logic          [         PC_W-1:0] upd_len,
    input  operand_bank_t                     bank,
    input  logic                              node_valid,
    input  logic          [      CHUNK_W-1:0] node_piece,
    input  logic          [SCALAR_WORD_W-1:0] node_scalar,
    input  mpu_item_t                         in_item,
    output mpu_item_t                         out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  // Operand fetch and the multiply. The operand fields of the op arrive decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                      op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     execute;
  logic          [  CHUNK_W-1:0]            operand_a;
  logic          [  CHUNK_W-1:0]            operand_b;
  logic          [NUM_LANES-1:0][RAW_W-1:0] raw_next;
  logic          [NUM_LANES-1:0]            pass_next;
  logic          [          5:0]            shift_next;
  mpu_item_t                                fetched;
  operand_bank_t                            slot_bank;
  mpu_item_t                                entered;

  // Compute stage register
  logic                                     compute_valid;
  mpu_item_t                                compute_data;
  mpu_item_t                                compute_item;
  logic                                     compute_write;
  logic          [          1:0]            compute_dst;
  logic          [          5:0]            compute_shift;
  logic          [NUM_LANES-1:0][RAW_W-1:0] compute_raw;
  logic          [NUM_LANES-1:0]            compute_pass;

  // Writeback
  logic          [NUM_LANES-1:0][ DATA_W:0] result;
  logic          [  CHUNK_W-1:0]            result_vector;
  logic                                     result_overflow;
  mpu_item_t                                written;
  logic                                     out_valid;
  mpu_item_t                                out_data;

  assign op = in_item.op;

  // Execute ALU ops only, leaving table ops for the function stage
  assign execute = in_item.valid && !in_item.sqrt && in_item.active && !op_is_table(op.opcode);

  // Select operands, with the node operands of a new item as the register file returns them
  always_comb begin
    slot_bank = bank;
    slot_bank.node_piece = node_piece;
    slot_bank.node_scalar = node_scalar;
  end

  assign operand_a = operand_value(in_item, in_item.select_a, slot_bank);
  assign operand_b = operand_value(in_item, in_item.select_b, slot_bank);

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

  // Raw lane values
  always_comb begin
    logic signed [  DATA_W-1:0] a;
    logic signed [  DATA_W-1:0] b;
    logic signed [  DATA_W-1:0] picked;
    logic signed [    DATA_W:0] sum;
    logic signed [    DATA_W:0] difference;
    logic signed [2*DATA_W-1:0] product;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a = operand_a[DATA_W*lane+:DATA_W];
      b = operand_b[DATA_W*lane+:DATA_W];
      picked = operand_a[DATA_W*op.imm[3:0]+:DATA_W];
      sum = a + b;
      difference = a - b;
      product = a * b;
      pass_next[lane] = 1'b0;
      case (op.opcode)
        OP_ADD: raw_next[lane] = RAW_W'(sum);
        OP_SUB: raw_next[lane] = RAW_W'(difference);
        OP_MUL: raw_next[lane] = RAW_W'(product);
        OP_SHR: raw_next[lane] = RAW_W'(a);
        OP_SHL: begin
          if (op.imm >= 6'd16) begin
            raw_next[lane] = (a == 0) ? '0 : {a[DATA_W-1], {(RAW_W - 1) {~a[DATA_W-1]}}};
          end else begin
            raw_next[lane] = RAW_W'(a) <<< op.imm;
          end
        end
        OP_LRELU: begin
          pass_next[lane] = !a[DATA_W-1];
          raw_next[lane]  = a[DATA_W-1] ? RAW_W'(product) : RAW_W'(a);
        end
        OP_RELU: begin
          pass_next[lane] = 1'b1;
          raw_next[lane]  = a[DATA_W-1] ? '0 : RAW_W'(a);
        end
        OP_MIN: begin
          pass_next[lane] = 1'b1;
          raw_next[lane]  = (a < b) ? RAW_W'(a) : RAW_W'(b);
        end
        OP_MAX: begin
          pass_next[lane] = 1'b1;
          raw_next[lane]  = (a > b) ? RAW_W'(a) : RAW_W'(b);
        end
        OP_BCAST: begin
          pass_next[lane] = 1'b1;
          raw_next[lane]  = RAW_W'(picked);
        end
        default: begin
          pass_next[lane] = 1'b1;
          raw_next[lane]  = RAW_W'(a);
        end
      endcase
    end
  end

  // Products and right shifts round at the op's shift. Sums and left shifts only
  // saturate, which is rounding at a shift of zero.
  assign shift_next = ((op.opcode == OP_MUL) || (op.opcode == OP_SHR) ||
                       (op.opcode == OP_LRELU)) ? op.imm : '0;

  // Advance the program counter and capture scalar writes
  always_comb begin
    fetched = entered;
    if (execute) begin
      fetched.pc = in_item.pc + 1'b1;
      if (op.opcode == OP_SCW && in_item.update && !in_item.pool) begin
        fetched.scw = 1'b1;
        for (int index = 0; index < SCALARS; index++) begin
          if (op.imm[1:0] == 2'(index)) begin
            fetched.scalar[DATA_W*index+:DATA_W] = operand_a[DATA_W*op.imm[5:2]+:DATA_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compute_valid <= 1'b0;
    end else begin
      compute_valid <= in_item.valid;
    end
  end

  always_ff @(posedge clk) begin
    compute_data  <= fetched;
    compute_write <= execute && op_writes_temp(op.opcode);
    compute_dst   <= op.dst;
    compute_shift <= shift_next;
    compute_raw   <= raw_next;
    compute_pass  <= pass_next;
  end

  always_comb begin
    compute_item = compute_data;
    compute_item.valid = compute_valid;
  end

  // Round and saturate each lane, or pass it
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (compute_pass[lane]) begin
        result[lane] = {1'b0, compute_raw[lane][DATA_W-1:0]};
      end else begin
        result[lane] = round_sat(compute_raw[lane], compute_shift);
      end
    end
  end

  always_comb begin
    result_overflow = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      result_vector[DATA_W*lane+:DATA_W] = result[lane][DATA_W-1:0];
      result_overflow |= result[lane][DATA_W];
    end
  end

  // Write the destination temporary, and look up the next slot's op
  always_comb begin
    written = with_op(compute_item, msg_ops, msg_len, upd_ops, upd_len);
    if (compute_write) begin
      for (int temp = 0; temp < 4; temp++) begin
        if (compute_dst == 2'(temp)) written.temps[temp] = result_vector;
      end
      written.overflow = compute_item.overflow || result_overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= compute_valid;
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
