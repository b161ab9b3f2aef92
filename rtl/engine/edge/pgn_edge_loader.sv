// Graph array loader

module pgn_edge_loader
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       start,
    input  logic                                                       cancel,
    input  load_graph_t         [GRAPHS_PER_WAVE-1:0]                  graphs,
    input  logic                [  STREAM_ARRAYS-1:0][BEAT_ADDR_W-1:0] base,
    input  logic                [         WAVE_W-1:0]                  wave_id,
    output logic                                                       busy,
           pgn_mem_rd_if.client                                        rd,
    output logic                                                       beat_valid,
    input  logic                                                       beat_ready,
    output stream_beat_t                                               beat
);

  localparam int unsigned RingCountW = RING_W + 1;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic [RingCountW-1:0] RingSize = RingCountW'(RING_BEATS);
  localparam logic [ARRAY_BEATS_W-1:0] MaxRequest = ARRAY_BEATS_W'(LOAD_REQ_BEATS);

  typedef logic [STREAM_ARRAY_W-1:0] array_id_t;

  // Beat of the landing ring: data in the RAM, the rest here
  typedef struct packed {
    logic                     graph;
    array_e                   array;
    logic [ARRAY_BEATS_W-2:0] index;
    logic                     array_last;
    logic                     graph_last;
    logic [31:0]              address;
    axi_resp_e                resp;
  } beat_meta_t;

  logic       [   LOAD_SEQ_W-1:0]                    seq;
  logic       [   LOAD_SEQ_W-1:0]                    next_seq;
  logic                                              active;
  logic       [STREAM_ARRAYS-1:0][ARRAY_BEATS_W-1:0] beats;
  logic       [STREAM_ARRAYS-1:0]                    present;
  logic       [STREAM_ARRAYS-1:0]                    graph_last_array;

  // Request side
  logic                                              request_active;
  logic                                              request_closing;
  array_id_t                                         request_array;
  logic       [ARRAY_BEATS_W-1:0]                    request_offset;
  logic       [  BEAT_ADDR_W-1:0]                    request_address;
  logic       [ARRAY_BEATS_W-1:0]                    request_left;
  logic       [ARRAY_BEATS_W-1:0]                    request_beats;
  logic                                              request_fire;
  logic                                              request_array_done;
  logic       [   RingCountW-1:0]                    write_pointer;
  logic       [   RingCountW-1:0]                    read_pointer;
  logic       [   RingCountW-1:0]                    ring_used;

  // Response side
  logic                                              response_accept;
  logic                                              landing_valid;
  logic       [       RING_W-1:0]                    landing_position;
  logic       [       WORD_W-1:0]                    landing_data;
  axi_resp_e                                         landing_resp;
  logic       [   RING_BEATS-1:0]                    ring_valid;
  axi_resp_e  [   RING_BEATS-1:0]                    ring_resp;

  // Read side
  logic                                              read_active;
  array_id_t                                         read_array;
  logic       [ARRAY_BEATS_W-1:0]                    read_index;
  logic       [       RING_W-1:0]                    head;
  logic                                              read_fire;
  logic                                              read_array_done;
  logic                                              read_returning;
  beat_meta_t                                        read_meta;
  beat_meta_t                                        returning_meta;
  logic       [       WORD_W-1:0]                    ram_rdata;
  logic       [  QueueCountW-1:0]                    queue_count;
  logic                                              queue_rst_n;

  // First present array at or after a position of the stream
  function automatic array_id_t first_present(input logic [STREAM_ARRAYS-1:0] mask,
                                              input int unsigned from);
    array_id_t found = '0;
    for (int signed index = STREAM_ARRAYS - 1; index >= 0; index--) begin
      if (index >= signed'(from) && mask[index]) begin
        found = array_id_t'(index);
      end
    end
    return found;
  endfunction

  function automatic logic any_present(input logic [STREAM_ARRAYS-1:0] mask,
                                       input int unsigned from);
    logic found = 1'b0;
    for (int unsigned index = 0; index < STREAM_ARRAYS; index++) begin
      found |= (index >= from) && mask[index];
    end
    return found;
  endfunction

  // Array sizes of the wave, in beats, in stream order
  always_comb begin
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      logic [ARRAY_BEATS_W+3:0] nodes;
      logic [ARRAY_BEATS_W+3:0] edges;
      nodes = (ARRAY_BEATS_W + 4)'(graphs[graph].num_nodes);
      edges = (ARRAY_BEATS_W + 4)'(graphs[graph].num_edges);
      beats[ARRAYS*graph] = ARRAY_BEATS_W'((nodes + 12'd32) >> 5);
      beats[ARRAYS*graph+1] = ARRAY_BEATS_W'((edges + 12'd31) >> 5);
      beats[ARRAYS*graph+2] = ARRAY_BEATS_W'((nodes + 12'd1) >> 1);
      beats[ARRAYS*graph+3] = ARRAY_BEATS_W'((edges + 12'd7) >> 3);
    end
  end

  // Arrays of the wave and the last array of each graph
  always_comb begin
    present          = '0;
    graph_last_array = '0;
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      for (int unsigned array = 0; array < ARRAYS; array++) begin
        present[ARRAYS*graph+array] = graphs[graph].valid && (beats[ARRAYS*graph+array] != '0);
      end
      for (int unsigned array = 0; array < ARRAYS; array++) begin
        if (present[ARRAYS*graph+array]) begin
          graph_last_array[ARRAYS*graph+:ARRAYS] = ARRAYS'(1) << array;
        end
      end
    end
  end

  assign next_seq = seq + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '0;
    end else if (start) begin
      seq <= next_seq;
    end
  end

  // Issue requests of up to 16 beats once the ring has room for them
  assign ring_used = write_pointer - read_pointer;
  assign request_left = beats[request_array] - request_offset;
  assign request_beats = (request_left > MaxRequest) ? MaxRequest : request_left;
  assign request_array_done = (request_beats == request_left);

  assign rd.req_valid = request_active && ((RingSize - ring_used) >= RingCountW'(request_beats));
  assign rd.req_addr = request_address;
  assign rd.req_beats = MEM_REQ_BEATS_W'(request_beats);
  assign rd.req_tag = {seq, write_pointer[RING_W-1:0]};
  assign rd.req_wave = wave_id;
  assign request_fire = rd.req_valid && rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_active  <= 1'b0;
      request_closing <= 1'b0;
      request_array   <= '0;
      request_offset  <= '0;
      request_address <= '0;
      write_pointer   <= '0;
    end else if (start) begin
      request_active  <= any_present(present, 0);
      request_array   <= first_present(present, 0);
      request_offset  <= '0;
      request_address <= base[first_present(present, 0)];
      request_closing <= 1'b0;
      write_pointer   <= '0;
    end else if (cancel) begin
      // A request already offered stays until the memory takes it, and its data is dropped
      request_active  <= rd.req_valid && !rd.req_ready;
      request_closing <= rd.req_valid && !rd.req_ready;
    end else if (request_fire) begin
      write_pointer <= write_pointer + RingCountW'(request_beats);
      if (request_closing) begin
        request_active  <= 1'b0;
        request_closing <= 1'b0;
      end else if (request_array_done) begin
        request_active  <= any_present(present, 32'(request_array) + 1);
        request_array   <= first_present(present, 32'(request_array) + 1);
        request_offset  <= '0;
        request_address <= base[first_present(present, 32'(request_array)+1)];
      end else begin
        // Only a full request leaves its array unfinished, so step by the constant
        request_offset  <= request_offset + MaxRequest;
        request_address <= request_address + BEAT_ADDR_W'(MaxRequest);
      end
    end
  end

  // Land responses of this load at their ring position. A cancelled load is no longer active,
  // and the load number in the tag drops what returns late for an earlier load.
  assign response_accept = rd.rsp_valid && active && (rd.rsp_tag[RING_W+:LOAD_SEQ_W] == seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landing_valid <= 1'b0;
    end else begin
      landing_valid <= response_accept && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (response_accept) begin
      landing_position <= rd.rsp_tag[RING_W-1:0] + rd.rsp_beat;
      landing_data     <= rd.rsp_data;
      landing_resp     <= rd.rsp_resp;
    end
  end

  // Ring RAM, written out of order and read in stream order
  pgn_ram_1r1w #(
      .WORDS(RING_BEATS),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (read_fire),
      .raddr(head),
      .rdata(ram_rdata),
      .wen  (landing_valid),
      .waddr(landing_position),
      .wdata(landing_data)
  );

  // Arrival flags and responses of the ring positions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_valid <= '0;
      ring_resp  <= '0;
    end else if (start || cancel) begin
      ring_valid <= '0;
    end else begin
      if (landing_valid) begin
        ring_valid[landing_position] <= 1'b1;
        ring_resp[landing_position]  <= landing_resp;
      end
      if (read_fire) begin
        ring_valid[head] <= 1'b0;
      end
    end
  end

  // Read the ring in order into a two-beat queue
  assign head = read_pointer[RING_W-1:0];
  assign read_fire = read_active && ring_valid[head] &&
      ((QueueCountW'(read_returning) + queue_count) < QueueCountW'(QueueDepth));
  assign read_array_done = (read_index + 1'b1 == beats[read_array]);

  always_comb begin
    read_meta.graph      = read_array[STREAM_ARRAY_W-1];
    read_meta.array      = array_e'(read_array[1:0]);
    read_meta.index      = read_index[ARRAY_BEATS_W-2:0];
    read_meta.array_last = read_array_done;
    read_meta.graph_last = read_array_done && graph_last_array[read_array];
    read_meta.address    = base[read_array][31:0] + 32'(read_index);
    read_meta.resp       = ring_resp[head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active         <= 1'b0;
      read_active    <= 1'b0;
      read_array     <= '0;
      read_index     <= '0;
      read_pointer   <= '0;
      read_returning <= 1'b0;
    end else if (start) begin
      active         <= 1'b1;
      read_active    <= any_present(present, 0);
      read_array     <= first_present(present, 0);
      read_index     <= '0;
      read_pointer   <= '0;
      read_returning <= 1'b0;
    end else if (cancel) begin
      active         <= 1'b0;
      read_active    <= 1'b0;
      read_returning <= 1'b0;
    end else begin
      read_returning <= read_fire;
      if (read_fire) begin
        read_pointer <= read_pointer + 1'b1;
        if (read_array_done) begin
          read_active <= any_present(present, 32'(read_array) + 1);
          read_array  <= first_present(present, 32'(read_array) + 1);
          read_index  <= '0;
        end else begin
          read_index <= read_index + 1'b1;
        end
      end
      if (!busy) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      returning_meta <= read_meta;
    end
  end

  // Beat queue, emptied on cancel
  assign queue_rst_n = rst_n && !cancel;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo_flops #(
      .WIDTH($bits(stream_beat_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk(clk),
      .rst_n(queue_rst_n),
      .in_valid(read_returning),
      .in_ready(),
      .in_data({
        ram_rdata,
        returning_meta.resp,
        returning_meta.graph,
        returning_meta.array,
        returning_meta.index,
        returning_meta.array_last,
        returning_meta.graph_last,
        returning_meta.address
      }),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat),
      .count(queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign busy = read_active || read_returning || beat_valid || request_closing;

endmodule
