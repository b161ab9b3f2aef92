// Encoding cache fill accumulation

module pgn_enc_cache_fill
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Memory read responses
    input  logic                        rsp_valid,
    input  logic      [     WORD_W-1:0] rsp_data,
    input  fill_tag_t                   rsp_tag,
    input  logic      [ ACC_BEAT_W-1:0] rsp_beat,
    input  axi_resp_e                   rsp_resp,
    // New fills clear their beats
    input  logic                        alloc_valid,
    input  logic      [     MSHR_W-1:0] alloc_mshr,
    // Beats as they arrive, and those of a fill still reading
    output logic                        arrive_valid,
    output fill_tag_t                   arrive_tag,
    output logic      [ ACC_BEAT_W-1:0] arrive_beat,
    output axi_resp_e                   arrive_resp,
    input  logic                        arrive_live,
    input  logic                        beat_final,
    output logic      [CACHE_MSHRS-1:0] acc_busy,
    output logic                        fill_done_valid,
    output logic      [     MSHR_W-1:0] fill_done_mshr,
    // Install reads, granted when no beat needs the read port
    input  logic                        install_read,
    input  logic      [     MSHR_W-1:0] install_read_mshr,
    input  logic      [ ACC_BEAT_W-1:0] install_read_beat,
    output logic                        install_read_grant,
    output logic                        install_read_touched,
    output logic      [ ACC_DATA_W-1:0] acc_rdata
);

  // Response register
  logic                                       p0_valid;
  logic      [     WORD_W-1:0]                p0_data;
  logic      [ ACC_BEAT_W-1:0]                p0_beat;
  axi_resp_e                                  p0_resp;
  fill_tag_t                                  p0_tag;
  logic      [     MSHR_W-1:0]                p0_mshr;
  logic                                       p0_live;
  logic      [ ACC_ADDR_W-1:0]                p0_addr;
  logic                                       p0_first;
  logic                                       p0_read;

  // Beats already summed, per MSHR
  logic      [CACHE_MSHRS-1:0][ACC_BEATS-1:0] touched_q;

  // Read stage
  logic                                       p1_valid;
  logic      [ ACC_ADDR_W-1:0]                p1_addr;
  logic                                       p1_first;
  logic                                       p1_final;
  logic      [     WORD_W-1:0]                p1_data;
  logic                                       p1_forward;
  logic      [ ACC_DATA_W-1:0]                p1_forward_data;

  // Add stage
  logic                                       p2_valid;
  logic      [ ACC_ADDR_W-1:0]                p2_addr;
  logic                                       p2_final;
  logic      [     WORD_W-1:0]                p2_data;
  logic      [ ACC_DATA_W-1:0]                p2_forward_data;
  logic      [  ACC_LANES-1:0]                p2_zero;
  logic      [  ACC_LANES-1:0]                p2_bypass;
  logic      [  ACC_LANES-1:0]                p2_forward_lane;
  logic      [ ACC_DATA_W-1:0]                p2_old;
  logic      [ ACC_DATA_W-1:0]                p2_sum;

  // Write stage
  logic                                       p3_valid;
  logic      [ ACC_ADDR_W-1:0]                p3_addr;
  logic                                       p3_final;
  logic      [ ACC_DATA_W-1:0]                p3_sum;

  // Accumulator RAM port
  logic                                       acc_ren;
  logic      [ ACC_ADDR_W-1:0]                acc_raddr;

  // Register the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      p0_data <= rsp_data;
      p0_tag  <= rsp_tag;
      p0_beat <= rsp_beat;
      p0_resp <= rsp_resp;
    end
  end

  assign p0_mshr = p0_tag.mshr;
  assign p0_addr = {p0_mshr, p0_beat};
  assign p0_first = !touched_q[p0_mshr][p0_beat];

  assign arrive_valid = p0_valid;
  assign arrive_tag = p0_tag;
  assign arrive_beat = p0_beat;
  assign arrive_resp = p0_resp;

  // Sum only the beats of a fill still reading
  assign p0_live = p0_valid && arrive_live;
  assign p0_read = p0_live && !p0_first;

  // Mark summed beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched_q <= '0;
    end else begin
      if (alloc_valid) begin
        touched_q[alloc_mshr] <= '0;
      end
      if (p0_live) begin
        touched_q[p0_mshr][p0_beat] <= 1'b1;
      end
    end
  end

  // Read the partial sum, or let an install read it
  assign install_read_grant = !p0_read;
  assign install_read_touched = touched_q[install_read_mshr][install_read_beat];
  assign acc_ren = p0_read || install_read;
  assign acc_raddr = p0_read ? p0_addr : {install_read_mshr, install_read_beat};

  pgn_ram_1r1w #(
      .WORDS(ACC_WORDS),
      .WIDTH(ACC_DATA_W),
      .OUTPUT_REG(1'b1)
  ) u_accumulator (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (acc_ren),
      .raddr(acc_raddr),
      .rdata(acc_rdata),
      .wen  (p3_valid),
      .waddr(p3_addr),
      .wdata(p3_sum)
  );

  // Carry the beat while its read is in flight. Writes issued during that time
  // are missed by the read, so a write of the same sum is kept as a forward.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= p0_live;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_addr <= p0_addr;
    p1_first <= p0_first;
    p1_final <= beat_final;
    p1_data <= p0_data;
    p1_forward <= p3_valid && (p3_addr == p0_addr);
    p1_forward_data <= p3_sum;

    p2_addr <= p1_addr;
    p2_final <= p1_final;
    p2_data <= p1_data;
    if (p3_valid && (p3_addr == p1_addr)) begin
      p2_forward_data <= p3_sum;
    end else begin
      p2_forward_data <= p1_forward_data;
    end
  end

  // Decide the operand source a stage early, with a copy of each select per lane.
  // An address compare in the add stage would fan out to every sum bit and miss
  // the clock.
  always_ff @(posedge clk) begin
    p2_zero         <= {ACC_LANES{p1_first}};
    p2_bypass       <= {ACC_LANES{p2_valid && (p2_addr == p1_addr)}};
    p2_forward_lane <= {ACC_LANES{(p3_valid && (p3_addr == p1_addr)) || p1_forward}};
  end

  // Pick the latest partial sum: zero for the first row, the write now in
  // progress, a forwarded write, else the RAM
  always_comb begin
    for (int unsigned lane = 0; lane < ACC_LANES; lane++) begin
      if (p2_zero[lane]) begin
        p2_old[lane*ACC_LANE_W+:ACC_LANE_W] = '0;
      end else if (p2_bypass[lane]) begin
        p2_old[lane*ACC_LANE_W+:ACC_LANE_W] = p3_sum[lane*ACC_LANE_W+:ACC_LANE_W];
      end else if (p2_forward_lane[lane]) begin
        p2_old[lane*ACC_LANE_W+:ACC_LANE_W] = p2_forward_data[lane*ACC_LANE_W+:ACC_LANE_W];
      end else begin
        p2_old[lane*ACC_LANE_W+:ACC_LANE_W] = acc_rdata[lane*ACC_LANE_W+:ACC_LANE_W];
      end
    end
  end

  // Add the row, lane by lane
  always_comb begin
    for (int unsigned lane = 0; lane < ACC_LANES; lane++) begin
      p2_sum[lane*ACC_LANE_W+:ACC_LANE_W] = p2_old[lane*ACC_LANE_W+:ACC_LANE_W] +
          ACC_LANE_W'($signed(p2_data[lane*DATA_W+:DATA_W]));
    end
  end

  always_ff @(posedge clk) begin
    p3_addr  <= p2_addr;
    p3_final <= p2_final;
    p3_sum   <= p2_sum;
  end

  // MSHRs with a beat between the read and the write
  always_comb begin
    acc_busy = '0;
    if (p1_valid) begin
      acc_busy[p1_addr[ACC_BEAT_W+:MSHR_W]] = 1'b1;
    end
    if (p2_valid) begin
      acc_busy[p2_addr[ACC_BEAT_W+:MSHR_W]] = 1'b1;
    end
    if (p3_valid) begin
      acc_busy[p3_addr[ACC_BEAT_W+:MSHR_W]] = 1'b1;
    end
  end

  // The final beat's write completes the fill
  assign fill_done_valid = p3_valid && p3_final;
  assign fill_done_mshr  = p3_addr[ACC_BEAT_W+:MSHR_W];

endmodule
