// MPU ALU slot

module pgn_mpu_alu
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  op_t           [MSG_OPS-1:0] msg_ops,
    input  logic          [   PC_W-1:0] msg_len,
    input  op_t           [UPD_OPS-1:0] upd_ops,
    input  logic          [   PC_W-1:0] upd_len,
    input  operand_bank_t               bank,
    input  mpu_item_t                   in_item,
    output mpu_item_t                   out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  // Operand fetch and the multiply. The operand fields of the op arrive decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                  op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 execute;
  logic      [  CHUNK_W-1:0]            operand_a;
  logic      [  CHUNK_W-1:0]            operand_b;
  logic      [NUM_LANES-1:0][RAW_W-1:0] raw_next;
  logic      [NUM_LANES-1:0]            round_next;
  mpu_item_t                            fetched;

  // Compute stage register
  logic                                 compute_valid;
  mpu_item_t                            compute_data;
  mpu_item_t                            compute_item;
  logic                                 compute_execute;
  opcode_e                              compute_opcode;
  logic      [          1:0]            compute_dst;
  logic      [          5:0]            compute_imm;
  logic      [NUM_LANES-1:0][RAW_W-1:0] compute_raw;
  logic      [NUM_LANES-1:0]            compute_round;

  // Writeback
  logic      [NUM_LANES-1:0][ DATA_W:0] result;
  logic      [  CHUNK_W-1:0]            result_vector;
  logic                                 result_overflow;
  mpu_item_t                            written;
  logic                                 out_valid;
  mpu_item_t                            out_data;

  assign op = in_item.op;

  // Execute ALU ops only, leaving table ops for the function stage
  assign execute = in_item.valid && !in_item.sqrt && in_item.active && !op_is_table(op.opcode);

  assign operand_a = operand_value(in_item, in_item.select_a, bank);
  assign operand_b = operand_value(in_item, in_item.select_b, bank);

  // Raw lane values
  always_comb begin
    logic signed [DATA_W-1:0] a;
    logic signed [DATA_W-1:0] b;
    logic signed [DATA_W-1:0] picked;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a = operand_a[DATA_W*lane+:DATA_W];
      b = operand_b[DATA_W*lane+:DATA_W];
      picked = operand_a[DATA_W*op.imm[3:0]+:DATA_W];
      round_next[lane] = 1'b0;
      case (op.opcode)
        OP_ADD:   raw_next[lane] = RAW_W'(a) + RAW_W'(b);
        OP_SUB:   raw_next[lane] = RAW_W'(a) - RAW_W'(b);
        OP_MUL:   raw_next[lane] = RAW_W'(a * b);
        OP_LRELU: begin
          round_next[lane] = a[DATA_W-1];
          raw_next[lane]   = a[DATA_W-1] ? RAW_W'(a * b) : RAW_W'(a);
        end
        OP_RELU:  raw_next[lane] = a[DATA_W-1] ? '0 : RAW_W'(a);
        OP_MIN:   raw_next[lane] = (a < b) ? RAW_W'(a) : RAW_W'(b);
        OP_MAX:   raw_next[lane] = (a > b) ? RAW_W'(a) : RAW_W'(b);
        OP_BCAST: raw_next[lane] = RAW_W'(picked);
        default:  raw_next[lane] = RAW_W'(a);
      endcase
    end
  end

  // Advance the program counter and capture scalar writes
  always_comb begin
    fetched = in_item;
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
    compute_data <= fetched;
    compute_execute <= execute;
    compute_opcode <= op.opcode;
    compute_dst <= op.dst;
    compute_imm <= op.imm;
    compute_raw <= raw_next;
    compute_round <= round_next;
  end

  always_comb begin
    compute_item = compute_data;
    compute_item.valid = compute_valid;
  end

  // Round, saturate or shift each lane
  always_comb begin
    logic signed [ RAW_W-1:0] shifted;
    logic signed [DATA_W-1:0] value;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      value = compute_raw[lane][DATA_W-1:0];
      if (compute_imm >= 6'd16) begin
        shifted = (value == 0) ? '0 : {value[DATA_W-1], {(RAW_W - 1) {~value[DATA_W-1]}}};
      end else begin
        shifted = RAW_W'(value) <<< compute_imm;
      end
      case (compute_opcode)
        OP_MUL, OP_SHR: result[lane] = round_sat(compute_raw[lane], compute_imm);
        OP_LRELU: begin
          if (compute_round[lane]) begin
            result[lane] = round_sat(compute_raw[lane], compute_imm);
          end else begin
            result[lane] = {1'b0, value};
          end
        end
        OP_ADD, OP_SUB: result[lane] = saturate(compute_raw[lane]);
        OP_SHL: result[lane] = saturate(shifted);
        default: result[lane] = {1'b0, value};
      endcase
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
    if (compute_execute && op_writes_temp(compute_opcode)) begin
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
