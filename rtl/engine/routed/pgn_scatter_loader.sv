// Scatter destination loader

module pgn_scatter_loader
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    // The scatter's configuration is passed whole, and the walker's fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  scatter_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [    CHUNK_IDX_W:0] upstream_chunks,
    input  logic                                  consts_ready,
    input  logic              [              1:0] set_busy,
    output logic                                  load_start,
    output logic                                  load_parity,
    output logic              [    CHUNK_IDX_W:0] loaded_chunks,
    output logic                                  piece_want,
    output logic              [  FEAT_ADDR_W-1:0] piece_addr,
    output logic              [              1:0] piece_half,
    input  logic                                  piece_accept,
    input  logic                                  piece_arrive,
    input  logic              [       WORD_W-1:0] piece_data,
           pgn_fbuf_if.client                     gvec_rd,
    input  logic                                  scalar_busy,
    output logic                                  scalar_read,
    output logic              [  CHUNK_IDX_W-1:0] scalar_chunk,
    output logic              [       NODE_W-1:0] scalar_node,
    input  logic              [SCALAR_WORD_W-1:0] scalar_word,
    input  logic              [       DATA_W-1:0] scalar_inv,
    output logic                                  dst_valid,
    output logic                                  dst_parity,
    output logic              [       NODE_W-1:0] dst_node,
    output logic              [      CHUNK_W-1:0] dst_data,
    output logic              [SCALAR_WORD_W-1:0] dst_scalar,
    output logic              [       DATA_W-1:0] dst_inv,
    output logic                                  gvec_load_valid,
    output logic                                  gvec_load_parity,
    output logic                                  gvec_load_graph,
    output logic              [      CHUNK_W-1:0] gvec_load_data,
    output logic                                  const_load_valid,
    output logic                                  const_load_parity,
    output logic              [  CHUNK_IDX_W-1:0] const_load_chunk
);

  localparam int unsigned Latency = FBUF_LATENCY;
  localparam int unsigned ScalarDepth = 4;
  localparam int unsigned PieceReads = 4;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_WAIT,
    LOAD_GVEC,
    LOAD_NODES,
    LOAD_DRAIN
  } load_state_e;

  // Read presented to a memory, or passed on when it needs none
  typedef struct packed {
    logic              valid;
    logic              gvec;
    logic              pooled;
    logic              piece;
    logic              scalar;
    logic [NODE_W-1:0] node;
  } request_t;

  // Read accepted and on its way back
  typedef struct packed {
    logic              valid;
    logic              gvec;
    logic              pooled;
    logic              piece;
    logic              scalar;
    logic              parity;
    logic [NODE_W-1:0] node;
    logic              half;
  } flight_t;

  typedef struct packed {
    logic [SCALAR_WORD_W-1:0] word;
    logic [DATA_W-1:0]        inv;
  } scalar_t;

  load_state_e                                            state;
  logic        [      CHUNK_IDX_W:0]                      chunk;
  logic        [      MAX_NODES-1:0]                      nodes;
  logic        [GRAPHS_PER_WAVE-1:0]                      graphs;
  logic                                                   pool;
  logic        [         NODE_W-1:0]                      next_node;
  logic                                                   next_graph;
  request_t                                               request;
  request_t                                               request_next;
  logic                                                   take;
  logic                                                   accept;
  logic                                                   gvec_wanted;
  logic        [        Latency-1:0][$bits(flight_t)-1:0] line;
  flight_t                                                line_next;
  flight_t                                                arrive;
  flight_t                                                piece_head;
  // The valid bit of the delivered read is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  flight_t                                                deliver;
  /* verilator lint_on UNUSEDSIGNAL */
  flight_t                                                piece_current;
  logic                                                   piece_current_valid;
  logic                                                   piece_bypass;
  logic                                                   piece_waiting;
  logic                                                   piece_pop;
  logic                                                   deliver_valid;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   piece_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   idle;

  // Scalar words read when a node is taken, waiting for its piece
  logic        [        Latency-1:0]                      scalar_line;
  logic                                                   scalar_valid;
  scalar_t                                                scalar_head;
  logic                                                   scalar_pop;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   scalar_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NODE_W-1:0] lowest_node(input logic [MAX_NODES-1:0] mask);
    logic [NODE_W-1:0] position;
    position = '0;
    for (int bit_index = MAX_NODES - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) position = NODE_W'(bit_index);
    end
    return position;
  endfunction

  function automatic logic [CHUNK_W-1:0] half_of(input logic [WORD_W-1:0] word, input logic half);
    return half ? word[WORD_W-1:CHUNK_W] : word[CHUNK_W-1:0];
  endfunction

  assign pool = (cfg.mode == MODE_POOL);
  assign load_parity = chunk[0];
  assign load_start = (state == LOAD_WAIT) && (chunk != cfg.num_chunks) &&
      (upstream_chunks > chunk) && !set_busy[load_parity] && consts_ready;
  assign next_node = lowest_node(nodes);
  assign next_graph = graphs[1] && !graphs[0];

  // Take the next graph vector or node into the request register. A node's scalar word is
  // read as it is taken, so that the held request never waits on the scalar table.
  always_comb begin
    request_next = '0;
    request_next.valid = 1'b1;
    if (state == LOAD_GVEC) begin
      request_next.gvec = 1'b1;
      request_next.node = NODE_W'(next_graph);
    end else begin
      request_next.pooled = pool;
      request_next.piece  = !pool && cfg.need_dst;
      request_next.scalar = !pool && cfg.need_dsc;
      request_next.node   = next_node;
    end
  end

  assign take = (((state == LOAD_GVEC) && (graphs != '0)) ||
                 ((state == LOAD_NODES) && (nodes != '0))) && (!request.valid || accept) &&
      (!request_next.scalar || !scalar_busy);

  assign gvec_wanted = request.valid && (request.gvec || request.pooled);
  assign accept = request.valid && (gvec_wanted ? gvec_rd.req_ready :
                                    (!request.piece || piece_accept));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= LOAD_IDLE;
      chunk         <= '0;
      loaded_chunks <= '0;
      nodes         <= '0;
      graphs        <= '0;
      request       <= '0;
    end else if (start) begin
      state         <= LOAD_WAIT;
      chunk         <= '0;
      loaded_chunks <= '0;
      request       <= '0;
    end else begin
      if (take) begin
        request <= request_next;
      end else if (accept) begin
        request.valid <= 1'b0;
      end
      case (state)
        LOAD_WAIT: begin
          if (chunk == cfg.num_chunks) begin
            state <= LOAD_IDLE;
          end else if (load_start) begin
            state <= LOAD_GVEC;
            if (pool) begin
              nodes  <= MAX_NODES'(cfg.graph_live);
              graphs <= '0;
            end else begin
              nodes  <= (cfg.need_dst || cfg.need_dsc) ? cfg.node_live : '0;
              graphs <= cfg.need_gvec ? cfg.graph_live : '0;
            end
          end
        end
        LOAD_GVEC: begin
          if (graphs == '0) begin
            state <= LOAD_NODES;
          end else if (take) begin
            graphs[next_graph] <= 1'b0;
          end
        end
        LOAD_NODES: begin
          if (nodes == '0) begin
            state <= LOAD_DRAIN;
          end else if (take) begin
            nodes[next_node] <= 1'b0;
          end
        end
        LOAD_DRAIN: begin
          if (idle) begin
            state         <= LOAD_WAIT;
            chunk         <= chunk + 1'b1;
            loaded_chunks <= loaded_chunks + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign const_load_valid = load_start;
  assign const_load_parity = load_parity;
  assign const_load_chunk = chunk[CHUNK_IDX_W-1:0];

  // Held reads: destination pieces share the feature memory port with the walker, graph
  // vector chunks have a port of their own
  assign piece_want = request.valid && request.piece;
  assign piece_addr = cfg.dst_base + FEAT_ADDR_W'(request.node * cfg.wpn) +
      FEAT_ADDR_W'(chunk[CHUNK_IDX_W-1:1]);
  assign piece_half = chunk[0] ? 2'b10 : 2'b01;

  assign gvec_rd.req_valid = gvec_wanted;
  assign gvec_rd.req_write = 1'b0;
  assign gvec_rd.req_addr = FEAT_ADDR_W'({cfg.gvec_buf, request.node[0], chunk[CHUNK_IDX_W-1:1]});
  assign gvec_rd.req_half = chunk[0] ? 2'b10 : 2'b01;
  assign gvec_rd.req_wdata = '0;

  assign scalar_read = take && request_next.scalar;
  assign scalar_chunk = chunk[CHUNK_IDX_W-1:0];
  assign scalar_node = next_node;

  // Follow each accepted read until its data returns
  always_comb begin
    line_next        = '0;
    line_next.valid  = accept;
    line_next.gvec   = request.gvec;
    line_next.pooled = request.pooled;
    line_next.piece  = request.piece;
    line_next.scalar = request.scalar;
    line_next.parity = load_parity;
    line_next.node   = request.node;
    line_next.half   = chunk[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line        <= '0;
      scalar_line <= '0;
    end else begin
      line[0] <= line_next;
      scalar_line[0] <= scalar_read;
      for (int stage = 1; stage < Latency; stage++) begin
        line[stage] <= line[stage-1];
        scalar_line[stage] <= scalar_line[stage-1];
      end
    end
  end

  assign arrive = line[Latency-1];

  // Only the valid bit of each read in flight is counted
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    idle = !request.valid && !scalar_valid && (scalar_line == '0) && !piece_waiting;
    for (int stage = 0; stage < Latency; stage++) begin
      flight_t flight;
      flight = line[stage];
      if (flight.valid) idle = 1'b0;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // A node is taken before its piece is requested, so its scalar word arrives first
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(scalar_t)),
      .DEPTH(ScalarDepth)
  ) u_scalars (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scalar_line[Latency-1]),
      .in_ready(scalar_ready),
      .in_data({scalar_word, scalar_inv}),
      .out_valid(scalar_valid),
      .out_ready(scalar_pop),
      .out_data(scalar_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold piece reads until the feature memory answers, in order. A piece that returns as
  // its read leaves the line passes the queue when the queue is empty.
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(PieceReads)
  ) u_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arrive.valid && arrive.piece && !piece_bypass),
      .in_ready(piece_room),
      .in_data(arrive),
      .out_valid(piece_waiting),
      .out_ready(piece_pop && piece_waiting),
      .out_data(piece_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign piece_current = piece_waiting ? piece_head : arrive;
  assign piece_current_valid = piece_waiting || (arrive.valid && arrive.piece);
  assign piece_pop = piece_current_valid && piece_arrive;
  assign piece_bypass = !piece_waiting && piece_pop;

  // Deliver a returned piece, or a read that took no piece as it leaves the line
  assign deliver_valid = piece_pop || (arrive.valid && !arrive.piece);
  assign deliver = piece_pop ? piece_current : arrive;
  assign scalar_pop = deliver_valid && deliver.scalar;

  // Deliver destination pieces and graph vector chunks
  assign dst_valid = deliver_valid && !deliver.gvec;
  assign dst_parity = deliver.parity;
  assign dst_node = deliver.node;
  assign dst_scalar = deliver.scalar ? scalar_head.word : '0;
  assign dst_inv = deliver.scalar ? scalar_head.inv : '0;
  assign dst_data = deliver.pooled ? half_of(
      gvec_rd.rsp_data, deliver.half
  ) : (deliver.piece ? half_of(
      piece_data, deliver.half
  ) : '0);

  assign gvec_load_valid = arrive.valid && arrive.gvec;
  assign gvec_load_parity = arrive.parity;
  assign gvec_load_graph = arrive.node[0];
  assign gvec_load_data = half_of(gvec_rd.rsp_data, arrive.half);

endmodule
