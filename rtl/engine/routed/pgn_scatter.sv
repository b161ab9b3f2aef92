// Scatter unit

module pgn_scatter
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS       = NUM_MPUS,
    localparam int unsigned LocalNodes = MAX_NODES / MPUS,
    localparam int unsigned LocalWidth = $clog2(LocalNodes),
    localparam int unsigned MpuWidth   = $clog2(MPUS)
) (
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
           pgn_fbuf_if.client                       dst_rd,
           pgn_fbuf_if.client                       gvec_rd,
           pgn_fbuf_if.client                       stage_src_rd,
           pgn_fbuf_if.client                       stage_dst_rd,
    input  logic                [    CHUNK_IDX_W:0] stage_complete,
    output logic                                    stage_release,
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
           pgn_mcast_if.scatter                     mcast            [MPUS]
);

  localparam int unsigned Latency = ROUTE_LATENCY;
  localparam int unsigned Depth = 12;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PendingWidth = CountWidth;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_SLOT,
    WALK_SOURCES,
    WALK_MARKER
  } walk_state_e;

  // Pair or chunk marker on its way to the routing tables and the scalar table
  typedef struct packed {
    logic                    valid;
    logic                    marker;
    logic                    piece;
    logic                    scalar;
    logic [SLOT_W-1:0]       slot;
    logic [EDGE_ROUND_W-1:0] round;
    logic                    parity;
    logic [CHUNK_IDX_W-1:0]  chunk;
  } walk_flight_t;

  // Multicast waiting for its source piece and its credits
  typedef struct packed {
    logic                     marker;
    logic                     piece;
    logic [MAX_NODES-1:0]     targets;
    logic [EDGE_ROUND_W-1:0]  round;
    logic                     parity;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [SCALAR_WORD_W-1:0] ssc;
  } pending_t;

  // Pass state
  logic                                                                          active;
  logic         [              1:0]                                              set_busy;
  logic         [              1:0][                MPUS-1:0]                    set_done;
  logic         [              1:0]                                              release_set;
  logic                                                                          pool;
  logic         [    CHUNK_IDX_W:0]                                              load_upstream;

  // Loader
  logic                                                                          load_start;
  logic                                                                          load_parity;
  logic         [    CHUNK_IDX_W:0]                                              loaded_chunks;
  logic                                                                          load_want_piece;
  logic         [  FEAT_ADDR_W-1:0]                                              load_addr;
  logic         [              1:0]                                              load_half;
  logic                                                                          load_accept;
  logic                                                                          load_rsp_valid;
  logic         [       WORD_W-1:0]                                              load_rsp_data;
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
  logic         [    MAX_SLOTS-1:0]                                              slot_below;
  logic         [    MAX_SLOTS-1:0]                                              slot_rest;
  logic         [    MAX_NODES-1:0]                                              slot_sources;
  logic         [       SLOT_W-1:0]                                              walk_slot;
  logic         [    MAX_NODES-1:0]                                              source_mask;
  logic         [    MAX_NODES-1:0]                                              source_rest;
  logic         [       NODE_W-1:0]                                              source;
  logic         [ EDGE_ROUND_W-1:0]                                              round;
  logic         [ EDGE_ROUND_W-1:0]                                              walk_round;
  logic                                                                          round_clear;
  logic                                                                          slot_start;
  logic                                                                          room;
  logic                                                                          walk_take;
  logic                                                                          last_take;
  logic                                                                          marker_take;
  logic                                                                          edge_in_range;
  logic         [      Latency-1:0][$bits(walk_flight_t)-1:0]                    walk_line;
  walk_flight_t                                                                  walk_next;
  walk_flight_t                                                                  walk_arrive;
  logic         [      Latency-1:0][        EDGE_ROUND_W+1:0]                    edge_line;
  logic         [  EDGE_ROUNDS-1:0][        PendingWidth-1:0]                    pending;
  logic         [   CountWidth-1:0]                                              reserved;

  // Source piece reads, from the feature memory or the staging slot
  logic                                                                          piece_held;
  logic         [       NODE_W-1:0]                                              piece_node;
  logic         [  CHUNK_IDX_W-1:0]                                              piece_chunk;
  logic         [  CHUNK_IDX_W-1:0]                                              edge_chunk;
  logic                                                                          piece_accept;
  logic                                                                          piece_ready;
  logic                                                                          piece_rsp_valid;
  logic         [       WORD_W-1:0]                                              piece_rsp_data;
  logic                                                                          half_head;
  logic                                                                          source_valid;
  logic         [      CHUNK_W-1:0]                                              source_head;
  // Read by the checker only, since places are reserved before each request
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                          half_valid;
  logic                                                                          half_ready;
  logic                                                                          source_ready;
  logic                                                                          buffer_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Multicasts waiting for their piece and credits
  logic                                                                          buffer_push;
  pending_t                                                                      buffer_in;
  logic                                                                          buffer_valid;
  pending_t                                                                      buffer_head;
  logic                                                                          head_ready;
  logic                                                                          buffer_pop;
  logic         [         MPUS-1:0][          LocalNodes-1:0]                    mpu_targets;
  logic         [         MPUS-1:0]                                              needed;
  logic         [         MPUS-1:0]                                              credit_ok;
  logic         [         MPUS-1:0]                                              credit_take;
  logic         [         MPUS-1:0]                                              credit_give;
  logic                                                                          multicast;
  logic                                                                          marker;
  logic         [         MPUS-1:0][          LocalNodes-1:0]                    marker_nodes;
  logic         [         MPUS-1:0]                                              retire;
  logic         [         MPUS-1:0][        EDGE_ROUND_W-1:0]                    retire_round;
  logic         [         MPUS-1:0]                                              chunk_done;
  logic         [         MPUS-1:0]                                              chunk_done_parity;
  logic         [         MPUS-1:0][         EDGE_ROUNDS-1:0][OUTSTANDING_W-1:0] outstanding;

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

  // Bits of a mask with a set bit below them, by a prefix OR of logarithmic depth. The
  // mask without its lowest set bit is the mask and these bits, so no bit number is decoded.
  function automatic logic [MAX_NODES-1:0] nodes_below(input logic [MAX_NODES-1:0] mask);
    logic [MAX_NODES-1:0] below;
    below = mask << 1;
    for (int span = 1; span < MAX_NODES; span *= 2) below |= below << span;
    return below;
  endfunction

  function automatic logic [MAX_SLOTS-1:0] slots_below(input logic [MAX_SLOTS-1:0] mask);
    logic [MAX_SLOTS-1:0] below;
    below = mask << 1;
    for (int span = 1; span < MAX_SLOTS; span *= 2) below |= below << span;
    return below;
  endfunction

  function automatic logic [FEAT_ADDR_W-1:0] node_word(
      input logic [FEAT_ADDR_W-1:0] base, input logic [NODE_W-1:0] node, input logic [2:0] wpn,
      input logic [CHUNK_IDX_W-2:0] word);
    return base + FEAT_ADDR_W'(node * wpn) + FEAT_ADDR_W'(word);
  endfunction

  function automatic logic [LocalWidth:0] count_targets(input logic [LocalNodes-1:0] targets);
    logic [LocalWidth:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < LocalNodes; bit_index++) begin
      count += (LocalWidth + 1)'(targets[bit_index]);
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
        for (int unit = 0; unit < MPUS; unit++) begin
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

  // Loader: destination pieces, scalar words and graph vectors of each chunk. In a staged
  // pass a chunk is loaded once its column group is complete in the staging buffer.
  assign load_upstream = cfg.staged ? stage_complete : upstream_chunks;

  pgn_scatter_loader u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cfg(cfg),
      .upstream_chunks(load_upstream),
      .consts_ready(consts_ready),
      .set_busy(set_busy),
      .load_start(load_start),
      .load_parity(load_parity),
      .loaded_chunks(loaded_chunks),
      .piece_want(load_want_piece),
      .piece_addr(load_addr),
      .piece_half(load_half),
      .piece_accept(load_accept),
      .piece_rsp_valid(load_rsp_valid),
      .piece_data(load_rsp_data),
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

  // Destination pieces have a port of their own, so they never wait behind source pieces
  assign dst_rd.req_valid = load_want_piece && !cfg.stage_dst;
  assign dst_rd.req_write = 1'b0;
  assign dst_rd.req_addr = load_addr;
  assign dst_rd.req_half = load_half;
  assign dst_rd.req_wdata = '0;

  assign stage_dst_rd.req_valid = load_want_piece && cfg.stage_dst;
  assign stage_dst_rd.req_write = 1'b0;
  assign stage_dst_rd.req_addr = load_addr;
  assign stage_dst_rd.req_half = load_half;
  assign stage_dst_rd.req_wdata = '0;

  assign load_accept = cfg.stage_dst ? stage_dst_rd.req_ready : dst_rd.req_ready;
  assign load_rsp_valid = cfg.stage_dst ? stage_dst_rd.rsp_valid : dst_rd.rsp_valid;
  assign load_rsp_data = cfg.stage_dst ? stage_dst_rd.rsp_data : dst_rd.rsp_data;

  // Walker: one round per slot present, one multicast per source of the slot, and a marker
  // at the end of each chunk. Pairs and markers enter one queue, so the walker goes on to
  // the next round and chunk without waiting for the queue to drain.
  assign slot = lowest_slot(slot_mask);
  assign source = lowest_node(source_mask);
  assign room = reserved < CountWidth'(Depth);

  // Round r + 4 starts only when round r has left the queue and every MPU retired it
  always_comb begin
    round_clear = (pending[round] == '0);
    for (int unit = 0; unit < MPUS; unit++) begin
      if (outstanding[unit][round] != '0) round_clear = 1'b0;
    end
  end

  // Take the next source, reading its code row and scalar word as it is taken
  assign source_rest = source_mask & nodes_below(source_mask);

  // Select the sources of the lowest slot with its one-hot bit, not its number
  assign slot_below  = slots_below(slot_mask);
  assign slot_rest   = slot_mask & slot_below;

  always_comb begin
    slot_sources = '0;
    for (int index = 0; index < MAX_SLOTS; index++) begin
      if (slot_mask[index] && !slot_below[index]) begin
        slot_sources |= route.slot_sources[cfg.table_buf][index];
      end
    end
  end

  assign walk_take = (walk_state == WALK_SOURCES) && (source_mask != '0) && room &&
      (!cfg.need_src || !piece_held || piece_accept) && (!cfg.need_ssc || !scalar_busy);
  assign last_take = walk_take && (source_rest == '0);
  assign slot_start = ((walk_state == WALK_SLOT) || last_take) && (slot_mask != '0) && round_clear;
  assign marker_take = (walk_state == WALK_MARKER) && room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state  <= WALK_IDLE;
      walk_chunk  <= '0;
      slot_mask   <= '0;
      source_mask <= '0;
      round       <= '0;
      walk_round  <= '0;
    end else if (start) begin
      walk_state <= WALK_WAIT;
      walk_chunk <= '0;
      round      <= '0;
    end else begin
      if (slot_start) begin
        round      <= round + 1'b1;
        walk_round <= round;
      end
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
            walk_state  <= WALK_SOURCES;
            slot_mask   <= slot_rest;
            source_mask <= slot_sources & cfg.node_live;
          end
        end
        WALK_SOURCES: begin
          if (slot_start) begin
            slot_mask   <= slot_rest;
            source_mask <= slot_sources & cfg.node_live;
          end else if ((source_mask == '0) || last_take) begin
            walk_state  <= (slot_mask == '0) ? WALK_MARKER : WALK_SLOT;
            source_mask <= '0;
          end else if (walk_take) begin
            source_mask <= source_rest;
          end
        end
        WALK_MARKER: begin
          if (marker_take) begin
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

  // Register the edge-piece chunk, which drives the address of every slot-store macro.
  // The walker changes its chunk at least a cycle before it starts the chunk's first
  // slot, so the registered sum is current whenever a piece is requested.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_in_range <= 1'b0;
      edge_chunk    <= '0;
    end else begin
      edge_in_range <= ({1'b0, cfg.edge_chunk} + 7'(walk_chunk)) < 7'(SLOT_PIECE_CHUNKS);
      edge_chunk    <= CHUNK_IDX_W'(cfg.edge_chunk + 6'(walk_chunk));
    end
  end

  // Edge piece of the round, and the code row and scalar word of each source
  assign route.piece_req_valid = slot_start && edge_in_range;
  assign route.piece_req_buf   = cfg.slot_buf;
  assign route.piece_req_slot  = slot;
  assign route.piece_req_chunk = edge_chunk;
  assign route.row_req_valid   = walk_take;
  assign route.row_req_buf     = cfg.table_buf;
  assign route.row_req_node    = source;

  assign src_scalar_read       = walk_take && cfg.need_ssc;
  assign src_scalar_chunk      = walk_chunk[CHUNK_IDX_W-1:0];
  assign src_scalar_node       = source;

  always_comb begin
    walk_next        = '0;
    walk_next.valid  = walk_take || marker_take;
    walk_next.marker = marker_take;
    walk_next.piece  = walk_take && cfg.need_src;
    walk_next.scalar = walk_take && cfg.need_ssc;
    walk_next.slot   = walk_slot;
    walk_next.round  = walk_round;
    walk_next.parity = walk_chunk[0];
    walk_next.chunk  = walk_chunk[CHUNK_IDX_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_line <= '0;
      edge_line <= '0;
    end else begin
      walk_line[0] <= walk_next;
      edge_line[0] <= {slot_start, slot_start && !edge_in_range, round};
      for (int stage = 1; stage < Latency; stage++) begin
        walk_line[stage] <= walk_line[stage-1];
        edge_line[stage] <= edge_line[stage-1];
      end
    end
  end

  assign walk_arrive = walk_line[Latency-1];

  // Source piece request, held until the memory takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_held <= 1'b0;
    end else if (walk_take && cfg.need_src) begin
      piece_held <= 1'b1;
    end else if (piece_accept) begin
      piece_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take && cfg.need_src) begin
      piece_node  <= source;
      piece_chunk <= walk_chunk[CHUNK_IDX_W-1:0];
    end
  end

  assign piece_ready = cfg.stage_src ? stage_src_rd.req_ready : piece_rd.req_ready;
  assign piece_accept = piece_held && piece_ready;
  assign piece_rsp_valid = cfg.stage_src ? stage_src_rd.rsp_valid : piece_rd.rsp_valid;
  assign piece_rsp_data = cfg.stage_src ? stage_src_rd.rsp_data : piece_rd.rsp_data;

  assign piece_rd.req_valid = piece_held && !cfg.stage_src;
  assign piece_rd.req_write = 1'b0;
  assign piece_rd.req_addr = node_word(
      cfg.src_base, piece_node, cfg.wpn, piece_chunk[CHUNK_IDX_W-1:1]
  );
  assign piece_rd.req_half = piece_chunk[0] ? 2'b10 : 2'b01;
  assign piece_rd.req_wdata = '0;

  assign stage_src_rd.req_valid = piece_held && cfg.stage_src;
  assign stage_src_rd.req_write = 1'b0;
  assign stage_src_rd.req_addr = FEAT_ADDR_W'({piece_chunk[0], piece_node});
  assign stage_src_rd.req_half = piece_chunk[0] ? 2'b10 : 2'b01;
  assign stage_src_rd.req_wdata = '0;

  // Source pieces in request order, with the half each one wants
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH(1),
      .DEPTH(Depth)
  ) u_halves (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_accept),
      .in_ready(half_ready),
      .in_data(piece_chunk[0]),
      .out_valid(half_valid),
      .out_ready(piece_rsp_valid),
      .out_data(half_head),
      .count()
  );

  pgn_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(Depth)
  ) u_sources (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_rsp_valid),
      .in_ready(source_ready),
      .in_data(half_head ? piece_rsp_data[WORD_W-1:CHUNK_W] : piece_rsp_data[CHUNK_W-1:0]),
      .out_valid(source_valid),
      .out_ready(buffer_pop && buffer_head.piece),
      .out_data(source_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Places taken in the queues, by pairs and markers not yet multicast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      pending  <= '0;
    end else begin
      reserved <= reserved + CountWidth'(walk_take || marker_take) - CountWidth'(buffer_pop);
      for (int index = 0; index < EDGE_ROUNDS; index++) begin
        pending[index] <= pending[index] +
            PendingWidth'(walk_take && (walk_round == EDGE_ROUND_W'(index))) -
            PendingWidth'(buffer_pop && !buffer_head.marker &&
                          (buffer_head.round == EDGE_ROUND_W'(index)));
      end
    end
  end

  // Targets of each source: destinations whose code names this slot
  always_comb begin
    buffer_in.targets = '0;
    if (!walk_arrive.marker) begin
      for (int node = 0; node < MAX_NODES; node++) begin
        buffer_in.targets[node] = route.row_rsp_codes[node][CODE_ENTRY_W-1] &&
            (route.row_rsp_codes[node][SLOT_W-1:0] == walk_arrive.slot) && cfg.node_live[node];
      end
    end
    buffer_in.marker = walk_arrive.marker;
    buffer_in.piece = walk_arrive.piece;
    buffer_in.round = walk_arrive.round;
    buffer_in.parity = walk_arrive.parity;
    buffer_in.chunk = walk_arrive.chunk;
    buffer_in.ssc = walk_arrive.scalar ? src_scalar_word : '0;
  end

  assign buffer_push = walk_arrive.valid;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(Depth)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buffer_push),
      .in_ready(buffer_ready),
      .in_data(buffer_in),
      .out_valid(buffer_valid),
      .out_ready(buffer_pop),
      .out_data(buffer_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Multicast when the piece is in and every targeted MPU holds a credit. A marker needs
  // a credit of every MPU.
  always_comb begin
    for (int unit = 0; unit < MPUS; unit++) begin
      for (int local_node = 0; local_node < LocalNodes; local_node++) begin
        mpu_targets[unit][local_node] = buffer_head.targets[local_node*MPUS+unit];
        marker_nodes[unit][local_node] = pool ?
            ((local_node == 0) && (unit < GRAPHS_PER_WAVE) &&
             cfg.graph_live[unit%GRAPHS_PER_WAVE]) :
            cfg.node_live[local_node*MPUS+unit];
      end
      needed[unit] = (mpu_targets[unit] != '0);
    end
  end

  assign head_ready = buffer_valid && (!buffer_head.piece || source_valid);
  assign marker = head_ready && buffer_head.marker && (credit_ok == '1);
  assign multicast = head_ready && !buffer_head.marker && ((needed & ~credit_ok) == '0);
  assign buffer_pop = marker || multicast;
  assign credit_take = marker ? '1 : (multicast ? needed : '0);

  // The staging slot of a chunk is free once its marker is out, since every source piece
  // of the chunk has then been read
  assign stage_release = marker && cfg.staged;

  for (genvar unit = 0; unit < MPUS; unit++) begin : g_mpu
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
    assign mcast[unit].item_marker = buffer_head.marker;
    assign mcast[unit].item_targets = buffer_head.marker ? marker_nodes[unit] : mpu_targets[unit];
    assign mcast[unit].item_round = buffer_head.round;
    assign mcast[unit].item_parity = buffer_head.parity;
    assign mcast[unit].item_chunk = buffer_head.chunk;
    assign mcast[unit].item_src = buffer_head.piece ? source_head : '0;
    assign mcast[unit].item_ssc = buffer_head.ssc;

    assign mcast[unit].edge_valid = edge_line[Latency-1][EDGE_ROUND_W+1];
    assign mcast[unit].edge_round = edge_line[Latency-1][EDGE_ROUND_W-1:0];
    assign mcast[unit].edge_data = edge_line[Latency-1][EDGE_ROUND_W] ? '0 : route.piece_rsp_data;

    assign mcast[unit].dst_valid = dst_valid && (dst_node[MpuWidth-1:0] == MpuWidth'(unit));
    assign mcast[unit].dst_parity = dst_parity;
    assign mcast[unit].dst_node = dst_node[NODE_W-1:MpuWidth];
    assign mcast[unit].dst_scalar = dst_scalar;
    assign mcast[unit].dst_inv = dst_inv;
    assign mcast[unit].dst_data = dst_data;

    // Items of each round set not yet retired by this MPU
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[unit] <= '0;
      end else begin
        for (int index = 0; index < EDGE_ROUNDS; index++) begin
          outstanding[unit][index] <= outstanding[unit][index] +
              ((multicast && (buffer_head.round == EDGE_ROUND_W'(index))) ?
              OUTSTANDING_W'(count_targets(mpu_targets[unit])) : '0) -
              OUTSTANDING_W'(retire[unit] && (retire_round[unit] == EDGE_ROUND_W'(index)));
        end
      end
    end
  end

endmodule
