// Routed block definitions

package pgn_routed_pkg;
  import pgn_pkg::*;

  // Node placement
  localparam int unsigned LOCAL_NODES = MAX_NODES / NUM_MPUS;
  localparam int unsigned LOCAL_W = $clog2(LOCAL_NODES);
  localparam int unsigned MPU_W = $clog2(NUM_MPUS);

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
  localparam int unsigned OPERANDS = 16;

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

  // Scatter to MPU queue entry: a multicast of one source, or the end of a chunk
  typedef struct packed {
    logic                     marker;
    logic [LOCAL_NODES-1:0]   targets;
    logic                     round;
    logic                     parity;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [CHUNK_W-1:0]       src;
    logic [SCALAR_WORD_W-1:0] ssc;
  } mcast_entry_t;

  // Item travelling round the MPU pipeline. The op at its program counter is looked up one
  // stage ahead, so that a slot goes from registers to the operand select and the multiply.
  // The destination piece and scalar word are read once at entry and travel with the item.
  typedef struct packed {
    logic                     valid;
    logic                     update;
    logic [LOCAL_W-1:0]       node;
    logic                     parity;
    logic                     round;
    logic                     graph;
    logic [PC_W-1:0]          pc;
    logic                     active;
    op_t                      op;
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

  // Finished aggregate or bypass node waiting to enter the ring
  typedef struct packed {
    logic [LOCAL_W-1:0] node;
    logic               parity;
    logic               sqrt;
    logic               overflow;
    logic [CHUNK_W-1:0] agg;
  } update_entry_t;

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
    logic [1:0][CHUNK_W-1:0]                      edge_piece;
    logic [1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec;
    logic [1:0][CONST_VECTORS-1:0][CHUNK_W-1:0]   consts;
  } operand_bank_t;

  // Opcode classes
  function automatic logic op_is_table(input opcode_e opcode);
    return (opcode == OP_EXP) || (opcode == OP_LOG) || (opcode == OP_SQRT) || (opcode == OP_RECIP);
  endfunction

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
  // in the top bit. Shifts past RAW_W give the same result as RAW_W + 1. The limits are
  // compared before the increment, and only the low 16 bits are incremented, so the
  // carry chain after the shift stays short.
  function automatic logic [DATA_W:0] round_sat(input logic signed [RAW_W-1:0] value,
                                                input logic [5:0] shift);
    localparam logic signed [RAW_W:0] Top = 32767;
    localparam logic signed [RAW_W:0] Bottom = -32769;
    logic        [       5:0] clamped;
    logic signed [   RAW_W:0] extended;
    logic signed [   RAW_W:0] shifted;
    logic        [   RAW_W:0] half;
    logic        [   RAW_W:0] below;
    logic                     round_bit;
    logic                     sticky;
    logic                     increment;
    logic        [DATA_W-1:0] low;
    clamped = (shift > 6'(RAW_W)) ? 6'(RAW_W + 1) : shift;
    extended = (RAW_W + 1)'(value);
    shifted = extended >>> clamped;
    half = (clamped == 0) ? '0 : (RAW_W + 1)'(1) << (clamped - 1'b1);
    below = (clamped == 0) ? '0 : half - 1'b1;
    round_bit = |(extended & half);
    sticky = |(extended & below);
    increment = round_bit && (sticky || shifted[0]);
    low = shifted[DATA_W-1:0] + DATA_W'(increment);
    if (shifted > Top || (shifted == Top && increment)) begin
      return {1'b1, 16'h7fff};
    end else if (shifted < Bottom || (shifted == Bottom && !increment)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, low};
  endfunction

  // Saturate a raw value to INT16, with the overflow flag in the top bit
  function automatic logic [DATA_W:0] saturate(input logic signed [RAW_W-1:0] value);
    if (value > RAW_W'(32767)) begin
      return {1'b1, 16'h7fff};
    end else if (value < -RAW_W'(32768)) begin
      return {1'b1, 16'h8000};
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
    return next;
  endfunction

  // Every operand value of an item, indexed by operand select. An update item reads DST
  // for SRC and its own scalar word for SSC, and sees EDGE as zero. In pooling, GVEC is the
  // pooled chunk itself. The item is passed whole although its control fields are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OPERANDS-1:0][CHUNK_W-1:0] operand_sources(
      input mpu_item_t item, input logic [1:0] index, input operand_bank_t bank);
    logic [     OPERANDS-1:0][CHUNK_W-1:0] sources;
    logic [      CHUNK_W-1:0]              dst;
    logic [SCALAR_WORD_W-1:0]              dsc;
    logic [SCALAR_WORD_W-1:0]              ssc;
    dst = item.dst;
    dsc = item.dsc;
    ssc = item.update ? dsc : item.scalar;
    sources[OPD_T0] = item.temps[0];
    sources[OPD_T1] = item.temps[1];
    sources[OPD_T2] = item.temps[2];
    sources[OPD_T3] = item.temps[3];
    sources[OPD_SRC] = item.update ? dst : item.x;
    sources[OPD_DST] = dst;
    sources[OPD_EDGE] = item.update ? '0 : bank.edge_piece[item.round];
    sources[OPD_AGG] = item.update ? item.x : '0;
    sources[OPD_SSC] = {NUM_LANES{ssc[DATA_W*index+:DATA_W]}};
    sources[OPD_DSC] = {NUM_LANES{dsc[DATA_W*index+:DATA_W]}};
    sources[OPD_GVEC] = item.pool ? dst : bank.gvec[item.parity][item.graph];
    sources[OPD_C0] = bank.consts[item.parity][0];
    sources[OPD_C1] = bank.consts[item.parity][1];
    sources[OPD_C2] = bank.consts[item.parity][2];
    sources[OPD_C3] = bank.consts[item.parity][3];
    sources[OPD_ZERO] = '0;
    return sources;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
