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
    input  logic                                  piece_rsp_valid,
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

  localparam int unsigned ScalarLatency = 2;
  localparam int unsigned Depth = 8;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_WAIT,
    LOAD_GVEC,
    LOAD_NODES,
    LOAD_END
  } load_state_e;

  // Read presented to a memory, or passed on when it needs none. The end of a chunk
  // follows its reads as a request of its own.
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic                   gvec;
    logic                   pooled;
    logic                   piece;
    logic                   scalar;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [NODE_W-1:0]      node;
  } request_t;

  // Read accepted and on its way back
  typedef struct packed {
    logic              last;
    logic              gvec;
    logic              pooled;
    logic              piece;
    logic              scalar;
    logic              parity;
    logic [NODE_W-1:0] node;
  } flight_t;

  typedef struct packed {
    logic [SCALAR_WORD_W-1:0] word;
    logic [DATA_W-1:0]        inv;
  } scalar_t;

  load_state_e                       state;
  logic        [      CHUNK_IDX_W:0] chunk;
  logic        [      MAX_NODES-1:0] nodes;
  logic        [      MAX_NODES-1:0] nodes_rest;
  logic        [GRAPHS_PER_WAVE-1:0] graphs;
  logic                              pool;
  logic        [         NODE_W-1:0] next_node;
  logic                              next_graph;
  request_t                          request;
  request_t                          request_next;
  logic                              take;
  logic                              accept;
  logic                              gvec_wanted;
  logic        [     CountWidth-1:0] in_flight;
  flight_t                           flight_in;
  flight_t                           arrive;
  logic                              arrive_valid;
  logic                              deliver;

  // Read data of each port, in request order
  logic                              piece_valid;
  logic        [        CHUNK_W-1:0] piece_head;
  logic                              piece_half_head;
  logic                              gvec_valid;
  logic        [        CHUNK_W-1:0] gvec_head;
  logic                              gvec_half_head;

  // Scalar words read when a node is taken, waiting for its piece
  logic        [  ScalarLatency-1:0] scalar_line;
  logic                              scalar_valid;
  scalar_t                           scalar_head;
  logic                              scalar_pop;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              scalar_ready;
  logic                              flight_ready;
  logic                              piece_ready;
  logic                              gvec_ready;
  logic                              piece_half_valid;
  logic                              piece_half_ready;
  logic                              gvec_half_valid;
  logic                              gvec_half_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NODE_W-1:0] lowest_node(input logic [MAX_NODES-1:0] mask);
    logic [NODE_W-1:0] position;
    position = '0;
    for (int bit_index = MAX_NODES - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) position = NODE_W'(bit_index);
    end
    return position;
  endfunction

  // Bits of a mask with a set bit below them, by a prefix OR of logarithmic depth. The
  // mask without its lowest set bit is the mask and these bits, so no bit number is decoded.
  function automatic logic [MAX_NODES-1:0] nodes_below(input logic [MAX_NODES-1:0] mask);
    logic [MAX_NODES-1:0] below;
    below = mask << 1;
    for (int span = 1; span < MAX_NODES; span *= 2) below |= below << span;
    return below;
  endfunction

  function automatic logic [CHUNK_W-1:0] half_of(input logic [WORD_W-1:0] word, input logic half);
    return half ? word[WORD_W-1:CHUNK_W] : word[CHUNK_W-1:0];
  endfunction

  assign pool = (cfg.mode == MODE_POOL);
  assign load_parity = chunk[0];
  assign load_start = (state == LOAD_WAIT) && (chunk != cfg.num_chunks) &&
      (upstream_chunks > chunk) && !set_busy[load_parity] && consts_ready;
  assign next_node = lowest_node(nodes);
  assign nodes_rest = nodes & nodes_below(nodes);
  assign next_graph = graphs[1] && !graphs[0];

  // Take the next graph vector or node into the request register. A node's scalar word is
  // read as it is taken, so that the held request never waits on the scalar table.
  always_comb begin
    request_next = '0;
    request_next.valid = 1'b1;
    request_next.chunk = chunk[CHUNK_IDX_W-1:0];
    if (state == LOAD_END) begin
      request_next.last = 1'b1;
    end else if (state == LOAD_GVEC) begin
      request_next.gvec = 1'b1;
      request_next.node = NODE_W'(next_graph);
    end else begin
      request_next.pooled = pool;
      request_next.piece  = !pool && cfg.need_dst;
      request_next.scalar = !pool && cfg.need_dsc;
      request_next.node   = next_node;
    end
  end

  // Every node taken holds a place in each queue until it is delivered
  assign take = (((state == LOAD_GVEC) && (graphs != '0)) ||
                 ((state == LOAD_NODES) && (nodes != '0)) || (state == LOAD_END)) &&
      (!request.valid || accept) &&
      (!request_next.scalar || !scalar_busy) && (in_flight < CountWidth'(Depth));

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
      if (deliver && arrive.last) begin
        loaded_chunks <= loaded_chunks + 1'b1;
      end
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
            state <= (!pool && cfg.need_gvec) ? LOAD_GVEC : LOAD_NODES;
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
          if (take && (nodes_rest == '0)) begin
            state <= LOAD_END;
            nodes <= '0;
          end else if (nodes == '0) begin
            state <= LOAD_END;
          end else if (take) begin
            nodes <= nodes_rest;
          end
        end
        LOAD_END: begin
          if (take) begin
            state <= LOAD_WAIT;
            chunk <= chunk + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign const_load_valid = load_start;
  assign const_load_parity = load_parity;
  assign const_load_chunk = chunk[CHUNK_IDX_W-1:0];

  // Held reads of destination pieces, from the feature memory or the staging slot
  assign piece_want = request.valid && request.piece;
  assign piece_addr = cfg.stage_dst ? FEAT_ADDR_W'({request.chunk[0], request.node}) :
      cfg.dst_base + FEAT_ADDR_W'(request.node * cfg.wpn) +
      FEAT_ADDR_W'(request.chunk[CHUNK_IDX_W-1:1]);
  assign piece_half = request.chunk[0] ? 2'b10 : 2'b01;

  assign gvec_rd.req_valid = gvec_wanted;
  assign gvec_rd.req_write = 1'b0;
  assign gvec_rd.req_addr = FEAT_ADDR_W'({
    cfg.gvec_buf, request.node[0], request.chunk[CHUNK_IDX_W-1:1]
  });
  assign gvec_rd.req_half = request.chunk[0] ? 2'b10 : 2'b01;
  assign gvec_rd.req_wdata = '0;

  assign scalar_read = take && request_next.scalar;
  assign scalar_chunk = chunk[CHUNK_IDX_W-1:0];
  assign scalar_node = next_node;

  // Follow each accepted read until its data returns
  always_comb begin
    flight_in        = '0;
    flight_in.last   = request.last;
    flight_in.gvec   = request.gvec;
    flight_in.pooled = request.pooled;
    flight_in.piece  = request.piece;
    flight_in.scalar = request.scalar;
    flight_in.parity = request.chunk[0];
    flight_in.node   = request.node;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountWidth'(take) - CountWidth'(deliver);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scalar_line <= '0;
    end else begin
      scalar_line <= {scalar_line[ScalarLatency-2:0], scalar_read};
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(Depth)
  ) u_flights (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(flight_ready),
      .in_data(flight_in),
      .out_valid(arrive_valid),
      .out_ready(deliver),
      .out_data(arrive),
      .count()
  );

  pgn_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(Depth)
  ) u_pieces (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_rsp_valid),
      .in_ready(piece_ready),
      .in_data(half_of(piece_data, piece_half_head)),
      .out_valid(piece_valid),
      .out_ready(deliver && arrive.piece),
      .out_data(piece_head),
      .count()
  );

  pgn_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(Depth)
  ) u_gvecs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gvec_rd.rsp_valid),
      .in_ready(gvec_ready),
      .in_data(half_of(gvec_rd.rsp_data, gvec_half_head)),
      .out_valid(gvec_valid),
      .out_ready(deliver && (arrive.gvec || arrive.pooled)),
      .out_data(gvec_head),
      .count()
  );

  // Half of each read in flight on either port
  pgn_fifo #(
      .WIDTH(1),
      .DEPTH(Depth)
  ) u_piece_halves (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept && request.piece),
      .in_ready(piece_half_ready),
      .in_data(request.chunk[0]),
      .out_valid(piece_half_valid),
      .out_ready(piece_rsp_valid),
      .out_data(piece_half_head),
      .count()
  );

  pgn_fifo #(
      .WIDTH(1),
      .DEPTH(Depth)
  ) u_gvec_halves (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept && gvec_wanted),
      .in_ready(gvec_half_ready),
      .in_data(request.chunk[0]),
      .out_valid(gvec_half_valid),
      .out_ready(gvec_rd.rsp_valid),
      .out_data(gvec_half_head),
      .count()
  );

  // A node is taken before its piece is requested, so its scalar word arrives first
  pgn_fifo #(
      .WIDTH($bits(scalar_t)),
      .DEPTH(Depth)
  ) u_scalars (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scalar_line[ScalarLatency-1]),
      .in_ready(scalar_ready),
      .in_data({scalar_word, scalar_inv}),
      .out_valid(scalar_valid),
      .out_ready(scalar_pop),
      .out_data(scalar_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Deliver the oldest read once all of its data is in
  assign deliver = arrive_valid && (!arrive.piece || piece_valid) &&
      (!(arrive.gvec || arrive.pooled) || gvec_valid) && (!arrive.scalar || scalar_valid);
  assign scalar_pop = deliver && arrive.scalar;

  assign dst_valid = deliver && !arrive.gvec && !arrive.last;
  assign dst_parity = arrive.parity;
  assign dst_node = arrive.node;
  assign dst_scalar = arrive.scalar ? scalar_head.word : '0;
  assign dst_inv = arrive.scalar ? scalar_head.inv : '0;
  assign dst_data = arrive.pooled ? gvec_head : (arrive.piece ? piece_head : '0);

  assign gvec_load_valid = deliver && arrive.gvec;
  assign gvec_load_parity = arrive.parity;
  assign gvec_load_graph = arrive.node[0];
  assign gvec_load_data = gvec_head;

endmodule
