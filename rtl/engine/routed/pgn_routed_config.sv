// Route stage pass decode

module pgn_routed_config
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  pass_ctx_t                 ctx,
    output logic                      ready,
    output logic                      skip,
    output scatter_cfg_t              scatter_cfg,
    output mpu_cfg_t                  mpu_cfg,
    output logic         [       5:0] agg_shift,
    output logic                      const_fetch,
    output logic         [TILE_W-1:0] const_tile
);

  localparam int unsigned StepWidth = $clog2(UPD_OPS + 1);

  // Latched context, of which most GEMM fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  pass_ctx_t                         held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              scanning;
  logic        [      StepWidth-1:0] step;
  op_t         [        MSG_OPS-1:0] msg_queue;
  op_t         [        UPD_OPS-1:0] upd_queue;
  logic        [                3:0] msg_temps;
  logic        [                3:0] upd_temps;

  // Derived fields
  route_mode_e                       mode;
  logic        [           PC_W-1:0] msg_len;
  logic        [           PC_W-1:0] upd_len;
  logic        [GRAPHS_PER_WAVE-1:0] graphs;
  logic        [      MAX_NODES-1:0] nodes;
  logic        [                7:0] uses_msg;
  logic        [                7:0] uses_upd;
  logic                              upd_scw;
  logic        [        MSG_OPS-1:0] msg_uniform;
  logic        [        UPD_OPS-1:0] upd_uniform;

  // Operands named by a sequence, as one bit per operand of interest
  localparam int unsigned UseSrc = 0;
  localparam int unsigned UseDst = 1;
  localparam int unsigned UseSsc = 2;
  localparam int unsigned UseDsc = 3;
  localparam int unsigned UseGvec = 4;
  localparam int unsigned UseConst = 5;

  function automatic logic [7:0] operand_use(input operand_e select);
    logic [7:0] use_bits;
    use_bits = '0;
    case (select)
      OPD_SRC: use_bits[UseSrc] = 1'b1;
      OPD_DST: use_bits[UseDst] = 1'b1;
      OPD_SSC: use_bits[UseSsc] = 1'b1;
      OPD_DSC: use_bits[UseDsc] = 1'b1;
      OPD_GVEC: use_bits[UseGvec] = 1'b1;
      OPD_C0, OPD_C1, OPD_C2, OPD_C3: use_bits[UseConst] = 1'b1;
      default: ;
    endcase
    return use_bits;
  endfunction

  // Ops are passed whole, and their immediate and destination are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] op_use(input op_t op);
    logic [7:0] use_bits;
    use_bits = '0;
    if (op_reads_a(op.opcode)) use_bits |= operand_use(op.src_a);
    if (op_reads_b(op.opcode)) use_bits |= operand_use(op.src_b);
    return use_bits;
  endfunction

  // Lane-uniform result of an op, given which temporaries are uniform
  function automatic logic operand_uniform(input operand_e select, input logic [3:0] temps);
    if (select <= OPD_T3) begin
      return temps[select[1:0]];
    end
    return operand_is_uniform(select);
  endfunction

  function automatic logic [3:0] next_temps(input op_t op, input logic [3:0] temps);
    logic [3:0] next;
    logic       a_uniform;
    logic       b_uniform;
    logic       result;
    next = temps;
    a_uniform = operand_uniform(op.src_a, temps);
    b_uniform = operand_uniform(op.src_b, temps);
    case (op.opcode)
      OP_BCAST: result = 1'b1;
      OP_ADD, OP_SUB, OP_MUL, OP_LRELU, OP_MIN, OP_MAX: result = a_uniform && b_uniform;
      default: result = a_uniform;
    endcase
    if (op_writes_temp(op.opcode)) begin
      next[op.dst] = result;
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Latch the context and scan both sequences, one op a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning <= 1'b0;
      ready    <= 1'b0;
      step     <= '0;
    end else begin
      ready <= 1'b0;
      if (start) begin
        scanning <= 1'b1;
        step     <= '0;
      end else if (scanning) begin
        step <= step + 1'b1;
        if (step == StepWidth'(UPD_OPS - 1)) begin
          scanning <= 1'b0;
          ready    <= 1'b1;
        end
      end
    end
  end

  // Each sequence shifts past the scan, one op a cycle, so the op looked at is always the
  // first, and its flag enters at the top of the flag register
  always_ff @(posedge clk) begin
    if (start) begin
      held        <= ctx;
      msg_queue   <= ctx.pass.msg_ops;
      upd_queue   <= ctx.pass.upd_ops;
      msg_temps   <= '1;
      upd_temps   <= '1;
      uses_msg    <= '0;
      uses_upd    <= '0;
      upd_scw     <= 1'b0;
      msg_uniform <= '0;
      upd_uniform <= '0;
    end else if (scanning) begin
      upd_queue <= upd_queue >> $bits(op_t);
      upd_uniform <= {
        (step < upd_len) && operand_uniform(upd_queue[0].src_a, upd_temps), upd_uniform[UPD_OPS-1:1]
      };
      if (step < upd_len) begin
        upd_temps <= next_temps(upd_queue[0], upd_temps);
        uses_upd  <= uses_upd | op_use(upd_queue[0]);
        upd_scw   <= upd_scw || (upd_queue[0].opcode == OP_SCW);
      end
      if (step < StepWidth'(MSG_OPS)) begin
        msg_queue <= msg_queue >> $bits(op_t);
        msg_uniform <= {
          (step < msg_len) && operand_uniform(msg_queue[0].src_a, msg_temps),
          msg_uniform[MSG_OPS-1:1]
        };
        if (step < msg_len) begin
          msg_temps <= next_temps(msg_queue[0], msg_temps);
          uses_msg  <= uses_msg | op_use(msg_queue[0]);
        end
      end
    end
  end

  // Pass kind, lengths and live nodes
  always_comb begin
    if (held.pass.route_en) begin
      mode = MODE_ROUTED;
    end else if (held.pass.pool != POOL_NONE) begin
      mode = MODE_POOL;
    end else begin
      mode = MODE_BYPASS;
    end
    msg_len   = (held.pass.msg_len > 4'(MSG_OPS)) ? PC_W'(MSG_OPS) : held.pass.msg_len;
    upd_len   = (held.pass.upd_len > 4'(UPD_OPS)) ? PC_W'(UPD_OPS) : held.pass.upd_len;
    graphs[0] = (held.split != '0) && held.graph_live[0];
    graphs[1] = (held.num_nodes > held.split) && held.graph_live[1];
    for (int node = 0; node < MAX_NODES; node++) begin
      nodes[node] = (NODE_COUNT_W'(node) < held.num_nodes) &&
          graphs[NODE_COUNT_W'(node) >= held.split];
    end
  end

  assign skip = !held.pass.route_en && (held.pass.upd_len == '0) || (held.pass.out_width == '0);

  // Scatter view
  always_comb begin
    logic [7:0] update_uses;
    logic [7:0] message_uses;
    message_uses = (mode == MODE_ROUTED) ? uses_msg : '0;
    update_uses = uses_upd;
    scatter_cfg.mode = mode;
    scatter_cfg.num_chunks = (CHUNK_IDX_W + 1)'((held.pass.out_width + 8'd15) >> 4);
    scatter_cfg.node_live = nodes;
    scatter_cfg.graph_live = graphs;
    scatter_cfg.table_buf = held.table_buf;
    scatter_cfg.slot_buf = held.slot_buf;
    scatter_cfg.gvec_buf = held.gvec_buf;
    scatter_cfg.edge_chunk = held.pass.edge_chunk;
    scatter_cfg.src_base = held.src_base;
    scatter_cfg.dst_base = held.dst_base;
    scatter_cfg.wpn = held.wpn;
    scatter_cfg.need_src = message_uses[UseSrc];
    scatter_cfg.need_ssc = message_uses[UseSsc];
    scatter_cfg.need_dst = message_uses[UseDst] || update_uses[UseDst] || update_uses[UseSrc];
    scatter_cfg.need_dsc = message_uses[UseDsc] || update_uses[UseDsc] || update_uses[UseSsc] ||
        upd_scw || ((mode == MODE_ROUTED) &&
        ((held.pass.aggregator == AGG_MEAN) || (held.pass.aggregator == AGG_STD)));
    scatter_cfg.need_gvec = message_uses[UseGvec] || update_uses[UseGvec];
    scatter_cfg.staged = pass_staged(held);
    scatter_cfg.stage_src = scatter_cfg.staged && (held.src_base == held.gemm_out_base);
    scatter_cfg.stage_dst = scatter_cfg.staged && (held.dst_base == held.gemm_out_base);
  end

  // MPU view
  always_comb begin
    mpu_cfg.mode = mode;
    mpu_cfg.split = held.split;
    mpu_cfg.out_width = held.pass.out_width;
    mpu_cfg.out_base = held.out_base;
    mpu_cfg.wpn = held.wpn;
    mpu_cfg.gvec_buf = held.gvec_buf;
    mpu_cfg.aggregator = held.pass.aggregator;
    mpu_cfg.msg_ops = held.pass.msg_ops;
    mpu_cfg.msg_len = msg_len;
    mpu_cfg.upd_ops = held.pass.upd_ops;
    mpu_cfg.upd_len = upd_len;
    mpu_cfg.msg_uniform = msg_uniform;
    mpu_cfg.upd_uniform = upd_uniform;
  end

  assign agg_shift = held.pass.agg_shift;
  assign const_fetch = (held.pass.const_tile != NO_CONST_TILE) && (uses_msg[UseConst] ||
      uses_upd[UseConst]);
  assign const_tile = held.image_tile + held.pass.const_tile;

endmodule
