// Result write-back

module pgn_writeback
  import pgn_pkg::*;
#(
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN)
) (
    input logic clk,
    input logic rst_n,
    // Wave to write back
    input logic start,
    input logic [WAVE_W-1:0] start_wave,
    input logic start_graph_out,
    input logic [2:0] start_wpn,
    input logic [7:0] start_out_width,
    input logic [FEAT_ADDR_W-1:0] start_base,
    input logic start_gvec_buf,
    input logic [GRAPHS_PER_WAVE-1:0] start_live,
    input logic [GRAPHS_PER_WAVE-1:0][NODE_W-1:0] start_node_base,
    input logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] start_nodes,
    input logic [GRAPHS_PER_WAVE-1:0][BEAT_ADDR_W-1:0] start_out_addr,
    // Stop issuing requests of the wave being written
    input logic stop,
    // Forget the outstanding writes of an expired wave
    input logic flush,
    input logic [WAVE_W-1:0] flush_wave,
    output logic busy,
    output logic data_done,
    // Each started graph, once every request it issued has completed
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] graph_complete,
    output err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] graph_code,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] graph_offset,
    pgn_fbuf_if.client fbuf_rd,
    pgn_fbuf_if.client gvec_rd,
    pgn_mem_wr_if.client wr
);

  localparam int unsigned TotalWidth = OffsetWidth + 1;
  localparam int unsigned OutstandingWidth = 4;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned ReadsInFlight = 4;
  localparam int unsigned LaneWidth = $clog2(WORD_FEATURES + 1);
  localparam logic [TotalWidth-1:0] MaxRequest = TotalWidth'(MEM_MAX_REQ_BEATS);
  localparam int unsigned LifeWidth = MEM_TAG_W - OffsetWidth - 1;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_SETUP,
    REQ_SLOT,
    REQ_FORM,
    REQ_CHECK,
    REQ_ISSUE,
    REQ_DONE
  } request_state_e;

  // Wave being written
  logic                                                                            active;
  logic           [         WAVE_W-1:0]                                            wave;
  logic                                                                            graph_out;
  logic           [                2:0]                                            wpn;
  logic           [                2:0]                                            wpn_out;
  logic           [                7:0]                                            out_width;
  logic           [    FEAT_ADDR_W-1:0]                                            base;
  logic                                                                            gvec_buf;
  logic           [GRAPHS_PER_WAVE-1:0]                                            live;
  logic           [GRAPHS_PER_WAVE-1:0][         NODE_W-1:0]                       node_base;
  logic           [GRAPHS_PER_WAVE-1:0][   NODE_COUNT_W-1:0]                       nodes;
  logic           [GRAPHS_PER_WAVE-1:0][     TotalWidth-1:0]                       total;
  logic           [GRAPHS_PER_WAVE-1:0][    BEAT_ADDR_W-1:0]                       out_addr;
  logic           [GRAPHS_PER_WAVE-1:0][    BEAT_ADDR_W-1:0]                       slot_end;
  logic           [GRAPHS_PER_WAVE-1:0][    FEAT_ADDR_W-1:0]                       row_start;

  // Request side
  request_state_e                                                                  request_state;
  logic                                                                            request_graph;
  (* keep *)
  logic                                                                            address_graph;
  logic           [     TotalWidth-1:0]                                            request_offset;
  logic           [    BEAT_ADDR_W-1:0]                                            request_addr;
  logic           [    BEAT_ADDR_W-1:0]                                            request_end;
  logic           [     TotalWidth-1:0]                                            request_beats;
  logic           [     TotalWidth-1:0]                                            request_left;
  logic                                                                            in_bounds;
  logic                                                                            issue;
  logic                                                                            refuse;
  logic           [GRAPHS_PER_WAVE-1:0]                                            close_now;
  logic           [GRAPHS_PER_WAVE-1:0]                                            request_closed;
  logic           [GRAPHS_PER_WAVE-1:0][     TotalWidth-1:0]                       requested;

  // Data side
  logic                                                                            data_graph;
  logic           [     TotalWidth-1:0]                                            data_offset;
  logic           [         NODE_W-1:0]                                            data_node;
  logic           [                1:0]                                            data_word;
  logic           [    FEAT_ADDR_W-1:0]                                            data_row;
  logic                                                                            data_finished;
  logic                                                                            beat_ready;
  logic                                                                            graph_read;
  logic                                                                            read_valid;
  logic                                                                            read_accept;
  logic                                                                            read_last;
  logic           [      LaneWidth-1:0]                                            read_lanes;
  logic           [                8:0]                                            lanes_left;
  logic                                                                            flight_push;
  logic           [      LaneWidth+1:0]                                            flight_entry;
  logic                                                                            flight_valid;
  logic                                                                            flight_response;
  logic                                                                            flight_last;
  logic           [      LaneWidth-1:0]                                            flight_lanes;
  logic                                                                            flight_gvec;
  logic           [ FifoCountWidth-1:0]                                            flight_count;
  logic           [         WORD_W-1:0]                                            response;
  logic           [         WORD_W-1:0]                                            lane_mask;
  logic                                                                            fifo_in_ready;
  logic           [           WORD_W:0]                                            fifo_out;
  logic           [ FifoCountWidth-1:0]                                            fifo_count;

  // Completion tracking per wave and graph
  logic           [          Waves-1:0][GRAPHS_PER_WAVE-1:0]                       tracking;
  logic           [          Waves-1:0][GRAPHS_PER_WAVE-1:0]                       closed;
  logic           [          Waves-1:0][GRAPHS_PER_WAVE-1:0][OutstandingWidth-1:0] outstanding;
  logic           [          Waves-1:0][      LifeWidth-1:0]                       life;
  logic           [      LifeWidth-1:0]                                            done_life;
  logic                                                                            done_graph;
  logic           [    OffsetWidth-1:0]                                            done_offset;
  logic           [    OffsetWidth-1:0]                                            failed_offset;
  err_code_e                                                                       done_code;

  assign busy = active;

  // Latch the wave
  always_ff @(posedge clk) begin
    if (start) begin
      wave      <= start_wave;
      graph_out <= start_graph_out;
      wpn       <= start_wpn;
      wpn_out   <= 3'((9'(start_out_width) + 9'd31) >> 5);
      out_width <= start_out_width;
      base      <= start_base;
      gvec_buf  <= start_gvec_buf;
      live      <= start_live;
      node_base <= start_node_base;
      nodes     <= start_nodes;
      out_addr  <= start_out_addr;
    end
  end

  // Sizes and row bases, then the slot ends, over the two setup cycles
  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < GRAPHS_PER_WAVE; g++) begin
      if (request_state == REQ_SETUP) begin
        total[g] <= graph_out ? TotalWidth'(wpn_out) : TotalWidth'(nodes[g]) * TotalWidth'(wpn_out);
        row_start[g] <= base + FEAT_ADDR_W'(node_base[g]) * FEAT_ADDR_W'(wpn);
      end
      if (request_state == REQ_SLOT) begin
        slot_end[g] <= out_addr[g] + BEAT_ADDR_W'(total[g]);
      end
    end
  end

  // Requests of at most MEM_MAX_REQ_BEATS, graph by graph. The address datapath selects its
  // graph by its own copy of request_graph, kept apart from the tag and the per-graph state,
  // because one register driving both leaves too little of the cycle for the address add.
  assign request_left = total[address_graph] - request_offset;
  assign in_bounds = (request_addr >= out_addr[address_graph]) &&
      (request_end <= slot_end[address_graph]) && (request_end > request_addr);
  assign issue = (request_state == REQ_ISSUE) && in_bounds;
  assign refuse = (request_state == REQ_ISSUE) && !in_bounds;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_state  <= REQ_IDLE;
      request_graph  <= 1'b0;
      address_graph  <= 1'b0;
      request_offset <= '0;
      request_closed <= '0;
      requested      <= '0;
      close_now      <= '0;
    end else begin
      close_now <= '0;
      case (request_state)
        REQ_IDLE: begin
          if (start) begin
            request_state  <= REQ_SETUP;
            request_graph  <= 1'b0;
            address_graph  <= 1'b0;
            request_offset <= '0;
            request_closed <= '0;
            requested      <= '0;
          end
        end
        REQ_SETUP: request_state <= REQ_SLOT;
        REQ_SLOT:  request_state <= REQ_FORM;
        REQ_FORM: begin
          if (live[request_graph] && !stop && (request_offset != total[address_graph])) begin
            request_addr  <= out_addr[address_graph] + BEAT_ADDR_W'(request_offset);
            request_beats <= (request_left > MaxRequest) ? MaxRequest : request_left;
            request_state <= REQ_CHECK;
          end else begin
            close_now[request_graph]      <= 1'b1;
            request_closed[request_graph] <= 1'b1;
            request_offset                <= '0;
            if (request_graph == 1'(GRAPHS_PER_WAVE - 1)) begin
              request_state <= REQ_DONE;
            end else begin
              request_graph <= request_graph + 1'b1;
              address_graph <= address_graph + 1'b1;
            end
          end
        end
        REQ_CHECK: begin
          request_end   <= request_addr + BEAT_ADDR_W'(request_beats);
          request_state <= REQ_ISSUE;
        end
        REQ_ISSUE: begin
          // An address outside the graph's own slot is never written
          if (refuse) begin
            close_now[request_graph]      <= 1'b1;
            request_closed[request_graph] <= 1'b1;
            request_offset                <= '0;
            if (request_graph == 1'(GRAPHS_PER_WAVE - 1)) begin
              request_state <= REQ_DONE;
            end else begin
              request_graph <= request_graph + 1'b1;
              address_graph <= address_graph + 1'b1;
              request_state <= REQ_FORM;
            end
          end else if (wr.req_ready) begin
            // The current graph's count equals request_offset. Taking the same sum keeps
            // synthesis from sharing one adder with request_end behind request_graph.
            request_offset           <= request_offset + request_beats;
            requested[request_graph] <= request_offset + request_beats;
            request_state            <= REQ_FORM;
          end
        end
        REQ_DONE: begin
          if (data_done) begin
            request_state <= REQ_IDLE;
          end
        end
        default:   request_state <= REQ_IDLE;
      endcase
    end
  end

  assign wr.req_valid = issue;
  assign wr.req_addr = request_addr;
  assign wr.req_beats = MEM_REQ_BEATS_W'(request_beats);
  assign wr.req_tag = {life[wave], request_offset[OffsetWidth-1:0], request_graph};
  assign wr.req_wave = wave;

  // Read each requested beat in address order
  assign beat_ready = (data_offset != requested[data_graph]);
  assign graph_read = request_closed[data_graph] && !beat_ready;
  assign read_valid = active && (request_state != REQ_SETUP) && (request_state != REQ_SLOT) &&
      beat_ready && (32'(fifo_count) + 32'(flight_count) + 32'(flight_push) < FifoDepth);
  assign read_accept = graph_out ? gvec_rd.req_ready : fbuf_rd.req_ready;
  assign lanes_left = 9'(out_width) - {2'b0, data_word, 5'b0};
  assign read_lanes = (lanes_left > 9'(WORD_FEATURES)) ? LaneWidth'(WORD_FEATURES) :
      LaneWidth'(lanes_left);
  assign read_last = (data_offset[5:0] == 6'h3f) || (data_offset + 1'b1 == total[data_graph]);

  assign fbuf_rd.req_valid = read_valid && !graph_out;
  assign fbuf_rd.req_write = 1'b0;
  assign fbuf_rd.req_addr = data_row + FEAT_ADDR_W'(data_word);
  assign fbuf_rd.req_half = 2'b11;
  assign fbuf_rd.req_wdata = '0;
  assign gvec_rd.req_valid = read_valid && graph_out;
  assign gvec_rd.req_write = 1'b0;
  assign gvec_rd.req_addr = FEAT_ADDR_W'({gvec_buf, data_graph, data_word});
  assign gvec_rd.req_half = 2'b11;
  assign gvec_rd.req_wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_graph    <= 1'b0;
      data_offset   <= '0;
      data_node     <= '0;
      data_word     <= '0;
      data_finished <= 1'b0;
    end else if (request_state == REQ_SLOT) begin
      data_graph    <= 1'b0;
      data_offset   <= '0;
      data_node     <= '0;
      data_word     <= '0;
      data_row      <= row_start[0];
      data_finished <= 1'b0;
    end else if (active && !data_finished) begin
      if (read_valid && read_accept) begin
        data_offset <= data_offset + 1'b1;
        if (data_word == 2'(wpn_out - 3'd1)) begin
          data_word <= '0;
          data_node <= data_node + 1'b1;
          data_row  <= data_row + FEAT_ADDR_W'(wpn);
        end else begin
          data_word <= data_word + 1'b1;
        end
      end else if (graph_read) begin
        if (data_graph == 1'(GRAPHS_PER_WAVE - 1)) begin
          data_finished <= 1'b1;
        end else begin
          data_graph  <= data_graph + 1'b1;
          data_offset <= '0;
          data_node   <= '0;
          data_word   <= '0;
          data_row    <= row_start[1];
        end
      end
    end
  end

  // Follow reads in flight to their response, which the feature memory returns in order
  // after a varying number of cycles. Each read enters the queue a cycle after its grant,
  // because the grant comes late in the cycle. No response comes sooner than two cycles
  // after the grant, so the entry is always at the head in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_push <= 1'b0;
    end else begin
      flight_push <= read_valid && read_accept;
    end
  end

  always_ff @(posedge clk) begin
    flight_entry <= {read_last, read_lanes, graph_out};
  end

  assign flight_response = fbuf_rd.rsp_valid || gvec_rd.rsp_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH(LaneWidth + 2),
      .DEPTH(ReadsInFlight)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flight_push),
      .in_ready(),
      .in_data(flight_entry),
      .out_valid(flight_valid),
      .out_ready(flight_response),
      .out_data({flight_last, flight_lanes, flight_gvec}),
      .count(flight_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Zero the lanes at and beyond the output width
  always_comb begin
    for (int unsigned lane = 0; lane < WORD_FEATURES; lane++) begin
      lane_mask[lane*DATA_W+:DATA_W] = (LaneWidth'(lane) < flight_lanes) ? '1 : '0;
    end
  end

  assign response = (flight_gvec ? gvec_rd.rsp_data : fbuf_rd.rsp_data) & lane_mask;

  pgn_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(FifoDepth)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flight_response),
      .in_ready(fifo_in_ready),
      .in_data({flight_last, response}),
      .out_valid(wr.data_valid),
      .out_ready(wr.data_ready),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  assign wr.data = fifo_out[WORD_W-1:0];
  assign wr.data_last = fifo_out[WORD_W];
  assign wr.data_strb = '1;

  // The wave is finished once every requested beat has left
  assign data_done = active && (request_state == REQ_DONE) && data_finished &&
      !flight_push && !flight_valid && !wr.data_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (data_done) begin
      active <= 1'b0;
    end
  end

  // Completions and errors, charged to their wave and graph
  assign done_graph = wr.done_tag[0];
  assign done_offset = wr.done_tag[OffsetWidth:1];
  assign failed_offset = done_offset + OffsetWidth'(wr.done_beat);
  assign done_life = wr.done_tag[MEM_TAG_W-1-:LifeWidth];

  // Count the lives of each context, so that a late response of an expired wave is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life <= '0;
    end else if (start) begin
      life[start_wave] <= life[start_wave] + 1'b1;
    end
  end
  assign done_code = (wr.done_resp == RESP_DECERR) ? ERR_WRITE_DECERR : ERR_WRITE_SLVERR;

  for (genvar w = 0; w < Waves; w++) begin : g_wave
    for (genvar g = 0; g < GRAPHS_PER_WAVE; g++) begin : g_graph
      logic issued_here;
      logic completed_here;
      logic failed_here;
      logic started_here;

      assign started_here = start && (start_wave == WAVE_W'(w)) && start_live[g];
      assign issued_here = issue && wr.req_ready && (wave == WAVE_W'(w)) &&
          (request_graph == 1'(g));
      assign completed_here = wr.done_valid && (wr.done_wave == WAVE_W'(w)) &&
          (done_graph == 1'(g)) && (done_life == life[w]);
      assign failed_here = wr.error_valid && (wr.done_wave == WAVE_W'(w)) &&
          (done_graph == 1'(g)) && (done_life == life[w]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          tracking[w][g]       <= 1'b0;
          closed[w][g]         <= 1'b0;
          outstanding[w][g]    <= '0;
          graph_complete[w][g] <= 1'b0;
          graph_code[w][g]     <= ERR_NONE;
          graph_offset[w][g]   <= '0;
        end else begin
          graph_complete[w][g] <= 1'b0;
          if (started_here) begin
            tracking[w][g]    <= 1'b1;
            closed[w][g]      <= 1'b0;
            graph_code[w][g]  <= ERR_NONE;
            outstanding[w][g] <= '0;
          end else if (flush && (flush_wave == WAVE_W'(w))) begin
            tracking[w][g] <= 1'b0;
          end else if (tracking[w][g]) begin
            if (close_now[g] && (wave == WAVE_W'(w))) begin
              closed[w][g] <= 1'b1;
            end
            if (refuse && (wave == WAVE_W'(w)) && (request_graph == 1'(g))) begin
              graph_code[w][g]   <= ERR_OUTPUT_SIZE;
              graph_offset[w][g] <= request_offset[OffsetWidth-1:0];
            end
            // Keep the first error to return. The memory engine reports each request's first
            // error as it returns, because requests complete in another order.
            if (failed_here && (graph_code[w][g] == ERR_NONE)) begin
              graph_offset[w][g] <= failed_offset;
              graph_code[w][g]   <= done_code;
            end
            if (closed[w][g] && (outstanding[w][g] == '0)) begin
              tracking[w][g]       <= 1'b0;
              graph_complete[w][g] <= 1'b1;
            end
          end
          if (issued_here && !completed_here && !started_here) begin
            outstanding[w][g] <= outstanding[w][g] + 1'b1;
          end else if (completed_here && !issued_here && !started_here) begin
            outstanding[w][g] <= outstanding[w][g] - 1'b1;
          end
        end
      end
    end
  end

  // Responses of the memory ports are consumed by the data path alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
