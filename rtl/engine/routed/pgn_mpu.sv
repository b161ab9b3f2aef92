// Message processing unit

module pgn_mpu
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS       = NUM_MPUS,
    localparam int unsigned LocalNodes = MAX_NODES / MPUS,
    localparam int unsigned LocalWidth = $clog2(LocalNodes),
    localparam int unsigned MpuWidth   = $clog2(MPUS)
) (
    input  logic                                                                    clk,
    input  logic                                                                    rst_n,
    input  logic            [       MpuWidth-1:0]                                   index,
    input  mpu_cfg_t                                                                cfg,
    input  logic            [                1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec,
    input  logic            [                1:0][  CONST_VECTORS-1:0][CHUNK_W-1:0] consts,
           pgn_mcast_if.mpu                                                         mcast,
           pgn_agg_if.mpu                                                           agg,
    output logic                                                                    out_valid,
    input  logic                                                                    out_ready,
    output out_entry_t                                                              out_data,
    output logic            [GRAPHS_PER_WAVE-1:0]                                   overflow
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam int unsigned InflightWidth = 6;
  localparam int unsigned PendingWidth = LocalWidth + 2;
  localparam int unsigned SerialLimit = 2;

  // Node operand words are given at least the full depth of the narrowest register file
  // macro, because the RAM wrapper indexes a tile with as many address bits as the tile has
  localparam int unsigned NodeWords = (2 * LocalNodes > 32) ? 2 * LocalNodes : 32;
  localparam int unsigned NodeAddrWidth = $clog2(NodeWords);

  typedef struct packed {
    logic                  parity;
    logic [LocalNodes-1:0] nodes;
  } marker_t;

  // Scatter queue entry: a multicast of one source, or the end of a chunk
  typedef struct packed {
    logic                     marker;
    logic [LocalNodes-1:0]    targets;
    logic [EDGE_ROUND_W-1:0]  round;
    logic                     parity;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [CHUNK_W-1:0]       src;
    logic [SCALAR_WORD_W-1:0] ssc;
  } mcast_entry_t;

  // Finished aggregate or bypass node waiting to enter the ring
  typedef struct packed {
    logic [LocalWidth-1:0] node;
    logic                  parity;
    logic                  sqrt;
    logic                  overflow;
    logic [CHUNK_W-1:0]    agg;
  } update_entry_t;

  typedef struct packed {
    logic [SCALAR_WORD_W-1:0] scalar;
    logic [CHUNK_W-1:0]       piece;
  } node_operand_t;

  // Own copies of the pass settings and shared operands
  mpu_cfg_t local_cfg;
  logic [1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] local_gvec;
  logic [1:0][CONST_VECTORS-1:0][CHUNK_W-1:0] local_consts;

  // Registers loaded by the scatter
  logic [1:0][LocalNodes-1:0][DATA_W-1:0] dst_inv;
  logic [EDGE_ROUNDS-1:0][CHUNK_W-1:0] edge_piece;
  operand_bank_t bank;
  logic pool;

  // Node operands, read as the item enters and merged at the ring register
  logic [LocalWidth-1:0] read_node;
  logic [NodeAddrWidth-1:0] node_raddr;
  logic [NodeAddrWidth-1:0] node_waddr;
  logic read_parity;
  node_operand_t node_read;
  logic ring_entered;

  // Input queue and target expansion
  logic queue_valid;
  mcast_entry_t head;
  logic queue_pop;
  logic [LocalNodes-1:0] taken;
  logic [LocalNodes-1:0] remaining;
  logic [LocalNodes-1:0] target_onehot;
  logic [LocalWidth-1:0] target_index;
  logic target_available;
  logic take_message;

  // Chunk markers
  logic marker_push;
  logic marker_ready;
  logic marker_valid;
  marker_t marker;
  logic marker_pop;
  logic [1:0][CHUNK_IDX_W-1:0] chunk_of;

  // Update issue
  logic [1:0][InflightWidth-1:0] inflight;
  logic [LocalNodes-1:0] issued;
  logic [LocalNodes-1:0] pending_nodes;
  logic [LocalNodes-1:0] node_onehot;
  logic [LocalWidth-1:0] node_index;
  logic routed;
  logic serial;
  logic issue_ready;
  logic issue;
  logic credit_available;
  logic [1:0] fin_outstanding;
  logic [1:0] all_issued;
  logic [1:0][PendingWidth-1:0] upd_pending;
  logic done_pick;
  logic done_any;

  // Aggregates and bypass nodes waiting for the ring
  logic response_valid;
  update_entry_t response;
  logic update_push;
  // Read by the checker only, since credits keep the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic update_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  update_entry_t update_in;
  logic update_valid;
  update_entry_t update_head;
  logic update_pop;

  // Function stage place and items
  logic [OP_SLOTS:0] stage_at;
  mpu_item_t stage_in;
  mpu_item_t stage_out;

  // Entry reservations
  logic msg_table;
  logic upd_table;
  logic message_needs_side;
  logic update_needs_side;
  logic side_available;
  logic side_take;
  logic side_give;
  logic out_available;
  logic out_take;
  logic out_give;
  logic update_allowed;
  logic message_allowed;
  logic take_update;
  logic retire_starved;

  // Pipeline
  logic ring_valid;
  mpu_item_t ring_data;
  mpu_item_t ring_in;
  mpu_item_t ring_next;
  mpu_item_t new_item;
  mpu_item_t loop_item;
  mpu_item_t last_item;
  logic to_side;
  mpu_item_t side_in;
  logic bypass_valid;
  logic side_valid;
  logic side_ready;
  mpu_item_t side_item;
  mpu_item_t exit_item;
  logic bypass_done;
  logic side_done;
  logic exit_done;
  logic loop_back;
  logic message_push;
  logic update_exit;

  // Results
  // Read by the checker only, since credits keep the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_ready_in;
  /* verilator lint_on UNUSEDSIGNAL */
  out_entry_t out_next;
  logic [NODE_W-1:0] exit_node;
  logic [CHUNK_IDX_W-1:0] exit_chunk;
  logic [CHUNK_W-1:0] exit_result;

  function automatic logic [LocalWidth-1:0] encode(input logic [LocalNodes-1:0] onehot);
    logic [LocalWidth-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < LocalNodes; bit_index++) begin
      position |= onehot[bit_index] ? LocalWidth'(bit_index) : '0;
    end
    return position;
  endfunction

  function automatic logic graph_of(input logic [LocalWidth-1:0] node,
                                    input logic [MpuWidth-1:0] unit, input route_mode_e mode,
                                    input logic [NODE_COUNT_W-1:0] split);
    if (mode == MODE_POOL) begin
      return unit[0];
    end
    return NODE_COUNT_W'({node, unit}) >= split;
  endfunction

  // Copy the pass settings, constants and graph vectors. The copies follow the shared
  // registers a cycle late. This is safe because the scatter loads a chunk's constants
  // and graph vectors before it delivers the chunk's last destination piece, and no item
  // of the chunk enters until that delivery, while items of older chunks of the same
  // parity have all retired before the load.
  always_ff @(posedge clk) begin
    local_cfg    <= cfg;
    local_gvec   <= gvec;
    local_consts <= consts;
  end

  // Address node operands by parity and local node
  always_comb begin
    node_raddr = '0;
    node_waddr = '0;
    node_raddr[LocalWidth:0] = {read_parity, read_node};
    node_waddr[LocalWidth:0] = {mcast.dst_parity, mcast.dst_node};
  end

  // Load destination pieces, scalar words and edge pieces
  pgn_ram_1r1w #(
      .WORDS(NodeWords),
      .WIDTH($bits(node_operand_t))
  ) u_node_operands (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (update_allowed || message_allowed),
      .raddr(node_raddr),
      .rdata(node_read),
      .wen  (mcast.dst_valid),
      .waddr(node_waddr),
      .wdata({mcast.dst_scalar, mcast.dst_data})
  );

  always_ff @(posedge clk) begin
    if (mcast.dst_valid) begin
      dst_inv[mcast.dst_parity][mcast.dst_node] <= mcast.dst_inv;
    end
    if (mcast.edge_valid) begin
      edge_piece[mcast.edge_round] <= mcast.edge_data;
    end
  end

  assign pool = (local_cfg.mode == MODE_POOL);
  assign bank.node_piece = '0;
  assign bank.node_scalar = '0;
  assign bank.edge_piece = edge_piece;
  assign bank.gvec = local_gvec;
  assign bank.consts = local_consts;

  // Queue the scatter's entries. The scatter sends only against a credit.
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(mcast_entry_t)),
      .DEPTH(MPU_QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mcast.item_valid),
      .in_ready(),
      .in_data({
        mcast.item_marker,
        mcast.item_targets,
        mcast.item_round,
        mcast.item_parity,
        mcast.item_chunk,
        mcast.item_src,
        mcast.item_ssc
      }),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Expand a multicast into one message per target
  assign remaining = head.targets & ~taken;
  assign target_onehot = remaining & (~remaining + 1'b1);
  assign target_index = encode(target_onehot);
  assign target_available = queue_valid && !head.marker && (remaining != '0);
  assign take_message = !loop_back && !take_update && message_allowed;

  assign marker_push = queue_valid && head.marker && marker_ready;
  assign queue_pop = (take_message && ((remaining & ~target_onehot) == '0)) || marker_push ||
      (queue_valid && !head.marker && (remaining == '0));
  assign mcast.credit = queue_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (queue_pop) begin
      taken <= '0;
    end else if (take_message) begin
      taken <= taken | target_onehot;
    end
  end

  // Hold markers until their messages have retired
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(2)
  ) u_markers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(marker_push),
      .in_ready(marker_ready),
      .in_data({head.parity, head.targets}),
      .out_valid(marker_valid),
      .out_ready(marker_pop),
      .out_data(marker),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (marker_push) begin
      chunk_of[head.parity] <= head.chunk;
    end
  end

  // Count messages in the ring by chunk parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        inflight[parity] <= inflight[parity] +
            InflightWidth'(take_message && (head.parity == parity[0])) -
            InflightWidth'(message_push && (exit_item.parity == parity[0]));
      end
    end
  end

  // Issue the nodes of the oldest finished chunk
  assign routed = (local_cfg.mode == MODE_ROUTED);
  assign serial = (local_cfg.aggregator == AGG_MEAN) || (local_cfg.aggregator == AGG_STD);
  assign pending_nodes = marker.nodes & ~issued;
  assign node_onehot = pending_nodes & (~pending_nodes + 1'b1);
  assign node_index = encode(node_onehot);
  assign issue_ready = marker_valid && (inflight[marker.parity] == '0);
  assign issue = issue_ready && (pending_nodes != '0) && credit_available &&
      (!routed || (!message_push && (!serial || (fin_outstanding < 2'(SerialLimit)))));
  assign marker_pop = issue_ready &&
      ((pending_nodes == '0) || (issue && ((pending_nodes & ~node_onehot) == '0)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else if (marker_pop) begin
      issued <= '0;
    end else if (issue) begin
      issued <= issued | node_onehot;
    end
  end

  assign agg.fin_valid  = issue && routed;
  assign agg.fin_node   = node_index;
  assign agg.fin_parity = marker.parity;
  assign agg.fin_inv    = dst_inv[marker.parity][node_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_outstanding <= '0;
    end else begin
      fin_outstanding <= fin_outstanding + 2'(agg.fin_valid) - 2'(response_valid);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_credit #(
      .CREDITS(UPDATE_DEPTH)
  ) u_update_credit (
      .clk(clk),
      .rst_n(rst_n),
      .take(issue),
      .give(update_pop),
      .available(credit_available),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Aggregates from the gather, or empty aggregates of a bypass pass
  // Register the gather's response before it is queued, because it arrives late from the
  // gather's own output logic
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= agg.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    response.node     <= agg.rsp_node;
    response.parity   <= agg.rsp_parity;
    response.sqrt     <= agg.rsp_sqrt;
    response.overflow <= agg.rsp_overflow;
    response.agg      <= agg.rsp_data;
  end

  assign update_push = response_valid || (issue && !routed);

  always_comb begin
    update_in = '0;
    if (response_valid) begin
      update_in = response;
    end else begin
      update_in.node   = node_index;
      update_in.parity = marker.parity;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(update_entry_t)),
      .DEPTH(UPDATE_DEPTH)
  ) u_updates (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(update_push),
      .in_ready(update_ready),
      .in_data(update_in),
      .out_valid(update_valid),
      .out_ready(update_pop),
      .out_data(update_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Track each chunk parity until its results are written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_issued  <= '0;
      upd_pending <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        upd_pending[parity] <= upd_pending[parity] +
            PendingWidth'(issue && (marker.parity == parity[0])) -
            PendingWidth'(out_valid && out_ready && (out_data.parity == parity[0]));
        if (marker_pop && (marker.parity == parity[0])) begin
          all_issued[parity] <= 1'b1;
        end else if (done_any && (done_pick == parity[0])) begin
          all_issued[parity] <= 1'b0;
        end
      end
    end
  end

  assign done_any = (all_issued[0] && (upd_pending[0] == '0)) ||
      (all_issued[1] && (upd_pending[1] == '0));
  assign done_pick = !(all_issued[0] && (upd_pending[0] == '0));
  assign mcast.chunk_done = done_any;
  assign mcast.chunk_done_parity = done_pick;

  // Reserve the exit place and the side queue place of every entering item. Updates
  // need room in the output queue, and any item whose sequence has a 16-lane table op
  // holds a side queue credit until it leaves, so it can take the function unit on every
  // trip. Lane-uniform table ops go to the function stage and need no credit.
  always_comb begin
    msg_table = 1'b0;
    upd_table = 1'b0;
    for (int pc = 0; pc < MSG_OPS; pc++) begin
      msg_table |= (PC_W'(pc) < local_cfg.msg_len) && op_is_table(local_cfg.msg_ops[pc].opcode) &&
          !local_cfg.msg_uniform[pc];
    end
    for (int pc = 0; pc < UPD_OPS; pc++) begin
      upd_table |= (PC_W'(pc) < local_cfg.upd_len) && op_is_table(local_cfg.upd_ops[pc].opcode) &&
          !local_cfg.upd_uniform[pc];
    end
  end

  assign message_needs_side = msg_table;
  assign update_needs_side = upd_table || update_head.sqrt;
  assign update_allowed = update_valid && out_available && !retire_starved &&
      (!update_needs_side || side_available);
  assign message_allowed = target_available && !retire_starved &&
      (!message_needs_side || side_available);

  // Entry order: looping items, then aggregates, then new messages
  assign take_update = !loop_back && update_allowed;
  assign update_pop = take_update;
  assign out_take = take_update;
  assign out_give = out_valid && out_ready;
  assign side_take = (take_update && update_needs_side) || (take_message && message_needs_side);
  assign side_give = (message_push || update_exit) && exit_item.credit;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_credit #(
      .CREDITS(OUT_DEPTH)
  ) u_out_credit (
      .clk(clk),
      .rst_n(rst_n),
      .take(out_take),
      .give(out_give),
      .available(out_available),
      .count()
  );

  pgn_credit #(
      .CREDITS(SIDE_DEPTH)
  ) u_side_credit (
      .clk(clk),
      .rst_n(rst_n),
      .take(side_take),
      .give(side_give),
      .available(side_available),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read the node operands of the item that may enter. The read does not wait for the
  // exit decision, which keeps it off the loop-back path. It is enabled only when an
  // aggregate or a message is waiting, because the queue heads are unknown otherwise.
  assign read_node   = update_allowed ? update_head.node : target_index;
  assign read_parity = update_allowed ? update_head.parity : head.parity;

  // Form a new item at program counter 0
  always_comb begin
    mpu_item_t entering;
    entering = '0;
    if (update_allowed) begin
      entering.valid = 1'b1;
      entering.update = 1'b1;
      entering.node[LocalWidth-1:0] = update_head.node;
      entering.parity = update_head.parity;
      entering.graph = graph_of(update_head.node, index, local_cfg.mode, local_cfg.split);
      entering.sqrt = update_head.sqrt;
      entering.overflow = update_head.overflow;
      entering.credit = update_needs_side;
      entering.x = update_head.agg;
    end else begin
      entering.valid = message_allowed;
      entering.node[LocalWidth-1:0] = target_index;
      entering.parity = head.parity;
      entering.round = head.round;
      entering.graph = graph_of(target_index, index, local_cfg.mode, local_cfg.split);
      entering.credit = message_needs_side;
      entering.scalar = head.ssc;
      entering.x = head.src;
    end
    entering.pool = pool;
    new_item = with_op(entering, local_cfg.msg_ops, local_cfg.msg_len, local_cfg.upd_ops,
                       local_cfg.upd_len);
    new_item.select_a = entry_select(new_item.select_a);
    new_item.select_b = entry_select(new_item.select_b);
  end

  assign loop_item = with_op(
      exit_item, local_cfg.msg_ops, local_cfg.msg_len, local_cfg.upd_ops, local_cfg.upd_len
  );
  assign ring_next = loop_back ? loop_item : new_item;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_valid   <= 1'b0;
      ring_entered <= 1'b0;
    end else begin
      ring_valid   <= ring_next.valid;
      ring_entered <= !loop_back;
    end
  end

  always_ff @(posedge clk) begin
    ring_data <= ring_next;
  end

  always_comb begin
    ring_in = ring_data;
    ring_in.valid = ring_valid;
  end

  // ALU slots and the function stage between them
  // The first of them takes a new item's node operands from the register file read
  pgn_mpu_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .msg_ops(local_cfg.msg_ops),
      .msg_len(local_cfg.msg_len),
      .msg_uniform(local_cfg.msg_uniform),
      .upd_ops(local_cfg.upd_ops),
      .upd_len(local_cfg.upd_len),
      .upd_uniform(local_cfg.upd_uniform),
      .bank(bank),
      .node_valid(ring_entered && stage_at[0]),
      .node_piece(node_read.piece),
      .node_scalar(node_read.scalar),
      .stage_at(stage_at),
      .in_item(stage_in),
      .out_item(stage_out)
  );

  pgn_mpu_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .msg_ops(local_cfg.msg_ops),
      .msg_len(local_cfg.msg_len),
      .upd_ops(local_cfg.upd_ops),
      .upd_len(local_cfg.upd_len),
      .bank(bank),
      .node_valid(ring_entered),
      .node_piece(node_read.piece),
      .node_scalar(node_read.scalar),
      .stage_at(stage_at),
      .stage_in(stage_in),
      .stage_out(stage_out),
      .in_item(ring_in),
      .out_item(last_item)
  );

  // Items with a 16-lane table op or a square root go to the side queue, the others pass
  // it. An item that reaches the exit with a lane-uniform table op goes round again to
  // the function stage.
  assign to_side = last_item.valid && (last_item.sqrt || (last_item.active && op_is_table(
      last_item.op.opcode
  ) && !op_uniform(
      last_item, local_cfg.msg_uniform, local_cfg.upd_uniform
  )));
  assign bypass_valid = last_item.valid && !to_side;

  always_comb begin
    side_in = last_item;
    side_in.valid = to_side;
  end

  pgn_mpu_func u_func (
      .clk(clk),
      .rst_n(rst_n),
      .bank(bank),
      .in_item(side_in),
      .out_valid(side_valid),
      .out_ready(side_ready),
      .out_item(side_item)
  );

  // Passing items leave first. A side queue item that loses the exit stops new entries
  // until it leaves, because the bubble this makes is the only way it is sure to get out.
  assign side_ready = !bypass_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_starved <= 1'b0;
    end else begin
      retire_starved <= side_valid && bypass_valid;
    end
  end

  always_comb begin
    exit_item = side_item;
    if (bypass_valid) begin
      exit_item = last_item;
    end
    exit_item.valid = bypass_valid || side_valid;
  end

  // Leave, or go round again, decided for each source apart from the exit multiplexer
  function automatic logic finished(input logic sqrt, input logic update, input logic [PC_W-1:0] pc,
                                    input logic [PC_W-1:0] msg_len, input logic [PC_W-1:0] upd_len);
    return !sqrt && (pc >= (update ? upd_len : msg_len));
  endfunction

  assign bypass_done = finished(
      last_item.sqrt, last_item.update, last_item.pc, local_cfg.msg_len, local_cfg.upd_len
  );
  assign side_done = finished(
      side_item.sqrt, side_item.update, side_item.pc, local_cfg.msg_len, local_cfg.upd_len
  );
  assign exit_done = bypass_valid ? bypass_done : side_valid && side_done;
  assign loop_back = bypass_valid ? !bypass_done : side_valid && !side_done;
  assign message_push = exit_done && !exit_item.update;
  assign update_exit = exit_done && exit_item.update;

  // Messages go to the gather
  assign agg.msg_valid = message_push;
  assign agg.msg_node = exit_item.node[LocalWidth-1:0];
  assign agg.msg_parity = exit_item.parity;
  assign agg.msg_data = exit_item.temps[0];
  assign mcast.retire = message_push;
  assign mcast.retire_round = exit_item.round;

  always_comb begin
    overflow = '0;
    if ((message_push || update_exit) && exit_item.overflow) begin
      overflow[exit_item.graph] = 1'b1;
    end
  end

  // Update results go to the output queue, lanes past the width cleared
  assign exit_chunk = chunk_of[exit_item.parity];
  assign exit_node  = pool ? NODE_W'(exit_item.graph) : {exit_item.node[LocalWidth-1:0], index};

  always_comb begin
    exit_result = (local_cfg.upd_len == '0) ? exit_item.x : exit_item.temps[0];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ({1'b0, exit_chunk, LANE_W'(lane)} >= local_cfg.out_width) begin
        exit_result[DATA_W*lane+:DATA_W] = '0;
      end
    end
  end

  always_comb begin
    out_next.parity = exit_item.parity;
    out_next.pool   = pool;
    out_next.scw    = exit_item.scw;
    out_next.chunk  = exit_chunk;
    out_next.node   = exit_node;
    out_next.data   = exit_result;
    out_next.scalar = exit_item.scalar;
    if (pool) begin
      out_next.addr = FEAT_ADDR_W'({
        local_cfg.gvec_buf, exit_item.graph, exit_chunk[CHUNK_IDX_W-1:1]
      });
    end else begin
      out_next.addr = local_cfg.out_base + FEAT_ADDR_W'(exit_node * local_cfg.wpn) +
          FEAT_ADDR_W'(exit_chunk[CHUNK_IDX_W-1:1]);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(update_exit),
      .in_ready(out_ready_in),
      .in_data(out_next),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
