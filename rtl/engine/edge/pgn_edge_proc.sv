// Edge processor

module pgn_edge_proc
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      load_start,
    input  wave_t                                     load_wave,
    input  logic                                      load_buf,
    input  logic                [    FEAT_ADDR_W-1:0] load_base,
    input  logic                [                2:0] load_wpn,
    input  logic                [         WAVE_W-1:0] load_wave_id,
    output logic                                      load_busy,
    output logic                                      load_done,
    output err_code_e                                 load_code           [GRAPHS_PER_WAVE],
    output logic                [               31:0] load_detail         [GRAPHS_PER_WAVE],
    output logic                [GRAPHS_PER_WAVE-1:0] load_overflow,
    input  logic                                      flush,
    input  logic                [         WAVE_W-1:0] flush_wave,
    input  logic                [    (1<<WAVE_W)-1:0] wave_end,
    input  logic                                      slot_fetch_start,
    input  logic                                      slot_fetch_buf,
    input  logic                                      slot_fetch_table_buf,
    input  logic                                      slot_fetch_prog_slot,
    input  logic                [        LAYER_W-1:0] slot_fetch_layer,
    input  logic                [         WAVE_W-1:0] slot_fetch_wave,
    output logic                                      slot_fetch_done,
    output logic                [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow,
    output logic                [GRAPHS_PER_WAVE-1:0] slot_fetch_error,
    output err_code_e                                 slot_fetch_code     [GRAPHS_PER_WAVE],
    output logic                [               31:0] slot_fetch_detail   [GRAPHS_PER_WAVE],
           pgn_job_if.listener                        job,
           pgn_mem_rd_if.client                       rd,
           pgn_enc_if.engine                          cache,
           pgn_fbuf_if.client                         enc_wr,
           pgn_route_if.tables                        route
);

  typedef enum logic [2:0] {
    LOAD_IDLE   = 3'd0,
    LOAD_BEGIN  = 3'd1,
    LOAD_RUN    = 3'd2,
    LOAD_CLEAR  = 3'd3,
    LOAD_SCALAR = 3'd4,
    LOAD_DONE   = 3'd5,
    LOAD_CANCEL = 3'd6
  } load_state_e;

  typedef logic [EDGE_ATTRS-1:0][CODE_W-1:0] codes_t;

  // Latched load
  load_state_e                                          state;
  load_graph_t   [GRAPHS_PER_WAVE-1:0]                  graphs;
  logic          [  STREAM_ARRAYS-1:0][BEAT_ADDR_W-1:0] bases;
  logic                                                 prog_q;
  logic                                                 buf_q;
  logic          [    FEAT_ADDR_W-1:0]                  base_q;
  logic          [                2:0]                  wpn_q;
  logic          [         WAVE_W-1:0]                  wave_id_q;

  // Wave of each cache lookup, with a bit that changes at every load of a wave context
  logic          [    (1<<WAVE_W)-1:0]                  life;
  logic          [         WAVE_W-1:0]                  fetch_wave_q;
  logic                                                 fetch_table_q;
  logic                                                 fetch_running;
  logic                                                 fetch_dead;
  logic                                                 fetch_abort;
  logic                                                 fetch_reused;
  logic                                                 fetch_ended;
  logic                                                 load_accept;
  logic                                                 cancel_end;
  logic                                                 fetch_kill_due;
  logic                                                 fetch_end_kill;
  logic                                                 drop_kill;
  logic                                                 drop_kill_ack;
  logic          [   CACHE_WAVE_W-1:0]                  fetch_kill_wave;
  logic                                                 load_ended;
  logic                                                 load_end_kill;
  logic                                                 load_kill_due;
  logic          [   CACHE_WAVE_W-1:0]                  load_kill_wave;
  logic          [   CACHE_WAVE_W-1:0]                  kill_wave;
  logic          [   CACHE_WAVE_W-1:0]                  load_lookup_wave;
  logic          [   CACHE_WAVE_W-1:0]                  fetch_lookup_wave;
  logic          [   CACHE_WAVE_W-1:0]                  response_wave;
  logic                                                 load_live;
  logic                                                 node_response;
  logic                                                 slot_response;
  edge_cfg_t                                            slot_cfg          [  PROGRAM_SLOTS];
  edge_cfg_t                                            cfg;
  logic                                                 begin_load;
  logic                                                 cancel;
  logic                                                 fault_clear;
  logic                                                 scalar_start;
  logic          [GRAPHS_PER_WAVE-1:0]                  clear_graphs;
  logic          [GRAPHS_PER_WAVE-1:0][  MAX_NODES-1:0] node_mask;
  logic          [GRAPHS_PER_WAVE-1:0][  MAX_SLOTS-1:0] slot_mask;
  logic          [      MAX_NODES-1:0]                  clear_nodes;
  logic          [      MAX_SLOTS-1:0]                  clear_slots;
  logic          [      MAX_NODES-1:0]                  wave_nodes;

  // Failures of each graph: the first in stream order, and the first fill error
  logic          [GRAPHS_PER_WAVE-1:0]                  stream_faulted;
  err_code_e                                            stream_code       [GRAPHS_PER_WAVE];
  logic          [               31:0]                  stream_detail     [GRAPHS_PER_WAVE];
  logic          [GRAPHS_PER_WAVE-1:0]                  fill_faulted;
  err_code_e                                            fill_code         [GRAPHS_PER_WAVE];
  logic          [               31:0]                  fill_detail       [GRAPHS_PER_WAVE];
  logic          [GRAPHS_PER_WAVE-1:0]                  graph_faulted;
  fault_t                                               csr_fault;
  fault_t                                               map_fault;
  fault_t                                               fill_fault;

  // Unit handshakes
  logic                                                 loader_busy;
  logic                                                 beat_valid;
  logic                                                 beat_ready;
  stream_beat_t                                         beat;
  logic                                                 csr_busy;
  logic                                                 node_valid;
  logic                                                 node_ready;
  node_item_t                                           node;
  logic                                                 edge_valid;
  edge_item_t                                           edge_item;
  logic                                                 map_busy;
  logic                                                 apply_valid;
  table_edge_t                                          apply_edge;
  logic          [                1:0][  MAX_SLOTS-1:0] slot_present;
  logic          [                1:0][  MAX_SLOTS-1:0] slot_owner;
  logic                                                 codes_buf;
  logic          [         SLOT_W-1:0]                  codes_slot;
  codes_t                                               fetch_codes;
  logic                                                 tables_busy;
  logic                                                 encoder_busy;

  // Cache port
  logic                                                 node_req_valid;
  logic                                                 node_req_ready;
  logic          [        GROUP_W-1:0]                  node_req_group;
  codes_t                                               node_req_codes;
  logic          [  CACHE_COUNT_W-1:0]                  node_req_count;
  logic          [    CACHE_TAG_W-1:0]                  node_req_tag;
  logic                                                 slot_req_valid;
  logic                                                 slot_req_ready;
  logic                                                 slot_req_prog;
  logic          [        EPOCH_W-1:0]                  slot_req_epoch;
  codes_t                                               slot_req_codes;
  logic          [   CACHE_WORD_W-1:0]                  slot_req_offset;
  logic          [  CACHE_COUNT_W-1:0]                  slot_req_count;
  logic          [    CACHE_TAG_W-1:0]                  slot_req_tag;
  logic          [                1:0]                  grant;
  logic                                                 grant_hold;
  logic                                                 response_valid;
  logic          [    CACHE_TAG_W-1:0]                  response_tag;
  cache_status_e                                        response_status;
  logic          [   CACHE_WORD_W-1:0]                  response_word;
  logic                                                 response_last;
  logic          [         WORD_W-1:0]                  response_data;
  logic                                                 response_overflow;
  logic          [               31:0]                  response_addr;
  edge_window_t  [  PROGRAM_SLOTS-1:0][ MAX_LAYERS-1:0] windows;

  // Table configuration of both program slots
  pgn_edge_job_cfg u_job_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .cfg  (slot_cfg)
  );

  assign cfg = slot_cfg[prog_q];

  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_windows
    assign windows[slot] = slot_cfg[slot].windows;
  end

  // Latch the wave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      graphs    <= '0;
      bases     <= '0;
      prog_q    <= 1'b0;
      buf_q     <= 1'b0;
      base_q    <= '0;
      wpn_q     <= '0;
      wave_id_q <= '0;
    end else if (load_start && (state == LOAD_IDLE)) begin
      for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        graphs[graph].valid     <= load_wave.graph_valid[graph];
        graphs[graph].num_nodes <= load_wave.graphs[graph].num_nodes;
        graphs[graph].num_edges <= load_wave.graphs[graph].num_edges;
        graphs[graph].num_slots <= load_wave.graphs[graph].num_slots;
        graphs[graph].node_base <= load_wave.graphs[graph].node_base;
        graphs[graph].slot_base <= load_wave.graphs[graph].slot_base;
        bases[ARRAYS*graph]     <= load_wave.graphs[graph].rowptr_addr;
        bases[ARRAYS*graph+1]   <= load_wave.graphs[graph].colidx_addr;
        bases[ARRAYS*graph+2]   <= load_wave.graphs[graph].node_attr_addr;
        bases[ARRAYS*graph+3]   <= load_wave.graphs[graph].edge_attr_addr;
      end
      prog_q    <= load_wave.prog_slot;
      buf_q     <= load_buf;
      base_q    <= load_base;
      wpn_q     <= load_wpn;
      wave_id_q <= load_wave_id;
    end
  end

  // Lookup waves, and the end of a slot fetch whose wave expired or ended
  assign load_accept = load_start && (state == LOAD_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life              <= '0;
      fetch_wave_q      <= '0;
      fetch_table_q     <= 1'b0;
      fetch_lookup_wave <= '0;
      fetch_running     <= 1'b0;
      fetch_dead        <= 1'b0;
    end else begin
      if (load_accept) begin
        life[load_wave_id] <= !life[load_wave_id];
      end
      if (slot_fetch_start) begin
        fetch_wave_q      <= slot_fetch_wave;
        fetch_table_q     <= slot_fetch_table_buf;
        fetch_lookup_wave <= {life[slot_fetch_wave], slot_fetch_wave};
        fetch_running     <= 1'b1;
        fetch_dead        <= 1'b0;
      end else begin
        if (slot_fetch_done) begin
          fetch_running <= 1'b0;
        end
        if (fetch_abort) begin
          fetch_dead <= 1'b1;
        end
      end
    end
  end

  // End the slot fetch of a wave that has ended, so that a lookup that never returns
  // holds no later wave. A load that takes the ended wave's context or table buffer
  // also ends it, before the load rewrites the slots it reads or the context's lookups
  // change wave.
  assign fetch_ended = fetch_running && wave_end[fetch_wave_q];
  assign fetch_reused = load_accept && fetch_running &&
      ((load_buf == fetch_table_q) || (load_wave_id == fetch_wave_q));
  assign fetch_abort = (flush && (flush_wave == fetch_wave_q)) || fetch_ended || fetch_reused;
  assign load_lookup_wave = {life[wave_id_q], wave_id_q};
  assign load_live = (state == LOAD_BEGIN) || (state == LOAD_RUN) || (state == LOAD_CLEAR) ||
      (state == LOAD_SCALAR);

  // Take only the responses of the load and the slot fetch in progress
  assign node_response = response_valid && !response_tag[TAG_SLOT_FETCH] && load_live &&
      (response_wave == load_lookup_wave);
  assign slot_response = response_valid && response_tag[TAG_SLOT_FETCH] && !fetch_dead &&
      (response_wave == fetch_lookup_wave);

  // Load sequence, cancelled when its wave expires or ends
  assign load_ended = wave_end[wave_id_q] && load_live;
  assign cancel = (flush && (flush_wave == wave_id_q) && load_live) || load_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
    end else if (cancel) begin
      state <= LOAD_CANCEL;
    end else begin
      case (state)
        LOAD_IDLE: begin
          if (load_start) begin
            state <= LOAD_BEGIN;
          end
        end
        LOAD_BEGIN: state <= LOAD_RUN;
        LOAD_RUN: begin
          if (!loader_busy && !csr_busy && !map_busy && !encoder_busy) begin
            state <= LOAD_CLEAR;
          end
        end
        LOAD_CLEAR: state <= LOAD_SCALAR;
        LOAD_SCALAR: begin
          if (!tables_busy) begin
            state <= LOAD_DONE;
          end
        end
        LOAD_CANCEL: begin
          if (!loader_busy && !encoder_busy && !tables_busy) begin
            state <= LOAD_IDLE;
          end
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  assign begin_load   = (state == LOAD_BEGIN) && !cancel;
  assign fault_clear  = (state == LOAD_CLEAR) && !cancel;
  assign scalar_start = fault_clear;
  assign load_busy    = (state != LOAD_IDLE);
  assign load_done    = (state == LOAD_DONE);

  // Nodes and slots of each graph
  always_comb begin
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      logic [MAX_NODES-1:0] nodes;
      logic [MAX_SLOTS-1:0] slots;
      nodes = (graphs[graph].num_nodes >= NODE_COUNT_W'(MAX_NODES)) ? '1 :
          (MAX_NODES'(1'b1) << graphs[graph].num_nodes) - 1'b1;
      slots = (graphs[graph].num_slots >= SLOT_COUNT_W'(MAX_SLOTS)) ? '1 :
          (MAX_SLOTS'(1'b1) << graphs[graph].num_slots) - 1'b1;
      node_mask[graph] = graphs[graph].valid ? (nodes << graphs[graph].node_base) : '0;
      slot_mask[graph] = graphs[graph].valid ? (slots << graphs[graph].slot_base) : '0;
    end
  end

  always_comb begin
    clear_nodes = '0;
    clear_slots = '0;
    wave_nodes  = '0;
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      wave_nodes |= node_mask[graph];
      if (clear_graphs[graph]) begin
        clear_nodes |= node_mask[graph];
        clear_slots |= slot_mask[graph];
      end
    end
  end

  assign graph_faulted = stream_faulted | fill_faulted;
  assign clear_graphs  = graph_faulted;

  // Record the first failure of each graph
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_faulted <= '0;
      fill_faulted   <= '0;
      stream_code    <= '{default: ERR_NONE};
      stream_detail  <= '{default: '0};
      fill_code      <= '{default: ERR_NONE};
      fill_detail    <= '{default: '0};
    end else if (begin_load) begin
      stream_faulted <= '0;
      fill_faulted   <= '0;
      stream_code    <= '{default: ERR_NONE};
      stream_detail  <= '{default: '0};
      fill_code      <= '{default: ERR_NONE};
      fill_detail    <= '{default: '0};
    end else begin
      for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        if (!stream_faulted[graph]) begin
          if (map_fault.valid && (map_fault.graph == 1'(graph))) begin
            stream_faulted[graph] <= 1'b1;
            stream_code[graph]    <= map_fault.code;
            stream_detail[graph]  <= map_fault.detail;
          end else if (csr_fault.valid && (csr_fault.graph == 1'(graph))) begin
            stream_faulted[graph] <= 1'b1;
            stream_code[graph]    <= csr_fault.code;
            stream_detail[graph]  <= csr_fault.detail;
          end
        end
        if (!fill_faulted[graph] && fill_fault.valid && (fill_fault.graph == 1'(graph))) begin
          fill_faulted[graph] <= 1'b1;
          fill_code[graph]    <= fill_fault.code;
          fill_detail[graph]  <= fill_fault.detail;
        end
      end
    end
  end

  // A check failure takes precedence over a fill error
  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_codes
    assign load_code[graph]   = stream_faulted[graph] ? stream_code[graph] : fill_code[graph];
    assign load_detail[graph] = stream_faulted[graph] ? stream_detail[graph] : fill_detail[graph];
  end

  // Arrays into the landing ring
  pgn_edge_loader u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .start(begin_load),
      .cancel(cancel),
      .graphs(graphs),
      .base(bases),
      .wave_id(wave_id_q),
      .busy(loader_busy),
      .rd(rd),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat)
  );

  // Checks in stream order
  pgn_edge_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .start(begin_load),
      .cancel(cancel),
      .graphs(graphs),
      .cfg(cfg),
      .stream_faulted(stream_faulted),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .node_valid(node_valid),
      .node_ready(node_ready),
      .node(node),
      .edge_valid(edge_valid),
      .edge_item(edge_item),
      .fault(csr_fault),
      .busy(csr_busy)
  );

  // Edge codes and slots
  pgn_edge_slot_map u_slot_map (
      .clk(clk),
      .rst_n(rst_n),
      .start(begin_load),
      .cancel(cancel),
      .load_buf(buf_q),
      .graphs(graphs),
      .range_mask(slot_mask),
      .edge_attr_count(cfg.edge_attr_count),
      .edge_vocab(cfg.edge_vocab),
      .stream_faulted(stream_faulted),
      .fault_clear(fault_clear),
      .clear_graphs(clear_graphs),
      .edge_valid(edge_valid),
      .edge_item(edge_item),
      .fault(map_fault),
      .apply_valid(apply_valid),
      .apply_edge(apply_edge),
      .slot_present(slot_present),
      .slot_owner(slot_owner),
      .fetch_buf(codes_buf),
      .fetch_slot(codes_slot),
      .fetch_codes(fetch_codes),
      .busy(map_busy)
  );

  // Code matrix, slot sources, degrees and scalar words
  pgn_edge_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .start(begin_load),
      .cancel(cancel),
      .load_buf(buf_q),
      .apply_valid(apply_valid),
      .apply_edge(apply_edge),
      .fault_clear(fault_clear),
      .clear_nodes(clear_nodes),
      .clear_slots(clear_slots),
      .scalar_start(scalar_start),
      .scalar_nodes(wave_nodes),
      .busy(tables_busy),
      .row_req_valid(route.row_req_valid),
      .row_req_buf(route.row_req_buf),
      .row_req_node(route.row_req_node),
      .row_rsp_valid(route.row_rsp_valid),
      .row_rsp_codes(route.row_rsp_codes),
      .slot_sources(route.slot_sources),
      .scalar_init_valid(route.scalar_init_valid),
      .scalar_init_buf(route.scalar_init_buf),
      .scalar_init_node(route.scalar_init_node),
      .scalar_init_word(route.scalar_init_word)
  );

  assign route.slot_present = slot_present;

  // Node encodings
  pgn_edge_node_enc u_node_enc (
      .clk(clk),
      .rst_n(rst_n),
      .start(begin_load),
      .cancel(cancel),
      .cfg(cfg),
      .load_base(base_q),
      .load_wpn(wpn_q),
      .graph_faulted(graph_faulted),
      .node_valid(node_valid),
      .node_ready(node_ready),
      .node(node),
      .req_valid(node_req_valid),
      .req_ready(node_req_ready),
      .req_group(node_req_group),
      .req_codes(node_req_codes),
      .req_word_count(node_req_count),
      .req_tag(node_req_tag),
      .rsp_valid(node_response),
      .rsp_tag(response_tag[TAG_SLOT_FETCH-1:0]),
      .rsp_status(response_status),
      .rsp_addr(response_addr),
      .rsp_word(response_word[ENC_WORD_W-1:0]),
      .rsp_last(response_last),
      .rsp_data(response_data),
      .enc_wr(enc_wr),
      .fill_fault(fill_fault),
      .overflow(load_overflow),
      .busy(encoder_busy)
  );

  // Slot vectors of a layer
  pgn_edge_slot_fetch u_slot_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(slot_fetch_start),
      .abort(fetch_abort),
      .table_load(load_accept),
      .table_load_buf(load_buf),
      .store_buf(slot_fetch_buf),
      .table_buf(slot_fetch_table_buf),
      .prog_slot(slot_fetch_prog_slot),
      .layer(slot_fetch_layer),
      .windows(windows),
      .slot_epoch(job.slot_epoch),
      .slot_present(slot_present),
      .slot_owner(slot_owner),
      .codes_buf(codes_buf),
      .codes_slot(codes_slot),
      .codes(fetch_codes),
      .req_valid(slot_req_valid),
      .req_ready(slot_req_ready),
      .req_prog_slot(slot_req_prog),
      .req_epoch(slot_req_epoch),
      .req_codes(slot_req_codes),
      .req_word_offset(slot_req_offset),
      .req_word_count(slot_req_count),
      .req_tag(slot_req_tag),
      .rsp_valid(slot_response),
      .rsp_slot(response_tag[SLOT_W-1:0]),
      .rsp_status(response_status),
      .rsp_addr(response_addr),
      .rsp_word(response_word),
      .rsp_last(response_last),
      .rsp_data(response_data),
      .rsp_overflow(response_overflow),
      .piece_req_valid(route.piece_req_valid),
      .piece_req_buf(route.piece_req_buf),
      .piece_req_slot(route.piece_req_slot),
      .piece_req_chunk(route.piece_req_chunk),
      .piece_rsp_valid(route.piece_rsp_valid),
      .piece_rsp_data(route.piece_rsp_data),
      .kill_request(drop_kill),
      .kill_ack(drop_kill_ack),
      .done(slot_fetch_done),
      .overflow(slot_fetch_overflow),
      .error(slot_fetch_error),
      .code(slot_fetch_code),
      .detail(slot_fetch_detail)
  );

  // Share the cache port, holding a grant until its request is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_hold <= 1'b0;
    end else begin
      grant_hold <= cache.req_valid && !cache.req_ready;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_rr_arb #(
      .N(2)
  ) u_cache_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({slot_req_valid, node_req_valid}),
      .hold(grant_hold),
      .grant(grant),
      .grant_valid(),
      .grant_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cache.req_valid = (grant != '0);
  assign cache.req_kind = grant[1] ? KIND_EDGE : KIND_NODE;
  assign cache.req_prog_slot = grant[1] ? slot_req_prog : prog_q;
  assign cache.req_epoch = grant[1] ? slot_req_epoch : job.slot_epoch[prog_q];
  assign cache.req_group = grant[1] ? '0 : node_req_group;
  assign cache.req_codes = grant[1] ? slot_req_codes : node_req_codes;
  assign cache.req_word_offset = grant[1] ? slot_req_offset : '0;
  assign cache.req_word_count = grant[1] ? slot_req_count : node_req_count;
  assign cache.req_tag = grant[1] ? slot_req_tag : node_req_tag;
  assign cache.req_wave = grant[1] ? fetch_lookup_wave : load_lookup_wave;
  assign cache.kill_valid = flush || load_kill_due || fetch_kill_due || load_end_kill || drop_kill ||
      fetch_end_kill;
  assign cache.kill_wave = kill_wave;
  assign node_req_ready = grant[0] && cache.req_ready;
  assign slot_req_ready = grant[1] && cache.req_ready;

  // Kill the wave of a cancelled load or an ended slot fetch again once its last lookup
  // is taken. The cache marks a wave live at its next lookup, and a request held at the
  // port when the wave expired reaches the cache after the kill. A slot fetch that
  // dropped lookups asks for its own kill before it reports done.
  assign cancel_end = (state == LOAD_CANCEL) && !loader_busy && !encoder_busy && !tables_busy;

  // Kill the lookup wave of a fetch whose wave ends in the cycle of wave_end, as a flush
  // does for an expired wave, so that the fills it waits on close to other engines'
  // lookups at once. The kill after done still follows, for a request held at the port
  // meanwhile.
  assign fetch_end_kill = fetch_ended && !fetch_dead;

  // Kill the lookup wave of a load whose wave ends in the same way
  assign load_end_kill = load_ended && !flush;

  always_comb begin
    if (flush) begin
      kill_wave = {life[flush_wave], flush_wave};
    end else if (load_kill_due) begin
      kill_wave = load_kill_wave;
    end else if (fetch_kill_due) begin
      kill_wave = fetch_kill_wave;
    end else if (load_end_kill) begin
      kill_wave = load_lookup_wave;
    end else begin
      kill_wave = fetch_lookup_wave;
    end
  end

  assign drop_kill_ack = drop_kill && !flush && !load_kill_due && !fetch_kill_due && !load_end_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_kill_due   <= 1'b0;
      load_kill_wave  <= '0;
      fetch_kill_due  <= 1'b0;
      fetch_kill_wave <= '0;
    end else begin
      if (cancel_end) begin
        load_kill_due  <= 1'b1;
        load_kill_wave <= load_lookup_wave;
      end else if (!flush) begin
        load_kill_due <= 1'b0;
      end
      if (slot_fetch_done && fetch_dead) begin
        fetch_kill_due  <= 1'b1;
        fetch_kill_wave <= fetch_lookup_wave;
      end else if (!flush && !load_kill_due) begin
        fetch_kill_due <= 1'b0;
      end
    end
  end

  // Only bits [37:6] of a failed read's address go into a detail word
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_ADDR_W-33:0] unused_addr;
  assign unused_addr = cache.rsp_addr[BEAT_ADDR_W-1:32];
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the cache response before it fans out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= cache.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cache.rsp_valid) begin
      response_tag      <= cache.rsp_tag;
      response_wave     <= cache.rsp_wave;
      response_status   <= cache.rsp_status;
      response_word     <= cache.rsp_word;
      response_last     <= cache.rsp_last;
      response_data     <= cache.rsp_data;
      response_overflow <= cache.rsp_overflow;
      response_addr     <= cache.rsp_addr[31:0];
    end
  end

endmodule
