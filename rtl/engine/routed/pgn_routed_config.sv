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

  // Derived fields
  route_mode_e                       mode;
  logic        [           PC_W-1:0] msg_len;
  logic        [           PC_W-1:0] upd_len;
  logic        [GRAPHS_PER_WAVE-1:0] graphs;
  logic        [      MAX_NODES-1:0] nodes;
  logic        [                7:0] uses_msg;
  logic        [                7:0] uses_upd;
  logic                              upd_scw;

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
  // first
  always_ff @(posedge clk) begin
    if (start) begin
      held      <= ctx;
      msg_queue <= ctx.pass.msg_ops;
      upd_queue <= ctx.pass.upd_ops;
      uses_msg  <= '0;
      uses_upd  <= '0;
      upd_scw   <= 1'b0;
    end else if (scanning) begin
      upd_queue <= upd_queue >> $bits(op_t);
      if (step < upd_len) begin
        uses_upd <= uses_upd | op_use(upd_queue[0]);
        upd_scw  <= upd_scw || (upd_queue[0].opcode == OP_SCW);
      end
      if (step < StepWidth'(MSG_OPS)) begin
        msg_queue <= msg_queue >> $bits(op_t);
        if (step < msg_len) begin
          uses_msg <= uses_msg | op_use(msg_queue[0]);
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
  end

  assign agg_shift = held.pass.agg_shift;
  assign const_fetch = (held.pass.const_tile != NO_CONST_TILE) && (uses_msg[UseConst] ||
      uses_upd[UseConst]);
  assign const_tile = held.image_tile + held.pass.const_tile;

endmodule
