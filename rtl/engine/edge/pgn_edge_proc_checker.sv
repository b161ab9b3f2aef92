// Edge processor checker

module pgn_edge_proc_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          load_start,
    input logic        [GRAPHS_PER_WAVE-1:0]             graph_valid,
    input wave_graph_t [GRAPHS_PER_WAVE-1:0]             wave_graphs,
    input logic                                          load_busy,
    input logic                                          load_done,
    input logic                                          slot_fetch_done,
    input logic                                          rd_req_valid,
    input logic                                          rd_req_ready,
    input logic        [    BEAT_ADDR_W-1:0]             rd_req_addr,
    input logic        [MEM_REQ_BEATS_W-1:0]             rd_req_beats,
    input logic        [      MEM_TAG_W-1:0]             rd_req_tag,
    input logic        [         WAVE_W-1:0]             rd_req_wave,
    input logic                                          cache_req_valid,
    input logic                                          cache_req_ready,
    input logic                                          cache_req_kind,
    input logic                                          cache_req_prog_slot,
    input logic        [        EPOCH_W-1:0]             cache_req_epoch,
    input logic        [    GROUP_ATTRS-1:0][CODE_W-1:0] cache_req_codes,
    input logic        [   CACHE_WORD_W-1:0]             cache_req_word_offset,
    input logic        [  CACHE_COUNT_W-1:0]             cache_req_word_count,
    input logic        [    CACHE_TAG_W-1:0]             cache_req_tag,
    input logic                                          enc_req_valid,
    input logic                                          enc_req_ready,
    input logic        [    FEAT_ADDR_W-1:0]             enc_req_addr,
    input logic        [         WORD_W-1:0]             enc_req_wdata,
    input logic                                          row_req_valid,
    input logic                                          row_rsp_valid,
    input logic                                          piece_req_valid,
    input logic                                          piece_rsp_valid,
    input logic                                          scalar_init_valid,
    input logic                                          load_live,
    input logic                                          load_buf,
    input logic        [         WAVE_W-1:0]             load_wave,
    input logic                                          fetch_running,
    input logic                                          fetch_dead,
    input logic                                          fetch_table,
    input logic        [         WAVE_W-1:0]             fetch_wave,
    input logic        [    (1<<WAVE_W)-1:0]             wave_end,
    input logic                                          kill_valid,
    input logic        [   CACHE_WAVE_W-1:0]             kill_wave,
    input logic        [   CACHE_WAVE_W-1:0]             fetch_lookup_wave,
    input logic                                          drop_kill_ack
);

  // Control outputs are known
  a_control_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {
        load_busy,
        load_done,
        slot_fetch_done,
        rd_req_valid,
        cache_req_valid,
        enc_req_valid,
        row_rsp_valid,
        piece_rsp_valid,
        scalar_init_valid
      }
  ));

  // Nothing is offered while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !(load_busy || rd_req_valid || cache_req_valid ||
      enc_req_valid || scalar_init_valid));

  // Loads
  a_start_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) load_start |-> !load_busy);

  a_done_single :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) load_done |=> !load_done);

  a_done_while_busy :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) load_done |-> load_busy);

  a_scalar_while_busy :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) scalar_init_valid |-> load_busy);

  // The dispatcher keeps each graph inside the wave's nodes and slots
  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_graph
    a_nodes_in_wave :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) load_start && graph_valid[graph] |->
        (32'(wave_graphs[graph].node_base) + 32'(wave_graphs[graph].num_nodes) <= MAX_NODES) &&
        (wave_graphs[graph].num_nodes != '0) &&
        (wave_graphs[graph].num_edges <= EDGE_COUNT_W'(MAX_EDGES)));

    a_slots_in_wave :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) load_start && graph_valid[graph] |->
        (32'(wave_graphs[graph].slot_base) + 32'(wave_graphs[graph].num_slots) <= MAX_SLOTS));
  end

  // Memory reads: held until taken, 1 to 16 beats
  a_rd_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_addr, rd_req_beats, rd_req_tag, rd_req_wave}
  ));

  a_rd_beats :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rd_req_valid |-> (rd_req_beats != '0) && (rd_req_beats <= MEM_REQ_BEATS_W'(LOAD_REQ_BEATS)));

  a_rd_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rd_req_valid |-> !$isunknown(
      {rd_req_addr, rd_req_beats, rd_req_tag, rd_req_wave}
  ));

  // Cache lookups: held until taken
  a_cache_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) cache_req_valid && !cache_req_ready |=> cache_req_valid && $stable(
      {cache_req_kind, cache_req_prog_slot, cache_req_epoch, cache_req_codes,
       cache_req_word_offset, cache_req_word_count, cache_req_tag}
  ));

  a_cache_words :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) cache_req_valid |-> (cache_req_word_count != '0) &&
      (32'(cache_req_word_offset) + 32'(cache_req_word_count) <= CACHE_ENTRY_WORDS));

  a_cache_tag_kind :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) cache_req_valid |-> (cache_req_tag[TAG_SLOT_FETCH] == (cache_req_kind == KIND_EDGE)));

  // A slot fetch that takes responses never shares its tables or its context with a load
  a_fetch_apart_from_load :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) fetch_running && !fetch_dead &&
      load_live |-> (load_buf != fetch_table) && (load_wave != fetch_wave));

  // The slot fetch of a wave that has ended takes no further response
  a_ended_fetch_stops :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) fetch_running && wave_end[fetch_wave] |=> fetch_dead || !fetch_running);

  // The slot fetch of a wave that ends has a lookup wave killed in the same cycle
  a_ended_fetch_kill :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) fetch_running && !fetch_dead && wave_end[fetch_wave] |-> kill_valid);

  // The load of a wave that ends is cancelled at once, its lookup wave is killed, and
  // once the load path is idle nothing of it reaches the feature memory or the tables
  a_ended_load_stops :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_live && wave_end[load_wave] |-> kill_valid ##1 !load_live);

  logic load_dropped;
  always_ff @(posedge clk) begin
    if (!rst_n || load_start) begin
      load_dropped <= 1'b0;
    end else if (load_live && wave_end[load_wave]) begin
      load_dropped <= 1'b1;
    end
  end

  a_ended_load_quiet :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_dropped && !load_busy |-> !enc_req_valid && !scalar_init_valid && !load_done);

  // An aborted slot fetch has its lookup wave killed in the cache once it has ended
  logic                    kill_expected;
  logic [CACHE_WAVE_W-1:0] kill_expected_wave;
  logic [             3:0] kill_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_expected <= 1'b0;
      kill_wait     <= '0;
    end else if (slot_fetch_done && fetch_dead) begin
      kill_expected      <= 1'b1;
      kill_expected_wave <= fetch_lookup_wave;
      kill_wait          <= '0;
    end else if (kill_expected) begin
      kill_expected <= !(kill_valid && (kill_wave == kill_expected_wave));
      kill_wait     <= kill_wait + 1'b1;
    end
  end

  a_fetch_killed :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) kill_expected |-> kill_wait < 4'd8);

  // The kill that a slot fetch asks for after dropping lookups names its lookup wave
  a_drop_kill_sent :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) drop_kill_ack |-> kill_valid && (kill_wave == fetch_lookup_wave));

  // Encoding writes: held until taken, inside the feature memory
  a_enc_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) enc_req_valid && !enc_req_ready |=> enc_req_valid && $stable(
      {enc_req_addr, enc_req_wdata}
  ));

  a_enc_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) enc_req_valid |-> !$isunknown(
      {enc_req_addr, enc_req_wdata}
  ));

  // Table reads answer after the fixed latency
  a_row_latency :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) row_req_valid |-> ##ROUTE_LATENCY row_rsp_valid);

  a_row_no_spurious :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) row_rsp_valid |-> $past(
      row_req_valid, ROUTE_LATENCY
  ));

  a_piece_latency :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) piece_req_valid |-> ##ROUTE_LATENCY piece_rsp_valid);

  a_piece_no_spurious :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) piece_rsp_valid |-> $past(
      piece_req_valid, ROUTE_LATENCY
  ));

endmodule

bind pgn_edge_proc pgn_edge_proc_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load_start(load_start),
    .graph_valid(load_wave.graph_valid),
    .wave_graphs(load_wave.graphs),
    .load_busy(load_busy),
    .load_done(load_done),
    .slot_fetch_done(slot_fetch_done),
    .rd_req_valid(rd.req_valid),
    .rd_req_ready(rd.req_ready),
    .rd_req_addr(rd.req_addr),
    .rd_req_beats(rd.req_beats),
    .rd_req_tag(rd.req_tag),
    .rd_req_wave(rd.req_wave),
    .cache_req_valid(cache.req_valid),
    .cache_req_ready(cache.req_ready),
    .cache_req_kind(cache.req_kind),
    .cache_req_prog_slot(cache.req_prog_slot),
    .cache_req_epoch(cache.req_epoch),
    .cache_req_codes(cache.req_codes),
    .cache_req_word_offset(cache.req_word_offset),
    .cache_req_word_count(cache.req_word_count),
    .cache_req_tag(cache.req_tag),
    .enc_req_valid(enc_wr.req_valid),
    .enc_req_ready(enc_wr.req_ready),
    .enc_req_addr(enc_wr.req_addr),
    .enc_req_wdata(enc_wr.req_wdata),
    .row_req_valid(route.row_req_valid),
    .row_rsp_valid(route.row_rsp_valid),
    .piece_req_valid(route.piece_req_valid),
    .piece_rsp_valid(route.piece_rsp_valid),
    .scalar_init_valid(route.scalar_init_valid),
    .load_live(load_live),
    .load_buf(buf_q),
    .load_wave(wave_id_q),
    .fetch_running(fetch_running),
    .fetch_dead(fetch_dead),
    .fetch_table(fetch_table_q),
    .fetch_wave(fetch_wave_q),
    .wave_end(wave_end),
    .kill_valid(cache.kill_valid),
    .kill_wave(cache.kill_wave),
    .fetch_lookup_wave(fetch_lookup_wave),
    .drop_kill_ack(drop_kill_ack)
);
