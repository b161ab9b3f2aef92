// Weight buffer

module pgn_weight_buf
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES,
    parameter int unsigned BANKS   = NUM_TREES,
    parameter int unsigned TILES   = WBUF_TILES
) (
    input logic clk,
    input logic rst_n,

    pgn_wload_if.buffer  load,
    pgn_mem_rd_if.client mem,
    pgn_wtile_if.control tile[ENGINES],

    output logic [BANKS-1:0][WORD_W-1:0] tile_data
);

  localparam int unsigned BANK_INDEX_W = $clog2(BANKS);
  localparam int unsigned LOAD_BEATS_W = TILE_W + BANK_INDEX_W + 1;
  localparam int unsigned REQ_BEATS = MEM_MAX_REQ_BEATS;
  localparam int unsigned BURST_BEATS = MAX_BURST_BEATS;
  localparam int unsigned BURST_OFFSET_W = $clog2(BURST_BEATS);
  localparam int unsigned UNIT_W = LOAD_BEATS_W - BURST_OFFSET_W;
  localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  // Read address register, RAM read, RAM output register, broadcast slice
  localparam int unsigned READ_STAGES = 4;

  // Refuse tags too narrow for the 1 KiB unit of every beat of an image
  if (UNIT_W > MEM_TAG_W) begin : g_bad_tag
    $error("pgn_weight_buf: %0d-bit read units, %0d-bit tags", UNIT_W, MEM_TAG_W);
  end

  logic                                        unit_rst_n;

  // Image load state
  logic                                        loading;
  logic      [   BEAT_ADDR_W-1:0]              load_addr;
  logic      [  LOAD_BEATS_W-1:0]              load_beats;
  logic      [  LOAD_BEATS_W-1:0]              issued_beats;
  logic      [  LOAD_BEATS_W-1:0]              written_beats;
  logic      [        TILE_W-1:0]              load_base;
  axi_resp_e                                   load_resp;
  logic      [  LOAD_BEATS_W-1:0]              remaining_beats;
  logic                                        issue_fire;
  logic      [BURST_OFFSET_W-1:0]              load_offset;
  logic      [BURST_OFFSET_W-1:0]              issue_offset;
  logic      [  LOAD_BEATS_W-1:0]              issue_room;
  logic      [  LOAD_BEATS_W-1:0]              issue_position;
  logic      [        UNIT_W-1:0]              rsp_unit;
  logic      [  LOAD_BEATS_W-1:0]              rsp_start;

  // Beat write stage
  logic                                        write_valid;
  logic      [  LOAD_BEATS_W-1:0]              write_beat;
  logic      [        WORD_W-1:0]              write_data;
  axi_resp_e                                   write_resp;
  axi_resp_e                                   worst_resp;
  logic      [        TILE_W-1:0]              write_tile;
  logic      [  BANK_INDEX_W-1:0]              write_bank;

  // Tile read arbitration
  logic      [       ENGINES-1:0]              request;
  logic      [       ENGINES-1:0]              granted;
  logic                                        grant_valid;
  logic      [ENGINE_INDEX_W-1:0]              grant_index;
  logic      [        TILE_W-1:0]              read_tile;
  logic      [       ENGINES-1:0]              served;
  logic      [       ENGINES-1:0][ TILE_W-1:0] requested_tile;
  logic                                        read_fire;

  // Read pipeline
  logic      [   READ_STAGES-1:0][ENGINES-1:0] stage_served;
  logic      [   READ_STAGES-1:0][ TILE_W-1:0] stage_tile;
  logic                                        bank_read;
  logic      [        TILE_W-1:0]              bank_read_tile;
  logic      [         BANKS-1:0][ WORD_W-1:0] bank_rdata;

  // Bank write stage
  logic                                        store_valid;
  logic      [        TILE_W-1:0]              store_tile;
  logic      [  BANK_INDEX_W-1:0]              store_bank;
  logic      [        WORD_W-1:0]              store_data;

  // Take the unit's reset stage inside the block
  // The top feeds rst_n straight from its synchronizer, so the port reaches one flop, and
  // the wide reset fan-out starts from a register in the block.
  pgn_reset_stage u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(unit_rst_n)
  );

  // Accept one image load at a time
  assign load.req_ready = unit_rst_n && !loading;
  assign remaining_beats = load_beats - issued_beats;
  assign issue_fire = mem.req_valid && mem.req_ready;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      loading <= 1'b0;
      load_addr <= '0;
      load_beats <= '0;
      issued_beats <= '0;
      written_beats <= '0;
      load_base <= '0;
      load_resp <= RESP_OKAY;
      load.done_valid <= 1'b0;
      load.done_resp <= RESP_OKAY;
    end else begin
      load.done_valid <= 1'b0;
      if (load.req_valid && load.req_ready) begin
        loading <= load.req_tiles != '0;
        load_addr <= load.req_addr;
        load_beats <= LOAD_BEATS_W'(load.req_tiles) << BANK_INDEX_W;
        issued_beats <= '0;
        written_beats <= '0;
        load_base <= load.req_base_tile;
        load_resp <= RESP_OKAY;
        load.done_valid <= load.req_tiles == '0;
        load.done_resp <= RESP_OKAY;
      end else begin
        if (issue_fire) begin
          issued_beats <= issued_beats + LOAD_BEATS_W'(mem.req_beats);
        end
        if (write_valid) begin
          written_beats <= written_beats + 1'b1;
          load_resp <= worst_resp;
          if (written_beats + 1'b1 == load_beats) begin
            loading <= 1'b0;
            load.done_valid <= 1'b1;
            load.done_resp <= worst_resp;
          end
        end
      end
    end
  end

  assign worst_resp = (write_resp > load_resp) ? write_resp : load_resp;

  // Issue reads that end on 1 KiB boundaries
  // Only an unaligned image's first read is short. The memory engine cuts bursts of 16
  // beats from a read's start, so unaligned reads would leave a short burst at every page
  // and the weight buffer's share of the read IDs would not cover the read latency.
  assign load_offset = load_addr[BURST_OFFSET_W-1:0];
  assign issue_offset = load_offset + BURST_OFFSET_W'(issued_beats);
  assign issue_room = (issue_offset == '0) ? LOAD_BEATS_W'(REQ_BEATS) :
      LOAD_BEATS_W'(BURST_BEATS) - LOAD_BEATS_W'(issue_offset);
  assign issue_position = issued_beats + LOAD_BEATS_W'(load_offset);

  assign mem.req_valid = loading && remaining_beats != '0;
  assign mem.req_addr = load_addr + BEAT_ADDR_W'(issued_beats);
  assign mem.req_beats = (remaining_beats >= issue_room) ?
      MEM_REQ_BEATS_W'(issue_room) : MEM_REQ_BEATS_W'(remaining_beats);
  assign mem.req_wave = '0;

  // Tag each read with its 1 KiB unit, counted from the unit of the image's first beat
  assign mem.req_tag = MEM_TAG_W'(issue_position >> BURST_OFFSET_W);

  // Find the image beat at which the returning read started
  assign rsp_unit = mem.rsp_tag[UNIT_W-1:0];
  assign rsp_start = (rsp_unit == '0) ? '0 :
      (LOAD_BEATS_W'(rsp_unit) << BURST_OFFSET_W) - LOAD_BEATS_W'(load_offset);

  // Register each returning beat before its bank write
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      write_valid <= 1'b0;
      write_beat  <= '0;
      write_data  <= '0;
      write_resp  <= RESP_OKAY;
    end else begin
      write_valid <= mem.rsp_valid && loading;
      write_resp  <= mem.rsp_resp;
      write_beat  <= rsp_start + LOAD_BEATS_W'(mem.rsp_beat);
      write_data  <= mem.rsp_data;
    end
  end

  assign write_tile = load_base + TILE_W'(write_beat >> BANK_INDEX_W);
  assign write_bank = write_beat[BANK_INDEX_W-1:0];

  // Pick one tile a cycle and serve every engine asking for it
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_request
    assign request[engine] = tile[engine].req_valid;
  end

  pgn_rr_arb #(
      .N(ENGINES)
  ) u_arb (
      .clk(clk),
      .rst_n(unit_rst_n),
      .req(request & {ENGINES{!write_valid}}),
      .hold(1'b0),
      .grant(granted),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_requested
    assign requested_tile[engine] = tile[engine].req_tile;
  end

  assign read_tile = requested_tile[grant_index];

  assign read_fire = grant_valid && !write_valid;
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_served
    assign served[engine] = read_fire && request[engine] && requested_tile[engine] == read_tile;
    assign tile[engine].req_ready = unit_rst_n && served[engine];
  end

  // Register the bank access
  // Reads and writes reach the banks a cycle after they are decided, so the tile
  // requests stop at these registers and only registers drive the 128 macros. A read is
  // granted only in a cycle with no beat in the write stage, so it never meets a write.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      bank_read <= 1'b0;
      bank_read_tile <= '0;
      store_valid <= 1'b0;
      store_tile <= '0;
      store_bank <= '0;
    end else begin
      bank_read <= read_fire;
      bank_read_tile <= read_tile;
      store_valid <= write_valid;
      store_tile <= write_tile;
      store_bank <= write_bank;
    end
  end

  always_ff @(posedge clk) begin
    store_data <= write_data;
  end

  // Banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    assign bank_write = store_valid && store_bank == BANK_INDEX_W'(bank);

    pgn_ram_sp #(
        .WORDS(TILES),
        .WIDTH(WORD_W),
        .OUTPUT_REG(1'b1)
    ) u_bank (
        .clk(clk),
        .rst_n(unit_rst_n),
        .en(bank_write || bank_read),
        .we(bank_write),
        .addr(bank_write ? store_tile : bank_read_tile),
        .wdata(store_data),
        .rdata(bank_rdata[bank])
    );
  end

  // Track served engines alongside the read
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stage_served <= '0;
      stage_tile   <= '0;
    end else begin
      stage_served[0] <= served;
      stage_tile[0]   <= read_tile;
      for (int stage = 1; stage < READ_STAGES; stage++) begin
        stage_served[stage] <= stage_served[stage-1];
        stage_tile[stage]   <= stage_tile[stage-1];
      end
    end
  end

  // Register the broadcast slice that every engine reads
  always_ff @(posedge clk) begin
    tile_data <= bank_rdata;
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_response
    assign tile[engine].rsp_valid = stage_served[READ_STAGES-1][engine];
    assign tile[engine].rsp_tile  = stage_tile[READ_STAGES-1];
  end

  // Address bits of the response are implied by the load state
  logic unused_rsp;
  assign unused_rsp = ^{mem.rsp_wave, mem.rsp_last, mem.rsp_tag[MEM_TAG_W-1:UNIT_W], granted};

endmodule
