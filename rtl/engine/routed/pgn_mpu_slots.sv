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
    input  logic          [       OP_SLOTS:0] stage_at,
    output mpu_item_t                         stage_in,
    input  mpu_item_t                         stage_out,
    input  mpu_item_t                         in_item,
    output mpu_item_t                         out_item
);

  // Kept free of parameters, interface ports and bound checkers, so that a simulator
  // build can compile the slots once as a block of their own
  /* verilator no_inline_module */

  mpu_item_t chain  [OP_SLOTS+1];
  mpu_item_t slot_in[OP_SLOTS+1];

  assign chain[0] = in_item;

  // Splice the function stage in ahead of the slot that stage_at names, or ahead of the
  // exit. The place changes only while the MPU is empty, so no two items meet here.
  always_comb begin
    stage_in = '0;
    for (int place = 0; place <= OP_SLOTS; place++) begin
      stage_in |= stage_at[place] ? chain[place] : '0;
      slot_in[place] = stage_at[place] ? stage_out : chain[place];
    end
  end

  // Give only the first slot the node operands of a new item, unless the stage took them
  for (genvar slot = 0; slot < OP_SLOTS; slot++) begin : g_slot
    pgn_mpu_alu u_alu (
        .clk(clk),
        .rst_n(rst_n),
        .msg_ops(msg_ops),
        .msg_len(msg_len),
        .upd_ops(upd_ops),
        .upd_len(upd_len),
        .bank(bank),
        .node_valid((slot == 0) && node_valid && !stage_at[0]),
        .node_piece((slot == 0) ? node_piece : '0),
        .node_scalar((slot == 0) ? node_scalar : '0),
        .in_item(slot_in[slot]),
        .out_item(chain[slot+1])
    );
  end

  assign out_item = slot_in[OP_SLOTS];

endmodule
