// Job fetch and validation

module pgn_cmd_fetch
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rings
    input  logic                        enable,
    input  logic [ 1:0][AXI_ADDR_W-1:0] ring_base,
    input  logic [ 1:0][          16:0] ring_size,
    input  logic [ 1:0][          15:0] ring_head,
    input  logic [ 1:0][          15:0] ring_tail,
    output logic [ 1:0]                 ring_advance,
    output logic [31:0]                 generation,
    output logic                        busy,

    // Reads
    output logic                             read_valid,
    input  logic                             read_ready,
    output logic       [    BEAT_ADDR_W-1:0] read_addr,
    output logic       [MEM_REQ_BEATS_W-1:0] read_beats,
    output read_kind_e                       read_kind,
    input  logic                             response_valid,
    input  read_kind_e                       response_kind,
    input  logic       [         WORD_W-1:0] response_data,
    input  logic       [MEM_REQ_BEATS_W-2:0] response_beat,
    input  axi_resp_e                        response_resp,

    // Program and table broadcast
    output logic                                  load_valid,
    output logic                                  load_slot,
    output logic [   JOB_WORD_W-1:0]              load_index,
    output logic [       WORD_W-1:0]              load_data,
    output logic [PROGRAM_SLOTS-1:0][EPOCH_W-1:0] slot_epoch,
    output logic [      EPOCH_W-1:0]              epoch,
    output logic                                  epoch_start,

    // Program slots in use by earlier jobs
    input logic [PROGRAM_SLOTS-1:0] slot_busy,

    // Job contexts
    input  logic                   context_available,
    input  logic       [CTX_W-1:0] context_next,
    output logic                   job_push,
    output job_entry_t             job_entry,

    // Accepted jobs
    output logic                         accept,
    output logic                         accept_slot,
    output logic        [     LAYER_W:0] accept_layers,
    output logic        [MAX_LAYERS-1:0] accept_conv,
    output logic                         graph_job_valid,
    input  logic                         graph_job_ready,
    output graph_job_t                   graph_job,
    output logic                         weight_job_valid,
    input  logic                         weight_job_ready,
    output weight_job_t                  weight_job
);

  localparam int unsigned TableWords = JOB_WORDS - JOB_WORD_TABLE;
  localparam int unsigned SettleCycles = 3;

  typedef enum logic [4:0] {
    FETCH_IDLE,
    FETCH_DESC_REQ,
    FETCH_DESC_WAIT,
    FETCH_DESC_CHECK,
    FETCH_SLOT_WAIT,
    FETCH_HEADER_REQ,
    FETCH_HEADER_WAIT,
    FETCH_HEADER_CHECK,
    FETCH_HEADER_SUM,
    FETCH_PASS_REQ,
    FETCH_PASS_WAIT,
    FETCH_PASS_CHECK,
    FETCH_TABLE_REQ,
    FETCH_TABLE_WAIT,
    FETCH_TABLE_CHECK,
    FETCH_TABLE_DECIDE,
    FETCH_HANDOFF,
    FETCH_FINISH
  } fetch_state_e;

  fetch_state_e                                         state;
  logic                                                 ring;
  job_desc_t                                            job_q;
  axi_resp_e                                            desc_resp;
  program_header_t                                      header_q;
  logic                                                 next_slot;
  err_code_e                                            fail_code;
  logic            [             31:0]                  fail_detail;
  logic            [              1:0]                  settle;

  // Ring choice, ring 0 first
  logic            [              1:0]                  ring_ready;
  logic                                                 pick_valid;
  logic                                                 pick_ring;
  logic            [              1:0][BEAT_ADDR_W-1:0] ring_entry_addr;

  // Program and table checks
  logic                                                 header_format_bad;
  logic                                                 header_footprint_bad;
  logic                                                 header_width_bad;
  logic                                                 header_image_bad;
  logic            [TOTAL_TILES_W-1:0]                  total_tiles;
  logic            [       PASS_W-1:0]                  passes_received;
  logic            [       PASS_W-1:0]                  marks_seen;
  logic                                                 marks_bad;
  logic                                                 pass_width_bad;
  logic                                                 pass_bus_bad;
  logic                                                 table_last;
  logic                                                 table_differs;
  logic                                                 table_bus_bad;
  logic                                                 table_config_bad;
  logic                                                 node_width_bad;
  logic            [              7:0]                  node_width;
  logic            [   MAX_LAYERS-1:0]                  conv_layers;
  logic            [             31:0]                  previous_generation;
  logic                                                 previous_valid;

  logic                                                 epoch_change;
  logic            [      EPOCH_W-1:0]                  next_epoch;
  logic                                                 handoff_free;

  function automatic logic response_ok(input axi_resp_e resp);
    return (resp == RESP_OKAY) || (resp == RESP_EXOKAY);
  endfunction

  // Pick the next ring at a job boundary. A job pushed in this cycle has not taken its context
  // yet, so no job is picked in that cycle.
  for (genvar index = 0; index < 2; index++) begin : g_ring
    assign ring_ready[index] = (ring_size[index] != '0) && (ring_head[index] != ring_tail[index]);
  end
  assign pick_valid = enable && context_available && !job_push && (ring_ready != '0);
  assign pick_ring  = !ring_ready[0];

  // Sum the address of each ring's next entry a register ahead of the pick. A tail
  // moves two cycles or more before the next pick, and software sets a base before
  // it writes the head that makes the ring non-empty.
  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      ring_entry_addr[index] <= ring_base[index][AXI_ADDR_W-1:6] + BEAT_ADDR_W'(ring_tail[index]);
    end
  end

  // Epoch of the job being accepted
  assign epoch_change = table_differs || !previous_valid ||
      (job_q.generation != previous_generation);
  assign next_epoch = epoch + EPOCH_W'(epoch_change);
  assign handoff_free = !graph_job_valid && !weight_job_valid;

  // Job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state               <= FETCH_IDLE;
      ring                <= 1'b0;
      ring_advance        <= '0;
      next_slot           <= 1'b0;
      fail_code           <= ERR_NONE;
      fail_detail         <= '0;
      settle              <= '0;
      read_valid          <= 1'b0;
      job_push            <= 1'b0;
      accept              <= 1'b0;
      epoch               <= '0;
      epoch_start         <= 1'b0;
      slot_epoch          <= '0;
      generation          <= '0;
      previous_valid      <= 1'b0;
      previous_generation <= '0;
    end else begin
      ring_advance <= '0;
      job_push     <= 1'b0;
      accept       <= 1'b0;
      epoch_start  <= 1'b0;
      if (read_valid && read_ready) begin
        read_valid <= 1'b0;
      end

      case (state)
        FETCH_IDLE: begin
          if (pick_valid) begin
            ring        <= pick_ring;
            read_valid  <= 1'b1;
            fail_code   <= ERR_NONE;
            fail_detail <= '0;
            state       <= FETCH_DESC_REQ;
          end
        end

        FETCH_DESC_REQ: begin
          if (read_ready) begin
            state <= FETCH_DESC_WAIT;
          end
        end

        // Consume the ring entry whatever the response
        FETCH_DESC_WAIT: begin
          if (response_valid && response_kind == READ_JOB) begin
            ring_advance[ring] <= 1'b1;
            state <= FETCH_DESC_CHECK;
          end
        end

        FETCH_DESC_CHECK: begin
          state <= FETCH_FINISH;
          if (!response_ok(desc_resp)) begin
            fail_code   <= ERR_JOB_BUS;
            fail_detail <= read_addr[31:0];
          end else if ((job_q.program_addr[5:0] != '0) || (job_q.table_cfg_addr[5:0] != '0) ||
                       (job_q.graph_desc_addr[5:0] != '0) || (job_q.output_base[5:0] != '0) ||
                       (job_q.status_base[5:0] != '0) || (job_q.weight_base[5:0] != '0) ||
                       (job_q.output_stride[5:0] != '0)) begin
            fail_code   <= ERR_JOB_ALIGN;
            fail_detail <= '0;
          end else if (job_q.graph_count == '0) begin
            fail_code   <= ERR_NONE;
            fail_detail <= '0;
          end else begin
            state <= FETCH_SLOT_WAIT;
          end
        end

        // The slot's last job must have left every engine
        FETCH_SLOT_WAIT: begin
          if (!slot_busy[next_slot]) begin
            read_valid <= 1'b1;
            state      <= FETCH_HEADER_REQ;
          end
        end

        FETCH_HEADER_REQ: begin
          if (read_ready) begin
            state <= FETCH_HEADER_WAIT;
          end
        end

        FETCH_HEADER_WAIT: begin
          if (response_valid && response_kind == READ_PROGRAM) begin
            if (!response_ok(response_resp)) begin
              fail_code   <= ERR_PROGRAM_BUS;
              fail_detail <= job_q.program_addr[37:6];
              state       <= FETCH_FINISH;
            end else begin
              state <= FETCH_HEADER_CHECK;
            end
          end
        end

        FETCH_HEADER_CHECK: begin
          state <= FETCH_HEADER_SUM;
        end

        FETCH_HEADER_SUM: begin
          if (header_format_bad) begin
            fail_code   <= ERR_PROGRAM_FORMAT;
            fail_detail <= '0;
            state       <= FETCH_FINISH;
          end else if (header_footprint_bad) begin
            fail_code   <= ERR_FOOTPRINT;
            fail_detail <= 32'(header_q.num_regions);
            state       <= FETCH_FINISH;
          end else if (header_width_bad) begin
            fail_code   <= ERR_WIDTH;
            fail_detail <= 32'(header_q.out_width);
            state       <= FETCH_FINISH;
          end else if (header_image_bad) begin
            fail_code   <= ERR_IMAGE_SIZE;
            fail_detail <= 32'(total_tiles);
            state       <= FETCH_FINISH;
          end else begin
            read_valid <= 1'b1;
            state      <= FETCH_PASS_REQ;
          end
        end

        FETCH_PASS_REQ: begin
          if (read_ready) begin
            state <= FETCH_PASS_WAIT;
          end
        end

        FETCH_PASS_WAIT: begin
          settle <= '0;
          if (passes_received == PASS_W'(header_q.num_passes)) begin
            state <= FETCH_PASS_CHECK;
          end
        end

        // Let the last pass through the check stages
        FETCH_PASS_CHECK: begin
          settle <= settle + 1'b1;
          if (settle == 2'(SettleCycles - 1)) begin
            if (pass_bus_bad) begin
              fail_code   <= ERR_PROGRAM_BUS;
              fail_detail <= job_q.program_addr[37:6];
              state       <= FETCH_FINISH;
            end else if (marks_bad) begin
              fail_code   <= ERR_PROGRAM_FORMAT;
              fail_detail <= 32'(marks_seen);
              state       <= FETCH_FINISH;
            end else if (pass_width_bad) begin
              fail_code   <= ERR_WIDTH;
              fail_detail <= '0;
              state       <= FETCH_FINISH;
            end else begin
              read_valid <= 1'b1;
              state      <= FETCH_TABLE_REQ;
            end
          end
        end

        FETCH_TABLE_REQ: begin
          if (read_ready) begin
            state <= FETCH_TABLE_WAIT;
          end
        end

        FETCH_TABLE_WAIT: begin
          settle <= '0;
          if (table_last) begin
            state <= FETCH_TABLE_CHECK;
          end
        end

        FETCH_TABLE_CHECK: begin
          settle <= settle + 1'b1;
          if (settle == 2'(SettleCycles - 1)) begin
            state <= FETCH_TABLE_DECIDE;
          end
        end

        FETCH_TABLE_DECIDE: begin
          if (table_bus_bad) begin
            fail_code   <= ERR_TABLE_BUS;
            fail_detail <= job_q.table_cfg_addr[37:6];
            state       <= FETCH_FINISH;
          end else if (table_config_bad) begin
            fail_code   <= ERR_TABLE_CONFIG;
            fail_detail <= '0;
            state       <= FETCH_FINISH;
          end else if (node_width_bad) begin
            fail_code   <= ERR_WIDTH;
            fail_detail <= 32'(node_width);
            state       <= FETCH_FINISH;
          end else begin
            state <= FETCH_HANDOFF;
          end
        end

        // Accept the job once the last one has been handed on
        FETCH_HANDOFF: begin
          if (handoff_free) begin
            accept                <= 1'b1;
            job_push              <= 1'b1;
            epoch                 <= next_epoch;
            epoch_start           <= epoch_change;
            slot_epoch[next_slot] <= next_epoch;
            generation            <= job_q.generation;
            previous_generation   <= job_q.generation;
            previous_valid        <= 1'b1;
            next_slot             <= !next_slot;
            state                 <= FETCH_IDLE;
          end
        end

        // A job that ends here posts its completion entry without records
        FETCH_FINISH: begin
          job_push <= 1'b1;
          state    <= FETCH_IDLE;
        end

        default: state <= FETCH_IDLE;
      endcase
    end
  end

  assign busy = (state != FETCH_IDLE);

  // Request address and size for each read, set up in the state before the request
  always_ff @(posedge clk) begin
    case (state)
      FETCH_IDLE: begin
        read_addr  <= ring_entry_addr[pick_ring];
        read_beats <= MEM_REQ_BEATS_W'(1);
        read_kind  <= READ_JOB;
      end
      FETCH_SLOT_WAIT: begin
        read_addr  <= job_q.program_addr[AXI_ADDR_W-1:6];
        read_beats <= MEM_REQ_BEATS_W'(1);
        read_kind  <= READ_PROGRAM;
      end
      FETCH_HEADER_SUM: begin
        read_addr  <= job_q.program_addr[AXI_ADDR_W-1:6] + 1'b1;
        read_beats <= MEM_REQ_BEATS_W'(header_q.num_passes);
        read_kind  <= READ_PROGRAM;
      end
      FETCH_PASS_CHECK: begin
        read_addr  <= job_q.table_cfg_addr[AXI_ADDR_W-1:6];
        read_beats <= MEM_REQ_BEATS_W'(TableWords);
        read_kind  <= READ_TABLE;
      end
      default: ;
    endcase
  end

  // Capture the descriptor and the header
  always_ff @(posedge clk) begin
    if (state == FETCH_DESC_WAIT && response_valid && response_kind == READ_JOB) begin
      job_q     <= job_desc_t'(response_data);
      desc_resp <= response_resp;
    end
    if (state == FETCH_HEADER_WAIT && response_valid && response_kind == READ_PROGRAM) begin
      header_q <= program_header_t'(response_data);
    end
  end

  pgn_cmd_program_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .header(header_q),
      .header_capture(state == FETCH_HEADER_CHECK),
      .header_format_bad(header_format_bad),
      .header_footprint_bad(header_footprint_bad),
      .header_width_bad(header_width_bad),
      .header_image_bad(header_image_bad),
      .total_tiles(total_tiles),
      .pass_clear(state == FETCH_PASS_REQ),
      .pass_valid(response_valid && response_kind == READ_PROGRAM && state == FETCH_PASS_WAIT),
      .table_clear(state == FETCH_TABLE_REQ),
      .table_valid(response_valid && response_kind == READ_TABLE && state == FETCH_TABLE_WAIT),
      .response_data(response_data),
      .response_beat(response_beat),
      .response_resp(response_resp),
      .commit(state == FETCH_HANDOFF && handoff_free),
      .passes_received(passes_received),
      .marks_seen(marks_seen),
      .marks_bad(marks_bad),
      .pass_width_bad(pass_width_bad),
      .pass_bus_bad(pass_bus_bad),
      .table_last(table_last),
      .table_differs(table_differs),
      .table_bus_bad(table_bus_bad),
      .table_config_bad(table_config_bad),
      .node_width_bad(node_width_bad),
      .node_width(node_width),
      .conv_layers(conv_layers)
  );

  // Broadcast every program and table word into the slot as it arrives. The slot holds no
  // job in use, so a job that fails validation leaves only words that are overwritten later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= response_valid && response_ok(response_resp) &&
          ((response_kind == READ_PROGRAM && (state == FETCH_HEADER_WAIT || state == FETCH_PASS_WAIT
            )) || (response_kind == READ_TABLE && state == FETCH_TABLE_WAIT));
    end
  end

  always_ff @(posedge clk) begin
    load_slot <= next_slot;
    load_data <= response_data;
    if (response_kind == READ_TABLE) begin
      load_index <= JOB_WORD_W'(JOB_WORD_TABLE) + response_beat;
    end else if (state == FETCH_PASS_WAIT) begin
      load_index <= response_beat + 1'b1;
    end else begin
      load_index <= '0;
    end
  end

  // Context entry for the completion
  always_comb begin
    job_entry             = '0;
    job_entry.job_id      = (!accept && fail_code == ERR_JOB_BUS) ? '0 : job_q.job_id;
    job_entry.code        = accept ? ERR_NONE : fail_code;
    job_entry.detail      = fail_detail;
    job_entry.status_base = job_q.status_base[AXI_ADDR_W-1:6];
    job_entry.graph_count = job_q.graph_count;
    job_entry.accepted    = accept;
    job_entry.prog_slot   = !next_slot;
  end

  // Jobs handed to the graph front end and the weight scheduler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      graph_job_valid  <= 1'b0;
      weight_job_valid <= 1'b0;
    end else begin
      if (state == FETCH_HANDOFF && handoff_free) begin
        graph_job_valid  <= 1'b1;
        weight_job_valid <= 1'b1;
      end else begin
        if (graph_job_ready) begin
          graph_job_valid <= 1'b0;
        end
        if (weight_job_ready) begin
          weight_job_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == FETCH_HANDOFF && handoff_free) begin
      graph_job.prog_slot    <= next_slot;
      graph_job.ctx          <= context_next;
      graph_job.graph_count  <= job_q.graph_count;
      graph_job.desc_base    <= job_q.graph_desc_addr[AXI_ADDR_W-1:6];
      graph_job.output_base  <= job_q.output_base[AXI_ADDR_W-1:6];
      graph_job.stride       <= job_q.output_stride[31:6];
      graph_job.out_words    <= OUT_WORDS_W'((header_q.out_width + 8'd31) >> 5);
      graph_job.out_graph    <= (header_q.out_kind == OUT_GRAPH);
      weight_job.prog_slot   <= next_slot;
      weight_job.weight_base <= job_q.weight_base[AXI_ADDR_W-1:6];
      weight_job.num_layers  <= header_q.num_layers[LAYER_W:0];
      weight_job.layers      <= header_q.layers;
      weight_job.total_tiles <= total_tiles;
    end
  end

  // Layer count and routing layers of the accepted job, for the barrier
  assign accept_slot = !next_slot;
  always_ff @(posedge clk) begin
    if (state == FETCH_HANDOFF && handoff_free) begin
      accept_layers <= header_q.num_layers[LAYER_W:0];
      accept_conv   <= conv_layers;
    end
  end

  // Response fields the fetch does not use
  logic unused_fetch;
  assign unused_fetch = ^{job_q.output_stride[31:26], header_q.reserved, header_q.reserved_b,
                          header_q.reserved_c, header_q.out_region};

endmodule
