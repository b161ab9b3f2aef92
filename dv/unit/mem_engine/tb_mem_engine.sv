// Memory engine testbench

module tb_mem_engine;
  import pgn_pkg::*;
  import tb_mem_engine_pkg::*;

  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned DrainLimit = 40000;
  localparam int unsigned PrefillWords = 300;
  localparam real ThroughputTarget = 0.95;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             rst_n_next = 1'b0;

  // AXI
  logic            [  AXI_ID_W-1:0] m_axi_awid;
  logic            [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic            [ AXI_LEN_W-1:0] m_axi_awlen;
  logic            [           2:0] m_axi_awsize;
  logic            [           1:0] m_axi_awburst;
  logic            [           3:0] m_axi_awcache;
  logic            [           2:0] m_axi_awprot;
  logic                             m_axi_awvalid;
  logic                             m_axi_awready;
  logic            [AXI_DATA_W-1:0] m_axi_wdata;
  logic            [    STRB_W-1:0] m_axi_wstrb;
  logic                             m_axi_wlast;
  logic                             m_axi_wvalid;
  logic                             m_axi_wready;
  logic            [  AXI_ID_W-1:0] m_axi_bid;
  logic            [           1:0] m_axi_bresp;
  logic                             m_axi_bvalid;
  logic                             m_axi_bready;
  logic            [  AXI_ID_W-1:0] m_axi_arid;
  logic            [AXI_ADDR_W-1:0] m_axi_araddr;
  logic            [ AXI_LEN_W-1:0] m_axi_arlen;
  logic            [           2:0] m_axi_arsize;
  logic            [           1:0] m_axi_arburst;
  logic            [           3:0] m_axi_arcache;
  logic            [           2:0] m_axi_arprot;
  logic                             m_axi_arvalid;
  logic                             m_axi_arready;
  logic            [  AXI_ID_W-1:0] m_axi_rid;
  logic            [AXI_DATA_W-1:0] m_axi_rdata;
  logic            [           1:0] m_axi_rresp;
  logic                             m_axi_rlast;
  logic                             m_axi_rvalid;
  logic                             m_axi_rready;
  logic                             read_beat;
  logic                             write_beat;

  // Monitors
  longint unsigned                  r_handshakes = 0;
  longint unsigned                  w_handshakes = 0;
  longint unsigned                  read_beat_pulses = 0;
  longint unsigned                  write_beat_pulses = 0;
  int                               read_owner_of               [       Ids];
  int unsigned                      bursts_held                 [RD_CLIENTS];
  int unsigned                      wbuf_held_max = 0;
  int unsigned                      others_beside_full_wbuf = 0;
  int unsigned                      reset_cycles_checked = 0;
  bit                               counting = 1'b0;
  int unsigned                      ids_held_max = 0;
  longint unsigned                  read_beats_before           [RD_CLIENTS];
  longint unsigned                  write_beats_before          [WR_CLIENTS];
  longint unsigned                  slverr_reads = 0;
  longint unsigned                  decerr_reads = 0;

  pgn_mem_rd_if rd_if[RD_CLIENTS] ();
  pgn_mem_wr_if wr_if[WR_CLIENTS] ();

  always #5 clk = ~clk;

  // Reset follows rst_n_next by one cycle, so clients know the cycle it ends
  always @(posedge clk) begin
    rst_n <= rst_n_next;
  end

  always @(negedge clk) begin
    cycle++;
  end

  pgn_mem_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_if),
      .wr(wr_if),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .read_beat(read_beat),
      .write_beat(write_beat)
  );

  tb_mem_engine_axi_memory u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_read_client
    tb_mem_engine_read_client u_client (
        .client(client),
        .clk(clk),
        .rst_n(rst_n),
        .rst_n_next(rst_n_next),
        .port(rd_if[client])
    );

    // Every ready and valid is low in reset
    always @(posedge clk) begin
      if (!rst_n && (rd_if[client].req_ready !== 1'b0 || rd_if[client].rsp_valid !== 1'b0)) begin
        report_error($sformatf("read port %0d active in reset", client));
      end
    end
  end

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_write_client
    tb_mem_engine_write_client u_client (
        .client(client),
        .clk(clk),
        .rst_n(rst_n),
        .rst_n_next(rst_n_next),
        .port(wr_if[client])
    );

    always @(posedge clk) begin
      if (!rst_n && (wr_if[client].req_ready !== 1'b0 || wr_if[client].data_ready !== 1'b0 ||
                     wr_if[client].done_valid !== 1'b0)) begin
        report_error($sformatf("write port %0d active in reset", client));
      end
    end
  end

  // Count beats and the IDs each read client holds, by the address of its region
  always @(posedge clk) begin
    int unsigned others;
    if (!rst_n) begin
      reset_cycles_checked++;
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
          m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) begin
        report_error("AXI valid or ready high in reset");
      end
      for (int id = 0; id < Ids; id++) begin
        read_owner_of[id] = -1;
      end
      for (int client = 0; client < RD_CLIENTS; client++) begin
        bursts_held[client] = 0;
      end
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_owner_of[m_axi_arid] = read_owner(beat_addr_t'(m_axi_araddr >> 6));
        if (read_owner_of[m_axi_arid] < 0) begin
          report_error($sformatf("read outside every client region at %h", m_axi_araddr));
        end else begin
          bursts_held[read_owner_of[m_axi_arid]]++;
        end
      end
      if (m_axi_rvalid && m_axi_rready) begin
        r_handshakes++;
        if (m_axi_rresp == RESP_SLVERR) begin
          slverr_reads++;
        end
        if (m_axi_rresp == RESP_DECERR) begin
          decerr_reads++;
        end
        if (m_axi_rlast && read_owner_of[m_axi_rid] >= 0) begin
          bursts_held[read_owner_of[m_axi_rid]]--;
          read_owner_of[m_axi_rid] = -1;
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_handshakes++;
      end
      if (bursts_held[RD_CLIENT_WBUF] > wbuf_held_max) begin
        wbuf_held_max = bursts_held[RD_CLIENT_WBUF];
      end
      if (bursts_held[RD_CLIENT_WBUF] > WBUF_READ_LIMIT) begin
        report_error($sformatf("weight buffer holds %0d IDs", bursts_held[RD_CLIENT_WBUF]));
      end
      others = 0;
      for (int client = 0; client < RD_CLIENTS; client++) begin
        if (client != RD_CLIENT_WBUF) begin
          others += bursts_held[client];
        end
      end
      if (others + bursts_held[RD_CLIENT_WBUF] > ids_held_max) begin
        ids_held_max = others + bursts_held[RD_CLIENT_WBUF];
      end
      if (bursts_held[RD_CLIENT_WBUF] == WBUF_READ_LIMIT && others > others_beside_full_wbuf) begin
        others_beside_full_wbuf = others;
      end
    end
  end

  // Count perf pulses in reset too, because they lag the AXI beat by one cycle
  always @(posedge clk) begin
    if (counting) begin
      read_beat_pulses += longint'(read_beat === 1'b1);
      write_beat_pulses += longint'(write_beat === 1'b1);
    end
  end

  // Sequence tasks
  task automatic set_clients(bit reads, bit writes);
    for (int client = 0; client < RD_CLIENTS; client++) begin
      read_enable[client] = reads;
      read_stream[client] = 1'b0;
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      write_enable[client] = writes;
      write_stream[client] = 1'b0;
    end
  endtask

  task automatic set_memory(bit fixed, int unsigned latency, int unsigned stall);
    fixed_latency = fixed;
    latency_fixed = latency;
    latency_max = latency;
    ar_stall_percent = stall;
    aw_stall_percent = stall;
    w_stall_percent = stall;
    b_gap_percent = stall;
    r_gap_percent = stall / 3;
  endtask

  function automatic int unsigned pending_total();
    int unsigned total = 0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      total += read_pending[client];
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      total += write_pending[client];
    end
    return total;
  endfunction

  // Run traffic for a number of cycles with progress lines
  task automatic run_cycles(string name, int unsigned cycles);
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      if (step % 5000 == 4999) begin
        $display("tb_mem_engine: %s, %0d of %0d cycles, %0d reads and %0d writes done, %0d errors",
                 name, step + 1, cycles, reads_done, writes_done, errors);
      end
    end
  endtask

  // Stop new requests and wait for every one to complete
  task automatic drain(string name, int unsigned stuck = 0);
    int unsigned waited = 0;
    set_clients(1'b0, 1'b0);
    while (pending_total() != stuck && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (pending_total() != stuck) begin
      report_error($sformatf("%s: %0d requests never completed", name, pending_total()));
      for (int client = 0; client < RD_CLIENTS; client++) begin
        if (read_pending[client] != 0) begin
          $display("  read client %0d: %0d pending", client, read_pending[client]);
        end
      end
      for (int client = 0; client < WR_CLIENTS; client++) begin
        if (write_pending[client] != 0) begin
          $display("  write client %0d: %0d pending", client, write_pending[client]);
        end
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // Compare the whole memory with the expected image
  task automatic check_memory(string name);
    int unsigned mismatches = 0;
    foreach (memory[addr]) begin
      if (!shadow.exists(addr) || shadow[addr] !== memory[addr]) begin
        mismatches++;
        if (mismatches <= 4) begin
          $display("  beat address %h: %s", addr, shadow.exists(addr) ? "differs" : "not expected");
        end
      end
    end
    foreach (shadow[addr]) begin
      if (!memory.exists(addr)) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      report_error($sformatf("%s: %0d words differ from the expected image", name, mismatches));
    end
    $display("tb_mem_engine: %s, memory holds %0d words, %0d differ", name, memory.size(),
             mismatches);
  endtask

  // Beats per cycle over a window once traffic has settled
  task automatic measure(string name, int unsigned settle, int unsigned window,
                         output real read_rate, output real write_rate);
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned read_pulses_before;
    longint unsigned write_pulses_before;
    run_cycles(name, settle);
    reads_before = r_handshakes;
    writes_before = w_handshakes;
    read_pulses_before = read_beat_pulses;
    write_pulses_before = write_beat_pulses;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      read_beats_before[client] = client_read_beats[client];
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      write_beats_before[client] = client_write_beats[client];
    end
    run_cycles(name, window);
    read_rate  = real'(r_handshakes - reads_before) / real'(window);
    write_rate = real'(w_handshakes - writes_before) / real'(window);
    $display("tb_mem_engine: %s, %0.3f read and %0.3f write beats per cycle over %0d cycles", name,
             read_rate, write_rate, window);
    $display("tb_mem_engine: %s, perf pulses %0d read and %0d write", name,
             read_beat_pulses - read_pulses_before, write_beat_pulses - write_pulses_before);
  endtask

  // Every streaming client gets at least half of an even share of the window
  task automatic require_fair(string name, bit reads);
    int unsigned clients = reads ? RD_CLIENTS : WR_CLIENTS;
    longint unsigned total = 0;
    longint unsigned least = 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned most = 0;
    longint unsigned share;
    for (int client = 0; client < clients; client++) begin
      share = reads ? client_read_beats[client] - read_beats_before[client] :
          client_write_beats[client] - write_beats_before[client];
      total += share;
      least = (share < least) ? share : least;
      most  = (share > most) ? share : most;
    end
    $display("tb_mem_engine: %s, per-client beats from %0d to %0d of %0d", name, least, most,
             total);
    if (least * 2 * clients < total) begin
      report_error($sformatf("%s: a client got %0d of %0d beats", name, least, total));
    end
  endtask

  task automatic require_rate(string name, real rate);
    if (rate < ThroughputTarget) begin
      report_error($sformatf("%s: %0.3f beats per cycle", name, rate));
    end
  endtask

  // Fill part of every read region with random words
  task automatic prefill();
    tb_rng rng = new(64'(seed) * 17 + 11);
    for (int client = 0; client < RD_CLIENTS; client++) begin
      for (int unsigned word_index = 0; word_index < PrefillWords; word_index++) begin
        beat_addr_t addr = read_region(client) + beat_addr_t'(rng.below(REGION_BEATS));
        memory[addr] = rng.word();
        shadow[addr] = memory[addr];
      end
    end
  endtask

  // Write the mixed page in one request of 64 beats, with the memory answering the bursts
  // of one code late, and check the completion against the burst answered first
  task automatic check_first_write_error(axi_resp_e late, axi_resp_e expected_resp,
                                         int unsigned expected_beat);
    int unsigned waited = 0;
    mixed_late_resp = late;
    directed_write_client = WR_CLIENT_ENGINE0;
    directed_write_addr = write_region(WR_CLIENT_ENGINE0) + beat_addr_t'(MIXED_PAGE) * PAGE_BEATS;
    directed_writes_done = 0;
    directed_writes_armed = 1;
    while (directed_writes_done == 0 && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    $display("tb_mem_engine: mixed page with %s late, completion %s at beat %0d", late.name(),
             directed_done_resp.name(), directed_done_beat);
    if (directed_writes_done == 0) begin
      report_error("mixed page write never completed");
    end else if (directed_done_resp != expected_resp || directed_done_beat != expected_beat) begin
      report_error($sformatf(
                   "mixed page write: %s at beat %0d, expected %s at beat %0d",
                   directed_done_resp.name(),
                   directed_done_beat,
                   expected_resp.name(),
                   expected_beat
                   ));
    end
    mixed_late_resp = RESP_OKAY;
    drain("mixed page");
  endtask

  // Write the two reorder pages in two requests of 64 beats. The first request's SLVERR at
  // beat 16 returns first and its other bursts late, so the second request, with DECERR at
  // beat 32, completes first. The first error report must still name beat 16 of the first.
  task automatic check_reordered_errors();
    int unsigned waited = 0;
    longint unsigned overtaken = write_errors_overtaken;
    beat_addr_t first = write_region(WR_CLIENT_ENGINE0) + beat_addr_t'(REORDER_PAGE) * PAGE_BEATS;
    reorder_late = 1'b1;
    directed_write_client = WR_CLIENT_ENGINE0;
    directed_write_addr = first;
    directed_writes_done = 0;
    directed_errors = 0;
    directed_writes_armed = 2;
    while (directed_writes_done < 2 && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    $display("tb_mem_engine: reordered writes, first error %s at beat address %h",
             directed_first_error_resp.name(), directed_first_error_addr);
    if (directed_writes_done < 2) begin
      report_error("reordered writes never completed");
    end else if (directed_first_error_resp != RESP_SLVERR ||
                 directed_first_error_addr != first + 16) begin
      report_error($sformatf(
                   "reordered writes: first error %s at %h, expected SLVERR at %h",
                   directed_first_error_resp.name(),
                   directed_first_error_addr,
                   first + 16
                   ));
    end else if (write_errors_overtaken == overtaken) begin
      report_error("reordered writes: the second request did not complete first");
    end
    reorder_late = 1'b0;
    drain("reordered writes");
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n_next = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n_next = 1'b1;
    @(negedge clk);
  endtask

  initial begin
    real unused_rate;
    real single_read_rate;
    real unaligned_read_rate;
    real offset_read_rate;
    real wbuf_offset_read_rate;
    longint unsigned reads_before_loss;
    real all_read_rate;
    real wbuf_read_rate;
    real single_write_rate;
    real all_write_rate;
    real mixed_read_rate;
    real mixed_write_rate;
    int unsigned expected_release;

    void'($value$plusargs("seed=%d", seed));
    $display("tb_mem_engine: seed %0d", seed);
    set_clients(1'b0, 1'b0);
    for (int client = 0; client < RD_CLIENTS; client++) begin
      release_request_read[client] = 1'b0;
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      release_request_write[client] = 1'b0;
    end
    prefill();
    apply_reset(8);
    counting = 1'b1;

    // Random traffic from every client
    $display("tb_mem_engine: random traffic, latency up to 400, backpressure");
    set_memory(1'b0, 400, 30);
    client_gap_percent = 20;
    data_gap_percent = 10;
    latency_short_percent = 25;
    set_clients(1'b1, 1'b1);
    run_cycles("random", 12000);
    drain("random");
    check_memory("random");

    // Few free IDs, with short and long latencies mixed so IDs come back out of order
    $display("tb_mem_engine: ID exhaustion, latency up to 800");
    set_memory(1'b0, 800, 0);
    latency_short_percent = 30;
    client_gap_percent = 0;
    data_gap_percent = 0;
    read_outstanding_max = 8;
    write_outstanding_max = 8;
    set_clients(1'b1, 1'b1);
    run_cycles("ID exhaustion", 8000);
    drain("ID exhaustion");
    check_memory("ID exhaustion");
    latency_short_percent = 0;

    // The first write error to return names the completion's code and burst, whatever
    // the order the bursts were issued in
    $display("tb_mem_engine: first write error of a request, answered out of order");
    set_memory(1'b1, 40, 0);
    client_gap_percent = 0;
    data_gap_percent   = 0;
    check_first_write_error(RESP_DECERR, RESP_SLVERR, 48);
    check_first_write_error(RESP_SLVERR, RESP_DECERR, 32);

    // Errors of one client's requests are reported in the order they returned, though the
    // requests complete in another order
    $display("tb_mem_engine: first write errors of two requests, completed out of order");
    check_reordered_errors();

    // One read client streaming
    $display("tb_mem_engine: read throughput at latency 200");
    set_memory(1'b1, 200, 0);
    client_gap_percent = 0;
    data_gap_percent = 0;
    read_outstanding_max = 16;
    read_enable[RD_CLIENT_ENGINE0] = 1'b1;
    read_stream[RD_CLIENT_ENGINE0] = 1'b1;
    measure("one read client", 1000, 4000, single_read_rate, unused_rate);
    require_rate("one read client", single_read_rate);
    drain("one read client");

    // The same, one beat past a page start, so every request takes five bursts
    read_enable[RD_CLIENT_ENGINE0] = 1'b1;
    read_stream[RD_CLIENT_ENGINE0] = 1'b1;
    stream_skew = 1;
    measure("one read client unaligned", 1000, 4000, unaligned_read_rate, unused_rate);
    require_rate("one read client unaligned", unaligned_read_rate);
    drain("one read client unaligned");

    // The same, 15 beats into a page (a base ending in 0x3c0 within its 4 KiB page)
    read_enable[RD_CLIENT_ENGINE0] = 1'b1;
    read_stream[RD_CLIENT_ENGINE0] = 1'b1;
    stream_skew = 15;
    measure("one read client at page offset 0x3c0", 1000, 4000, offset_read_rate, unused_rate);
    require_rate("one read client at page offset 0x3c0", offset_read_rate);
    drain("one read client at page offset 0x3c0");
    stream_skew = 0;

    // Every read client streaming
    set_clients(1'b1, 1'b0);
    for (int client = 0; client < RD_CLIENTS; client++) begin
      read_stream[client] = 1'b1;
    end
    measure("every read client", 1000, 4000, all_read_rate, unused_rate);
    require_rate("every read client", all_read_rate);
    require_fair("every read client", 1'b1);
    drain("every read client");

    // The weight buffer alone, for the report
    read_enable[RD_CLIENT_WBUF] = 1'b1;
    read_stream[RD_CLIENT_WBUF] = 1'b1;
    measure("weight buffer alone", 1000, 3000, wbuf_read_rate, unused_rate);
    drain("weight buffer alone");

    // The weight buffer alone at page offset 0x3c0, for the report
    read_enable[RD_CLIENT_WBUF] = 1'b1;
    read_stream[RD_CLIENT_WBUF] = 1'b1;
    stream_skew = 15;
    measure("weight buffer alone at page offset 0x3c0", 1000, 3000, wbuf_offset_read_rate,
            unused_rate);
    drain("weight buffer alone at page offset 0x3c0");
    stream_skew = 0;

    // One write client streaming
    $display("tb_mem_engine: write throughput at latency 200");
    write_outstanding_max = 16;
    write_enable[WR_CLIENT_ENGINE0] = 1'b1;
    write_stream[WR_CLIENT_ENGINE0] = 1'b1;
    measure("one write client", 1000, 4000, unused_rate, single_write_rate);
    require_rate("one write client", single_write_rate);
    drain("one write client");

    // Every write client streaming
    set_clients(1'b0, 1'b1);
    for (int client = 0; client < WR_CLIENTS; client++) begin
      write_stream[client] = 1'b1;
    end
    measure("every write client", 1000, 4000, unused_rate, all_write_rate);
    require_rate("every write client", all_write_rate);
    require_fair("every write client", 1'b0);
    drain("every write client");

    // Reads and writes together, for the report
    set_clients(1'b1, 1'b1);
    for (int client = 0; client < RD_CLIENTS; client++) begin
      read_stream[client] = 1'b1;
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      write_stream[client] = 1'b1;
    end
    measure("reads and writes", 1000, 3000, mixed_read_rate, mixed_write_rate);
    drain("reads and writes");
    check_memory("throughput");

    // Weight buffer share of the IDs
    $display("tb_mem_engine: weight-buffer ID limit at latency 400");
    set_memory(1'b1, 400, 0);
    read_outstanding_max = 16;
    wbuf_held_max = 0;
    others_beside_full_wbuf = 0;
    read_enable[RD_CLIENT_WBUF] = 1'b1;
    read_stream[RD_CLIENT_WBUF] = 1'b1;
    run_cycles("weight buffer alone", 300);
    read_outstanding_max = 6;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      read_enable[client] = 1'b1;
    end
    run_cycles("weight buffer and others", 3000);
    drain("weight buffer limit");
    $display("tb_mem_engine: weight buffer held at most %0d IDs, others held %0d beside it",
             wbuf_held_max, others_beside_full_wbuf);
    if (wbuf_held_max != WBUF_READ_LIMIT) begin
      report_error($sformatf(
                   "weight buffer peaked at %0d IDs, expected %0d", wbuf_held_max, WBUF_READ_LIMIT
                   ));
    end
    if (others_beside_full_wbuf < 12) begin
      report_error(
          $sformatf(
          "other clients held only %0d IDs beside the weight buffer", others_beside_full_wbuf));
    end

    // A read that never returns keeps its ID while the others run on
    $display("tb_mem_engine: lost read response");
    set_memory(1'b0, 400, 10);
    latency_short_percent = 25;
    client_gap_percent = 10;
    read_outstanding_max = 6;
    ids_held_max = 0;
    drop_read_client = RD_CLIENT_CACHE;
    read_dropped = 1'b0;
    drop_read_armed = 1'b1;
    set_clients(1'b1, 1'b1);
    run_cycles("lost read", 500);
    reads_before_loss = reads_done;
    run_cycles("lost read", 5500);
    drain("lost read", 1);
    $display(
        "tb_mem_engine: lost read on ID %0d, %0d reads completed after it, %0d IDs held at most",
        dropped_id, reads_done - reads_before_loss, ids_held_max);
    if (!read_dropped || read_pending[RD_CLIENT_CACHE] != 1 || read_owner_of[dropped_id] !=
        int'(RD_CLIENT_CACHE)) begin
      report_error("the lost read is not the one request left");
    end
    if (reads_done - reads_before_loss < 100 || ids_held_max != Ids) begin
      report_error("traffic did not run on with the remaining IDs");
    end

    // Reset in mid-traffic, then requests in the first cycle after it
    $display("tb_mem_engine: reset in mid-traffic");
    set_memory(1'b0, 400, 30);
    latency_short_percent = 25;
    client_gap_percent = 20;
    data_gap_percent = 10;
    read_outstanding_max = 6;
    write_outstanding_max = 4;
    set_clients(1'b1, 1'b1);
    run_cycles("before reset", 3000);
    release_accepted = 0;
    expected_release = 0;
    for (int client = 0; client < RD_CLIENTS; client += 3) begin
      release_request_read[client] = 1'b1;
      expected_release++;
    end
    for (int client = 0; client < WR_CLIENTS; client += 2) begin
      release_request_write[client] = 1'b1;
      expected_release++;
    end
    apply_reset(5);
    run_cycles("after reset", 3000);
    drain("reset");
    check_memory("reset");
    $display("tb_mem_engine: %0d of %0d requests taken in the first cycle after reset",
             release_accepted, expected_release);
    if (release_accepted != expected_release) begin
      report_error("a request in the first cycle after reset was not taken");
    end

    // Long random run, short and long latencies
    $display("tb_mem_engine: long random run");
    set_memory(1'b0, 16, 50);
    client_gap_percent = 10;
    data_gap_percent   = 20;
    set_clients(1'b1, 1'b1);
    run_cycles("short latency", 20000);
    set_memory(1'b0, 400, 20);
    latency_short_percent = 20;
    client_gap_percent = 30;
    data_gap_percent = 5;
    run_cycles("long latency", 40000);
    drain("long random");
    check_memory("long random");

    // Summary
    $display("tb_mem_engine: %0d reads of %0d beats, %0d beats with an error response", reads_done,
             read_beats_checked, read_error_beats);
    $display("tb_mem_engine: %0d writes, %0d with an error response", writes_done,
             write_error_requests);
    $display("tb_mem_engine: %0d failed writes completed before one whose error returned first",
             write_errors_overtaken);
    $display("tb_mem_engine: %0d SLVERR and %0d DECERR read beats", slverr_reads, decerr_reads);
    $display("tb_mem_engine: %0d reads and %0d writes cut by reset", reads_lost_to_reset,
             writes_lost_to_reset);
    $display("tb_mem_engine: throughput one read client %0.3f, unaligned %0.3f", single_read_rate,
             unaligned_read_rate);
    $display("tb_mem_engine: throughput one read client at page offset 0x3c0 %0.3f",
             offset_read_rate);
    $display("tb_mem_engine: throughput every read client %0.3f, weight buffer alone %0.3f",
             all_read_rate, wbuf_read_rate);
    $display("tb_mem_engine: throughput weight buffer alone at page offset 0x3c0 %0.3f",
             wbuf_offset_read_rate);
    $display("tb_mem_engine: throughput one write client %0.3f, every write client %0.3f",
             single_write_rate, all_write_rate);
    $display("tb_mem_engine: throughput with every client streaming, %0.3f read and %0.3f write",
             mixed_read_rate, mixed_write_rate);
    if (read_beat_pulses != r_handshakes || write_beat_pulses != w_handshakes) begin
      report_error($sformatf(
                   "perf pulses %0d read and %0d write, AXI beats %0d and %0d",
                   read_beat_pulses,
                   write_beat_pulses,
                   r_handshakes,
                   w_handshakes
                   ));
    end
    if (slverr_reads == 0 || decerr_reads == 0 || write_error_requests == 0) begin
      report_error("error responses were never exercised");
    end
    if (reset_cycles_checked == 0) begin
      report_error("reset outputs were never checked");
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_mem_engine failed");
    end
  end

endmodule
