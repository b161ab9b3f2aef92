// Scatter unit

module pgn_scatter
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  scatter_cfg_t                            cfg,
    input  logic                [    CHUNK_IDX_W:0] upstream_chunks,
    input  logic                                    consts_ready,
    output logic                [    CHUNK_IDX_W:0] chunks_released,
    output logic                                    done,
           pgn_route_if.reader                      route,
           pgn_fbuf_if.client                       piece_rd,
           pgn_fbuf_if.client                       gvec_rd,
    input  logic                                    scalar_busy,
    output logic                                    src_scalar_read,
    output logic                [  CHUNK_IDX_W-1:0] src_scalar_chunk,
    output logic                [       NODE_W-1:0] src_scalar_node,
    input  logic                [SCALAR_WORD_W-1:0] src_scalar_word,
    output logic                                    dst_scalar_read,
    output logic                [  CHUNK_IDX_W-1:0] dst_scalar_chunk,
    output logic                [       NODE_W-1:0] dst_scalar_node,
    input  logic                [SCALAR_WORD_W-1:0] dst_scalar_word,
    input  logic                [       DATA_W-1:0] dst_scalar_inv,
    output logic                                    gvec_load_valid,
    output logic                                    gvec_load_parity,
    output logic                                    gvec_load_graph,
    output logic                [      CHUNK_W-1:0] gvec_load_data,
    output logic                                    const_load_valid,
    output logic                                    const_load_parity,
    output logic                [  CHUNK_IDX_W-1:0] const_load_chunk,
           pgn_mcast_if.scatter                     mcast            [NUM_MPUS]
);

  localparam int unsigned Latency = FBUF_LATENCY;
  localparam int unsigned BufferDepth = 8;
  localparam int unsigned CountWidth = $clog2(BufferDepth + Latency + 1);
  localparam int unsigned PendingWidth = CountWidth;
  localparam int unsigned PieceReads = 4;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_SLOT,
    WALK_SOURCES,
    WALK_MARKER
  } walk_state_e;

  // Walker request in flight
  typedef struct packed {
    logic valid;


    logic                   piece;
    logic                   scalar;
    logic [SLOT_W-1:0]      slot;
    logic                   round;
    logic                   parity;
    logic [CHUNK_IDX_W-1:0] chunk;
  } walk_flight_t;

  // Pair whose codes have returned, waiting for its source piece
  typedef struct packed {
    logic                   piece;
    logic                   scalar;
    logic [MAX_NODES-1:0]   targets;
    logic                   round;
    logic                   parity;
    logic [CHUNK_IDX_W-1:0] chunk;
  } walk_join_t;

  // Multicast waiting for credits
  typedef struct packed {
    logic [MAX_NODES-1:0]     targets;
    logic                     round;
    logic                     parity;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [CHUNK_W-1:0]       src;
    logic [SCALAR_WORD_W-1:0] ssc;
  } pending_t;

  // Pass state
  logic                                                                          active;
  logic         [              1:0]                                              set_busy;
  logic         [              1:0][            NUM_MPUS-1:0]                    set_done;
  logic         [              1:0]                                              release_set;
  logic                                                                          pool;

  // Loader
  logic                                                                          load_start;
  logic                                                                          load_parity;
  logic         [    CHUNK_IDX_W:0]                                              loaded_chunks;
  logic                                                                          load_want_piece;
  logic         [  FEAT_ADDR_W-1:0]                                              load_addr;
  logic         [              1:0]                                              load_half;
  logic                                                                          load_accept;
  logic                                                                          dst_valid;
  logic                                                                          dst_parity;
  logic         [       NODE_W-1:0]                                              dst_node;
  logic         [      CHUNK_W-1:0]                                              dst_data;
  logic         [SCALAR_WORD_W-1:0]                                              dst_scalar;
  logic         [       DATA_W-1:0]                                              dst_inv;

  // Walker
  walk_state_e                                                                   walk_state;
  logic         [    CHUNK_IDX_W:0]                                              walk_chunk;
  logic         [    MAX_SLOTS-1:0]                                              slot_mask;
  logic         [       SLOT_W-1:0]                                              slot;
  logic         [       SLOT_W-1:0]                                              walk_slot;
  logic         [    MAX_NODES-1:0]                                              source_mask;
  logic         [       NODE_W-1:0]                                              source;
  logic                                                                          round;
  logic                                                                          round_clear;
  logic                                                                          slot_start;
  logic                                                                          walk_take;
  logic                                                                          walk_held;
  logic         [       NODE_W-1:0]                                              walk_source;
  logic                                                                          walk_round;
  logic         [       SLOT_W-1:0]                                              walk_pair_slot;
  logic                                                                          walk_want_piece;
  logic                                                                          walk_accept;
  logic         [      Latency-1:0]                                              ssc_line;
  logic         [SCALAR_WORD_W-1:0]                                              ssc_head;
  logic                                                                          ssc_pop;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                          ssc_ready;
  logic                                                                          ssc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                          edge_in_range;
  logic         [      Latency-1:0][$bits(walk_flight_t)-1:0]                    walk_line;
  walk_flight_t                                                                  walk_next;
  walk_flight_t                                                                  walk_arrive;
  logic         [      Latency-1:0][                     2:0]                    edge_line;
  logic         [              1:0][        PendingWidth-1:0]                    pending;
  logic         [   CountWidth-1:0]                                              reserved;
  walk_join_t                                                                    join_in;
  walk_join_t                                                                    join_head;
  walk_join_t                                                                    join_current;
  logic                                                                          join_valid;
  logic                                                                          join_current_valid;
  logic                                                                          join_pop;
  logic                                                                          join_bypass;
  logic         [   CountWidth-1:0]                                              join_count;
  logic                                                                          piece_push;
  logic                                                                          piece_owner;
  logic                                                                          walk_piece_arrive;
  logic                                                                          load_piece_arrive;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                          join_ready;
  logic                                                                          owner_ready;
  logic                                                                          owner_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Feature memory port shared by the loader and the walker
  logic                                                                          prefer_walker;
  logic                                                                          walker_turn;
  logic                                                                          port_waiting;
  logic                                                                          port_walker;

  // Multicasts waiting for credits
  logic                                                                          buffer_push;
  // Read by the checker only, since places are reserved before each request
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                          buffer_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t                                                                      buffer_in;
  logic                                                                          buffer_valid;
  pending_t                                                                      buffer_head;
  logic                                                                          buffer_pop;
  logic         [   CountWidth-1:0]                                              buffer_count;
  logic         [     NUM_MPUS-1:0][         LOCAL_NODES-1:0]                    mpu_targets;
  logic         [     NUM_MPUS-1:0]                                              needed;
  logic         [     NUM_MPUS-1:0]                                              credit_ok;
  logic         [     NUM_MPUS-1:0]                                              credit_take;
  logic         [     NUM_MPUS-1:0]                                              credit_give;
  logic                                                                          multicast;
  logic                                                                          marker;
  logic         [     NUM_MPUS-1:0][         LOCAL_NODES-1:0]                    marker_nodes;
  logic         [     NUM_MPUS-1:0]                                              retire;
  logic         [     NUM_MPUS-1:0]                                              retire_round;
  logic         [     NUM_MPUS-1:0]                                              chunk_done;
  logic         [     NUM_MPUS-1:0]                                              chunk_done_parity;
  logic         [     NUM_MPUS-1:0][                     1:0][OUTSTANDING_W-1:0] outstanding;

  function automatic logic [NODE_W-1:0] lowest_node(input logic [MAX_NODES-1:0] mask);
    logic [NODE_W-1:0] index;
    index = '0;
    for (int bit_index = MAX_NODES - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) index = NODE_W'(bit_index);
    end
    return index;
  endfunction

  function automatic logic [SLOT_W-1:0] lowest_slot(input logic [MAX_SLOTS-1:0] mask);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int bit_index = MAX_SLOTS - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) index = SLOT_W'(bit_index);
    end
    return index;
  endfunction

  function automatic logic [FEAT_ADDR_W-1:0] node_word(
      input logic [FEAT_ADDR_W-1:0] base, input logic [NODE_W-1:0] node, input logic [2:0] wpn,
      input logic [CHUNK_IDX_W-2:0] word);
    return base + FEAT_ADDR_W'(node * wpn) + FEAT_ADDR_W'(word);
  endfunction

  function automatic logic [LOCAL_W:0] count_targets(input logic [LOCAL_NODES-1:0] targets);
    logic [LOCAL_W:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < LOCAL_NODES; bit_index++) begin
      count += (LOCAL_W + 1)'(targets[bit_index]);
    end
    return count;
  endfunction

  assign pool = (cfg.mode == MODE_POOL);

  // Pass progress: a parity set is released when every MPU has finished its chunk
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      release_set[parity] = set_busy[parity] && (set_done[parity] == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active          <= 1'b0;
      set_busy        <= '0;
      set_done        <= '0;
      chunks_released <= '0;
      done            <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active          <= 1'b1;
        chunks_released <= '0;
      end else if (active && (chunks_released == cfg.num_chunks)) begin
        active <= 1'b0;
        done   <= 1'b1;
      end else begin
        chunks_released <= chunks_released + (CHUNK_IDX_W + 1)'(release_set[0]) +
            (CHUNK_IDX_W + 1)'(release_set[1]);
      end
      for (int parity = 0; parity < 2; parity++) begin
        for (int unit = 0; unit < NUM_MPUS; unit++) begin
          if (chunk_done[unit] && (chunk_done_parity[unit] == parity[0])) begin
            set_done[parity][unit] <= 1'b1;
          end
        end
        if (release_set[parity]) begin
          set_busy[parity] <= 1'b0;
          set_done[parity] <= '0;
        end else if (load_start && (load_parity == parity[0])) begin
          set_busy[parity] <= 1'b1;
        end
      end
    end
  end

  // Loader: destination pieces, scalar words and graph vectors of each chunk
  pgn_scatter_loader u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cfg(cfg),
      .upstream_chunks(upstream_chunks),
      .consts_ready(consts_ready),
      .set_busy(set_busy),
      .load_start(load_start),
      .load_parity(load_parity),
      .loaded_chunks(loaded_chunks),
      .piece_want(load_want_piece),
      .piece_addr(load_addr),
      .piece_half(load_half),
      .piece_accept(load_accept),
      .piece_arrive(load_piece_arrive),
      .piece_data(piece_rd.rsp_data),
      .gvec_rd(gvec_rd),
      .scalar_busy(scalar_busy),
      .scalar_read(dst_scalar_read),
      .scalar_chunk(dst_scalar_chunk),
      .scalar_node(dst_scalar_node),
      .scalar_word(dst_scalar_word),
      .scalar_inv(dst_scalar_inv),
      .dst_valid(dst_valid),
      .dst_parity(dst_parity),
      .dst_node(dst_node),
      .dst_data(dst_data),
      .dst_scalar(dst_scalar),
      .dst_inv(dst_inv),
      .gvec_load_valid(gvec_load_valid),
      .gvec_load_parity(gvec_load_parity),
      .gvec_load_graph(gvec_load_graph),
      .gvec_load_data(gvec_load_data),
      .const_load_valid(const_load_valid),
      .const_load_parity(const_load_parity),
      .const_load_chunk(const_load_chunk)
  );

  // Walker: one round per slot present, one multicast per source of the slot
  assign edge_in_range = ({1'b0, cfg.edge_chunk} + 7'(walk_chunk)) < 7'(SLOT_PIECE_CHUNKS);
  assign slot_start = (walk_state == WALK_SLOT) && (slot_mask != '0) && round_clear;
  assign slot = lowest_slot(slot_mask);
  assign source = lowest_node(source_mask);

  // Round r + 2 starts only when round r has left the buffer and every MPU retired it
  always_comb begin
    round_clear = (pending[round] == '0);
    for (int unit = 0; unit < NUM_MPUS; unit++) begin
      if (outstanding[unit][round] != '0) round_clear = 1'b0;
    end
  end

  // Take the next source into the held request, reading its scalar word as it is taken
  assign walk_take = (walk_state == WALK_SOURCES) && (source_mask != '0) &&
      (reserved < CountWidth'(BufferDepth)) && (!walk_held || walk_accept) &&
      (!cfg.need_ssc || !scalar_busy);
  assign walk_want_piece = walk_held && cfg.need_src;
  assign walk_accept = walk_held && (!cfg.need_src || (walker_turn && piece_rd.req_ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_held <= 1'b0;
    end else if (start) begin
      walk_held <= 1'b0;
    end else if (walk_take) begin
      walk_held <= 1'b1;
    end else if (walk_accept) begin
      walk_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take) begin
      walk_source <= source;
      walk_round <= round;
      walk_pair_slot <= walk_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state  <= WALK_IDLE;
      walk_chunk  <= '0;
      slot_mask   <= '0;
      source_mask <= '0;
      round       <= 1'b0;
    end else if (start) begin
      walk_state <= WALK_WAIT;
      walk_chunk <= '0;
      round      <= 1'b0;
    end else begin
      case (walk_state)
        WALK_WAIT: begin
          if (walk_chunk == cfg.num_chunks) begin
            walk_state <= WALK_IDLE;
          end else if (loaded_chunks > walk_chunk) begin
            if (cfg.mode == MODE_ROUTED) begin
              walk_state <= WALK_SLOT;
              slot_mask  <= route.slot_present[cfg.table_buf];
            end else begin
              walk_state <= WALK_MARKER;
            end
          end
        end
        WALK_SLOT: begin
          if (slot_mask == '0) begin
            walk_state <= WALK_MARKER;
          end else if (slot_start) begin
            walk_state      <= WALK_SOURCES;
            slot_mask[slot] <= 1'b0;
            source_mask     <= route.slot_sources[cfg.table_buf][slot] & cfg.node_live;
          end
        end
        WALK_SOURCES: begin
          if (source_mask == '0) begin
            walk_state <= WALK_SLOT;
            round      <= !round;
          end else if (walk_take) begin
            source_mask[source] <= 1'b0;
          end
        end
        WALK_MARKER: begin
          if (marker) begin
            walk_state <= WALK_WAIT;
            walk_chunk <= walk_chunk + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      walk_slot <= slot;
    end
  end

  // Edge piece of the round, and the code row, source piece and scalar word of each source
  assign route.piece_req_valid = slot_start && edge_in_range;
  assign route.piece_req_buf   = cfg.slot_buf;
  assign route.piece_req_slot  = slot;
  assign route.piece_req_chunk = CHUNK_IDX_W'(cfg.edge_chunk + 6'(walk_chunk));
  assign route.row_req_valid   = walk_accept;
  assign route.row_req_buf     = cfg.table_buf;
  assign route.row_req_node    = walk_source;

  assign src_scalar_read       = walk_take && cfg.need_ssc;
  assign src_scalar_chunk      = walk_chunk[CHUNK_IDX_W-1:0];
  assign src_scalar_node       = source;

  always_comb begin
    walk_next        = '0;
    walk_next.valid  = walk_accept;


    walk_next.piece  = walk_accept && cfg.need_src;
    walk_next.scalar = walk_accept && cfg.need_ssc;
    walk_next.slot   = walk_pair_slot;
    walk_next.round  = walk_round;
    walk_next.parity = walk_chunk[0];
    walk_next.chunk  = walk_chunk[CHUNK_IDX_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_line <= '0;
      edge_line <= '0;
      ssc_line  <= '0;
    end else begin
      walk_line[0] <= walk_next;
      edge_line[0] <= {slot_start, slot_start && !edge_in_range, round};
      ssc_line[0]  <= src_scalar_read;
      for (int stage = 1; stage < Latency; stage++) begin
        walk_line[stage] <= walk_line[stage-1];
        edge_line[stage] <= edge_line[stage-1];
        ssc_line[stage]  <= ssc_line[stage-1];
      end
    end
  end

  // A source is taken before its piece is requested, so its scalar word arrives first
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH(SCALAR_WORD_W),
      .DEPTH(BufferDepth)
  ) u_source_scalars (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ssc_line[Latency-1]),
      .in_ready(ssc_ready),
      .in_data(src_scalar_word),
      .out_valid(ssc_valid),
      .out_ready(ssc_pop),
      .out_data(ssc_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ssc_pop = join_pop && join_current.scalar;

  assign walk_arrive = walk_line[Latency-1];

  // Pairs not yet multicast, by round parity, and buffer places taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        pending[parity] <= pending[parity] +
            PendingWidth'(walk_take && (round == parity[0])) -
            PendingWidth'(buffer_pop && (buffer_head.round == parity[0]));
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    reserved = buffer_count + join_count + CountWidth'(walk_held);
    for (int stage = 0; stage < Latency; stage++) begin
      walk_flight_t flight;
      flight = walk_line[stage];
      reserved += CountWidth'(flight.valid);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Alternate the feature memory port when both want it. A request that waits keeps the
  // port, since the memory expects it to hold still until taken.
  assign walker_turn = port_waiting ? port_walker :
      (walk_want_piece && (prefer_walker || !load_want_piece));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_walker <= 1'b0;
      port_waiting  <= 1'b0;
      port_walker   <= 1'b0;
    end else begin
      if (walk_want_piece && load_want_piece && !port_waiting) begin
        prefer_walker <= !walker_turn;
      end
      port_waiting <= piece_rd.req_valid && !piece_rd.req_ready;
      port_walker  <= walker_turn;
    end
  end

  assign load_accept = !walker_turn && load_want_piece && piece_rd.req_ready;

  assign piece_rd.req_valid = walker_turn ? walk_want_piece : load_want_piece;
  assign piece_rd.req_write = 1'b0;
  assign piece_rd.req_addr = walker_turn ? node_word(
      cfg.src_base, walk_source, cfg.wpn, walk_chunk[CHUNK_IDX_W-1:1]
  ) : load_addr;
  assign piece_rd.req_half = walker_turn ? (walk_chunk[0] ? 2'b10 : 2'b01) : load_half;
  assign piece_rd.req_wdata = '0;

  // Record the owner of each piece read, since the memory answers the port in order
  assign piece_push = piece_rd.req_valid && piece_rd.req_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH(1),
      .DEPTH(PieceReads)
  ) u_piece_owner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_push),
      .in_ready(owner_ready),
      .in_data(walker_turn),
      .out_valid(owner_valid),
      .out_ready(piece_rd.rsp_valid),
      .out_data(piece_owner),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign walk_piece_arrive = piece_rd.rsp_valid && piece_owner;
  assign load_piece_arrive = piece_rd.rsp_valid && !piece_owner;

  // Targets of each returning source: destinations whose code names this slot
  always_comb begin
    join_in = '0;
    for (int node = 0; node < MAX_NODES; node++) begin
      join_in.targets[node] = route.row_rsp_codes[node][CODE_ENTRY_W-1] &&
          (route.row_rsp_codes[node][SLOT_W-1:0] == walk_arrive.slot) && cfg.node_live[node];
    end
    join_in.piece = walk_arrive.piece;
    join_in.scalar = walk_arrive.scalar;
    join_in.round = walk_arrive.round;
    join_in.parity = walk_arrive.parity;
    join_in.chunk = walk_arrive.chunk;
  end

  // Hold the codes until the source piece returns. A piece that returns with its codes
  // passes the queue when the queue is empty.
  pgn_fifo #(
      .WIDTH($bits(walk_join_t)),
      .DEPTH(BufferDepth)
  ) u_join (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_arrive.valid && !join_bypass),
      .in_ready(join_ready),
      .in_data(join_in),
      .out_valid(join_valid),
      .out_ready(join_pop && join_valid),
      .out_data(join_head),
      .count(join_count)
  );

  assign join_current = join_valid ? join_head : join_in;
  assign join_current_valid = join_valid || walk_arrive.valid;
  assign join_pop = join_current_valid && (!join_current.piece || walk_piece_arrive);
  assign join_bypass = !join_valid && join_pop;

  always_comb begin
    buffer_in.targets = join_current.targets;
    buffer_in.round = join_current.round;
    buffer_in.parity = join_current.parity;
    buffer_in.chunk = join_current.chunk;
    buffer_in.src = '0;
    if (join_current.piece) begin
      buffer_in.src = join_current.chunk[0] ? piece_rd.rsp_data[WORD_W-1:CHUNK_W] :
          piece_rd.rsp_data[CHUNK_W-1:0];
    end
    buffer_in.ssc = join_current.scalar ? ssc_head : '0;
  end

  assign buffer_push = join_pop;

  pgn_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(BufferDepth)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buffer_push),
      .in_ready(buffer_ready),
      .in_data(buffer_in),
      .out_valid(buffer_valid),
      .out_ready(buffer_pop),
      .out_data(buffer_head),
      .count(buffer_count)
  );

  // Multicast when every targeted MPU holds a credit
  always_comb begin
    for (int unit = 0; unit < NUM_MPUS; unit++) begin
      for (int local_node = 0; local_node < LOCAL_NODES; local_node++) begin
        mpu_targets[unit][local_node] = buffer_head.targets[local_node*NUM_MPUS+unit];
        marker_nodes[unit][local_node] = pool ?
            ((local_node == 0) && (unit < GRAPHS_PER_WAVE) &&
             cfg.graph_live[unit%GRAPHS_PER_WAVE]) :
            cfg.node_live[local_node*NUM_MPUS+unit];
      end
      needed[unit] = (mpu_targets[unit] != '0);
    end
  end

  assign multicast = buffer_valid && ((needed & ~credit_ok) == '0);
  assign buffer_pop = multicast;
  assign marker = (walk_state == WALK_MARKER) && (reserved == '0) && (credit_ok == '1);
  assign credit_take = marker ? '1 : (multicast ? needed : '0);

  for (genvar unit = 0; unit < NUM_MPUS; unit++) begin : g_mpu
    /* verilator lint_off PINCONNECTEMPTY */
    pgn_credit #(
        .CREDITS(MPU_QUEUE_DEPTH)
    ) u_credit (
        .clk(clk),
        .rst_n(rst_n),
        .take(credit_take[unit]),
        .give(credit_give[unit]),
        .available(credit_ok[unit]),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign credit_give[unit] = mcast[unit].credit;
    assign retire[unit] = mcast[unit].retire;
    assign retire_round[unit] = mcast[unit].retire_round;
    assign chunk_done[unit] = mcast[unit].chunk_done;
    assign chunk_done_parity[unit] = mcast[unit].chunk_done_parity;

    assign mcast[unit].item_valid = credit_take[unit];
    assign mcast[unit].item_marker = marker;
    assign mcast[unit].item_targets = marker ? marker_nodes[unit] : mpu_targets[unit];
    assign mcast[unit].item_round = buffer_head.round;
    assign mcast[unit].item_parity = marker ? walk_chunk[0] : buffer_head.parity;
    assign mcast[unit].item_chunk = marker ? walk_chunk[CHUNK_IDX_W-1:0] : buffer_head.chunk;
    assign mcast[unit].item_src = buffer_head.src;
    assign mcast[unit].item_ssc = buffer_head.ssc;

    assign mcast[unit].edge_valid = edge_line[Latency-1][2];
    assign mcast[unit].edge_round = edge_line[Latency-1][0];
    assign mcast[unit].edge_data = edge_line[Latency-1][1] ? '0 : route.piece_rsp_data;

    assign mcast[unit].dst_valid = dst_valid && (dst_node[MPU_W-1:0] == MPU_W'(unit));
    assign mcast[unit].dst_parity = dst_parity;
    assign mcast[unit].dst_node = dst_node[NODE_W-1:MPU_W];
    assign mcast[unit].dst_scalar = dst_scalar;
    assign mcast[unit].dst_inv = dst_inv;
    assign mcast[unit].dst_data = dst_data;

    // Items of each round parity not yet retired by this MPU
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[unit] <= '0;
      end else begin
        for (int parity = 0; parity < 2; parity++) begin
          outstanding[unit][parity] <= outstanding[unit][parity] +
              ((multicast && (buffer_head.round == parity[0])) ?
              OUTSTANDING_W'(count_targets(mpu_targets[unit])) : '0) -
              OUTSTANDING_W'(retire[unit] && (retire_round[unit] == parity[0]));
        end
      end
    end
  end

endmodule
