// MPU and gather testbench

module tb_mpu;
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
  import tb_routed_model_pkg::*;

  localparam int Index = 1;
  localparam int unsigned LocalNodes = MAX_NODES / NUM_MPUS;
  localparam int unsigned LocalWidth = $clog2(LocalNodes);
  localparam int unsigned MpuWidth = $clog2(NUM_MPUS);
  localparam int Passes = 240;
  localparam int Credits = MPU_QUEUE_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Design under test: one MPU with its gather unit
  pgn_mcast_if mcast ();
  pgn_agg_if agg ();

  mpu_cfg_t                                                           cfg;
  agg_e                                                               aggregator;
  logic       [                5:0]                                   agg_shift;
  logic       [                1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec;
  logic       [                1:0][  CONST_VECTORS-1:0][CHUNK_W-1:0] consts;
  logic                                                               out_valid;
  logic                                                               out_ready;
  out_entry_t                                                         out_data;
  logic       [GRAPHS_PER_WAVE-1:0]                                   overflow;

  pgn_mpu dut (
      .clk(clk),
      .rst_n(rst_n),
      .index(MpuWidth'(Index)),
      .cfg(cfg),
      .gvec(gvec),
      .consts(consts),
      .mcast(mcast),
      .agg(agg),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .overflow(overflow)
  );

  pgn_gather u_gather (
      .clk(clk),
      .rst_n(rst_n),
      .aggregator(aggregator),
      .agg_shift(agg_shift),
      .agg(agg)
  );

  assign aggregator = cfg.aggregator;

  // Scoreboard
  typedef struct {
    logic [CHUNK_W-1:0]       data;
    logic [SCALAR_WORD_W-1:0] scalar;
    bit                       scw;
    logic [FEAT_ADDR_W-1:0]   addr;
    bit                       pool;
  } expected_t;

  expected_t expected[string];
  int errors = 0;
  int outputs_seen = 0;
  int credits = Credits;
  int sent[EDGE_ROUNDS];
  int retired[EDGE_ROUNDS];
  int chunks_done[2];
  bit overflow_seen[GRAPHS_PER_WAVE];
  bit overflow_model[GRAPHS_PER_WAVE];
  int stall_percent;

  // Pass settings
  route_mode_e mode;
  op_t msg_ops[$];
  op_t upd_ops[$];
  int msg_len;
  int upd_len;
  int out_width;
  logic [NODE_COUNT_W-1:0] split;

  function automatic string key(input int chunk, input int node);
    return $sformatf("%0d/%0d", chunk, node);
  endfunction

  // Random op, biased towards values that exercise rounding and saturation
  function automatic op_t random_op();
    op_t op;
    int  pick;
    pick = $urandom_range(99);
    if (pick < 8) op.opcode = OP_NOP;
    else if (pick < 20) op.opcode = OP_ADD;
    else if (pick < 28) op.opcode = OP_SUB;
    else if (pick < 42) op.opcode = OP_MUL;
    else if (pick < 47) op.opcode = OP_RELU;
    else if (pick < 53) op.opcode = OP_LRELU;
    else if (pick < 57) op.opcode = OP_MIN;
    else if (pick < 61) op.opcode = OP_MAX;
    else if (pick < 65) op.opcode = OP_BCAST;
    else if (pick < 70) op.opcode = OP_SHR;
    else if (pick < 74) op.opcode = OP_SHL;
    else if (pick < 78) op.opcode = OP_EXP;
    else if (pick < 82) op.opcode = OP_LOG;
    else if (pick < 86) op.opcode = OP_SQRT;
    else if (pick < 90) op.opcode = OP_RECIP;
    else op.opcode = OP_SCW;
    op.dst   = 2'($urandom_range(3));
    op.src_a = operand_e'($urandom_range(15));
    op.src_b = operand_e'($urandom_range(15));
    if ($urandom_range(3) == 0) op.src_a = operand_e'($urandom_range(3));
    op.imm = 6'($urandom_range(63));
    if ((op.opcode == OP_MUL || op.opcode == OP_LRELU || op.opcode == OP_SHR) && $urandom_range(
            3
        ) != 0) begin
      op.imm = 6'($urandom_range(20));
    end
    if (op.opcode == OP_SHL && $urandom_range(3) != 0) op.imm = 6'($urandom_range(6));
    return op;
  endfunction

  function automatic void random_vector(output lanes_t value);
    case ($urandom_range(
        3
    ))
      0: random_lanes(value, -300, 300);
      1: random_lanes(value, -32768, 32767);
      2: random_lanes(value, 0, 4000);
      default: random_lanes(value, -3000, 3000);
    endcase
  endfunction

  // Count progress reported by the MPU
  always @(posedge clk) begin
    if (rst_n) begin
      if (mcast.credit) credits++;
      if (mcast.retire) retired[mcast.retire_round]++;
      if (mcast.chunk_done) chunks_done[mcast.chunk_done_parity]++;
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        if (overflow[graph]) overflow_seen[graph] = 1;
      end
    end
  end

  // Take results with random stalls and check each against the model
  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) >= stall_percent);
  end

  always @(posedge clk) begin
    string name;
    if (rst_n && out_valid && out_ready) begin
      name = key(out_data.chunk, out_data.node);
      outputs_seen++;
      if (!expected.exists(name)) begin
        $display("ERROR: unexpected result chunk %0d node %0d", out_data.chunk, out_data.node);
        errors++;
      end else begin
        if (out_data.data !== expected[name].data || out_data.scw !== expected[name].scw ||
            out_data.addr !== expected[name].addr || out_data.pool !== expected[name].pool ||
            (expected[name].scw && out_data.scalar !== expected[name].scalar)) begin
          $display("ERROR: result chunk %0d node %0d: data %h scw %0d scalar %h addr %0d, %s",
                   out_data.chunk, out_data.node, out_data.data, out_data.scw, out_data.scalar,
                   out_data.addr, "expected");
          $display("       data %h scw %0d scalar %h addr %0d", expected[name].data,
                   expected[name].scw, expected[name].scalar, expected[name].addr);
          errors++;
        end
        expected.delete(name);
      end
    end
  end

  // Drive signals after the falling edge
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_item(input bit marker, input logic [LocalNodes-1:0] targets,
                           input logic [EDGE_ROUND_W-1:0] round, input bit parity, input int chunk,
                           input logic [CHUNK_W-1:0] src, input logic [SCALAR_WORD_W-1:0] ssc);
    while (credits == 0) @(negedge clk);
    credits--;
    mcast.item_valid   = 1'b1;
    mcast.item_marker  = marker;
    mcast.item_targets = targets;
    mcast.item_round   = round;
    mcast.item_parity  = parity;
    mcast.item_chunk   = CHUNK_IDX_W'(chunk);
    mcast.item_src     = src;
    mcast.item_ssc     = ssc;
    @(negedge clk);
    mcast.item_valid = 1'b0;
  endtask

  // Directed pass styles
  localparam int StyleRandom = 0;
  localparam int StyleStarTable = 1;
  localparam int StyleOneNode = 2;
  localparam int StyleLongTables = 3;
  localparam int StyleRate = 4;
  localparam int StyleMixed = 5;

  // Rate of messages taken while the input queue holds one, in a rate pass
  bit rate_window = 0;
  int rate_cycles = 0;
  int rate_takes = 0;
  int stage_runs = 0;
  int side_pushes = 0;
  int message_takes = 0;

  always @(posedge clk) begin
    if (rst_n && rate_window && dut.target_available) begin
      rate_cycles++;
      if (dut.take_message) rate_takes++;
    end
    if (rst_n && dut.u_stage.execute) stage_runs++;
    if (rst_n && dut.u_func.push) side_pushes++;
    if (rst_n && dut.take_message) message_takes++;
  end

  // Coverage of the cases the directed passes aim at
  int side_full_cycles = 0;
  int side_full_contended = 0;
  int same_node_pairs = 0;
  int both_parities = 0;
  bit last_message;
  logic [LocalWidth:0] last_entry;
  logic [1:0] live_parity[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_side_credit.count == 0) begin
        side_full_cycles++;
        if (dut.loop_back && dut.target_available) side_full_contended++;
      end
      if (agg.msg_valid && last_message && last_entry == {agg.msg_parity, agg.msg_node}) begin
        same_node_pairs++;
      end
      last_message = agg.msg_valid;
      last_entry   = {agg.msg_parity, agg.msg_node};
      if (dut.inflight[0] != 0 && dut.inflight[1] != 0) both_parities++;
    end
  end

  function automatic op_t table_op(input opcode_e opcode, input int dst, input operand_e a);
    op_t op;
    op.opcode = opcode;
    op.dst = 2'(dst);
    op.src_a = a;
    op.src_b = OPD_ZERO;
    op.imm = 6'($urandom_range(63));
    return op;
  endfunction

  // Place table ops on 16-lane operands at random positions of a full sequence
  function automatic void long_sequence(ref op_t ops[$], input int length);
    operand_e lanes [6];
    opcode_e  tables[4];
    lanes  = '{OPD_T0, OPD_T1, OPD_T2, OPD_SRC, OPD_DST, OPD_AGG};
    tables = '{OP_EXP, OP_LOG, OP_SQRT, OP_RECIP};
    for (int index = 0; index < length; index++) begin
      if ($urandom_range(2) == 0) begin
        ops[index] =
            table_op(tables[$urandom_range(3)], $urandom_range(3), lanes[$urandom_range(5)]);
      end
    end
  endfunction

  function automatic op_t alu_op(input opcode_e opcode, input int dst, input operand_e a,
                                 input operand_e b, input int imm);
    op_t op;
    op.opcode = opcode;
    op.dst = 2'(dst);
    op.src_a = a;
    op.src_b = b;
    op.imm = 6'(imm);
    return op;
  endfunction

  // Four ALU ops and one exponential on a lane-uniform operand, placed at program counter
  // 0, 1 or 4
  function automatic void uniform_sequence(ref op_t ops[$], input int place);
    case (place)
      0: begin
        ops[0] = alu_op(OP_EXP, 1, OPD_DSC, OPD_ZERO, 2);
        ops[1] = alu_op(OP_ADD, 0, OPD_SRC, OPD_T1, 0);
        ops[2] = alu_op(OP_MUL, 0, OPD_T0, OPD_DST, 12);
        ops[3] = alu_op(OP_SUB, 0, OPD_T0, OPD_DSC, 1);
        ops[4] = alu_op(OP_MAX, 0, OPD_T0, OPD_EDGE, 0);
      end
      1: begin
        ops[0] = alu_op(OP_ADD, 1, OPD_SSC, OPD_DSC, 0);
        ops[1] = alu_op(OP_EXP, 1, OPD_T1, OPD_ZERO, 0);
        ops[2] = alu_op(OP_BCAST, 0, OPD_DST, OPD_ZERO, 1);
        ops[3] = alu_op(OP_ADD, 0, OPD_T0, OPD_T1, 0);
        ops[4] = alu_op(OP_MUL, 0, OPD_T0, OPD_SRC, 14);
      end
      default: begin
        ops[0] = alu_op(OP_BCAST, 0, OPD_DST, OPD_ZERO, 1);
        ops[1] = alu_op(OP_ADD, 0, OPD_T0, OPD_SSC, 0);
        ops[2] = alu_op(OP_SUB, 0, OPD_T0, OPD_DSC, 3);
        ops[3] = alu_op(OP_SHR, 0, OPD_T0, OPD_ZERO, 2);
        ops[4] = alu_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
      end
    endcase
  endfunction

  // One pass of random chunks
  task automatic run_pass(input int pass, input int style = StyleRandom, input int place = 4);
    int chunks;
    int rounds_total;
    logic [LocalNodes-1:0] live;
    lanes_t dst_lanes[2][LocalNodes];
    scalars_t dsc_words[2][LocalNodes];
    lanes_t gvec_lanes[2][GRAPHS_PER_WAVE];
    lanes_t const_lanes[2][CONST_VECTORS];
    lanes_t edge_lanes[EDGE_ROUNDS];
    lanes_t messages[LocalNodes][$];
    int degree[LocalNodes];
    logic [UPD_OPS-1:0] flags;
    int round;
    int started[2];
    sequence_result_t result;
    operands_t operands;
    lanes_t agg_value;
    lanes_t out_lanes;
    bit agg_overflow;
    expected_t entry;
    int graph;
    int node;

    // Pass settings
    case ($urandom_range(
        5
    ))
      0, 1, 2, 3: mode = MODE_ROUTED;
      4: mode = MODE_BYPASS;
      default: mode = MODE_POOL;
    endcase
    msg_ops.delete();
    upd_ops.delete();
    for (int index = 0; index < MSG_OPS; index++) msg_ops.push_back(random_op());
    for (int index = 0; index < UPD_OPS; index++) upd_ops.push_back(random_op());
    msg_len = $urandom_range(MSG_OPS);
    upd_len = $urandom_range(UPD_OPS);
    if ($urandom_range(3) == 0) msg_len = $urandom_range(4);
    // End most update sequences on the aggregate, so that the messages reach the result
    if (upd_len != 0 && $urandom_range(3) != 0) begin
      upd_ops[upd_len-1].opcode = OP_ADD;
      upd_ops[upd_len-1].dst = 2'd0;
      upd_ops[upd_len-1].src_a = OPD_AGG;
      upd_ops[upd_len-1].src_b = OPD_T0;
    end
    if (style == StyleStarTable) begin
      // Sixteen-lane table ops first and in the middle, so items loop with a side credit
      mode = MODE_ROUTED;
      msg_len = MSG_OPS;
      msg_ops[0] = table_op(OP_EXP, 0, OPD_SRC);
      msg_ops[5] = table_op(OP_RECIP, 1, OPD_T0);
      msg_ops[MSG_OPS-1] = table_op(OP_LOG, 0, OPD_DST);
      upd_len = UPD_OPS;
      long_sequence(upd_ops, UPD_OPS);
      upd_ops[UPD_OPS-1].opcode = OP_ADD;
      upd_ops[UPD_OPS-1].dst = 2'd0;
      upd_ops[UPD_OPS-1].src_a = OPD_AGG;
      upd_ops[UPD_OPS-1].src_b = OPD_T0;
    end else if (style == StyleOneNode) begin
      mode = MODE_ROUTED;
      msg_len = $urandom_range(4, 1);
      for (int index = 0; index < msg_len; index++) begin
        while (op_is_table(msg_ops[index].opcode)) msg_ops[index] = random_op();
      end
    end else if (style == StyleLongTables) begin
      mode = MODE_ROUTED;
      msg_len = MSG_OPS;
      upd_len = UPD_OPS;
      long_sequence(msg_ops, MSG_OPS);
      long_sequence(upd_ops, UPD_OPS);
    end else if (style == StyleRate) begin
      mode = MODE_ROUTED;
      msg_len = 5;
      uniform_sequence(msg_ops, place);
      upd_len = 1;
      upd_ops[0] = alu_op(OP_ADD, 0, OPD_AGG, OPD_ZERO, 0);
    end else if (style == StyleMixed) begin
      // A lane-uniform exponential in the messages and a 16-lane reciprocal in the updates
      mode = MODE_ROUTED;
      msg_len = 5;
      uniform_sequence(msg_ops, place);
      upd_len = 5;
      upd_ops[0] = alu_op(OP_MAX, 1, OPD_AGG, OPD_DSC, 1);
      upd_ops[1] = alu_op(OP_RECIP, 1, OPD_T1, OPD_ZERO, 0);
      upd_ops[2] = alu_op(OP_ADD, 2, OPD_DSC, OPD_ZERO, 1);
      upd_ops[3] = alu_op(OP_MUL, 1, OPD_T1, OPD_T2, 8);
      upd_ops[4] = alu_op(OP_ADD, 0, OPD_T1, OPD_AGG, 0);
    end
    out_width = $urandom_range(128, 1);
    split = NODE_COUNT_W'($urandom_range(64));
    cfg = '0;
    cfg.mode = mode;
    cfg.split = split;
    cfg.out_width = 8'(out_width);
    cfg.out_base = FEAT_ADDR_W'($urandom_range(1023));
    cfg.wpn = 3'($urandom_range(4, 1));
    cfg.gvec_buf = 1'($urandom_range(1));
    cfg.aggregator = agg_e'($urandom_range(4));
    for (int index = 0; index < MSG_OPS; index++) cfg.msg_ops[index] = msg_ops[index];
    for (int index = 0; index < UPD_OPS; index++) cfg.upd_ops[index] = upd_ops[index];
    cfg.msg_len = PC_W'(msg_len);
    cfg.upd_len = PC_W'(upd_len);
    find_uniform(msg_ops, msg_len, flags);
    cfg.msg_uniform = flags[MSG_OPS-1:0];
    find_uniform(upd_ops, upd_len, flags);
    cfg.upd_uniform = flags;
    if (($urandom_range(
            4
        ) == 0 && style != StyleRate && style != StyleMixed) || style == StyleStarTable) begin
      cfg.msg_uniform = '0;
      cfg.upd_uniform = '0;
    end
    agg_shift = 6'($urandom_range(24));
    stall_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(70);
    chunks = $urandom_range(MAX_CHUNKS, 1);
    live = LocalNodes'($urandom());
    if ($urandom_range(3) == 0) live = '1;
    if (mode == MODE_POOL) live = LocalNodes'($urandom_range(1));
    if (style == StyleStarTable || style == StyleOneNode || style == StyleMixed) begin
      live   = '1;
      chunks = $urandom_range(MAX_CHUNKS, 2);
    end
    if (style == StyleRate) begin
      live = '1;
      chunks = 1;
      cfg.aggregator = AGG_SUM;
      stall_percent = 0;
    end
    foreach (overflow_seen[index]) begin
      overflow_seen[index]  = 0;
      overflow_model[index] = 0;
    end
    $display(
        "pass %0d, style %0d: mode %s, %0d chunks, msg_len %0d, upd_len %0d, aggregator %s, nodes %b",
        pass, style, mode.name(), chunks, msg_len, upd_len, cfg.aggregator.name(), live);
    @(negedge clk);

    round   = 0;
    started = '{0, 0};
    for (int chunk = 0; chunk < chunks; chunk++) begin
      int parity;
      int multicasts;
      logic [LocalNodes-1:0] targets[$];
      lanes_t sources[$];
      scalars_t source_scalars[$];
      int rounds_of[$];
      int rounds;
      parity = chunk % 2;

      // Plan the chunk so that the inverse degrees match the message counts
      foreach (degree[index]) degree[index] = 0;
      rounds = (mode == MODE_ROUTED) ? $urandom_range(4) : 0;
      if (style != StyleRandom) rounds = $urandom_range(4, 2);
      if (style == StyleRate) rounds = 1;
      for (int r = 0; r < rounds; r++) begin
        multicasts = $urandom_range(6);
        if ($urandom_range(9) == 0) multicasts = $urandom_range(40);
        if (style == StyleStarTable || style == StyleOneNode) multicasts = $urandom_range(40, 24);
        if (style == StyleRate) multicasts = 48;
        for (int m = 0; m < multicasts; m++) begin
          lanes_t source;
          scalars_t source_scalar;
          logic [LocalNodes-1:0] mask;
          mask = LocalNodes'($urandom()) & live;
          if ($urandom_range(5) == 0) mask = live;
          // One node receives every edge, with a second node now and then
          if (style == StyleStarTable || style == StyleOneNode) begin
            mask = LocalNodes'(1) << (chunk % 3);
            if ($urandom_range(7) == 0) mask |= LocalNodes'(1) << $urandom_range(LocalNodes - 1);
          end
          if (style == StyleRate) mask = live;
          if (mask == 0) continue;
          random_vector(source);
          foreach (source_scalar[index]) source_scalar[index] = shortint'($urandom());
          if ($urandom_range(1) == 0) begin
            foreach (source_scalar[index]) begin
              source_scalar[index] = shortint'($urandom_range(20000)) - 10000;
            end
          end
          targets.push_back(mask);
          sources.push_back(source);
          source_scalars.push_back(source_scalar);
          rounds_of.push_back(r);
          for (int k = 0; k < LocalNodes; k++) if (mask[k]) degree[k]++;
        end
      end

      // Wait until the chunk parity is free again
      while (chunks_done[parity] < started[parity]) @(negedge clk);
      started[parity]++;

      // Destination pieces and operand registers of the chunk
      for (int k = 0; k < LocalNodes; k++) begin
        random_vector(dst_lanes[parity][k]);
        for (int index = 0; index < SCALARS; index++) begin
          dsc_words[parity][k][index] = shortint'($urandom_range(40000)) - 20000;
          if (mode == MODE_POOL) dsc_words[parity][k][index] = 0;
        end
        messages[k].delete();
      end
      for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
        random_vector(gvec_lanes[parity][g]);
        gvec[parity][g] = pack_lanes(gvec_lanes[parity][g]);
      end
      for (int j = 0; j < CONST_VECTORS; j++) begin
        random_vector(const_lanes[parity][j]);
        consts[parity][j] = pack_lanes(const_lanes[parity][j]);
      end
      for (int k = 0; k < LocalNodes; k++) begin
        if (!live[k]) continue;
        mcast.dst_valid  = 1'b1;
        mcast.dst_parity = parity[0];
        mcast.dst_node   = LocalWidth'(k);
        mcast.dst_data   = pack_lanes(dst_lanes[parity][k]);
        mcast.dst_scalar = pack_scalars(dsc_words[parity][k]);
        mcast.dst_inv    = inverse(degree[k]);
        @(negedge clk);
        mcast.dst_valid = 1'b0;
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(3));
      end

      // Rounds of multicasts, each round waiting for the one four back
      rate_window = (style == StyleRate);
      for (int r = 0; r < rounds; r++) begin
        int q;
        q = round % EDGE_ROUNDS;
        while (retired[q] < sent[q]) @(negedge clk);
        random_vector(edge_lanes[q]);
        mcast.edge_valid = 1'b1;
        mcast.edge_round = EDGE_ROUND_W'(q);
        mcast.edge_data  = pack_lanes(edge_lanes[q]);
        @(negedge clk);
        mcast.edge_valid = 1'b0;
        foreach (targets[m]) begin
          if (rounds_of[m] != r) continue;
          for (int k = 0; k < LocalNodes; k++) begin
            if (!targets[m][k]) continue;
            node = k * NUM_MPUS + Index;
            graph = (node >= split) ? 1 : 0;
            operands.src = sources[m];
            operands.dst = dst_lanes[parity][k];
            operands.edge_piece = edge_lanes[q];
            lanes_zero(operands.agg);
            operands.gvec = gvec_lanes[parity][graph];
            operands.consts = const_lanes[parity];
            operands.ssc = source_scalars[m];
            operands.dsc = dsc_words[parity][k];
            run_sequence(msg_ops, msg_len, operands, 0, result);
            messages[k].push_back(result.t0);
            if (result.overflow) overflow_model[graph] = 1;
            sent[q]++;
          end
          send_item(0, targets[m], EDGE_ROUND_W'(q), parity[0], chunk, pack_lanes(sources[m]),
                    pack_scalars(source_scalars[m]));
          if ($urandom_range(2) == 0 && style == StyleRandom) wait_cycles($urandom_range(4));
        end
        round++;
      end

      // Expected results of the chunk
      for (int k = 0; k < LocalNodes; k++) begin
        if (!live[k]) continue;
        node  = k * NUM_MPUS + Index;
        graph = (node >= split) ? 1 : 0;
        if (mode == MODE_POOL) begin
          graph = Index % 2;
          node  = graph;
        end
        if (mode == MODE_ROUTED) begin
          aggregate(cfg.aggregator, messages[k], int'(agg_shift), agg_value, agg_overflow);
        end else begin
          lanes_zero(agg_value);
          agg_overflow = 0;
        end
        operands.src = dst_lanes[parity][k];
        operands.dst = dst_lanes[parity][k];
        lanes_zero(operands.edge_piece);
        operands.agg = agg_value;
        operands.gvec = (mode == MODE_POOL) ? dst_lanes[parity][k] : gvec_lanes[parity][graph];
        operands.consts = const_lanes[parity];
        operands.ssc = dsc_words[parity][k];
        operands.dsc = dsc_words[parity][k];
        run_sequence(upd_ops, upd_len, operands, mode != MODE_POOL, result);
        out_lanes = (upd_len == 0) ? agg_value : result.t0;
        foreach (out_lanes[lane]) if (chunk * NUM_LANES + lane >= out_width) out_lanes[lane] = 0;
        if (result.overflow || agg_overflow) overflow_model[graph] = 1;
        entry.data = pack_lanes(out_lanes);
        entry.scw = result.scw;
        entry.scalar = pack_scalars(result.scalar);
        entry.pool = (mode == MODE_POOL);
        if (mode == MODE_POOL) begin
          entry.addr = FEAT_ADDR_W'({cfg.gvec_buf, graph[0], 2'(chunk / 2)});
        end else begin
          entry.addr = FEAT_ADDR_W'(int'(cfg.out_base) + node * int'(cfg.wpn) + chunk / 2);
        end
        expected[key(chunk, node)] = entry;
      end

      // End of the chunk
      rate_window = 0;
      send_item(1, live, 0, parity[0], chunk, '0, '0);
      if ($urandom_range(2) == 0) wait_cycles($urandom_range(10));
    end

    // Let the pass drain, then compare the overflow flags
    while (chunks_done[0] < started[0] || chunks_done[1] < started[1]) @(negedge clk);
    wait_cycles(3);
    if (expected.size() != 0) begin
      $display("ERROR: pass %0d: %0d results missing", pass, expected.size());
      errors++;
      expected.delete();
    end
    foreach (overflow_seen[index]) begin
      if (overflow_seen[index] != overflow_model[index]) begin
        $display("ERROR: pass %0d: graph %0d overflow %0d, expected %0d", pass, index,
                 overflow_seen[index], overflow_model[index]);
        errors++;
      end
    end
    chunks_done = '{0, 0};
  endtask

  // Measure the message rate of one pass with a lane-uniform table op at a place
  task automatic rate_pass(input int pass, input int place);
    real rate;
    int  runs_before;
    int  takes_before;
    runs_before  = stage_runs;
    takes_before = message_takes;
    rate_cycles  = 0;
    rate_takes   = 0;
    run_pass(pass, StyleRate, place);
    rate = (rate_cycles == 0) ? 0.0 : real'(rate_takes) / real'(rate_cycles);
    $display(
        "tb_mpu: rate, exponential at op %0d: %0d messages in %0d cycles with the queue holding one, %.3f items a cycle",
        place, rate_takes, rate_cycles, rate);
    if (rate < 1.0 || rate_cycles < 200) begin
      $display("ERROR: rate %.3f items a cycle over %0d cycles, expected 1.000", rate, rate_cycles);
      errors++;
    end
    if (stage_runs - runs_before != message_takes - takes_before) begin
      $display("ERROR: %0d function stage evaluations for %0d messages", stage_runs - runs_before,
               message_takes - takes_before);
      errors++;
    end
  endtask

  // Check that a mixed pass used both function units
  task automatic mixed_pass(input int pass, input int place);
    int runs_before;
    int pushes_before;
    runs_before   = stage_runs;
    pushes_before = side_pushes;
    run_pass(pass, StyleMixed, place);
    $display(
        "tb_mpu: mixed pass, exponential at op %0d: %0d stage evaluations, %0d side queue entries",
        place, stage_runs - runs_before, side_pushes - pushes_before);
    if (stage_runs == runs_before || side_pushes == pushes_before) begin
      $display("ERROR: the mixed pass did not use both function units");
      errors++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mpu: seed %0d, %0d passes", seed, Passes);
    mcast.item_valid = 1'b0;
    mcast.edge_valid = 1'b0;
    mcast.dst_valid = 1'b0;
    cfg = '0;
    agg_shift = '0;
    gvec = '0;
    consts = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    for (int pass = 0; pass < Passes; pass++) begin
      run_pass(pass, (pass % 4 == 3) ? (pass / 4) % 3 + 1 : StyleRandom);
      if (errors > 20) break;
    end

    // One item a cycle with a lane-uniform table op, then mixed passes
    rate_pass(Passes, 4);
    rate_pass(Passes + 1, 1);
    rate_pass(Passes + 2, 0);
    for (int index = 0; index < 4; index++) mixed_pass(Passes + 3 + index, (index == 3) ? 0 : 4);
    $display("tb_mpu: %0d results checked", outputs_seen);
    $display(
        "tb_mpu: side queue credits all taken in %0d cycles, %0d of them with a looping item and a waiting message",
        side_full_cycles, side_full_contended);
    $display(
        "tb_mpu: %0d back-to-back messages to one node, %0d cycles with both parities in flight",
        same_node_pairs, both_parities);
    if (side_full_contended == 0 || same_node_pairs == 0 || both_parities == 0) begin
      $display("ERROR: a directed case was not reached");
      errors++;
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_mpu failed");
    end
    $finish;
  end

endmodule
