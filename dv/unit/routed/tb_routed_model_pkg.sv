// Route stage reference model

package tb_routed_model_pkg;
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;

  typedef shortint lanes_t[NUM_LANES];
  typedef shortint scalars_t[SCALARS];

  // Operands of one item
  typedef struct {
    lanes_t   src;
    lanes_t   dst;
    lanes_t   edge_piece;
    lanes_t   agg;
    lanes_t   gvec;
    lanes_t   consts[CONST_VECTORS];
    scalars_t ssc;
    scalars_t dsc;
  } operands_t;

  // Result of one sequence
  typedef struct {
    lanes_t   t0;
    bit       overflow;
    bit       scw;
    scalars_t scalar;
  } sequence_result_t;

  // Function unit, bit for bit as the function specification defines it
  localparam int ValueFracBits = 27;
  localparam int ExpOutFrac = 14;

  function automatic void func_model(input int func, input shortint x, output shortint y,
                                     output bit overflow);
    int kind;  // 0 none, 1 max, 2 min, 3 zero
    bit negate;
    longint factor;
    longint product;
    longint integer_part;
    longint fraction;
    int segment;
    int step;
    int shift;
    int exponent;
    int zeros;
    longint magnitude;
    longint normal;
    func_entry_t entry;
    longint base;
    longint slope;
    longint value;
    longint rounding;
    longint total;
    longint result;
    kind = 0;
    overflow = 0;
    if (func == FUNC_EXP && x >= EXP_OVERFLOW_MIN) begin
      kind = 1;
      overflow = 1;
    end else if (func == FUNC_LOG && x <= 0) begin
      kind = 2;
      overflow = 1;
    end else if (func == FUNC_SQRT && x <= 0) begin
      kind = 3;
      overflow = (x < 0);
    end else if (func == FUNC_RECIP) begin
      if (x >= 0 && x <= RECIP_POS_OVERFLOW_MAX) begin
        kind = 1;
        overflow = 1;
      end else if (x < 0 && x >= RECIP_NEG_OVERFLOW_MIN) begin
        kind = 2;
        overflow = 1;
      end
    end
    negate   = (func == FUNC_RECIP) && (x < 0);
    factor   = (func == FUNC_EXP) ? longint'(EXP_SCALE) : (negate ? -1 : 1);
    product  = longint'(x) * factor;
    exponent = 0;
    if (func == FUNC_EXP) begin
      integer_part = product >>> EXP_FRAC_W;
      fraction = product & ((64'sd1 <<< EXP_FRAC_W) - 1);
      segment = int'(fraction >>> (EXP_FRAC_W - FUNC_SEGMENT_W));
      step = int'((fraction >>> (EXP_FRAC_W - FUNC_SEGMENT_W - FUNC_STEP_W)) & 1023);
      shift = ValueFracBits - ExpOutFrac - ((integer_part < 0) ? int'(integer_part) : 0);
      if (shift > int'(EXP_SHIFT_LIMIT)) shift = EXP_SHIFT_LIMIT;
    end else begin
      magnitude = product & 64'hffff;
      if (magnitude == 0) begin
        y = (kind == 1) ? 16'sh7fff : ((kind == 2) ? 16'sh8000 : 16'sh0);
        return;
      end
      zeros = 0;
      while (((magnitude << zeros) & 64'h8000) == 0) zeros++;
      exponent = 15 - zeros;
      normal   = (magnitude << zeros) & 64'hffff;
      if (func == FUNC_SQRT) begin
        segment = ((exponent & 1) << 6) | int'((normal >> 9) & 8'h3f);
        step = int'(normal & 16'h1ff) << 1;
        shift = SQRT_SHIFT - (exponent >> 1);
      end else begin
        segment = int'((normal >> 8) & 8'h7f);
        step = int'(normal & 16'hff) << 2;
        shift = (func == FUNC_LOG) ? LOG_SHIFT : (RECIP_SHIFT + exponent);
      end
    end
    entry = func_entry(FUNC_ADDRESS_W'((func << FUNC_SEGMENT_W) | segment));
    base  = longint'(entry.base);
    slope = longint'(entry.slope);
    value = (base <<< FUNC_STEP_W) + slope * step;
    if (func == FUNC_LOG) begin
      rounding = longint'(log_offset(FUNC_EXPONENT_W'(exponent)));
    end else begin
      rounding = 64'sd1 <<< (shift - 1);
    end
    total  = negate ? rounding - value : rounding + value;
    result = total >>> shift;
    if (result > 32767) result = 32767;
    if (result < -32768) result = -32768;
    y = shortint'(result);
    if (kind == 1) y = 16'sh7fff;
    if (kind == 2) y = 16'sh8000;
    if (kind == 3) y = 0;
  endfunction

  // Round half to even of value / 2^shift, not saturated
  function automatic longint divide_round(input longint value, input int shift);
    longint shifted;
    bit round_bit;
    bit sticky;
    if (shift == 0) return value;
    shifted = value >>> shift;
    round_bit = value[shift-1];
    sticky = (shift > 1) ? ((value & ((64'sd1 <<< (shift - 1)) - 1)) != 0) : 0;
    return shifted + longint'(round_bit && (sticky || shifted[0]));
  endfunction

  // inv(d) = RNE(2^14 / max(d, 1))
  function automatic shortint inverse(input int degree);
    longint d;
    longint quotient;
    longint remainder;
    d = (degree < 1) ? 1 : degree;
    quotient = 16384 / d;
    remainder = 16384 % d;
    if (2 * remainder > d || (2 * remainder == d && quotient[0])) quotient++;
    return shortint'(quotient);
  endfunction

  function automatic bit saturates(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  function automatic void lanes_zero(output lanes_t value);
    foreach (value[lane]) value[lane] = 0;
  endfunction

  // Operand of an op
  function automatic void operand(input operands_t operands, input lanes_t temps[4],
                                  input operand_e select, input int index, output lanes_t value);
    case (select)
      OPD_T0, OPD_T1, OPD_T2, OPD_T3: value = temps[int'(select)];
      OPD_SRC: value = operands.src;
      OPD_DST: value = operands.dst;
      OPD_EDGE: value = operands.edge_piece;
      OPD_AGG: value = operands.agg;
      OPD_SSC: foreach (value[lane]) value[lane] = operands.ssc[index];
      OPD_DSC: foreach (value[lane]) value[lane] = operands.dsc[index];
      OPD_GVEC: value = operands.gvec;
      OPD_C0: value = operands.consts[0];
      OPD_C1: value = operands.consts[1];
      OPD_C2: value = operands.consts[2];
      OPD_C3: value = operands.consts[3];
      default: lanes_zero(value);
    endcase
  endfunction

  // Run a message or update sequence. Scalar writes count only when allowed.
  function automatic void run_sequence(input op_t ops[$], input int length,
                                       input operands_t operands, input bit scalar_writes,
                                       output sequence_result_t result);
    lanes_t temps[4];
    lanes_t a;
    lanes_t b;
    lanes_t r;
    op_t op;
    shortint y;
    bit flag;
    longint wide;
    foreach (temps[index]) lanes_zero(temps[index]);
    result.overflow = 0;
    result.scw = 0;
    result.scalar = operands.dsc;
    for (int position = 0; position < length; position++) begin
      op = ops[position];
      operand(operands, temps, op.src_a, int'(op.imm[1:0]), a);
      operand(operands, temps, op.src_b, int'(op.imm[1:0]), b);
      r = temps[op.dst];
      foreach (r[lane]) begin
        case (op.opcode)
          OP_ADD: begin
            wide = longint'(a[lane]) + longint'(b[lane]);
            r[lane] = sat16(wide);
            result.overflow |= saturates(wide);
          end
          OP_SUB: begin
            wide = longint'(a[lane]) - longint'(b[lane]);
            r[lane] = sat16(wide);
            result.overflow |= saturates(wide);
          end
          OP_MUL: begin
            wide = longint'(a[lane]) * longint'(b[lane]);
            r[lane] = round_sat16(wide, op.imm);
            result.overflow |= round_sat16_overflow(wide, op.imm);
          end
          OP_RELU:  r[lane] = (a[lane] > 0) ? a[lane] : 16'sd0;
          OP_LRELU: begin
            if (a[lane] >= 0) begin
              r[lane] = a[lane];
            end else begin
              wide = longint'(a[lane]) * longint'(b[lane]);
              r[lane] = round_sat16(wide, op.imm);
              result.overflow |= round_sat16_overflow(wide, op.imm);
            end
          end
          OP_MIN:   r[lane] = (a[lane] < b[lane]) ? a[lane] : b[lane];
          OP_MAX:   r[lane] = (a[lane] > b[lane]) ? a[lane] : b[lane];
          OP_BCAST: r[lane] = a[op.imm[3:0]];
          OP_SHR: begin
            r[lane] = round_sat16(longint'(a[lane]), op.imm);
            result.overflow |= round_sat16_overflow(longint'(a[lane]), op.imm);
          end
          OP_SHL: begin
            if (a[lane] == 0) begin
              r[lane] = 0;
            end else if (op.imm >= 16) begin
              r[lane] = (a[lane] < 0) ? 16'sh8000 : 16'sh7fff;
              result.overflow = 1;
            end else begin
              wide = longint'(a[lane]) <<< op.imm;
              r[lane] = sat16(wide);
              result.overflow |= saturates(wide);
            end
          end
          OP_EXP, OP_LOG, OP_SQRT, OP_RECIP: begin
            func_model(int'(op.opcode) - int'(OP_EXP), a[lane], y, flag);
            r[lane] = y;
            result.overflow |= flag;
          end
          default:  ;
        endcase
      end
      if (op.opcode == OP_SCW) begin
        if (scalar_writes) begin
          result.scalar[op.imm[1:0]] = a[op.imm[5:2]];
          result.scw = 1;
        end
      end else if (op.opcode != OP_NOP) begin
        temps[op.dst] = r;
      end
    end
    result.t0 = temps[0];
  endfunction

  // Aggregate the messages of one node
  function automatic void aggregate(input agg_e aggregator, input lanes_t messages[$],
                                    input int shift, output lanes_t value, output bit overflow);
    longint sum;
    longint sumsq;
    longint mean;
    longint msq;
    longint variance;
    longint inv;
    shortint x;
    shortint y;
    bit flag;
    overflow = 0;
    inv = longint'(inverse(messages.size()));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sum   = 0;
      sumsq = 0;
      foreach (messages[index]) begin
        sum += messages[index][lane];
        sumsq += longint'(messages[index][lane]) * messages[index][lane];
      end
      case (aggregator)
        AGG_SUM: begin
          value[lane] = sat16(sum);
          overflow |= saturates(sum);
        end
        AGG_MIN, AGG_MAX: begin
          value[lane] = 0;
          foreach (messages[index]) begin
            if (index == 0 ||
                (aggregator == AGG_MIN && messages[index][lane] < value[lane]) ||
                (aggregator == AGG_MAX && messages[index][lane] > value[lane])) begin
              value[lane] = messages[index][lane];
            end
          end
        end
        AGG_MEAN: begin
          value[lane] = round_sat16(sum * inv, 14);
          overflow |= round_sat16_overflow(sum * inv, 14);
        end
        default: begin
          mean = divide_round(sum * inv, 14);
          msq = divide_round(sumsq * inv, 14);
          variance = msq - mean * mean;
          if (variance < 0) variance = 0;
          x = round_sat16(variance, 6'(shift));
          overflow |= round_sat16_overflow(variance, 6'(shift));
          func_model(FUNC_SQRT, x, y, flag);
          overflow |= flag;
          value[lane] = y;
        end
      endcase
    end
  endfunction

  // Lane-uniform operands of table ops, found without the design
  function automatic void find_uniform(input op_t ops[$], input int length,
                                       output logic [UPD_OPS-1:0] flags);
    bit  temp_uniform[4];
    bit  a_uniform;
    bit  b_uniform;
    bit  result;
    op_t op;
    foreach (temp_uniform[index]) temp_uniform[index] = 1;
    flags = '0;
    for (int position = 0; position < length; position++) begin
      op = ops[position];
      a_uniform = (op.src_a <= OPD_T3) ? temp_uniform[op.src_a] :
          (op.src_a == OPD_SSC || op.src_a == OPD_DSC || op.src_a == OPD_ZERO);
      b_uniform = (op.src_b <= OPD_T3) ? temp_uniform[op.src_b] :
          (op.src_b == OPD_SSC || op.src_b == OPD_DSC || op.src_b == OPD_ZERO);
      flags[position] = a_uniform;
      case (op.opcode)
        OP_BCAST: result = 1;
        OP_ADD, OP_SUB, OP_MUL, OP_LRELU, OP_MIN, OP_MAX: result = a_uniform && b_uniform;
        default: result = a_uniform;
      endcase
      if (op.opcode != OP_NOP && op.opcode != OP_SCW) temp_uniform[op.dst] = result;
    end
  endfunction

  // Uniform random lanes in a range
  function automatic void random_lanes(output lanes_t value, input int low, input int high);
    foreach (value[lane]) value[lane] = shortint'($urandom_range(high - low) + low);
  endfunction

  function automatic logic [CHUNK_W-1:0] pack_lanes(input lanes_t value);
    logic [CHUNK_W-1:0] bits;
    foreach (value[lane]) bits[DATA_W*lane+:DATA_W] = value[lane];
    return bits;
  endfunction

  function automatic void unpack_lanes(input logic [CHUNK_W-1:0] bits, output lanes_t value);
    foreach (value[lane]) value[lane] = bits[DATA_W*lane+:DATA_W];
  endfunction

  function automatic logic [SCALAR_WORD_W-1:0] pack_scalars(input scalars_t value);
    logic [SCALAR_WORD_W-1:0] bits;
    foreach (value[index]) bits[DATA_W*index+:DATA_W] = value[index];
    return bits;
  endfunction

  function automatic void unpack_scalars(input logic [SCALAR_WORD_W-1:0] bits,
                                         output scalars_t value);
    foreach (value[index]) value[index] = bits[DATA_W*index+:DATA_W];
  endfunction

endpackage
