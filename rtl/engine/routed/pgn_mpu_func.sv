// MPU function stage

module pgn_mpu_func
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
  import pgn_func_table_pkg::*;
#(
    parameter int unsigned CARRIER = FUNC_LATENCY + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        advance,
    output logic                        hold,
    input  logic          [MSG_OPS-1:0] msg_uniform,
    input  logic          [UPD_OPS-1:0] upd_uniform,
    input  operand_bank_t               bank,
    input  mpu_item_t                   in_item,
    output mpu_item_t                   out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam logic [2:0] TargetX = 3'd4;

  typedef struct packed {
    logic                 execute;
    logic                 uniform;
    logic [2:0]           target;
    logic [FUNC_ID_W-1:0] id;
    logic [LANE_W:0]      received;
    logic                 overflow;
    logic [CHUNK_W-1:0]   result;
  } func_state_t;

  // Function unit result
  logic                                      unit_valid;
  logic signed [    DATA_W-1:0]              unit_y;
  logic                                      unit_overflow;
  logic        [FUNC_TAG_W-1:0]              unit_tag;

  // Entry stage, which feeds the function unit. Operand B of a table op is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                       op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  OPERANDS-1:0][CHUNK_W-1:0] sources;
  logic                                      uniform_next;
  func_state_t                               entry_next;
  func_e                                     entry_func_next;
  logic        [   CHUNK_W-1:0]              entry_operand_next;
  logic        [ FUNC_ID_W-1:0]              next_id;

  logic                                      entry_valid;
  mpu_item_t                                 entry_item;
  func_state_t                               entry_state;
  func_e                                     entry_func;
  logic        [   CHUNK_W-1:0]              entry_operand;
  logic        [      LANE_W:0]              entry_fed;
  logic        [      LANE_W:0]              entry_needed;
  logic                                      feed;

  // Carrier stages that cover the function unit latency
  logic        [   CARRIER-1:0]              carrier_valid;
  mpu_item_t                                 carrier_item       [CARRIER];
  func_state_t                               carrier_state      [CARRIER];

  // Write one returning result into a waiting item
  function automatic func_state_t patch(input func_state_t state, input logic valid,
                                        input logic result_valid, input logic [FUNC_TAG_W-1:0] tag,
                                        input logic [DATA_W-1:0] y, input logic y_overflow);
    func_state_t next;
    next = state;
    if (valid && state.execute && result_valid && tag[FUNC_TAG_W-1-:FUNC_ID_W] == state.id) begin
      if (state.uniform) begin
        next.result = {NUM_LANES{y}};
      end else begin
        next.result[DATA_W*tag[LANE_W-1:0]+:DATA_W] = y;
      end
      next.received = state.received + 1'b1;
      next.overflow = state.overflow || y_overflow;
    end
    return next;
  endfunction

  // Decode the incoming item
  assign op = in_item.op;
  assign sources = operand_sources(in_item, op.imm[1:0], bank);

  always_comb begin
    uniform_next = 1'b0;
    if (in_item.update) begin
      if (in_item.pc < PC_W'(UPD_OPS)) begin
        uniform_next = upd_uniform[in_item.pc];
      end
    end else if (in_item.pc < PC_W'(MSG_OPS)) begin
      uniform_next = msg_uniform[in_item.pc[$clog2(MSG_OPS)-1:0]];
    end
  end

  always_comb begin
    entry_next = '0;
    entry_next.id = next_id;
    entry_func_next = FUNC_SQRT;
    entry_operand_next = in_item.x;
    if (in_item.valid && in_item.sqrt) begin
      entry_next.execute = 1'b1;
      entry_next.target  = TargetX;
    end else if (in_item.valid && in_item.active && op_is_table(op.opcode)) begin
      entry_next.execute = 1'b1;
      entry_next.uniform = uniform_next;
      entry_next.target = {1'b0, op.dst};
      entry_func_next = func_e'(op.opcode[1:0] - 2'd3);
      entry_operand_next = sources[op.src_a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      next_id     <= '0;
    end else if (advance) begin
      entry_valid <= in_item.valid;
      next_id     <= next_id + 1'b1;
    end
  end

  // Feed one lane a cycle, or lane 0 alone for a lane-uniform operand
  assign entry_needed = entry_state.uniform ? (LANE_W + 1)'(1) : (LANE_W + 1)'(NUM_LANES);
  assign feed = entry_valid && entry_state.execute && (entry_fed < entry_needed);
  assign hold = feed && (entry_fed + 1'b1 < entry_needed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_fed <= '0;
    end else if (advance) begin
      entry_fed <= '0;
    end else if (feed) begin
      entry_fed <= entry_fed + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      entry_item    <= in_item;
      entry_state   <= entry_next;
      entry_func    <= entry_func_next;
      entry_operand <= entry_operand_next;
    end else begin
      entry_state <= patch(entry_state, entry_valid, unit_valid, unit_tag, unit_y, unit_overflow);
    end
  end

  pgn_func_unit #(
      .TAG_WIDTH(FUNC_TAG_W)
  ) u_func (
      .clk(clk),
      .rst_n(rst_n),
      .advance(1'b1),
      .in_valid(feed),
      .in_func(entry_func),
      .in_x(entry_operand[DATA_W*entry_fed[LANE_W-1:0]+:DATA_W]),
      .in_tag({entry_state.id, entry_fed[LANE_W-1:0]}),
      .out_valid(unit_valid),
      .out_y(unit_y),
      .out_overflow(unit_overflow),
      .out_tag(unit_tag)
  );

  // Carry the items while their results return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_valid <= '0;
    end else if (advance) begin
      carrier_valid <= {carrier_valid[CARRIER-2:0], entry_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      carrier_item[0] <= entry_item;
      carrier_state[0] <= patch(
          entry_state, entry_valid, unit_valid, unit_tag, unit_y, unit_overflow
      );
      for (int stage = 1; stage < CARRIER; stage++) begin
        carrier_item[stage] <= carrier_item[stage-1];
        carrier_state[stage] <= patch(
            carrier_state[stage-1],
            carrier_valid[stage-1],
            unit_valid,
            unit_tag,
            unit_y,
            unit_overflow
        );
      end
    end else begin
      for (int stage = 0; stage < CARRIER; stage++) begin
        carrier_state[stage] <= patch(carrier_state[stage], carrier_valid[stage], unit_valid,
                                      unit_tag, unit_y, unit_overflow);
      end
    end
  end

  // Merge the result into the leaving item
  // The id and lane count of the last stage are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  func_state_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  assign last = carrier_state[CARRIER-1];

  always_comb begin
    out_item = carrier_item[CARRIER-1];
    out_item.valid = carrier_valid[CARRIER-1];
    if (last.execute) begin
      if (last.target == TargetX) begin
        out_item.x    = last.result;
        out_item.sqrt = 1'b0;
      end else begin
        out_item.temps[last.target[1:0]] = last.result;
        out_item.pc = carrier_item[CARRIER-1].pc + 1'b1;
      end
      out_item.overflow = carrier_item[CARRIER-1].overflow || last.overflow;
    end
  end

endmodule
