// Encoding cache data sequencer

module pgn_enc_cache_seq
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Hits from the lookup
    input  logic                                          hit_push,
    input  hit_job_t                                      hit_push_job,
    output logic           [HIT_COUNT_W-1:0]              hit_count,
    output logic                                          hit_pop,
    // MSHR state
    input  logic           [CACHE_MSHRS-1:0]              install_ready,
    input  logic           [CACHE_MSHRS-1:0]              deliver_ready,
    input  cache_key_t     [CACHE_MSHRS-1:0]              mshr_key,
    input  fill_plan_t     [CACHE_MSHRS-1:0]              mshr_plan,
    input  logic           [CACHE_MSHRS-1:0][ENTRY_W-1:0] mshr_entry,
    input  logic           [CACHE_MSHRS-1:0][ PORT_W-1:0] mshr_first_port,
    input  waiter_t        [CACHE_MSHRS-1:0]              mshr_first_waiter,
    // MSHR events
    output logic                                          install_start,
    output logic           [     MSHR_W-1:0]              install_start_mshr,
    output logic                                          install_end,
    output logic           [     MSHR_W-1:0]              install_end_mshr,
    output logic                                          deliver_take,
    output logic           [     MSHR_W-1:0]              deliver_take_mshr,
    // Accumulator reads
    output logic                                          install_read,
    output logic           [     MSHR_W-1:0]              install_read_mshr,
    output logic           [ ACC_BEAT_W-1:0]              install_read_beat,
    input  logic                                          install_read_grant,
    input  logic                                          install_read_touched,
    input  logic           [ ACC_DATA_W-1:0]              acc_rdata,
    // Response words
    output logic                                          word_valid,
    output logic           [     PORT_W-1:0]              word_port,
    output response_meta_t                                word_meta,
    output logic           [     WORD_W-1:0]              word_data
);

  localparam int unsigned ReadLatency = 2;
  localparam int unsigned SumLanes = NODE_SUM_FEATURES;
  localparam int unsigned FeatureW = $clog2(CACHE_ENTRY_WORDS * WORD_FEATURES);
  localparam logic [CACHE_WORD_W-1:0] LastWord = CACHE_WORD_W'(CACHE_ENTRY_WORDS - 1);
  localparam logic signed [ACC_LANE_W-1:0] Int16Max = ACC_LANE_W'(32767);
  localparam logic signed [ACC_LANE_W-1:0] Int16Min = -ACC_LANE_W'(32768);

  // Hit queue
  logic                                           queue_valid;
  hit_job_t                                       queue_job;

  // Job selection
  logic                                           seq_free;
  logic                                           prefer_fill;
  logic                                           pick_fill;
  logic                                           pick_hit;
  logic           [  CACHE_MSHRS-1:0]             fill_request;
  logic           [  CACHE_MSHRS-1:0]             fill_grant;
  logic                                           fill_valid;
  logic           [       MSHR_W-1:0]             fill_mshr;
  logic           [       PORT_W-1:0]             deliver_port;
  waiter_t                                        deliver_waiter;

  // Current job
  logic                                           job_active;
  logic                                           job_install;
  logic           [       PORT_W-1:0]             job_port;
  logic           [ WAITER_TAG_W-1:0]             job_tag;
  logic                                           job_hit;
  logic           [  DATA_ADDR_W-1:0]             job_base;
  logic           [ CACHE_WORD_W-1:0]             job_word;
  logic           [CACHE_COUNT_W-1:0]             job_left;
  logic           [ENTRY_WORDS_W-1:0]             job_entry_words;
  logic           [       MSHR_W-1:0]             job_mshr;
  logic                                           job_node;
  logic           [      WIDTH_W-1:0]             job_width;

  // Reads
  logic                                           read_issue;
  logic                                           read_last;
  logic           [  ReadLatency-1:0]             read_valid_pipe;
  logic           [  ReadLatency-1:0][PORT_W-1:0] read_port_pipe;
  response_meta_t [  ReadLatency-1:0]             read_meta_pipe;
  logic           [  ReadLatency-1:0]             read_zero_pipe;

  // Install words
  logic                                           install_issuing;
  logic           [ CACHE_WORD_W-1:0]             install_word;
  logic           [ CACHE_WORD_W-1:0]             install_last_word;
  logic                                           install_fetch;
  logic                                           install_advance;
  logic                                           i1_valid;
  logic           [ CACHE_WORD_W-1:0]             i1_word;
  logic                                           i1_fetch;
  logic                                           i1_touched;
  logic                                           i1_last;
  logic                                           i2_valid;
  logic           [ CACHE_WORD_W-1:0]             i2_word;
  logic                                           i2_fetch;
  logic                                           i2_touched;
  logic                                           i2_last;
  logic           [   ACC_DATA_W-1:0]             hold_beat;
  logic                                           hold_touched;
  logic           [   ACC_DATA_W-1:0]             i2_beat;
  logic                                           i2_keep;
  logic           [       WORD_W-1:0]             node_word;
  logic           [       WORD_W-1:0]             edge_word;
  logic           [    ACC_LANES-1:0]             edge_high;
  logic           [    ACC_LANES-1:0]             edge_low;
  logic           [       WORD_W-1:0]             i2_word_data;
  logic                                           i2_overflow;
  logic                                           i3_valid;
  logic           [ CACHE_WORD_W-1:0]             i3_word;
  logic                                           i3_last;
  logic           [       WORD_W-1:0]             i3_data;
  logic                                           i3_overflow;

  // Data RAM port
  logic                                           ram_en;
  logic                                           ram_we;
  logic           [  DATA_ADDR_W-1:0]             ram_addr;
  logic           [       WORD_W-1:0]             ram_rdata;
  logic                                           overflow_rdata;

  // Hit queue. The lookup holds a credit for every slot, so a push always
  // finds room.
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(hit_job_t)),
      .DEPTH(HIT_QUEUE_DEPTH)
  ) u_hit_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hit_push),
      .in_ready(),
      .in_data(hit_push_job),
      .out_valid(queue_valid),
      .out_ready(hit_pop),
      .out_data(queue_job),
      .count(hit_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Take a job when idle, after the last read, or with the last install write
  assign read_issue = job_active && !job_install;
  assign read_last = read_issue && (job_left == CACHE_COUNT_W'(1));
  assign install_end = job_active && job_install && i3_valid && i3_last;
  assign install_end_mshr = job_mshr;
  assign seq_free = !job_active || read_last || install_end;

  // Alternate between hits and fills when both wait
  assign fill_request = install_ready | deliver_ready;
  assign pick_fill = seq_free && (fill_request != '0) && (!queue_valid || prefer_fill);
  assign pick_hit = seq_free && queue_valid && !pick_fill;
  assign hit_pop = pick_hit;

  pgn_rr_arb #(
      .N(CACHE_MSHRS)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fill_request & {CACHE_MSHRS{pick_fill}}),
      .hold(1'b0),
      .grant(fill_grant),
      .grant_valid(fill_valid),
      .grant_index(fill_mshr)
  );

  // Lowest port still waiting on the fill
  assign deliver_port = mshr_first_port[fill_mshr];
  assign deliver_waiter = mshr_first_waiter[fill_mshr];

  assign deliver_take = (fill_grant & deliver_ready) != '0;
  assign deliver_take_mshr = fill_mshr;
  assign install_start = fill_valid && !deliver_take;
  assign install_start_mshr = fill_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_fill <= 1'b0;
    end else if (fill_valid) begin
      prefer_fill <= 1'b0;
    end else if (pick_hit) begin
      prefer_fill <= 1'b1;
    end
  end

  // Load the next job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active  <= 1'b0;
      job_install <= 1'b0;
      job_word    <= '0;
      job_left    <= '0;
    end else if (seq_free) begin
      job_active  <= fill_valid || pick_hit;
      job_install <= install_start;
      if (pick_hit) begin
        job_word <= queue_job.waiter.word_offset;
        job_left <= (queue_job.waiter.word_count == '0) ? CACHE_COUNT_W'(1) :
            queue_job.waiter.word_count;
      end else begin
        job_word <= deliver_waiter.word_offset;
        job_left <= (deliver_waiter.word_count == '0) ? CACHE_COUNT_W'(1) :
            deliver_waiter.word_count;
      end
    end else if (read_issue) begin
      job_word <= job_word + 1'b1;
      job_left <= job_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_free) begin
      if (pick_hit) begin
        job_port        <= queue_job.port;
        job_tag         <= queue_job.waiter.tag;
        job_hit         <= 1'b1;
        job_entry_words <= queue_job.entry_words;
      end else begin
        job_port        <= deliver_port;
        job_tag         <= deliver_waiter.tag;
        job_hit         <= 1'b0;
        job_entry_words <= mshr_plan[fill_mshr].entry_words;
      end
      job_base  <= DATA_ADDR_W'(pick_hit ? queue_job.entry : mshr_entry[fill_mshr]) *
          DATA_ADDR_W'(CACHE_ENTRY_WORDS);
      job_mshr <= fill_mshr;
      job_node <= (mshr_key[fill_mshr].kind == KIND_NODE);
      job_width <= mshr_plan[fill_mshr].node_width;
    end
  end

  // Read a word of the entry. Words past the entry read as zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe <= '0;
    end else begin
      read_valid_pipe <= {read_valid_pipe[ReadLatency-2:0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    read_port_pipe[0] <= job_port;
    read_meta_pipe[0] <= '{
        tag: job_tag,
        status: CACHE_OK,
        hit: job_hit,
        word: job_word,
        last: read_last,
        overflow: 1'b0
    };
    read_zero_pipe[0] <= (job_word >= job_entry_words);
    for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
      read_port_pipe[stage] <= read_port_pipe[stage-1];
      read_meta_pipe[stage] <= read_meta_pipe[stage-1];
      read_zero_pipe[stage] <= read_zero_pipe[stage-1];
    end
  end

  assign word_valid = read_valid_pipe[ReadLatency-1];
  assign word_port  = read_port_pipe[ReadLatency-1];

  always_comb begin
    word_meta = read_meta_pipe[ReadLatency-1];
    word_meta.overflow = overflow_rdata && !read_zero_pipe[ReadLatency-1];
    word_data = read_zero_pipe[ReadLatency-1] ? '0 : ram_rdata;
  end

  // Install: words of the fill in order, one accumulator beat per edge word or
  // per pair of node words
  assign install_last_word = (job_entry_words == '0) ? '0 : job_entry_words - 1'b1;
  assign install_fetch = !job_node || !install_word[0];
  assign install_read = install_issuing && install_fetch;
  assign install_read_mshr = job_mshr;
  assign install_read_beat = job_node ? install_word >> 1 : install_word;
  assign install_advance = install_issuing && (!install_fetch || install_read_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_issuing <= 1'b0;
      install_word    <= '0;
    end else if (seq_free) begin
      install_issuing <= install_start;
      install_word    <= '0;
    end else if (install_advance) begin
      install_issuing <= (install_word != install_last_word);
      install_word    <= install_word + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i1_valid <= 1'b0;
      i2_valid <= 1'b0;
      i3_valid <= 1'b0;
    end else begin
      i1_valid <= install_advance;
      i2_valid <= i1_valid;
      i3_valid <= i2_valid;
    end
  end

  always_ff @(posedge clk) begin
    i1_word    <= install_word;
    i1_fetch   <= install_fetch;
    i1_touched <= install_read_touched;
    i1_last    <= (install_word == install_last_word);
    i2_word    <= i1_word;
    i2_fetch   <= i1_fetch;
    i2_touched <= i1_touched;
    i2_last    <= i1_last;
  end

  // Keep a node beat for its second word
  always_ff @(posedge clk) begin
    if (i2_valid && i2_fetch) begin
      hold_beat    <= acc_rdata;
      hold_touched <= i2_touched;
    end
  end

  assign i2_beat = i2_fetch ? acc_rdata : hold_beat;
  assign i2_keep = (i2_fetch ? i2_touched : hold_touched) && (i2_word < job_entry_words);

  // Node words hold 32-bit sums of half a beat with features from D0 cleared.
  // Edge words hold the saturated sums.
  for (genvar lane = 0; lane < SumLanes; lane++) begin : g_node_lane
    logic [ACC_LANE_W-1:0] half_sum;
    logic [  FeatureW-1:0] feature;

    assign half_sum = i2_word[0] ? i2_beat[(SumLanes+lane)*ACC_LANE_W+:ACC_LANE_W] :
        i2_beat[lane*ACC_LANE_W+:ACC_LANE_W];
    assign feature = FeatureW'(i2_word) * FeatureW'(SumLanes) + FeatureW'(lane);
    assign node_word[lane*SUM_W+:SUM_W] = (i2_keep && (feature < FeatureW'(job_width))) ?
        SUM_W'($signed(
        half_sum
    )) : '0;
  end

  for (genvar lane = 0; lane < ACC_LANES; lane++) begin : g_edge_lane
    logic signed [ACC_LANE_W-1:0] sum;

    assign sum = $signed(i2_beat[lane*ACC_LANE_W+:ACC_LANE_W]);
    assign edge_high[lane] = i2_keep && (sum > Int16Max);
    assign edge_low[lane] = i2_keep && (sum < Int16Min);
    assign edge_word[lane*DATA_W+:DATA_W] = !i2_keep ? '0 : edge_high[lane] ? 16'h7fff :
        edge_low[lane] ? 16'h8000 : sum[DATA_W-1:0];
  end

  assign i2_word_data = job_node ? node_word : edge_word;
  assign i2_overflow  = !job_node && ((edge_high | edge_low) != '0);

  always_ff @(posedge clk) begin
    i3_word     <= i2_word;
    i3_last     <= i2_last;
    i3_data     <= i2_word_data;
    i3_overflow <= i2_overflow;
  end

  // Data RAM, read by jobs and written by installs
  assign ram_en   = (read_issue && (job_word <= LastWord)) || i3_valid;
  assign ram_we   = i3_valid;
  assign ram_addr = job_base + DATA_ADDR_W'(i3_valid ? i3_word : job_word);

  pgn_ram_sp #(
      .WORDS(DATA_WORDS),
      .WIDTH(WORD_W),
      .OUTPUT_REG(1'b1)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(i3_data),
      .rdata(ram_rdata)
  );

  // Saturation flag of each edge word
  pgn_ram_sp #(
      .WORDS(DATA_WORDS),
      .WIDTH(1),
      .OUTPUT_REG(1'b1)
  ) u_overflow (
      .clk(clk),
      .rst_n(rst_n),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(i3_overflow),
      .rdata(overflow_rdata)
  );

endmodule
