// Graph descriptor fetch and checks

module pgn_cmd_graph_fetch
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted jobs
    input  logic                           job_valid,
    output logic                           job_ready,
    input  graph_job_t                     job,
    input  logic       [PROGRAM_SLOTS-1:0] failed,

    // Descriptor reads
    output logic                            read_valid,
    input  logic                            read_ready,
    output logic      [    BEAT_ADDR_W-1:0] read_addr,
    output logic      [MEM_REQ_BEATS_W-1:0] read_beats,
    output logic      [     DESC_REQ_W-1:0] read_request,
    input  logic                            response_valid,
    input  logic      [     DESC_REQ_W-1:0] response_request,
    input  logic      [         WORD_W-1:0] response_data,
    input  logic      [MEM_REQ_BEATS_W-2:0] response_beat,
    input  axi_resp_e                       response_resp,

    // Window
    output logic                 insert_valid,
    input  logic                 insert_ready,
    output window_graph_t        insert_graph,
    output logic                 window_slot,
    output logic                 input_done,
    output logic                 hold,
    output logic                 flush,
    input  logic                 flush_valid,
    output logic                 flush_ready,
    input  logic          [31:0] flush_index,
    input  logic                 window_empty,

    // Records
    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    // Job end
    output logic frontend_done,
    output logic frontend_slot,
    output logic busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned BurstW = $clog2(DESC_REQ_BEATS + 1);
  localparam int unsigned StageCountW = STAGE_W + 1;

  typedef enum logic [2:0] {
    FRONT_IDLE,
    FRONT_RUN,
    FRONT_FLUSH_READS,
    FRONT_FLUSH_QUEUE,
    FRONT_FLUSH_WINDOW,
    FRONT_FLUSH_REST,
    FRONT_END
  } front_state_e;

  // Graph leaving the staging store, with its place in the job
  typedef struct packed {
    staged_t                staged;
    logic [31:0]            graph_index;
    logic [BEAT_ADDR_W-1:0] out_addr;
    logic [31:0]            desc_addr;
    logic                   bus_error;
  } queued_t;

  front_state_e                                    state;
  graph_job_t                                      current;
  logic                                            fail_seen;

  // Issue
  logic         [               31:0]              issue_remaining;
  logic         [    BEAT_ADDR_W-1:0]              issue_addr;
  logic         [         BurstW-1:0]              issue_size;
  logic         [         BurstW-1:0]              pending_size;
  logic                                            can_issue;
  logic                                            read_take;
  logic         [           PAGE_W:0]              page_room;
  logic         [    StageCountW-1:0]              stage_used;
  logic         [    StageCountW-1:0]              stage_free;
  logic         [        STAGE_W-1:0]              stage_tail;
  logic         [        STAGE_W-1:0]              stage_head;

  // Requests in flight, in issue order
  logic         [      DESC_REQS-1:0]              request_valid;
  logic         [      DESC_REQS-1:0][STAGE_W-1:0] request_base;
  logic         [      DESC_REQS-1:0][ BurstW-1:0] request_size;
  logic         [      DESC_REQS-1:0][ BurstW-1:0] request_received;
  logic         [      DESC_REQS-1:0]              request_error;
  logic         [     DESC_REQ_W-1:0]              request_tail;
  logic         [     DESC_REQ_W-1:0]              request_head;
  logic         [         BurstW-1:0]              head_consumed;
  logic         [      DESC_REQS-1:0]              request_open;

  // Response stage
  logic                                            beat_valid;
  logic         [     DESC_REQ_W-1:0]              beat_request;
  logic         [MEM_REQ_BEATS_W-2:0]              beat_index;
  logic                                            beat_error;
  graph_desc_t                                     beat_desc;
  staged_t                                         beat_staged;
  logic         [        STAGE_W-1:0]              beat_slot;
  logic         [                8:0]              out_beats;
  logic                                            misaligned;
  logic         [               31:0]              misaligned_addr;

  // Consumer
  logic         [               31:0]              consume_index;
  logic         [               31:0]              consume_remaining;
  logic         [    BEAT_ADDR_W-1:0]              consume_out_addr;
  logic         [    BEAT_ADDR_W-1:0]              consume_desc_addr;
  logic                                            head_ready;
  logic                                            read_stage;
  logic         [    ReadLatency-1:0]              read_pipe;
  queued_t      [    ReadLatency-1:0]              read_side;
  staged_t                                         stage_rdata;
  logic                                            queue_in_ready;
  logic                                            queue_valid;
  logic                                            queue_pop;
  queued_t                                         queue_head;
  logic         [    QueueCountW-1:0]              queue_count;
  logic         [    QueueCountW-1:0]              queue_reserved;
  queued_t                                         queue_in;

  logic                                            queue_is_graph;

  assign fail_seen = (state != FRONT_IDLE) && failed[current.prog_slot];
  assign busy = (state != FRONT_IDLE);
  assign job_ready = (state == FRONT_IDLE);

  // Read size: the request, staging room, page end and burst limits. A request then never spans
  // two bursts, so a failed burst is exactly a failed request.
  assign page_room = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(issue_addr[PAGE_W-1:0]);
  assign stage_free = StageCountW'(STAGE_DEPTH) - stage_used;

  always_comb begin
    issue_size = BurstW'(DESC_REQ_BEATS);
    if (issue_remaining < 32'(issue_size)) begin
      issue_size = BurstW'(issue_remaining);
    end
    if ((PAGE_W + 1)'(issue_size) > page_room) begin
      issue_size = BurstW'(page_room);
    end
    if (StageCountW'(issue_size) > stage_free) begin
      issue_size = BurstW'(stage_free);
    end
  end

  assign can_issue = (state == FRONT_RUN) && !fail_seen && !read_valid &&
      (issue_remaining != '0) && !request_valid[request_tail] && (stage_free != '0);
  assign read_take = read_valid && read_ready;

  // Staging room taken by issued reads and freed by the consumer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid      <= 1'b0;
      issue_remaining <= '0;
      stage_used      <= '0;
      stage_tail      <= '0;
      request_tail    <= '0;
    end else if (state == FRONT_IDLE) begin
      read_valid      <= 1'b0;
      issue_remaining <= job.graph_count;
      stage_used      <= '0;
      stage_tail      <= '0;
      request_tail    <= '0;
    end else begin
      if (can_issue) begin
        read_valid <= 1'b1;
      end else if (read_take) begin
        read_valid <= 1'b0;
      end
      if (read_take) begin
        issue_remaining <= issue_remaining - 32'(pending_size);
        stage_tail      <= stage_tail + pending_size;
        request_tail    <= request_tail + 1'b1;
      end
      stage_used <= stage_used + (read_take ? StageCountW'(pending_size) : '0) -
          StageCountW'(read_stage);
    end
  end

  always_ff @(posedge clk) begin
    if (state == FRONT_IDLE) begin
      issue_addr <= job.desc_base;
    end else if (read_take) begin
      issue_addr <= issue_addr + BEAT_ADDR_W'(pending_size);
    end
    if (can_issue) begin
      read_addr    <= issue_addr;
      read_beats   <= MEM_REQ_BEATS_W'(issue_size);
      read_request <= request_tail;
      pending_size <= issue_size;
    end
  end

  // Descriptor beats: check, then place by request and beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= response_valid;
    end
  end

  always_ff @(posedge clk) begin
    beat_request <= response_request;
    beat_index   <= response_beat;
    beat_error   <= (response_resp != RESP_OKAY) && (response_resp != RESP_EXOKAY);
    beat_desc    <= graph_desc_t'(response_data);
  end

  assign beat_slot = request_base[beat_request] + STAGE_W'(beat_index);

  always_comb begin
    misaligned      = 1'b1;
    misaligned_addr = '0;
    if (beat_desc.rowptr_addr[5:0] != '0) begin
      misaligned_addr = beat_desc.rowptr_addr[31:0];
    end else if (beat_desc.colidx_addr[5:0] != '0) begin
      misaligned_addr = beat_desc.colidx_addr[31:0];
    end else if (beat_desc.node_attr_addr[5:0] != '0) begin
      misaligned_addr = beat_desc.node_attr_addr[31:0];
    end else if (beat_desc.edge_attr_addr[5:0] != '0) begin
      misaligned_addr = beat_desc.edge_attr_addr[31:0];
    end else begin
      misaligned = 1'b0;
    end
  end

  // Output size in beats, the graph vector or every node
  assign out_beats = current.out_graph ? 9'(current.out_words) :
      9'(beat_desc.num_nodes[NODE_COUNT_W-1:0]) * 9'(current.out_words);

  always_comb begin
    beat_staged.graph.num_nodes      = beat_desc.num_nodes[NODE_COUNT_W-1:0];
    beat_staged.graph.num_edges      = beat_desc.num_edges[EDGE_COUNT_W-1:0];
    beat_staged.graph.num_slots      = beat_desc.num_slots[SLOT_COUNT_W-1:0];
    beat_staged.graph.rowptr_addr    = beat_desc.rowptr_addr[AXI_ADDR_W-1:6];
    beat_staged.graph.colidx_addr    = beat_desc.colidx_addr[AXI_ADDR_W-1:6];
    beat_staged.graph.node_attr_addr = beat_desc.node_attr_addr[AXI_ADDR_W-1:6];
    beat_staged.graph.edge_attr_addr = beat_desc.edge_attr_addr[AXI_ADDR_W-1:6];
    beat_staged.code                 = ERR_NONE;
    beat_staged.detail               = '0;
    if ((beat_desc.num_nodes == '0) || (beat_desc.num_nodes > 16'(MAX_NODES))) begin
      beat_staged.code   = ERR_NODE_COUNT;
      beat_staged.detail = 32'(beat_desc.num_nodes);
    end else if (beat_desc.num_edges > 16'(MAX_EDGES)) begin
      beat_staged.code   = ERR_EDGE_COUNT;
      beat_staged.detail = 32'(beat_desc.num_edges);
    end else if (beat_desc.num_slots > 8'(MAX_SLOTS)) begin
      beat_staged.code   = ERR_SLOT_COUNT;
      beat_staged.detail = 32'(beat_desc.num_slots);
    end else if (misaligned) begin
      beat_staged.code   = ERR_GRAPH_ALIGN;
      beat_staged.detail = misaligned_addr;
    end else if (STRIDE_W'(out_beats) > current.stride) begin
      beat_staged.code   = ERR_OUTPUT_SIZE;
      beat_staged.detail = 32'(out_beats) << $clog2(BEAT_BYTES);
    end
  end

  pgn_ram_1r1w #(
      .WORDS(STAGE_DEPTH),
      .WIDTH($bits(staged_t)),
      .OUTPUT_REG(1'b1)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (read_stage),
      .raddr(stage_head),
      .rdata(stage_rdata),
      .wen  (beat_valid),
      .waddr(beat_slot),
      .wdata(beat_staged)
  );

  // Request bookkeeping
  for (genvar index = 0; index < DESC_REQS; index++) begin : g_request
    assign request_open[index] = request_valid[index] &&
        (request_received[index] != request_size[index]);
  end

  assign head_ready = request_valid[request_head] &&
      (request_received[request_head] == request_size[request_head]) &&
      (head_consumed != request_size[request_head]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= '0;
      request_head  <= '0;
      head_consumed <= '0;
    end else if (state == FRONT_IDLE) begin
      request_valid <= '0;
      request_head  <= '0;
      head_consumed <= '0;
    end else begin
      if (read_take) begin
        request_valid[request_tail] <= 1'b1;
      end
      if (read_stage) begin
        if (head_consumed + 1'b1 == request_size[request_head]) begin
          request_valid[request_head] <= 1'b0;
          request_head <= request_head + 1'b1;
          head_consumed <= '0;
        end else begin
          head_consumed <= head_consumed + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DESC_REQS; index++) begin
      if (read_take && request_tail == DESC_REQ_W'(index)) begin
        request_base[index]     <= stage_tail;
        request_size[index]     <= pending_size;
        request_received[index] <= '0;
        request_error[index]    <= 1'b0;
      end else if (beat_valid && beat_request == DESC_REQ_W'(index)) begin
        request_received[index] <= request_received[index] + 1'b1;
        request_error[index]    <= request_error[index] || beat_error;
      end
    end
  end

  // Read staged graphs in order while the queue has room for them
  assign queue_reserved = queue_count + QueueCountW'(read_pipe[0]) + QueueCountW'(read_pipe[1]);
  assign read_stage = (state == FRONT_RUN) && !fail_seen && head_ready &&
      (queue_reserved < QueueCountW'(QueueDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe         <= '0;
      stage_head        <= '0;
      consume_index     <= '0;
      consume_remaining <= '0;
    end else begin
      read_pipe <= {read_pipe[0], read_stage};
      if (state == FRONT_IDLE) begin
        stage_head        <= '0;
        consume_index     <= '0;
        consume_remaining <= job.graph_count;
      end else if (read_stage || ((state == FRONT_FLUSH_REST) && (consume_remaining != '0) &&
                                  record_ready)) begin
        stage_head        <= stage_head + 1'b1;
        consume_index     <= consume_index + 1'b1;
        consume_remaining <= consume_remaining - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == FRONT_IDLE) begin
      consume_out_addr  <= job.output_base;
      consume_desc_addr <= job.desc_base;
    end else if (read_stage) begin
      consume_out_addr  <= consume_out_addr + BEAT_ADDR_W'(current.stride);
      consume_desc_addr <= consume_desc_addr + 1'b1;
    end
    read_side[0].staged      <= '0;
    read_side[0].graph_index <= consume_index;
    read_side[0].out_addr    <= consume_out_addr;
    read_side[0].desc_addr   <= consume_desc_addr[31:0];
    read_side[0].bus_error   <= request_error[request_head];
    read_side[1]             <= read_side[0];
  end

  always_comb begin
    queue_in        = read_side[1];
    queue_in.staged = stage_rdata;
  end

  pgn_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pipe[1]),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(queue_count)
  );

  // Queue head: a record, or a graph for the window
  assign queue_is_graph = !queue_head.bus_error && (queue_head.staged.code == ERR_NONE);

  always_comb begin
    record_valid = 1'b0;
    record       = '0;
    record.ctx   = current.ctx;
    record.code  = ERR_WEIGHT_BUS;
    insert_valid = 1'b0;
    flush_ready  = 1'b0;
    queue_pop    = 1'b0;
    case (state)
      FRONT_RUN: begin
        if (queue_valid && !fail_seen) begin
          record.graph_index = queue_head.graph_index;
          if (queue_head.bus_error) begin
            record_valid  = 1'b1;
            record.code   = ERR_DESC_BUS;
            record.detail = queue_head.desc_addr;
            queue_pop     = record_ready;
          end else if (!queue_is_graph) begin
            record_valid  = 1'b1;
            record.code   = queue_head.staged.code;
            record.detail = queue_head.staged.detail;
            queue_pop     = record_ready;
          end else begin
            insert_valid = 1'b1;
            queue_pop    = insert_ready;
          end
        end
      end
      FRONT_FLUSH_QUEUE: begin
        record.graph_index = queue_head.graph_index;
        record_valid = queue_valid;
        queue_pop = queue_valid && record_ready;
      end
      FRONT_FLUSH_WINDOW: begin
        record.graph_index = flush_index;
        record_valid = flush_valid;
        flush_ready = record_ready;
      end
      FRONT_FLUSH_REST: begin
        record.graph_index = consume_index;
        record_valid = (consume_remaining != '0);
      end
      default: ;
    endcase
  end

  always_comb begin
    insert_graph.graph       = queue_head.staged.graph;
    insert_graph.graph_index = queue_head.graph_index;
    insert_graph.out_addr    = queue_head.out_addr;
  end

  // Window controls
  assign window_slot = current.prog_slot;
  assign hold = fail_seen;
  assign flush = (state == FRONT_FLUSH_WINDOW);
  assign input_done  = (state == FRONT_RUN) && (consume_remaining == '0) && (read_pipe == '0) &&
      !queue_valid;

  // Job phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= FRONT_IDLE;
      frontend_done <= 1'b0;
      frontend_slot <= 1'b0;
    end else begin
      frontend_done <= 1'b0;

      case (state)
        FRONT_IDLE: begin
          if (job_valid) begin
            state <= FRONT_RUN;
          end
        end

        // Record every graph still held here once the job's weights fail
        FRONT_RUN: begin
          if (fail_seen) begin
            state <= FRONT_FLUSH_READS;
          end else if (input_done && window_empty) begin
            state <= FRONT_END;
          end
        end

        FRONT_FLUSH_READS: begin
          if (!read_valid && (request_open == '0) && !beat_valid) begin
            state <= FRONT_FLUSH_QUEUE;
          end
        end

        FRONT_FLUSH_QUEUE: begin
          if ((read_pipe == '0) && !queue_valid) begin
            state <= FRONT_FLUSH_WINDOW;
          end
        end

        FRONT_FLUSH_WINDOW: begin
          if (window_empty) begin
            state <= FRONT_FLUSH_REST;
          end
        end

        FRONT_FLUSH_REST: begin
          if (consume_remaining == '0) begin
            state <= FRONT_END;
          end
        end

        FRONT_END: begin
          frontend_done <= 1'b1;
          frontend_slot <= current.prog_slot;
          state         <= FRONT_IDLE;
        end

        default: state <= FRONT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == FRONT_IDLE && job_valid) begin
      current <= job;
    end
  end

  // Every read lands in the queue, which has room reserved for it
  logic unused_front;
  assign unused_front = ^{queue_in_ready, beat_desc.reserved, beat_desc.reserved_b,
                          beat_desc.reserved_c, current.desc_base, current.output_base,
                          current.graph_count, beat_desc.rowptr_addr[63:48],
                          beat_desc.colidx_addr[63:48], beat_desc.node_attr_addr[63:48],
                          beat_desc.edge_attr_addr[63:48], beat_index[MEM_REQ_BEATS_W-2]};

endmodule
