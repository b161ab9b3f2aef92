// Weight buffer load rate testbench

module tb_wbuf;
  import pgn_pkg::*;

  localparam int Engines = 2;
  localparam int Banks = NUM_TREES;
  localparam int Clients = RD_CLIENT_WBUF + 1;
  localparam int ReadLatency = 200;
  localparam int TimeoutCycles = 200000;
  localparam int BeatWidth = MEM_REQ_BEATS_W - 1;
  localparam int Images = 10;

  // Images loaded in turn: byte address, tiles, first tile, beat that answers SLVERR
  localparam longint ImageAddr[Images] = '{
      48'h0000_4000_0000,
      48'h0000_4000_63c0,
      48'h0000_4001_2040,
      48'h0000_4002_0fc0,
      48'h0000_4003_0400,
      48'h0000_4004_63c0,
      48'h0000_4005_0040,
      48'h0000_4006_03c0,
      48'h0000_4007_1fc0,
      48'h0000_4008_63c0
  };
  localparam int ImageTiles[Images] = '{256, 256, 512, 512, 256, 1, 3, 2, 17, 64};
  localparam int ImageBase[Images] = '{0, 512, 0, 512, 300, 1000, 7, 1020, 100, 900};
  localparam int ImageFailBeat[Images] = '{-1, -1, -1, -1, -1, -1, -1, -1, -1, 700};

  // Images whose load must run at one beat per cycle
  localparam int RateMinTiles = 256;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  pgn_wload_if load ();
  pgn_mem_rd_if rd[Clients] ();
  pgn_wtile_if tile[Engines] ();
  logic [Banks-1:0][WORD_W-1:0] tile_data;

  // Design
  pgn_weight_buf #(
      .ENGINES(Engines)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .mem(rd[RD_CLIENT_WBUF]),
      .tile(tile),
      .tile_data(tile_data)
  );

  // Hold the checkers off until the first reset has passed the block's reset stage, whose
  // flop starts unknown
  initial begin
    $assertoff(0, dut);
    repeat (3) @(posedge clk);
    $asserton(0, dut);
  end

  // Memory engine read path, the other clients idle
  logic      [        Clients-1:0] rd_req_valid;
  logic      [        Clients-1:0] rd_req_ready;
  logic      [    BEAT_ADDR_W-1:0] rd_req_addr  [Clients];
  logic      [MEM_REQ_BEATS_W-1:0] rd_req_beats [Clients];
  logic      [      MEM_TAG_W-1:0] rd_req_tag   [Clients];
  logic      [         WAVE_W-1:0] rd_req_wave  [Clients];
  logic      [        Clients-1:0] rd_rsp_valid;
  logic      [         WORD_W-1:0] rd_rsp_data;
  logic      [      MEM_TAG_W-1:0] rd_rsp_tag;
  logic      [         WAVE_W-1:0] rd_rsp_wave;
  logic      [      BeatWidth-1:0] rd_rsp_beat;
  logic                            rd_rsp_last;
  axi_resp_e                       rd_rsp_resp;

  for (genvar client = 0; client < Clients; client++) begin : g_rd
    if (client == RD_CLIENT_WBUF) begin : g_wbuf
      assign rd_req_valid[client] = rd[client].req_valid;
      assign rd_req_addr[client]  = rd[client].req_addr;
      assign rd_req_beats[client] = rd[client].req_beats;
      assign rd_req_tag[client]   = rd[client].req_tag;
      assign rd_req_wave[client]  = rd[client].req_wave;
    end else begin : g_idle
      assign rd_req_valid[client] = 1'b0;
      assign rd_req_addr[client]  = '0;
      assign rd_req_beats[client] = '0;
      assign rd_req_tag[client]   = '0;
      assign rd_req_wave[client]  = '0;
    end
    assign rd[client].req_ready = rst_n && rd_req_ready[client];
    assign rd[client].rsp_valid = rd_rsp_valid[client];
    assign rd[client].rsp_data  = rd_rsp_data;
    assign rd[client].rsp_tag   = rd_rsp_tag;
    assign rd[client].rsp_wave  = rd_rsp_wave;
    assign rd[client].rsp_beat  = rd_rsp_beat;
    assign rd[client].rsp_last  = rd_rsp_last;
    assign rd[client].rsp_resp  = rd_rsp_resp;
  end

  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  read_beat;

  pgn_mem_read #(
      .CLIENTS(Clients)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_beats(rd_req_beats),
      .req_tag(rd_req_tag),
      .req_wave(rd_req_wave),
      .rsp_valid(rd_rsp_valid),
      .rsp_data(rd_rsp_data),
      .rsp_tag(rd_rsp_tag),
      .rsp_wave(rd_rsp_wave),
      .rsp_beat(rd_rsp_beat),
      .rsp_last(rd_rsp_last),
      .rsp_resp(rd_rsp_resp),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .read_beat(read_beat)
  );

  // Memory contents, a word per beat address
  function automatic logic [WORD_W-1:0] word_at(longint beat_addr);
    logic [WORD_W-1:0] word;
    for (int lane = 0; lane < WORD_W / 32; lane++) begin
      word[lane*32+:32] = 32'(beat_addr) ^ (32'(lane) * 32'h9e37_79b9);
    end
    return word;
  endfunction

  // AXI memory: every address taken at once, each burst's first beat after ReadLatency
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint              beat_addr;
    int                  beats;
    longint              due;
  } burst_t;

  burst_t burst_queue      [$];
  int     burst_sent = 0;
  longint fail_addr = -1;
  int     short_bursts = 0;
  int     bursts = 0;

  assign arready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      burst_queue.delete();
      burst_sent = 0;
    end else begin
      // Take each address
      if (arvalid && arready) begin
        burst_queue.push_back('{arid, longint'(araddr) >> $clog2(BEAT_BYTES), int'(arlen) + 1,
                              cycle + ReadLatency});
        bursts++;
        if (int'(arlen) + 1 < MAX_BURST_BEATS) begin
          short_bursts++;
        end
      end

      // Send the oldest due burst's next beat
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        burst_sent++;
        if (burst_sent == burst_queue[0].beats) begin
          void'(burst_queue.pop_front());
          burst_sent = 0;
        end
      end
      if ((!rvalid || rready) && burst_queue.size() != 0 && burst_queue[0].due <= cycle) begin
        rvalid <= 1'b1;
        rid    <= burst_queue[0].id;
        rdata  <= word_at(burst_queue[0].beat_addr + burst_sent);
        rresp  <= (burst_queue[0].beat_addr + burst_sent == fail_addr) ? RESP_SLVERR : RESP_OKAY;
        rlast  <= burst_sent + 1 == burst_queue[0].beats;
      end
    end
  end

  // Count the read beats, the cycles from the first to the last, and the idle cycles
  // after the image's first read
  // The first read of an unaligned image can be a single beat, and the next read's
  // address can follow it a cycle late, so that gap is left out of the rate check.
  longint first_beat_cycle = -1;
  longint last_beat_cycle = -1;
  longint beat_count = 0;
  longint idle_count = 0;
  longint late_idle = 0;

  always @(posedge clk) begin
    if (rvalid && rready) begin
      if (first_beat_cycle < 0) begin
        first_beat_cycle <= cycle;
      end
      last_beat_cycle <= cycle;
      beat_count <= beat_count + 1;
      late_idle <= idle_count;
    end else if (first_beat_cycle >= 0 && cycle > first_beat_cycle + MAX_BURST_BEATS) begin
      idle_count <= idle_count + 1;
    end
  end

  // Load one image and check its beats, its rate and its response
  task automatic load_image(int image);
    longint base_beat = ImageAddr[image] >> $clog2(BEAT_BYTES);
    int beats = ImageTiles[image] * Banks;
    axi_resp_e expected = (ImageFailBeat[image] >= 0) ? RESP_SLVERR : RESP_OKAY;
    longint start = cycle;
    real rate;

    fail_addr = (ImageFailBeat[image] >= 0) ? base_beat + ImageFailBeat[image] : -1;
    first_beat_cycle = -1;
    beat_count = 0;
    idle_count = 0;
    late_idle = 0;
    bursts = 0;
    short_bursts = 0;

    // Request the load
    load.req_valid <= 1'b1;
    load.req_addr <= BEAT_ADDR_W'(base_beat);
    load.req_tiles <= (TILE_W + 1)'(ImageTiles[image]);
    load.req_base_tile <= TILE_W'(ImageBase[image]);
    do @(posedge clk); while (!load.req_ready);
    load.req_valid <= 1'b0;

    // Wait for its end
    do begin
      @(posedge clk);
      if (cycle - start > TimeoutCycles) begin
        $display("tb_wbuf: FAIL image %0d: no end of the load", image);
        $display("RESULT: FAIL (time-out)");
        $fatal(1, "tb_wbuf timed out");
      end
    end while (!load.done_valid);

    rate = real'(beat_count) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display(
        "tb_wbuf: image %0d at 0x%012h, %0d tiles: %0d bursts, %0d short, %0d beats in %0d cycles, %0.4f beats per cycle",
        image, ImageAddr[image], ImageTiles[image], bursts, short_bursts, beat_count,
        last_beat_cycle - first_beat_cycle + 1, rate);

    if (beat_count != beats) begin
      $display("tb_wbuf: FAIL image %0d: %0d beats read, %0d expected", image, beat_count, beats);
      errors++;
    end
    if (load.done_resp != expected) begin
      $display("tb_wbuf: FAIL image %0d: response %s, %s expected", image, load.done_resp.name(),
               expected.name());
      errors++;
    end
    if (ImageTiles[image] >= RateMinTiles && late_idle != 0) begin
      $display("tb_wbuf: FAIL image %0d: %0d idle cycles after the first read", image, late_idle);
      errors++;
    end
    if (ImageTiles[image] >= RateMinTiles && short_bursts > 2) begin
      $display("tb_wbuf: FAIL image %0d: %0d bursts short of %0d beats past the image's ends",
               image, short_bursts, MAX_BURST_BEATS);
      errors++;
    end
  endtask

  // Read every tile of an image back through engine 0 and compare each bank
  task automatic check_tiles(int image);
    longint base_beat = ImageAddr[image] >> $clog2(BEAT_BYTES);
    int mismatches = 0;

    for (int index = 0; index < ImageTiles[image]; index++) begin
      logic [TILE_W-1:0] tile_index = TILE_W'(ImageBase[image] + index);
      tile[0].req_valid <= 1'b1;
      tile[0].req_tile  <= tile_index;
      do @(posedge clk); while (!tile[0].req_ready);
      tile[0].req_valid <= 1'b0;
      do @(posedge clk); while (!tile[0].rsp_valid);
      for (int bank = 0; bank < Banks; bank++) begin
        if (tile_data[bank] != word_at(base_beat + longint'(index) * Banks + bank)) begin
          if (mismatches < 4) begin
            $display("tb_wbuf: FAIL image %0d: tile %0d bank %0d holds the wrong word", image,
                     tile_index, bank);
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) begin
      $display("tb_wbuf: FAIL image %0d: %0d words wrong", image, mismatches);
      errors++;
    end
  endtask

  initial begin
    load.req_valid = 1'b0;
    load.req_addr = '0;
    load.req_tiles = '0;
    load.req_base_tile = '0;
    tile[0].req_valid = 1'b0;
    tile[0].req_tile = '0;
    $display("tb_wbuf: %0d images, read latency %0d cycles", Images, ReadLatency);

    // Reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Load and check each image
    for (int image = 0; image < Images; image++) begin
      load_image(image);
      if (ImageFailBeat[image] < 0) begin
        check_tiles(image);
      end
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_wbuf failed");
    end
  end

  // Idle engines
  for (genvar engine = 1; engine < Engines; engine++) begin : g_idle_engine
    logic unused_tile;
    assign tile[engine].req_valid = 1'b0;
    assign tile[engine].req_tile = '0;
    assign unused_tile = ^{tile[engine].req_ready, tile[engine].rsp_valid, tile[engine].rsp_tile};
  end

endmodule
