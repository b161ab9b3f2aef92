// Memory engine read path

module pgn_mem_read
  import pgn_pkg::*;
#(
    parameter  int unsigned CLIENTS     = RD_CLIENTS,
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
    // Response broadcast
    output logic      [        CLIENTS-1:0] rsp_valid,
    output logic      [         WORD_W-1:0] rsp_data,
    output logic      [      MEM_TAG_W-1:0] rsp_tag,
    output logic      [         WAVE_W-1:0] rsp_wave,
    output logic      [      BeatWidth-1:0] rsp_beat,
    output logic                            rsp_last,
    output axi_resp_e                       rsp_resp,
    // AXI read address
    output logic      [       AXI_ID_W-1:0] m_axi_arid,
    output logic      [     AXI_ADDR_W-1:0] m_axi_araddr,
    output logic      [      AXI_LEN_W-1:0] m_axi_arlen,
    output logic      [                2:0] m_axi_arsize,
    output logic      [                1:0] m_axi_arburst,
    output logic      [                3:0] m_axi_arcache,
    output logic      [                2:0] m_axi_arprot,
    output logic                            m_axi_arvalid,
    input  logic                            m_axi_arready,
    // AXI read data
    input  logic      [       AXI_ID_W-1:0] m_axi_rid,
    input  logic      [     AXI_DATA_W-1:0] m_axi_rdata,
    input  logic      [                1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready,
    // Performance
    output logic                            read_beat
);

  localparam int unsigned PageBeats = 4096 / BEAT_BYTES;
  localparam int unsigned PageWidth = $clog2(PageBeats);
  localparam int unsigned BurstWidth = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned LenWidth = $clog2(MAX_BURST_BEATS);
  localparam int unsigned IdWidth = AXI_ID_W;
  localparam int unsigned HeldWidth = $clog2(WBUF_READ_LIMIT + 1);
  localparam int unsigned ArWidth = IdWidth + BEAT_ADDR_W + LenWidth;

  // Client splitters
  logic      [        CLIENTS-1:0] pending;
  logic      [    BEAT_ADDR_W-1:0] split_addr     [  CLIENTS];
  logic      [MEM_REQ_BEATS_W-1:0] split_remaining[  CLIENTS];
  logic      [      BeatWidth-1:0] split_beat     [  CLIENTS];
  logic      [      MEM_TAG_W-1:0] split_tag      [  CLIENTS];
  logic      [         WAVE_W-1:0] split_wave     [  CLIENTS];
  logic      [     BurstWidth-1:0] burst_beats    [  CLIENTS];
  logic      [        CLIENTS-1:0] burst_final;

  // Arbitration and issue
  logic      [        CLIENTS-1:0] eligible;
  logic      [        CLIENTS-1:0] grant;
  logic                            grant_valid;
  logic      [    ClientWidth-1:0] grant_index;
  logic                            issue_ok;
  logic                            issue;
  logic      [    BEAT_ADDR_W-1:0] issue_addr;
  logic      [     BurstWidth-1:0] issue_beats;
  logic      [      BeatWidth-1:0] issue_beat;
  logic      [      MEM_TAG_W-1:0] issue_tag;
  logic      [         WAVE_W-1:0] issue_wave;
  logic      [        CLIENTS-1:0] request_take;

  // ID pool and weight-buffer share
  logic                            id_available;
  logic      [        IdWidth-1:0] free_id;
  logic      [      MAX_READS-1:0] id_release;
  logic      [      HeldWidth-1:0] wbuf_held;
  logic                            wbuf_issue;
  logic                            wbuf_release;

  // Address channel
  logic                            ar_valid;
  logic                            ar_full;
  logic      [        ArWidth-1:0] ar_in_data;
  logic      [        ArWidth-1:0] ar_out_data;
  logic      [    BEAT_ADDR_W-1:0] ar_beat_addr;
  logic      [       LenWidth-1:0] ar_len;

  // Routing table, one entry per ID
  logic      [    ClientWidth-1:0] route_client   [MAX_READS];
  logic      [      MEM_TAG_W-1:0] route_tag      [MAX_READS];
  logic      [         WAVE_W-1:0] route_wave     [MAX_READS];
  logic      [      BeatWidth-1:0] route_beat     [MAX_READS];
  logic      [       LenWidth-1:0] route_count    [MAX_READS];

  // Response pipeline
  logic                            rready_q;
  logic      [        CLIENTS-1:0] rsp_valid_q;
  logic                            r_valid_q;
  logic      [        IdWidth-1:0] r_id_q;
  logic      [     AXI_DATA_W-1:0] r_data_q;
  axi_resp_e                       r_resp_q;
  logic                            r_last_q;
  logic      [    ClientWidth-1:0] r_client;
  logic      [      BeatWidth-1:0] r_beat;

  // Accept a request into an idle splitter
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    logic [      PageWidth-1:0] next_offset;
    logic [MEM_REQ_BEATS_W-1:0] next_remaining;
    logic [      PageWidth-1:0] size_offset;
    logic [MEM_REQ_BEATS_W-1:0] size_remaining;
    logic [     BurstWidth-1:0] size_beats;

    assign req_ready[client] = rst_n && !pending[client];
    assign request_take[client] = req_valid[client] && req_ready[client];
    assign burst_final[client] = (split_remaining[client] == MEM_REQ_BEATS_W'(burst_beats[client]));

    // Size the following burst ahead, so the address step has only its adder
    assign next_offset = split_addr[client][PageWidth-1:0] + PageWidth'(burst_beats[client]);
    assign next_remaining = split_remaining[client] - MEM_REQ_BEATS_W'(burst_beats[client]);
    assign size_offset = request_take[client] ? req_addr[client][PageWidth-1:0] : next_offset;
    assign size_remaining = request_take[client] ? req_beats[client] : next_remaining;

    pgn_mem_burst_size u_size (
        .offset(size_offset),
        .remaining(size_remaining),
        .beats(size_beats)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[client] <= 1'b0;
      end else if (request_take[client]) begin
        pending[client] <= 1'b1;
      end else if (grant[client] && burst_final[client]) begin
        pending[client] <= 1'b0;
      end
    end

    // Step the splitter past each issued burst
    always_ff @(posedge clk) begin
      if (request_take[client]) begin
        split_addr[client]      <= req_addr[client];
        split_remaining[client] <= req_beats[client];
        split_beat[client]      <= '0;
        split_tag[client]       <= req_tag[client];
        split_wave[client]      <= req_wave[client];
        burst_beats[client]     <= size_beats;
      end else if (grant[client]) begin
        split_addr[client]      <= split_addr[client] + BEAT_ADDR_W'(burst_beats[client]);
        split_remaining[client] <= next_remaining;
        split_beat[client]      <= split_beat[client] + BeatWidth'(burst_beats[client]);
        burst_beats[client]     <= size_beats;
      end
    end
  end

  // Hold the weight buffer to its share of the IDs
  always_comb begin
    eligible = pending;
    if (wbuf_held >= HeldWidth'(WBUF_READ_LIMIT)) begin
      eligible[RD_CLIENT_WBUF] = 1'b0;
    end
  end

  assign issue_ok = id_available && !ar_full;

  pgn_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible & {CLIENTS{issue_ok}}),
      .hold(1'b0),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign issue = grant_valid;

  // Select the granted burst
  always_comb begin
    issue_addr  = '0;
    issue_beats = '0;
    issue_beat  = '0;
    issue_tag   = '0;
    issue_wave  = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (grant[client]) begin
        issue_addr |= split_addr[client];
        issue_beats |= burst_beats[client];
        issue_beat |= split_beat[client];
        issue_tag |= split_tag[client];
        issue_wave |= split_wave[client];
      end
    end
  end

  pgn_mem_id_pool #(
      .IDS(MAX_READS)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .take(issue),
      .available(id_available),
      .free_id(free_id),
      .release_mask(id_release)
  );

  // Count the IDs the weight buffer holds
  assign wbuf_issue   = issue && (grant_index == ClientWidth'(RD_CLIENT_WBUF));
  assign wbuf_release = r_valid_q && r_last_q && (r_client == ClientWidth'(RD_CLIENT_WBUF));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbuf_held <= '0;
    end else if (wbuf_issue && !wbuf_release) begin
      wbuf_held <= wbuf_held + 1'b1;
    end else if (wbuf_release && !wbuf_issue) begin
      wbuf_held <= wbuf_held - 1'b1;
    end
  end

  // Register the read address channel
  assign ar_in_data = {free_id, issue_addr, LenWidth'(issue_beats - 1'b1)};

  // Copy the skid's full flag, so the grant waits on registers only. The skid's ready also
  // carries the reset input, which arrives too late for the arbiter and the ID pool. An issue
  // during reset is harmless, because every register it changes is reset or rewritten first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
    end else if (ar_full) begin
      if (m_axi_arready) begin
        ar_full <= 1'b0;
      end
    end else if (ar_valid && !m_axi_arready) begin
      ar_full <= issue;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_skid #(
      .WIDTH(ArWidth)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(),
      .in_data(ar_in_data),
      .out_valid(ar_valid),
      .out_ready(m_axi_arready),
      .out_data(ar_out_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Drive no valid or ready while in reset
  assign m_axi_arvalid = ar_valid && rst_n;
  assign {m_axi_arid, ar_beat_addr, ar_len} = ar_out_data;
  assign m_axi_araddr = {ar_beat_addr, {($clog2(BEAT_BYTES)) {1'b0}}};
  assign m_axi_arlen = AXI_LEN_W'(ar_len);
  assign m_axi_arsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // Record the owner of each issued ID
  always_ff @(posedge clk) begin
    if (issue) begin
      route_client[free_id] <= grant_index;
      route_tag[free_id]    <= issue_tag;
      route_wave[free_id]   <= issue_wave;
      route_beat[free_id]   <= issue_beat;
    end
  end

  // Count beats per ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < MAX_READS; id++) begin
        route_count[id] <= '0;
      end
    end else begin
      if (issue) begin
        route_count[free_id] <= '0;
      end
      if (r_valid_q) begin
        route_count[r_id_q] <= route_count[r_id_q] + 1'b1;
      end
    end
  end

  // Hold RREADY high once out of reset, because every client reserves room before it asks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready = rready_q && rst_n;

  // Register the read data channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    r_id_q   <= m_axi_rid;
    r_data_q <= m_axi_rdata;
    r_resp_q <= axi_resp_e'(m_axi_rresp);
    r_last_q <= m_axi_rlast;
  end

  // Look up the owner and release the ID on the final beat
  assign r_client = route_client[r_id_q];
  assign r_beat   = route_beat[r_id_q] + BeatWidth'(route_count[r_id_q]);

  always_comb begin
    for (int id = 0; id < MAX_READS; id++) begin
      id_release[id] = r_valid_q && r_last_q && (r_id_q == IdWidth'(id));
    end
  end

  // Broadcast the beat with one valid per client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        rsp_valid_q[client] <= r_valid_q && (r_client == ClientWidth'(client));
      end
    end
  end

  assign rsp_valid = rsp_valid_q & {CLIENTS{rst_n}};

  always_ff @(posedge clk) begin
    rsp_data <= r_data_q;
    rsp_tag  <= route_tag[r_id_q];
    rsp_wave <= route_wave[r_id_q];
    rsp_beat <= r_beat;
    rsp_last <= r_last_q;
    rsp_resp <= r_resp_q;
  end

  assign read_beat = r_valid_q;

endmodule
