// Memory engine write path

module pgn_mem_write
  import pgn_pkg::*;
#(
    parameter  int unsigned CLIENTS     = WR_CLIENTS,
    localparam int unsigned ClientWidth = $clog2(CLIENTS),
    localparam int unsigned BeatWidth   = MEM_REQ_BEATS_W - 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Client requests
    input  logic      [        CLIENTS-1:0] req_valid,
    output logic      [        CLIENTS-1:0] req_ready,
    input  logic      [    BEAT_ADDR_W-1:0] req_addr     [CLIENTS],
    input  logic      [MEM_REQ_BEATS_W-1:0] req_beats    [CLIENTS],
    input  logic      [      MEM_TAG_W-1:0] req_tag      [CLIENTS],
    input  logic      [         WAVE_W-1:0] req_wave     [CLIENTS],
    // Client data
    input  logic      [        CLIENTS-1:0] data_valid,
    output logic      [        CLIENTS-1:0] data_ready,
    input  logic      [         WORD_W-1:0] data         [CLIENTS],
    input  logic      [         STRB_W-1:0] data_strb    [CLIENTS],
    // Only the bound checker reads data_last, because the engine counts beats itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [        CLIENTS-1:0] data_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // Completion and error broadcast
    output logic      [        CLIENTS-1:0] done_valid,
    output logic      [        CLIENTS-1:0] error_valid,
    output logic      [      MEM_TAG_W-1:0] done_tag,
    output logic      [         WAVE_W-1:0] done_wave,
    output axi_resp_e                       done_resp,
    output logic      [      BeatWidth-1:0] done_beat,
    // AXI write address
    output logic      [       AXI_ID_W-1:0] m_axi_awid,
    output logic      [     AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic      [      AXI_LEN_W-1:0] m_axi_awlen,
    output logic      [                2:0] m_axi_awsize,
    output logic      [                1:0] m_axi_awburst,
    output logic      [                3:0] m_axi_awcache,
    output logic      [                2:0] m_axi_awprot,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    // AXI write data
    output logic      [     AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [         STRB_W-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    // AXI write response
    input  logic      [       AXI_ID_W-1:0] m_axi_bid,
    input  logic      [                1:0] m_axi_bresp,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    // Performance
    output logic                            write_beat
);

  localparam int unsigned WriteIds = 1 << AXI_ID_W;
  localparam int unsigned IdWidth = AXI_ID_W;
  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;
  localparam int unsigned PageWidth = $clog2(PageBeats);
  localparam int unsigned BurstWidth = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned LenWidth = $clog2(MAX_BURST_BEATS);
  localparam int unsigned MaxBursts = MEM_MAX_REQ_BEATS / MAX_BURST_BEATS + 1;
  localparam int unsigned PendingWidth = $clog2(MaxBursts + 1);
  localparam int unsigned AwWidth = IdWidth + BEAT_ADDR_W + LenWidth;
  localparam int unsigned OrderWidth = CLIENTS + LenWidth;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned WWidth = AXI_DATA_W + STRB_W + 1;

  // Client request registers
  logic      [        CLIENTS-1:0] pending;
  logic      [    BEAT_ADDR_W-1:0] held_addr       [ CLIENTS];
  logic      [MEM_REQ_BEATS_W-1:0] held_beats      [ CLIENTS];
  logic      [      MEM_TAG_W-1:0] held_tag        [ CLIENTS];
  logic      [         WAVE_W-1:0] held_wave       [ CLIENTS];
  logic      [     BurstWidth-1:0] held_burst      [ CLIENTS];
  logic      [        CLIENTS-1:0] request_take;

  // Arbitration
  logic      [        CLIENTS-1:0] grant;
  logic                            grant_valid;
  logic      [    ClientWidth-1:0] grant_index;
  logic      [    BEAT_ADDR_W-1:0] grant_addr;
  logic      [MEM_REQ_BEATS_W-1:0] grant_beats;
  logic      [      MEM_TAG_W-1:0] grant_tag;
  logic      [         WAVE_W-1:0] grant_wave;
  logic      [     BurstWidth-1:0] grant_burst;

  // Splitter
  logic                            split_active;
  logic      [    ClientWidth-1:0] split_client;
  logic      [        CLIENTS-1:0] split_select;
  logic      [    BEAT_ADDR_W-1:0] split_addr;
  logic      [MEM_REQ_BEATS_W-1:0] split_remaining;
  logic      [      BeatWidth-1:0] split_beat;
  logic      [      MEM_TAG_W-1:0] split_tag;
  logic      [         WAVE_W-1:0] split_wave;
  logic                            split_first;
  logic      [        IdWidth-1:0] split_record;
  logic      [      PageWidth-1:0] next_offset;
  logic      [MEM_REQ_BEATS_W-1:0] next_remaining;
  logic      [     BurstWidth-1:0] next_beats;
  logic      [     BurstWidth-1:0] burst_beats;
  logic                            burst_final;
  logic      [        IdWidth-1:0] burst_record;
  logic                            issue;

  // ID pool
  logic                            id_available;
  logic      [        IdWidth-1:0] free_id;
  logic      [       WriteIds-1:0] id_release;

  // Address channel
  logic                            aw_valid;
  logic                            aw_in_ready;
  logic      [        AwWidth-1:0] aw_out_data;
  logic      [    BEAT_ADDR_W-1:0] aw_beat_addr;
  logic      [       LenWidth-1:0] aw_len;

  // Data channel
  logic                            w_valid;
  logic                            order_in_ready;
  logic                            order_valid;
  logic      [     OrderWidth-1:0] order_data;
  logic      [        CLIENTS-1:0] order_select;
  logic      [       LenWidth-1:0] order_len;
  logic      [         WORD_W-1:0] w_data;
  logic      [         STRB_W-1:0] w_strb;
  logic      [       LenWidth-1:0] w_count;
  logic                            w_in_ready;
  logic                            w_take;
  logic                            w_last;
  logic      [         WWidth-1:0] w_out_data;

  // Burst and request records, both indexed by ID
  logic      [        IdWidth-1:0] burst_owner     [WriteIds];
  logic      [       WriteIds-1:0] burst_first;
  logic      [      BeatWidth-1:0] burst_beat      [WriteIds];
  logic      [    ClientWidth-1:0] record_client   [WriteIds];
  logic      [      MEM_TAG_W-1:0] record_tag      [WriteIds];
  logic      [         WAVE_W-1:0] record_wave     [WriteIds];
  logic      [   PendingWidth-1:0] record_pending  [WriteIds];
  logic      [       WriteIds-1:0] record_open;
  axi_resp_e                       record_error    [WriteIds];
  logic      [      BeatWidth-1:0] record_beat     [WriteIds];

  // Response pipeline
  logic                            bready_q;
  logic      [        CLIENTS-1:0] done_valid_q;
  logic      [        CLIENTS-1:0] error_valid_q;
  logic                            b_valid_q;
  logic      [        IdWidth-1:0] b_id_q;
  axi_resp_e                       b_resp_q;
  logic                            b2_valid;
  logic      [        IdWidth-1:0] b2_record;
  axi_resp_e                       b2_resp;
  logic      [      BeatWidth-1:0] b2_beat;
  logic                            b2_error;
  logic                            b2_first_error;
  axi_resp_e                       b2_done_resp;
  logic      [      BeatWidth-1:0] b2_done_beat;
  logic                            request_done;

  // Hold each client request until the splitter takes it
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    logic [BurstWidth-1:0] first_beats;

    assign req_ready[client] = rst_n && !pending[client];
    assign request_take[client] = req_valid[client] && req_ready[client];

    pgn_mem_burst_size u_first_size (
        .offset(req_addr[client][PageWidth-1:0]),
        .remaining(req_beats[client]),
        .beats(first_beats)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[client] <= 1'b0;
      end else if (request_take[client]) begin
        pending[client] <= 1'b1;
      end else if (grant[client]) begin
        pending[client] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (request_take[client]) begin
        held_addr[client]  <= req_addr[client];
        held_beats[client] <= req_beats[client];
        held_tag[client]   <= req_tag[client];
        held_wave[client]  <= req_wave[client];
        held_burst[client] <= first_beats;
      end
    end
  end

  // Grant the next request once the splitter is idle
  pgn_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pending & {CLIENTS{!split_active}}),
      .hold(1'b0),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Size the following burst ahead, so the address step has only its adder
  assign burst_final = (split_remaining == MEM_REQ_BEATS_W'(burst_beats));
  assign next_offset = split_addr[PageWidth-1:0] + PageWidth'(burst_beats);
  assign next_remaining = split_remaining - MEM_REQ_BEATS_W'(burst_beats);

  pgn_mem_burst_size u_next_size (
      .offset(next_offset),
      .remaining(next_remaining),
      .beats(next_beats)
  );

  assign burst_record = split_first ? free_id : split_record;

  assign issue = split_active && id_available && aw_in_ready && order_in_ready;

  // Split the granted request into bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_active <= 1'b0;
    end else if (grant_valid) begin
      split_active <= 1'b1;
    end else if (issue && burst_final) begin
      split_active <= 1'b0;
    end
  end

  // Select the granted request
  always_comb begin
    grant_addr  = '0;
    grant_beats = '0;
    grant_tag   = '0;
    grant_wave  = '0;
    grant_burst = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (grant[client]) begin
        grant_addr |= held_addr[client];
        grant_beats |= held_beats[client];
        grant_tag |= held_tag[client];
        grant_wave |= held_wave[client];
        grant_burst |= held_burst[client];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      split_client    <= grant_index;
      split_select    <= grant;
      split_addr      <= grant_addr;
      split_remaining <= grant_beats;
      split_beat      <= '0;
      split_tag       <= grant_tag;
      split_wave      <= grant_wave;
      split_first     <= 1'b1;
      burst_beats     <= grant_burst;
    end else if (issue) begin
      split_addr      <= split_addr + BEAT_ADDR_W'(burst_beats);
      split_remaining <= next_remaining;
      split_beat      <= split_beat + BeatWidth'(burst_beats);
      burst_beats     <= next_beats;
      split_first     <= 1'b0;
      split_record    <= burst_record;
    end
  end

  pgn_mem_id_pool #(
      .IDS(WriteIds)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .take(issue),
      .available(id_available),
      .free_id(free_id),
      .release_mask(id_release)
  );

  // Register the write address channel
  pgn_skid #(
      .WIDTH(AwWidth)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(aw_in_ready),
      .in_data({free_id, split_addr, LenWidth'(burst_beats - 1'b1)}),
      .out_valid(aw_valid),
      .out_ready(m_axi_awready),
      .out_data(aw_out_data)
  );

  // Drive no valid or ready while in reset
  assign m_axi_awvalid = aw_valid && rst_n;
  assign {m_axi_awid, aw_beat_addr, aw_len} = aw_out_data;
  assign m_axi_awaddr = {aw_beat_addr, {($clog2(BEAT_BYTES)) {1'b0}}};
  assign m_axi_awlen = AXI_LEN_W'(aw_len);
  assign m_axi_awsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  // Queue each burst's client and length in address order
  pgn_fifo #(
      .WIDTH(OrderWidth),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(order_in_ready),
      .in_data({split_select, LenWidth'(burst_beats - 1'b1)}),
      .out_valid(order_valid),
      .out_ready(w_take && w_last),
      .out_data(order_data),
      // The queue is sized for throughput only, so its count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {order_select, order_len} = order_data;

  // Take data beats from the client at the head of the queue
  for (genvar client = 0; client < CLIENTS; client++) begin : g_data_ready
    assign data_ready[client] = rst_n && order_valid && w_in_ready && order_select[client];
  end

  assign w_take = rst_n && order_valid && w_in_ready && ((data_valid & order_select) != '0);

  always_comb begin
    w_data = '0;
    w_strb = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (order_select[client]) begin
        w_data |= data[client];
        w_strb |= data_strb[client];
      end
    end
  end
  assign w_last = (w_count == order_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count <= '0;
    end else if (w_take) begin
      w_count <= w_last ? '0 : w_count + 1'b1;
    end
  end

  // Register the write data channel
  pgn_skid #(
      .WIDTH(WWidth)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_take),
      .in_ready(w_in_ready),
      .in_data({w_data, w_strb, w_last}),
      .out_valid(w_valid),
      .out_ready(m_axi_wready),
      .out_data(w_out_data)
  );

  assign m_axi_wvalid = w_valid && rst_n;
  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_out_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_beat <= 1'b0;
    end else begin
      write_beat <= m_axi_wvalid && m_axi_wready;
    end
  end

  // Point each burst at its request record, which lives at the ID of the request's first
  // burst, and keep the burst's first beat within the request
  always_ff @(posedge clk) begin
    if (issue) begin
      burst_owner[free_id] <= burst_record;
      burst_beat[free_id]  <= split_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_first <= '0;
    end else if (issue) begin
      burst_first[free_id] <= split_first;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && split_first) begin
      record_client[free_id] <= split_client;
      record_tag[free_id]    <= split_tag;
      record_wave[free_id]   <= split_wave;
    end
  end

  // Count the bursts of each request and keep the first error response to return, with
  // its burst's first beat
  for (genvar id = 0; id < WriteIds; id++) begin : g_record
    logic opened;
    logic added;
    logic answered;

    assign opened   = issue && split_first && (free_id == IdWidth'(id));
    assign added    = issue && !split_first && (split_record == IdWidth'(id));
    assign answered = b2_valid && (b2_record == IdWidth'(id));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_pending[id] <= '0;
        record_open[id]    <= 1'b0;
      end else if (opened) begin
        record_pending[id] <= PendingWidth'(1);
        record_open[id]    <= !burst_final;
      end else begin
        record_pending[id] <= record_pending[id] + PendingWidth'(added) - PendingWidth'(answered);
        if (added && burst_final) begin
          record_open[id] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (opened) begin
        record_error[id] <= RESP_OKAY;
      end else if (answered && b2_first_error) begin
        record_error[id] <= b2_resp;
        record_beat[id]  <= b2_beat;
      end
    end
  end

  // Hold BREADY high once out of reset, because completions are never stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q && rst_n;

  // Register the write response channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b2_valid  <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      b2_valid  <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    b_id_q    <= m_axi_bid;
    b_resp_q  <= axi_resp_e'(m_axi_bresp);
    b2_record <= burst_owner[b_id_q];
    b2_resp   <= b_resp_q;
    b2_beat   <= burst_beat[b_id_q];
  end

  // Finish the request on the response of its last outstanding burst
  assign request_done = b2_valid && !record_open[b2_record] &&
      (record_pending[b2_record] == PendingWidth'(1));

  // Report the first error to return, else OKAY
  assign b2_error = (b2_resp == RESP_SLVERR) || (b2_resp == RESP_DECERR);
  assign b2_first_error = b2_error && (record_error[b2_record] == RESP_OKAY);

  always_comb begin
    b2_done_resp = record_error[b2_record];
    b2_done_beat = record_beat[b2_record];
    if (b2_first_error) begin
      b2_done_resp = b2_resp;
      b2_done_beat = b2_beat;
    end else if (record_error[b2_record] == RESP_OKAY) begin
      b2_done_beat = '0;
    end
  end

  // Release a burst's ID on its response, and a request's first ID when the request is done
  always_comb begin
    id_release = '0;
    if (b_valid_q && !burst_first[b_id_q]) begin
      id_release[b_id_q] = 1'b1;
    end
    if (request_done) begin
      id_release[b2_record] = 1'b1;
    end
  end

  // Broadcast the completion and the first error with one valid each per client. Both come
  // from the same response, so they share the request's fields.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q  <= '0;
      error_valid_q <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        done_valid_q[client] <= request_done && (record_client[b2_record] == ClientWidth'(client));
        error_valid_q[client] <= b2_valid && b2_first_error &&
            (record_client[b2_record] == ClientWidth'(client));
      end
    end
  end

  assign done_valid  = done_valid_q & {CLIENTS{rst_n}};
  assign error_valid = error_valid_q & {CLIENTS{rst_n}};

  always_ff @(posedge clk) begin
    done_tag  <= record_tag[b2_record];
    done_wave <= record_wave[b2_record];
    done_resp <= b2_done_resp;
    done_beat <= b2_done_beat;
  end

endmodule
