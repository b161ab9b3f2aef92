// Status records and completion entries

module pgn_cmd_record
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // Job contexts, in the order the jobs were taken
    output logic                   context_available,
    output logic       [CTX_W-1:0] context_next,
    input  logic                   job_push,
    input  job_entry_t             job_entry,
    input  logic                   weight_fail,
    input  logic                   weight_fail_slot,
    input  logic       [     31:0] weight_fail_detail,
    input  logic                   weight_done,
    input  logic                   weight_done_slot,
    output logic                   busy,

    // Records from the graph front end
    input  logic    front_valid,
    output logic    front_ready,
    input  record_t front_record,

    // Graph completions from the engines
    input  logic        [ENGINES-1:0] done_valid,
    output logic        [ENGINES-1:0] done_ready,
    input  graph_done_t [ENGINES-1:0] done,
    output logic                      done_taken,
    output logic                      done_slot,

    // Writes
    output logic                        write_valid,
    input  logic                        write_ready,
    output logic      [BEAT_ADDR_W-1:0] write_addr,
    output logic      [  MEM_TAG_W-1:0] write_tag,
    output logic                        data_valid,
    input  logic                        data_ready,
    output logic      [     WORD_W-1:0] data,
    output logic      [     STRB_W-1:0] data_strb,
    input  logic                        write_done,
    input  logic      [  MEM_TAG_W-1:0] write_done_tag,
    input  axi_resp_e                   write_done_resp,

    // Completion ring and counters
    input  logic [AXI_ADDR_W-1:0] cq_base,
    input  logic [          16:0] cq_size,
    input  logic [          15:0] cq_prod,
    input  logic [          15:0] cq_cons,
    output logic                  cq_push,
    output logic                  job_event,
    output logic                  graph_event,

    // Error log
    output logic    errlog_valid,
    input  logic    errlog_ready,
    output errlog_t errlog
);

  localparam int unsigned Requesters = ENGINES + 1;
  localparam int unsigned RequesterW = $clog2(Requesters);
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned RecordW = STATUS_BYTES * 8;
  localparam int unsigned PositionW = $clog2(BEAT_BYTES / STATUS_BYTES);
  localparam logic [31:0] NoGraph = '1;

  typedef enum logic [1:0] {
    COMPLETE_IDLE,
    COMPLETE_REQUEST,
    COMPLETE_WAIT,
    COMPLETE_GAP
  } complete_state_e;

  // Write waiting for a tag
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [RecordW-1:0]     payload;
    logic [PositionW-1:0]   position;
    logic [CTX_W-1:0]       ctx;
    logic [31:0]            graph_index;
    logic [31:0]            job_id;
  } write_entry_t;

  // Beat of a write, placed by its position in the 64-byte word
  typedef struct packed {
    logic [RecordW-1:0]   payload;
    logic [PositionW-1:0] position;
  } beat_entry_t;

  // Write in flight, by tag
  typedef struct packed {
    logic             completion;
    logic [CTX_W-1:0] ctx;
    logic [31:0]      graph_index;
    logic [31:0]      job_id;
    logic [31:0]      addr;
  } tag_entry_t;

  // Job contexts
  logic            [ JOB_CONTEXTS-1:0]                   context_valid;
  logic            [ JOB_CONTEXTS-1:0][            31:0] context_job_id;
  err_code_e       [ JOB_CONTEXTS-1:0]                   context_code;
  logic            [ JOB_CONTEXTS-1:0][            31:0] context_detail;
  logic            [ JOB_CONTEXTS-1:0][ BEAT_ADDR_W-1:0] context_status_base;
  logic            [ JOB_CONTEXTS-1:0][            31:0] context_remaining;
  logic            [ JOB_CONTEXTS-1:0][OutstandingW-1:0] context_outstanding;
  logic            [ JOB_CONTEXTS-1:0][            31:0] context_faulted;
  logic            [ JOB_CONTEXTS-1:0]                   context_weight_failed;
  logic            [ JOB_CONTEXTS-1:0]                   context_weight_pending;
  logic            [        CTX_W-1:0]                   context_tail;
  logic            [        CTX_W-1:0]                   context_head;
  logic            [PROGRAM_SLOTS-1:0][       CTX_W-1:0] slot_context;
  logic            [        CTX_W-1:0]                   fail_context;
  logic            [        CTX_W-1:0]                   weight_done_context;

  // Record pipeline
  logic            [   Requesters-1:0]                   request;
  logic            [   Requesters-1:0]                   grant;
  logic                                                  grant_valid;
  logic            [   RequesterW-1:0]                   grant_index;
  logic                                                  stage_ready;
  logic                                                  stage_valid;
  logic                                                  stage_from_engine;
  record_t                                               stage_record;
  record_t                                               arbiter_record;
  logic                                                  arbiter_from_engine;
  logic                                                  arbiter_slot;
  err_code_e                                             final_code;
  logic            [             31:0]                   final_detail;
  logic                                                  stage_push;
  logic                                                  stage_take;
  status_record_t                                        status;
  write_entry_t                                          record_write;
  logic            [PROGRAM_SLOTS-1:0][ BEAT_ADDR_W-1:0] slot_status_base;
  logic            [  BEAT_ADDR_W-1:0]                   arbiter_status_base;
  logic            [  BEAT_ADDR_W-1:0]                   stage_status_base;
  logic                                                  graph_error_ready;
  logic                                                  queue_in_ready;
  logic                                                  queue_valid;
  logic                                                  queue_pop;
  write_entry_t                                          queue_head;

  // Tags and beats
  logic            [   WRITE_TAGS-1:0]                   tag_free;
  logic            [   WRITE_TAGS-1:0]                   tag_pick;
  logic            [  WRITE_TAG_W-1:0]                   tag_index;
  tag_entry_t      [   WRITE_TAGS-1:0]                   tag_table;
  logic                                                  beat_in_ready;
  logic                                                  beat_valid;
  beat_entry_t                                           beat_head;
  beat_entry_t                                           beat_in;
  logic                                                  issue;
  logic                                                  issue_completion;
  write_entry_t                                          issue_entry;
  tag_entry_t                                            done_entry;
  logic            [  WRITE_TAG_W-1:0]                   done_index;

  // Completion
  complete_state_e                                       complete_state;
  write_entry_t                                          completion_write;
  logic                                                  completion_ready;
  logic            [             15:0]                   cq_mask;
  logic                                                  completion_done;
  completion_t                                           completion;

  // Error log inputs
  logic                                                  write_error_valid;
  errlog_t                                               write_error;
  logic                                                  job_error_valid;
  logic                                                  job_error_ready;
  errlog_t                                               job_error;
  logic                                                  job_error_pending;
  errlog_t                                               job_error_held;
  logic                                                  weight_error_pending;
  errlog_t                                               weight_error_held;
  errlog_t                                               graph_error;

  assign context_available = !context_valid[context_tail] && !job_error_pending;
  assign context_next = context_tail;
  assign busy = (context_valid != '0);
  assign fail_context = slot_context[weight_fail_slot];
  assign weight_done_context = slot_context[weight_done_slot];

  // --------------------------------------------------------------------------
  // Record sources: the front end and every engine

  assign request = {done_valid, front_valid} & {Requesters{rst_n && stage_ready}};

  pgn_rr_arb #(
      .N(Requesters)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .hold(1'b0),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign front_ready = grant[0];
  assign done_ready  = grant[Requesters-1:1];

  // Select the status base beside the arbiter, so that the record address adds two
  // registers with no context select in front of the adder
  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_slot_base
    assign slot_status_base[slot] = context_status_base[slot_context[slot]];
  end

  always_comb begin
    arbiter_record      = front_record;
    arbiter_status_base = context_status_base[front_record.ctx];
    arbiter_from_engine = 1'b0;
    arbiter_slot        = 1'b0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (grant[engine+1]) begin
        arbiter_from_engine        = 1'b1;
        arbiter_slot               = done[engine].prog_slot;
        arbiter_status_base        = slot_status_base[done[engine].prog_slot];
        arbiter_record.ctx         = slot_context[done[engine].prog_slot];
        arbiter_record.graph_index = done[engine].graph_index;
        arbiter_record.code        = done[engine].code;
        arbiter_record.overflow    = done[engine].overflow;
        arbiter_record.detail      = done[engine].detail;
      end
    end
  end

  assign stage_ready = !stage_valid || stage_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      done_taken  <= 1'b0;
      done_slot   <= 1'b0;
    end else begin
      if (grant_valid) begin
        stage_valid <= 1'b1;
      end else if (stage_take) begin
        stage_valid <= 1'b0;
      end
      done_taken <= grant_valid && arbiter_from_engine;
      done_slot  <= arbiter_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      stage_record      <= arbiter_record;
      stage_status_base <= arbiter_status_base;
      stage_from_engine <= arbiter_from_engine;
    end
  end

  // A graph of a failed job that finishes without a fault of its own ran without its weights
  always_comb begin
    final_code   = stage_record.code;
    final_detail = stage_record.detail;
    if (stage_from_engine && context_weight_failed[stage_record.ctx] &&
        stage_record.code == ERR_NONE) begin
      final_code = ERR_WEIGHT_BUS;
    end
    if (final_code == ERR_WEIGHT_BUS) begin
      final_detail = context_detail[stage_record.ctx];
    end
  end

  always_comb begin
    status             = '0;
    status.valid_word  = STATUS_VALID;
    status.flags       = {7'd0, stage_record.overflow};
    status.code        = final_code;
    status.job_id      = context_job_id[stage_record.ctx];
    status.graph_index = stage_record.graph_index;
  end

  assign record_write.addr = stage_status_base +
      BEAT_ADDR_W'(stage_record.graph_index[31:PositionW]);
  assign record_write.payload = status;
  assign record_write.position = stage_record.graph_index[PositionW-1:0];
  assign record_write.ctx = stage_record.ctx;
  assign record_write.graph_index = stage_record.graph_index;
  assign record_write.job_id = context_job_id[stage_record.ctx];

  assign stage_push = stage_valid && queue_in_ready &&
      (final_code == ERR_NONE || graph_error_ready);
  assign stage_take = stage_push;

  pgn_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(4)
  ) u_record_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_push),
      .in_ready(queue_in_ready),
      .in_data(record_write),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // --------------------------------------------------------------------------
  // Write requests, the completion entry first

  assign tag_pick = tag_free & (~tag_free + 1'b1);

  always_comb begin
    tag_index = '0;
    for (int unsigned tag = 0; tag < WRITE_TAGS; tag++) begin
      if (tag_pick[tag]) begin
        tag_index = WRITE_TAG_W'(tag);
      end
    end
  end

  assign completion_ready = (complete_state == COMPLETE_REQUEST);
  assign issue_completion = completion_ready;
  assign issue_entry = issue_completion ? completion_write : queue_head;
  assign issue = (!write_valid || write_ready) && (completion_ready || queue_valid) &&
      (tag_free != '0) && beat_in_ready;
  assign queue_pop = issue && !issue_completion;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (issue) begin
      write_valid <= 1'b1;
    end else if (write_ready) begin
      write_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      write_addr <= issue_entry.addr;
      write_tag  <= MEM_TAG_W'(tag_index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free <= '1;
    end else begin
      for (int unsigned tag = 0; tag < WRITE_TAGS; tag++) begin
        if (issue && tag_pick[tag]) begin
          tag_free[tag] <= 1'b0;
        end else if (write_done && done_index == WRITE_TAG_W'(tag)) begin
          tag_free[tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < WRITE_TAGS; tag++) begin
      if (issue && tag_pick[tag]) begin
        tag_table[tag].completion  <= issue_completion;
        tag_table[tag].ctx         <= issue_entry.ctx;
        tag_table[tag].graph_index <= issue_entry.graph_index;
        tag_table[tag].job_id      <= issue_entry.job_id;
        tag_table[tag].addr        <= issue_entry.addr[31:0];
      end
    end
  end

  // Data beats follow their requests in order
  assign beat_in.payload  = issue_entry.payload;
  assign beat_in.position = issue_entry.position;

  pgn_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(4)
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(beat_in_ready),
      .in_data(beat_in),
      .out_valid(beat_valid),
      .out_ready(data_ready),
      .out_data(beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign data_valid = beat_valid;
  assign data = {(BEAT_BYTES / STATUS_BYTES) {beat_head.payload}};
  assign data_strb = STRB_W'({STATUS_BYTES{1'b1}}) << (beat_head.position * STATUS_BYTES);

  // Write responses
  assign done_index = write_done_tag[WRITE_TAG_W-1:0];
  assign done_entry = tag_table[done_index];
  assign completion_done = write_done && done_entry.completion;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      graph_event       <= 1'b0;
      write_error_valid <= 1'b0;
    end else begin
      graph_event <= write_done && !done_entry.completion;
      write_error_valid <= write_done && (write_done_resp == RESP_SLVERR ||
                                          write_done_resp == RESP_DECERR);
    end
  end

  always_ff @(posedge clk) begin
    write_error.job_id <= done_entry.job_id;
    write_error.graph_index <= done_entry.completion ? NoGraph : done_entry.graph_index;
    write_error.source <= SRC_COMMAND;
    write_error.code <= (write_done_resp == RESP_DECERR) ? ERR_WRITE_DECERR : ERR_WRITE_SLVERR;
    write_error.detail <= done_entry.addr;
  end

  // --------------------------------------------------------------------------
  // Completion entries, in job order

  assign cq_mask = 16'(cq_size - 1'b1);

  always_comb begin
    completion                = '0;
    completion.valid_word     = COMPLETION_VALID;
    completion.graphs_faulted = context_faulted[context_head];
    completion.code           = context_code[context_head];
    completion.job_id         = context_job_id[context_head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_state <= COMPLETE_IDLE;
      cq_push        <= 1'b0;
      job_event      <= 1'b0;
    end else begin
      cq_push   <= 1'b0;
      job_event <= 1'b0;
      case (complete_state)
        COMPLETE_IDLE: begin
          if (context_valid[context_head] && !context_weight_pending[context_head] &&
              (context_remaining[context_head] == '0) &&
              (context_outstanding[context_head] == '0) && (cq_size != '0) &&
              (((cq_prod + 1'b1) & cq_mask) != cq_cons)) begin
            complete_state <= COMPLETE_REQUEST;
          end
        end
        COMPLETE_REQUEST: begin
          if (issue) begin
            complete_state <= COMPLETE_WAIT;
          end
        end
        COMPLETE_WAIT: begin
          if (completion_done) begin
            cq_push        <= 1'b1;
            job_event      <= 1'b1;
            complete_state <= COMPLETE_GAP;
          end
        end
        // The host advances its producer index in this cycle
        COMPLETE_GAP: complete_state <= COMPLETE_IDLE;
        default: complete_state <= COMPLETE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (complete_state == COMPLETE_IDLE) begin
      completion_write.addr        <= cq_base[AXI_ADDR_W-1:6] + BEAT_ADDR_W'(cq_prod[15:PositionW]);
      completion_write.payload     <= completion;
      completion_write.position    <= cq_prod[PositionW-1:0];
      completion_write.ctx         <= context_head;
      completion_write.graph_index <= NoGraph;
      completion_write.job_id      <= context_job_id[context_head];
    end
  end

  // --------------------------------------------------------------------------
  // Context table

  for (genvar ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin : g_context
    logic record_here;
    logic ack_here;
    logic push_here;
    assign push_here = job_push && (context_tail == CTX_W'(ctx));
    assign record_here = stage_take && (stage_record.ctx == CTX_W'(ctx));
    assign ack_here = write_done && !done_entry.completion && (done_entry.ctx == CTX_W'(ctx));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        context_valid[ctx]          <= 1'b0;
        context_remaining[ctx]      <= '0;
        context_outstanding[ctx]    <= '0;
        context_faulted[ctx]        <= '0;
        context_weight_failed[ctx]  <= 1'b0;
        context_weight_pending[ctx] <= 1'b0;
        context_code[ctx]           <= ERR_NONE;
      end else if (push_here) begin
        context_valid[ctx]          <= 1'b1;
        context_remaining[ctx]      <= job_entry.accepted ? job_entry.graph_count : '0;
        context_outstanding[ctx]    <= '0;
        context_faulted[ctx]        <= '0;
        context_weight_failed[ctx]  <= 1'b0;
        context_weight_pending[ctx] <= job_entry.accepted;
        context_code[ctx]           <= job_entry.code;
      end else begin
        if (completion_done && context_head == CTX_W'(ctx)) begin
          context_valid[ctx] <= 1'b0;
        end
        if (record_here) begin
          context_remaining[ctx] <= context_remaining[ctx] - 1'b1;
        end
        context_outstanding[ctx] <= context_outstanding[ctx] + OutstandingW'(record_here) -
            OutstandingW'(ack_here);
        if (record_here && final_code != ERR_NONE) begin
          context_faulted[ctx] <= context_faulted[ctx] + 1'b1;
        end
        if (weight_fail && fail_context == CTX_W'(ctx)) begin
          context_weight_failed[ctx] <= 1'b1;
          context_code[ctx]          <= ERR_WEIGHT_BUS;
        end
        if (weight_done && weight_done_context == CTX_W'(ctx)) begin
          context_weight_pending[ctx] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        context_job_id[ctx]      <= job_entry.job_id;
        context_status_base[ctx] <= job_entry.status_base;
        context_detail[ctx]      <= job_entry.detail;
      end else if (weight_fail && fail_context == CTX_W'(ctx)) begin
        context_detail[ctx] <= weight_fail_detail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_tail <= '0;
      context_head <= '0;
      slot_context <= '0;
    end else begin
      if (job_push) begin
        context_tail <= context_tail + 1'b1;
        if (job_entry.accepted) begin
          slot_context[job_entry.prog_slot] <= context_tail;
        end
      end
      if (completion_done) begin
        context_head <= context_head + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error log

  // Hold each job-level error until the queue takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_error_pending    <= 1'b0;
      weight_error_pending <= 1'b0;
    end else begin
      if (job_push && job_entry.code != ERR_NONE) begin
        job_error_pending <= 1'b1;
      end else if (job_error_ready && job_error_pending) begin
        job_error_pending <= 1'b0;
      end
      if (weight_fail) begin
        weight_error_pending <= 1'b1;
      end else if (job_error_ready && !job_error_pending) begin
        weight_error_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_push && job_entry.code != ERR_NONE) begin
      job_error_held.job_id      <= job_entry.job_id;
      job_error_held.graph_index <= NoGraph;
      job_error_held.source      <= SRC_COMMAND;
      job_error_held.code        <= job_entry.code;
      job_error_held.detail      <= job_entry.detail;
    end
    if (weight_fail) begin
      weight_error_held.job_id      <= context_job_id[fail_context];
      weight_error_held.graph_index <= NoGraph;
      weight_error_held.source      <= SRC_COMMAND;
      weight_error_held.code        <= ERR_WEIGHT_BUS;
      weight_error_held.detail      <= weight_fail_detail;
    end
  end

  assign job_error_valid = job_error_pending || weight_error_pending;
  assign job_error = job_error_pending ? job_error_held : weight_error_held;

  // Source of a graph error by the unit that detects it
  function automatic err_source_e error_source(input err_code_e code);
    case (code)
      ERR_ROWPTR_START, ERR_ROWPTR_ORDER, ERR_ROWPTR_END, ERR_COL_RANGE, ERR_COL_ORDER,
      ERR_NODE_CODE, ERR_EDGE_CODE, ERR_SLOT_OVERFLOW, ERR_LOAD_SLVERR, ERR_LOAD_DECERR:
      return SRC_EDGE;
      ERR_FILL_SLVERR, ERR_FILL_DECERR: return SRC_CACHE;
      ERR_WRITE_SLVERR, ERR_WRITE_DECERR, ERR_WATCHDOG: return SRC_ENGINE;
      default: return SRC_COMMAND;
    endcase
  endfunction

  always_comb begin
    graph_error.job_id      = context_job_id[stage_record.ctx];
    graph_error.graph_index = stage_record.graph_index;
    graph_error.source      = error_source(final_code);
    graph_error.code        = final_code;
    graph_error.detail      = final_detail;
  end

  pgn_cmd_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .write_error_valid(write_error_valid),
      .write_error(write_error),
      .job_error_valid(job_error_valid),
      .job_error_ready(job_error_ready),
      .job_error(job_error),
      .graph_error_valid(stage_push && final_code != ERR_NONE),
      .graph_error_ready(graph_error_ready),
      .graph_error(graph_error),
      .errlog_valid(errlog_valid),
      .errlog_ready(errlog_ready),
      .errlog(errlog)
  );

  // Tag bits above the table index are always zero
  logic unused_record;
  assign unused_record = ^{write_done_tag, grant_index, stage_record.detail, cq_base[5:0]};

endmodule
