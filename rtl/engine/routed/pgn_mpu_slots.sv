// MPU ALU slots in series

module pgn_mpu_slots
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

  // Kept free of parameters, interface ports and bound checkers, so that a simulator
  // build can compile the slots once as a block of their own
  /* verilator no_inline_module */

  mpu_item_t slot_in[OP_SLOTS+1];

  assign slot_in[0] = in_item;

  // Give only the first slot the node operands of a new item
  for (genvar slot = 0; slot < OP_SLOTS; slot++) begin : g_slot
    pgn_mpu_alu u_alu (
        .clk(clk),
        .rst_n(rst_n),
        .msg_ops(msg_ops),
        .msg_len(msg_len),
        .upd_ops(upd_ops),
        .upd_len(upd_len),
        .bank(bank),
        .node_valid((slot == 0) && node_valid),
        .node_piece((slot == 0) ? node_piece : '0),
        .node_scalar((slot == 0) ? node_scalar : '0),
        .in_item(slot_in[slot]),
        .out_item(slot_in[slot+1])
    );
  end

  assign out_item = slot_in[OP_SLOTS];

endmodule
