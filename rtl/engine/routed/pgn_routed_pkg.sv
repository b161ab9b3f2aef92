// Routed block definitions

package pgn_routed_pkg;
  import pgn_pkg::*;

  // Local node number of an item, wide enough for the fewest MPUs of a build
  localparam int unsigned ITEM_NODE_W = $clog2(MAX_NODES / MIN_MPUS);

  // ALU slots in series in each MPU
  localparam int unsigned OP_SLOTS = 4;

  // Queues and counters
  localparam int unsigned MPU_QUEUE_DEPTH = 8;
  localparam int unsigned UPDATE_DEPTH = 8;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned SIDE_W = $clog2(SIDE_DEPTH);
  localparam int unsigned OUTSTANDING_W = EDGE_COUNT_W + 1;
  localparam int unsigned PC_W = $clog2(UPD_OPS + 1);
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned FUNC_ID_W = 4;
  localparam int unsigned FUNC_TAG_W = FUNC_ID_W + LANE_W;

  // Raw lane result before rounding: a 16x16 product or a 17-bit sum
  localparam int unsigned RAW_W = 2 * DATA_W + 2;

  // One-hot operand selects. An item carries them decoded for its next op, with the
  // parity, round and graph already applied, so that an ALU slot starts its operand
  // multiplexer at registers. No bit set selects zero. An item that has just entered
  // selects its node operands as the register file returns them (SEL_NODE_DST and
  // SEL_NODE_DSC) rather than from its own fields.
  localparam int unsigned SELECTS = 31 + EDGE_ROUNDS;
  localparam int unsigned SEL_T0 = 0;
  localparam int unsigned SEL_X = 4;
  localparam int unsigned SEL_DST = 5;
  localparam int unsigned SEL_EDGE = 6;
  localparam int unsigned SEL_SCALAR = SEL_EDGE + EDGE_ROUNDS;
  localparam int unsigned SEL_DSC = SEL_SCALAR + 4;
  localparam int unsigned SEL_GVEC = SEL_DSC + 4;
  localparam int unsigned SEL_CONST = SEL_GVEC + 4;
  localparam int unsigned SEL_NODE_DST = SEL_CONST + 8;
  localparam int unsigned SEL_NODE_DSC = SEL_NODE_DST + 1;

  // Route stage kinds
  typedef enum logic [1:0] {
    MODE_ROUTED = 2'd0,
    MODE_BYPASS = 2'd1,
    MODE_POOL   = 2'd2
  } route_mode_e;

  // Decoded pass as the scatter sees it
  typedef struct packed {
    route_mode_e                mode;
    logic [CHUNK_IDX_W:0]       num_chunks;
    logic [MAX_NODES-1:0]       node_live;
    logic [GRAPHS_PER_WAVE-1:0] graph_live;
    logic                       table_buf;
    logic                       slot_buf;
    logic                       gvec_buf;
    logic [5:0]                 edge_chunk;
    logic [FEAT_ADDR_W-1:0]     src_base;
    logic [FEAT_ADDR_W-1:0]     dst_base;
    logic [2:0]                 wpn;
    logic                       need_src;
    logic                       need_ssc;
    logic                       need_dst;
    logic                       need_dsc;
    logic                       need_gvec;
    logic                       staged;
    logic                       stage_src;
    logic                       stage_dst;
  } scatter_cfg_t;

  // Decoded pass as the MPUs see it
  typedef struct packed {
    route_mode_e             mode;
    logic [NODE_COUNT_W-1:0] split;
    logic [7:0]              out_width;
    logic [FEAT_ADDR_W-1:0]  out_base;
    logic [2:0]              wpn;
    logic                    gvec_buf;
    agg_e                    aggregator;
    op_t [MSG_OPS-1:0]       msg_ops;
    logic [PC_W-1:0]         msg_len;
    logic [MSG_OPS-1:0]      msg_uniform;
    op_t [UPD_OPS-1:0]       upd_ops;
    logic [PC_W-1:0]         upd_len;
    logic [UPD_OPS-1:0]      upd_uniform;
  } mpu_cfg_t;

  // Item travelling round the MPU pipeline. The op at its program counter is looked up one
  // stage ahead, so that a slot goes from registers to the operand select and the multiply.
  // The destination piece and scalar word are read once at entry and travel with the item.
  typedef struct packed {
    logic                     valid;
    logic                     update;
    logic [ITEM_NODE_W-1:0]   node;
    logic                     parity;
    logic [EDGE_ROUND_W-1:0]  round;
    logic                     graph;
    logic [PC_W-1:0]          pc;
    logic                     active;
    op_t                      op;
    logic [SELECTS-1:0]       select_a;
    logic [SELECTS-1:0]       select_b;
    logic                     sqrt;
    logic                     overflow;
    logic                     scw;
    logic                     credit;
    logic                     pool;
    logic [SCALAR_WORD_W-1:0] scalar;
    logic [SCALAR_WORD_W-1:0] dsc;
    logic [CHUNK_W-1:0]       dst;
    logic [CHUNK_W-1:0]       x;
    logic [3:0][CHUNK_W-1:0]  temps;
  } mpu_item_t;

  // Update result on its way to the feature memory or the graph vector store
  typedef struct packed {
    logic                     parity;
    logic                     pool;
    logic                     scw;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [NODE_W-1:0]        node;
    logic [FEAT_ADDR_W-1:0]   addr;
    logic [CHUNK_W-1:0]       data;
    logic [SCALAR_WORD_W-1:0] scalar;
  } out_entry_t;

  // Operands shared by every item: edge pieces by round, graph vectors and constants
  typedef struct packed {
    logic [CHUNK_W-1:0]                           node_piece;
    logic [SCALAR_WORD_W-1:0]                     node_scalar;
    logic [EDGE_ROUNDS-1:0][CHUNK_W-1:0]          edge_piece;
    logic [1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec;
    logic [1:0][CONST_VECTORS-1:0][CHUNK_W-1:0]   consts;
  } operand_bank_t;

  // Opcode classes
  function automatic logic op_is_table(input opcode_e opcode);
    return (opcode == OP_EXP) || (opcode == OP_LOG) || (opcode == OP_SQRT) || (opcode == OP_RECIP);
  endfunction

  // Lane-uniform operand of the op at an item's program counter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_uniform(input mpu_item_t item, input logic [MSG_OPS-1:0] msg_uniform,
                                      input logic [UPD_OPS-1:0] upd_uniform);
    if (item.update) begin
      return (item.pc < PC_W'(UPD_OPS)) && upd_uniform[item.pc];
    end
    return (item.pc < PC_W'(MSG_OPS)) && msg_uniform[item.pc[$clog2(MSG_OPS)-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic op_reads_a(input opcode_e opcode);
    return opcode != OP_NOP;
  endfunction

  function automatic logic op_reads_b(input opcode_e opcode);
    return (opcode == OP_ADD) || (opcode == OP_SUB) || (opcode == OP_MUL) ||
        (opcode == OP_LRELU) || (opcode == OP_MIN) || (opcode == OP_MAX);
  endfunction

  function automatic logic op_writes_temp(input opcode_e opcode);
    return (opcode != OP_NOP) && (opcode != OP_SCW);
  endfunction

  function automatic logic operand_is_uniform(input operand_e operand);
    return (operand == OPD_SSC) || (operand == OPD_DSC) || (operand == OPD_ZERO);
  endfunction

  // Round half to even of value >> shift and saturate to INT16, with the overflow flag
  // in the top bit. Shifts past RAW_W give the same result as RAW_W + 1. Only the low
  // 16 bits of the shifted value are formed. The range check asks whether the bits above
  // them all equal the sign, with masks that depend on the shift alone, so that lanes
  // sharing a shift share the masks.
  function automatic logic [DATA_W:0] round_sat(input logic signed [RAW_W-1:0] value,
                                                input logic [5:0] shift);
    logic [5:0] clamped;
    logic signed [RAW_W:0] extended;
    logic [RAW_W:0] half;
    logic [RAW_W:0] below;
    logic [RAW_W:0] above;
    logic [DATA_W-1:0] window;
    logic sign;
    logic upper_uniform;
    logic round_bit;
    logic sticky;
    logic increment;
    logic low_full;
    logic [DATA_W-1:0] low;
    clamped = (shift > 6'(RAW_W)) ? 6'(RAW_W + 1) : shift;
    extended = (RAW_W + 1)'(value);
    sign = extended[RAW_W];

    // Masks of the shift
    half = (clamped == 0) ? '0 : (RAW_W + 1)'(1) << (clamped - 1'b1);
    below = (clamped == 0) ? '0 : half - 1'b1;
    above = {(RAW_W + 1) {1'b1}} << (clamped + 7'(DATA_W));

    // Low bits of the result and the rounding increment
    window = DATA_W'(extended >>> clamped);
    upper_uniform = ~|((extended ^{(RAW_W + 1) {sign}}) & above);
    round_bit = |(extended & half);
    sticky = |(extended & below);
    increment = round_bit && (sticky || window[0]);
    low_full = &window[DATA_W-2:0];
    low = window + DATA_W'(increment);

    // Saturate
    if (!sign && (!upper_uniform || window[DATA_W-1] || (low_full && increment))) begin
      return {1'b1, 16'h7fff};
    end else if (sign && (!upper_uniform || (!window[DATA_W-1] && !(low_full && increment)))) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, low};
  endfunction

  // Saturate a raw value to INT16, with the overflow flag in the top bit. The value fits
  // when every bit from bit 15 up equals the sign.
  function automatic logic [DATA_W:0] saturate(input logic signed [RAW_W-1:0] value);
    logic [RAW_W-DATA_W:0] upper;
    upper = value[RAW_W-1:DATA_W-1];
    if ((upper != '0) && (upper != '1)) begin
      return value[RAW_W-1] ? {1'b1, 16'h8000} : {1'b1, 16'h7fff};
    end
    return {1'b0, value[DATA_W-1:0]};
  endfunction

  // Op of a sequence at a program counter
  function automatic op_t sequence_op(input logic update, input op_t [MSG_OPS-1:0] msg_ops,
                                      input op_t [UPD_OPS-1:0] upd_ops, input logic [PC_W-1:0] pc);
    if (update) begin
      return (pc < PC_W'(UPD_OPS)) ? upd_ops[pc] : '0;
    end
    return (pc < PC_W'(MSG_OPS)) ? msg_ops[pc[$clog2(MSG_OPS)-1:0]] : '0;
  endfunction

  // Look up the op at an item's program counter, inactive past the sequence's end
  function automatic mpu_item_t with_op(
      input mpu_item_t item, input op_t [MSG_OPS-1:0] msg_ops, input logic [PC_W-1:0] msg_len,
      input op_t [UPD_OPS-1:0] upd_ops, input logic [PC_W-1:0] upd_len);
    mpu_item_t next;
    next = item;
    next.active = item.pc < (item.update ? upd_len : msg_len);
    next.op = sequence_op(item.update, msg_ops, upd_ops, item.pc);
    next.select_a = operand_select(item, next.op.src_a, next.op.imm[1:0]);
    next.select_b = operand_select(item, next.op.src_b, next.op.imm[1:0]);
    return next;
  endfunction

  // Decode an operand for an item. An update item reads DST for SRC and its own scalar
  // word for SSC, and sees EDGE as zero. In pooling, GVEC is the pooled chunk itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SELECTS-1:0] operand_select(
      input mpu_item_t item, input operand_e operand, input logic [1:0] index);
    logic [SELECTS-1:0] select;
    logic [        1:0] vector;
    select = '0;
    vector = '0;
    case (operand)
      OPD_T0, OPD_T1, OPD_T2, OPD_T3: select[SEL_T0+int'(operand[1:0])] = 1'b1;
      OPD_SRC: select[item.update?SEL_DST : SEL_X] = 1'b1;
      OPD_DST: select[SEL_DST] = 1'b1;
      OPD_EDGE: select[SEL_EDGE+int'(item.round)] = !item.update;
      OPD_AGG: select[SEL_X] = item.update;
      OPD_SSC: select[(item.update?SEL_DSC : SEL_SCALAR)+int'(index)] = 1'b1;
      OPD_DSC: select[SEL_DSC+int'(index)] = 1'b1;
      OPD_GVEC: begin
        if (item.pool) begin
          select[SEL_DST] = 1'b1;
        end else begin
          select[SEL_GVEC+2*int'(item.parity)+int'(item.graph)] = 1'b1;
        end
      end
      OPD_C0, OPD_C1, OPD_C2, OPD_C3: begin
        vector = operand[1:0] - 2'd3;
        select[SEL_CONST+4*int'(item.parity)+int'(vector)] = 1'b1;
      end
      default: select = '0;
    endcase
    return select;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Move the node operand selects of an item that has just entered to the read data
  function automatic logic [SELECTS-1:0] entry_select(input logic [SELECTS-1:0] select);
    logic [SELECTS-1:0] moved;
    moved = select;
    moved[SEL_DST] = 1'b0;
    moved[SEL_NODE_DST] = select[SEL_DST];
    for (int scalar = 0; scalar < SCALARS; scalar++) begin
      moved[SEL_DSC+scalar] = 1'b0;
      moved[SEL_NODE_DSC+scalar] = select[SEL_DSC+scalar];
    end
    return moved;
  endfunction

  // Operand value of a one-hot select, as an AND-OR over the item's fields and the shared
  // vectors. The item is passed whole although its control fields are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHUNK_W-1:0] operand_value(
      input mpu_item_t item, input logic [SELECTS-1:0] select, input operand_bank_t bank);
    logic [CHUNK_W-1:0] value;
    logic [ DATA_W-1:0] word;
    value = '0;
    for (int temp = 0; temp < 4; temp++) begin
      value |= select[SEL_T0+temp] ? item.temps[temp] : '0;
    end
    value |= select[SEL_X] ? item.x : '0;
    value |= select[SEL_DST] ? item.dst : '0;
    value |= select[SEL_NODE_DST] ? bank.node_piece : '0;
    for (int round = 0; round < EDGE_ROUNDS; round++) begin
      value |= select[SEL_EDGE+round] ? bank.edge_piece[round] : '0;
    end

    // Pick the scalar word once and broadcast it, rather than select it in every lane
    word = '0;
    for (int scalar = 0; scalar < SCALARS; scalar++) begin
      word |= select[SEL_SCALAR+scalar] ? item.scalar[DATA_W*scalar+:DATA_W] : '0;
      word |= select[SEL_DSC+scalar] ? item.dsc[DATA_W*scalar+:DATA_W] : '0;
      word |= select[SEL_NODE_DSC+scalar] ? bank.node_scalar[DATA_W*scalar+:DATA_W] : '0;
    end
    value |= {NUM_LANES{word}};
    for (int parity = 0; parity < 2; parity++) begin
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        value |= select[SEL_GVEC+2*parity+graph] ? bank.gvec[parity][graph] : '0;
      end
      for (int vector = 0; vector < CONST_VECTORS; vector++) begin
        value |= select[SEL_CONST+4*parity+vector] ? bank.consts[parity][vector] : '0;
      end
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
