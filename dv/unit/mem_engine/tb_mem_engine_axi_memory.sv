// AXI4 memory model

module tb_mem_engine_axi_memory
  import pgn_pkg::*;
  import tb_mem_engine_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Write address
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    // Write data
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [    STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    // Write response
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    // Read address
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    // Read data
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned ByteShift = $clog2(BEAT_BYTES);

  typedef struct {
    beat_addr_t      addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
  } read_burst_t;

  typedef struct {
    int unsigned id;
    beat_addr_t  addr;
    int unsigned beats;
  } write_burst_t;

  typedef struct {
    word_t data;
    strb_t strobe;
    bit    last;
  } write_beat_t;

  typedef struct {
    beat_addr_t      addr;
    axi_resp_e       resp;
    longint unsigned due;
  } write_response_t;

  tb_rng           rng;
  read_burst_t     read_queue       [Ids] [$];
  write_burst_t    write_addresses  [  $];
  write_beat_t     write_beats      [  $];
  write_response_t write_responses  [Ids] [$];
  int unsigned     write_index;
  axi_resp_e       write_worst;
  int              read_current;
  int              b_current;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;

  initial begin
    rng = new(64'(seed) * 977 + 5);
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
  end

  function automatic longint unsigned draw_latency();
    if (fixed_latency) begin
      return longint'(latency_fixed);
    end
    if (rng.chance(latency_short_percent)) begin
      return longint'(1 + rng.below(20));
    end
    return longint'(1 + rng.below(latency_max));
  endfunction

  // Pick an ID whose oldest read is due, sometimes staying on the last one
  function automatic int pick_read();
    int candidates[$];
    if (read_current >= 0 && read_queue[read_current].size() != 0 &&
        read_queue[read_current][0].due <= cycle && !rng.chance(
            interleave_percent
        )) begin
      return read_current;
    end
    for (int id = 0; id < Ids; id++) begin
      if (read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[rng.below(candidates.size())];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    for (int id = 0; id < Ids; id++) begin
      if (write_responses[id].size() != 0 && write_responses[id][0].due <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[rng.below(candidates.size())];
  endfunction

  // Present the next read beat
  task automatic drive_read_beat();
    beat_addr_t addr;
    axi_resp_e  resp;
    read_current = pick_read();
    if (read_current < 0 || rng.chance(r_gap_percent)) begin
      rvalid <= 1'b0;
      return;
    end
    addr = read_queue[read_current][0].addr + beat_addr_t'(read_queue[read_current][0].sent);
    resp = beat_resp(addr);
    rvalid <= 1'b1;
    rid <= AXI_ID_W'(read_current);
    rresp <= resp;
    rdata <= (resp == RESP_OKAY) ? read_word(addr) : {(WORD_W / 32) {32'hDEAD_BEEF}};
    rlast <= (read_queue[read_current][0].sent + 1 == read_queue[read_current][0].beats);
  endtask

  // Apply W beats in address order
  task automatic apply_writes();
    while (write_addresses.size() != 0 && write_beats.size() != 0) begin
      beat_addr_t  addr;
      write_beat_t beat;
      axi_resp_e   resp;
      beat = write_beats.pop_front();
      addr = write_addresses[0].addr + beat_addr_t'(write_index);
      resp = beat_resp(addr);
      if (resp == RESP_OKAY) begin
        memory[addr] = merge(read_word(addr), beat.data, beat.strobe);
      end
      write_worst = worse(write_worst, resp);
      if (beat.last != (write_index + 1 == write_addresses[0].beats)) begin
        report_error($sformatf(
                     "memory: WLAST %0b on beat %0d of a %0d-beat burst",
                     beat.last,
                     write_index,
                     write_addresses[0].beats
                     ));
      end
      write_index++;
      if (write_index == write_addresses[0].beats) begin
        write_response_t response;
        response.addr = write_addresses[0].addr;
        response.resp = write_worst;
        response.due  = cycle + draw_latency();

        // Answer one code of the mixed page late when asked to
        if (mixed_late_resp != RESP_OKAY && write_worst == mixed_late_resp &&
            response.addr[REGION_SHIFT-1:6] == MIXED_PAGE) begin
          response.due += 300;
        end
        if (reorder_late && write_worst == RESP_OKAY &&
            response.addr[REGION_SHIFT-1:6] == REORDER_PAGE) begin
          response.due += 300;
        end
        write_responses[write_addresses[0].id].push_back(response);
        void'(write_addresses.pop_front());
        write_index = 0;
        write_worst = RESP_OKAY;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) begin
        read_queue[id].delete();
        write_responses[id].delete();
      end
      write_addresses.delete();
      write_beats.delete();
      write_index = 0;
      write_worst = RESP_OKAY;
      write_error_order.delete();
      write_error_resp.delete();
      read_current = -1;
      b_current = -1;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Read address
      if (arvalid && arready) begin
        read_burst_t burst;
        burst.addr  = beat_addr_t'(araddr >> ByteShift);
        burst.beats = int'(arlen) + 1;
        burst.sent  = 0;
        burst.due   = cycle + draw_latency();

        // Never answer one burst of the chosen client when asked to
        if (drop_read_armed && read_owner(burst.addr) == int'(drop_read_client)) begin
          burst.due       = 64'hFFFF_FFFF_FFFF_FFFF;
          drop_read_armed = 1'b0;
          read_dropped    = 1'b1;
          dropped_id      = int'(arid);
        end
        if (arsize != 3'(ByteShift) || arburst != 2'b01) begin
          report_error($sformatf("memory: AR size %0d burst %0d", arsize, arburst));
        end
        read_queue[arid].push_back(burst);
        read_bursts++;
      end
      arready <= !rng.chance(ar_stall_percent);

      // Read data, which the engine never stalls
      if (rvalid && !rready) begin
        report_error("memory: RREADY low with RVALID high");
      end
      if (rvalid && rready) begin
        read_queue[rid][0].sent++;
        if (read_queue[rid][0].sent == read_queue[rid][0].beats) begin
          void'(read_queue[rid].pop_front());
        end
      end
      if (!rvalid || rready) begin
        drive_read_beat();
      end

      // Write address and data
      if (awvalid && awready) begin
        write_burst_t burst;
        burst.id    = int'(awid);
        burst.addr  = beat_addr_t'(awaddr >> ByteShift);
        burst.beats = int'(awlen) + 1;
        if (awsize != 3'(ByteShift) || awburst != 2'b01) begin
          report_error($sformatf("memory: AW size %0d burst %0d", awsize, awburst));
        end
        write_addresses.push_back(burst);
        write_bursts++;
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        write_beats.push_back(beat);
      end
      apply_writes();
      awready <= !rng.chance(aw_stall_percent);
      wready  <= !rng.chance(w_stall_percent);

      // Write response, with gaps only because the engine holds BREADY high
      if (bvalid && bready) begin
        write_response_t answered;
        answered = write_responses[b_current].pop_front();
        if (answered.resp inside {RESP_SLVERR, RESP_DECERR}) begin
          write_error_order[answered.addr] = write_errors_returned;
          write_error_resp[answered.addr]  = answered.resp;
          write_errors_returned++;
        end
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        b_current = pick_write_response();
        if (b_current >= 0 && !rng.chance(b_gap_percent)) begin
          bvalid <= 1'b1;
          bid    <= AXI_ID_W'(b_current);
          bresp  <= write_responses[b_current][0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
