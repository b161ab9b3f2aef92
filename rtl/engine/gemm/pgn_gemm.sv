// GEMM unit

module pgn_gemm
  import pgn_pkg::*;
#(
    // The parameters take the package's names and default to its values
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TREES = pgn_pkg::NUM_TREES,
    parameter int unsigned MACS_PER_TREE = pgn_pkg::MACS_PER_TREE
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                     clk,
    input  logic                     rst_n,
           pgn_pass_if.unit          ctrl,
           pgn_fbuf_if.client        in_rd,
           pgn_fbuf_if.client        out_wr,
           pgn_fbuf_if.client        gvec_rd,
           pgn_fbuf_if.client        gvec_wr,
           pgn_stage_if.writer       stage,
           pgn_wtile_if.engine       wtile,
    output logic               [9:0] mac_count
);

  // Datapath widths
  localparam int unsigned RowWidth = MACS_PER_TREE * DATA_W;
  localparam int unsigned SumWidth = PROD_W + $clog2(MACS_PER_TREE);
  localparam int unsigned KStepW = $clog2(MAX_WPN);
  localparam int unsigned AccWidth = SumWidth + KStepW + NODE_W;
  localparam int unsigned InvFracBits = 14;
  localparam int unsigned ScaleWidth = InvFracBits + 1;
  localparam int unsigned ScaledWidth = AccWidth + ScaleWidth;
  localparam int unsigned ShiftWidth = $clog2(ScaledWidth);
  localparam int unsigned GroupCountW = CHUNK_IDX_W + 1;
  localparam int unsigned KStepCountW = KStepW + 1;
  localparam int unsigned TileCountW = $clog2(MAX_CHUNKS * MAX_WPN + 1);
  localparam int unsigned MacCountW = 10;
  localparam int unsigned LoadWidth = DATA_W + GEMM_ACC_MAX_SHIFT;
  localparam int unsigned LoadShiftW = $clog2(GEMM_ACC_MAX_SHIFT + 1);
  localparam logic [ScaleWidth-1:0] UnitScale = ScaleWidth'(1) << InvFracBits;

  // Pipeline stages, counted in cycles after the feature read is accepted, and for feature
  // memory reads from the data stage on after the word returns
  localparam int unsigned StageData = FBUF_LATENCY;
  localparam int unsigned StageMultiply = StageData + 1;
  localparam int unsigned StageRead = StageMultiply + 2;
  localparam int unsigned StageAccumulate = StageRead + 2;
  localparam int unsigned StageResult = StageMultiply + 5;
  localparam int unsigned StageOut = StageResult + 5;

  // Feature reads the memory can hold between acceptance and response
  localparam int unsigned ReadsInFlight = 4;

  // Output queue, deep enough to cover the credit loop at one chunk a cycle
  localparam int unsigned OutCredits = 20;
  localparam int unsigned OutCreditW = $clog2(OutCredits + 1);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_PRELOAD,
    STATE_RUN,
    STATE_DRAIN
  } state_e;

  typedef struct packed {
    logic [NODE_W-1:0]      row;
    logic                   graph;
    logic [KStepW-1:0]      kstep;
    logic [CHUNK_IDX_W-1:0] group;
    logic [NODE_W-1:0]      acc_index;
    logic                   fresh;
    logic                   emit;
    logic                   first_of_tile;
    logic                   group_last;
    logic                   load;
  } item_t;

  // The entry holds the node rather than the address, so the queue stays in flops
  typedef struct packed {
    logic [NODE_W-1:0]      node;
    logic                   graph;
    logic [CHUNK_IDX_W-1:0] group;
    logic                   group_last;
    logic [CHUNK_W-1:0]     chunk;
  } out_entry_t;

  localparam int unsigned OutEntryWidth = $bits(out_entry_t);

  // RNE(2^14 / count), evaluated for constants only. Rounding half up is the
  // same here because no count up to 64 divides 2^15 into an odd quotient.
  function automatic logic [ScaleWidth-1:0] inverse(input int unsigned count);
    return ScaleWidth'(((2 ** (InvFracBits + 1)) / count + 1) / 2);
  endfunction

  // Pass, latched at start
  state_e state;
  logic [FEAT_ADDR_W-1:0] pass_in_base;
  logic [FEAT_ADDR_W-1:0] pass_out_base;
  logic [2:0] pass_wpn;
  logic [NODE_COUNT_W-1:0] pass_nodes;
  logic [NODE_COUNT_W-1:0] pass_split;
  logic [GRAPHS_PER_WAVE-1:0] pass_live;
  logic [TILE_W-1:0] pass_tile_base;
  logic [7:0] pass_in_width;
  logic [7:0] pass_out_width;
  logic [5:0] pass_shift;
  pool_e pass_pool;
  logic pass_gvec;
  logic pass_gvec_buf;
  logic pass_stage;
  logic pass_stage_only;
  logic pass_acc;

  // Pass, derived in the setup cycle
  logic [GroupCountW-1:0] groups;
  logic [CHUNK_IDX_W-1:0] last_group;
  logic [KStepW-1:0] last_kstep;
  logic [GroupCountW-1:0] in_chunks;
  logic [TileCountW-1:0] tile_count;
  logic [NODE_W-1:0] graph_first[GRAPHS_PER_WAVE];
  logic [NODE_W-1:0] graph_last[GRAPHS_PER_WAVE];
  logic [ScaleWidth-1:0] graph_inverse[GRAPHS_PER_WAVE];
  logic [NODE_W-1:0] row_first;
  logic [NODE_W-1:0] row_last;
  logic pooling;
  logic mean;
  logic to_gvec;
  logic [ShiftWidth-1:0] total_shift;

  // Setup values
  logic [NODE_COUNT_W-1:0] setup_count[GRAPHS_PER_WAVE];
  logic [GRAPHS_PER_WAVE-1:0] setup_live;
  logic [NODE_W-1:0] setup_first[GRAPHS_PER_WAVE];
  logic [NODE_W-1:0] setup_last[GRAPHS_PER_WAVE];
  logic [GroupCountW-1:0] setup_groups;
  logic [KStepCountW-1:0] setup_ksteps;
  logic [6:0] setup_shift;

  // Issue
  logic [NODE_W-1:0] row;
  logic loading;
  logic [KStepW-1:0] kstep;
  logic [CHUNK_IDX_W-1:0] group;
  logic [TileCountW-1:0] tile;
  logic row_graph;
  logic row_is_last;
  logic kstep_is_first;
  logic kstep_is_last;
  logic first_of_graph;
  logic last_of_graph;
  item_t issue_item;
  logic tile_ready;
  logic [GroupCountW-1:0] kstep_chunks;
  logic upstream_ready;
  logic issue_valid;
  logic accept;
  logic [FEAT_ADDR_W-1:0] row_offset;
  logic [FEAT_ADDR_W-1:0] read_base;
  logic [FEAT_ADDR_W-1:0] read_word;
  logic [5:0] kstep_lanes;
  logic [4:0] group_lanes;

  // Graph vector preload
  logic [NODE_W-1:0] preload_row;
  logic [KStepW-1:0] preload_kstep;
  logic preload_issued;
  logic [NODE_W-1:0] fill_row;
  logic [KStepW-1:0] fill_kstep;
  logic [RowWidth-1:0] gvec_words[GRAPHS_PER_WAVE][MAX_WPN];

  // Pipeline
  logic [StageOut:1] stage_valid;
  item_t [StageOut:1] stage_item;
  logic [MACS_PER_TREE-1:0] issue_mask;
  logic [StageData:1][MACS_PER_TREE-1:0] stage_mask;
  logic read_push;
  logic read_waiting;
  item_t read_item;
  logic [MACS_PER_TREE-1:0] read_mask;
  logic data_valid;
  item_t data_item;
  logic [MACS_PER_TREE-1:0] data_mask;
  logic [RowWidth-1:0] feature_word;
  logic signed [DATA_W-1:0] features[MACS_PER_TREE];
  logic [NUM_TREES-1:0][RowWidth-1:0] weight_rows;
  logic signed [DATA_W-1:0] weights[NUM_TREES][MACS_PER_TREE];
  logic signed [SumWidth-1:0] sums[NUM_TREES];
  logic [AccWidth+1:0] emitted[NUM_TREES];
  logic [CHUNK_W-1:0] old_chunk;
  logic [StageAccumulate-1:StageMultiply][CHUNK_W-1:0] old_values;
  logic [NUM_TREES-1:0] old_enable;
  logic signed [LoadWidth-1:0] aligned[NUM_TREES];
  logic [ScaleWidth-1:0] result_scale;
  logic [NUM_TREES-1:0] lane_enable;
  logic signed [DATA_W-1:0] lane_value[NUM_TREES];
  logic [NUM_TREES-1:0] lane_overflow;
  logic [CHUNK_W-1:0] out_chunk;
  logic tiles_clear;
  logic tiles_enable;
  logic tile_advance;
  logic [TileCountW-1:0] tiles_received;

  // Output
  out_entry_t push_entry;
  logic push;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  out_entry_t head;
  logic head_valid;
  logic head_ready;
  logic head_written;
  logic head_staged;
  logic write_taken;
  logic stage_taken;
  logic pop;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OutCreditW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic credit_available;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OutCreditW-1:0] credit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GroupCountW-1:0] groups_written;
  logic last_write;
  logic done;
  logic [GRAPHS_PER_WAVE-1:0] overflow;

  // Port signals, kept as signals for the checker
  logic start;
  logic busy;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic preloading;
  logic in_rsp_expected;
  logic in_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acc_valid;
  logic [NODE_W-1:0] acc_index;
  logic in_req_valid;
  logic in_req_ready;
  logic gvec_req_ready;
  logic gvec_rsp_valid;
  logic out_req_ready;
  logic gvec_out_req_ready;
  logic [FEAT_ADDR_W-1:0] in_req_addr;
  logic gvec_req_valid;
  logic [FEAT_ADDR_W-1:0] gvec_req_addr;
  logic out_req_valid;
  logic gvec_out_req_valid;
  logic [FEAT_ADDR_W-1:0] out_req_addr;
  logic [1:0] out_req_half;
  logic [WORD_W-1:0] out_req_wdata;
  logic [1:0] in_req_half;

  assign start              = ctrl.start;
  assign in_req_ready       = in_rd.req_ready;
  assign in_rsp_valid       = in_rd.rsp_valid;
  assign gvec_req_ready     = gvec_rd.req_ready;
  assign gvec_rsp_valid     = gvec_rd.rsp_valid;
  assign out_req_ready      = out_wr.req_ready;
  assign gvec_out_req_ready = gvec_wr.req_ready;

  // Latch the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_in_base    <= '0;
      pass_out_base   <= '0;
      pass_wpn        <= '0;
      pass_nodes      <= '0;
      pass_split      <= '0;
      pass_live       <= '0;
      pass_tile_base  <= '0;
      pass_in_width   <= '0;
      pass_out_width  <= '0;
      pass_shift      <= '0;
      pass_pool       <= POOL_NONE;
      pass_gvec       <= 1'b0;
      pass_gvec_buf   <= 1'b0;
      pass_stage      <= 1'b0;
      pass_stage_only <= 1'b0;
      pass_acc        <= 1'b0;
    end else if (state == STATE_IDLE && start) begin
      pass_in_base    <= ctrl.ctx.gemm_in_base;
      pass_out_base   <= ctrl.ctx.gemm_out_base;
      pass_wpn        <= ctrl.ctx.wpn;
      pass_nodes      <= ctrl.ctx.num_nodes;
      pass_split      <= ctrl.ctx.split;
      pass_live       <= ctrl.ctx.graph_live;
      pass_tile_base  <= ctrl.ctx.image_tile + ctrl.ctx.pass.weight_tile;
      pass_in_width   <= ctrl.ctx.pass.in_width;
      pass_out_width  <= ctrl.ctx.pass.out_width;
      pass_shift      <= ctrl.ctx.pass.gemm_shift;
      pass_pool       <= ctrl.ctx.pass.pool;
      pass_gvec       <= ctrl.ctx.pass.gemm_in_gvec;
      pass_gvec_buf   <= ctrl.ctx.gvec_buf;
      pass_stage      <= pass_staged(ctrl.ctx);
      pass_stage_only <= pass_in_place(ctrl.ctx);
      pass_acc        <= ctrl.ctx.pass.gemm_acc;
    end
  end

  // Derive the loop bounds and the rows of each graph
  assign setup_groups   = GroupCountW'((9'(pass_out_width) + 9'd15) >> 4);
  assign setup_ksteps   = KStepCountW'((9'(pass_in_width) + 9'd31) >> 5);
  assign setup_count[0] = pass_split;
  assign setup_count[1] = pass_nodes - pass_split;
  assign setup_shift    = 7'(pass_shift) + 7'(InvFracBits);

  always_comb begin
    for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      setup_live[graph] = pass_live[graph] && (setup_count[graph] != '0);
    end
    if (pass_gvec) begin
      setup_first[0] = '0;
      setup_last[0]  = '0;
      setup_first[1] = NODE_W'(1);
      setup_last[1]  = NODE_W'(1);
    end else begin
      setup_first[0] = '0;
      setup_last[0]  = NODE_W'(pass_split - 1'b1);
      setup_first[1] = NODE_W'(pass_split);
      setup_last[1]  = NODE_W'(pass_nodes - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups      <= '0;
      last_group  <= '0;
      last_kstep  <= '0;
      in_chunks   <= '0;
      tile_count  <= '0;
      row_first   <= '0;
      row_last    <= '0;
      pooling     <= 1'b0;
      mean        <= 1'b0;
      to_gvec     <= 1'b0;
      total_shift <= '0;
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        graph_first[graph] <= '0;
        graph_last[graph]  <= '0;
      end
    end else if (state == STATE_SETUP) begin
      groups <= setup_groups;
      last_group <= CHUNK_IDX_W'(setup_groups - 1'b1);
      last_kstep <= KStepW'(setup_ksteps - 1'b1);
      in_chunks <= GroupCountW'((9'(pass_in_width) + 9'd15) >> 4);
      tile_count <= TileCountW'(setup_groups) * TileCountW'(setup_ksteps);
      row_first <= setup_live[0] ? setup_first[0] : setup_first[1];
      row_last <= setup_live[1] ? setup_last[1] : setup_last[0];
      pooling <= pass_pool != POOL_NONE;
      mean <= pass_pool == POOL_MEAN;
      to_gvec <= pass_gvec || (pass_pool != POOL_NONE);
      total_shift <= (setup_shift > 7'(ScaledWidth - 1)) ? ShiftWidth'(ScaledWidth - 1) :
          ShiftWidth'(setup_shift);
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        graph_first[graph] <= setup_first[graph];
        graph_last[graph]  <= setup_last[graph];
      end
    end
  end

  // Look up inv(n) of each graph's node count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        graph_inverse[graph] <= UnitScale;
      end
    end else if (state == STATE_SETUP) begin
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        graph_inverse[graph] <= UnitScale;
        for (int count = 1; count <= MAX_NODES; count++) begin
          if (setup_count[graph] == NODE_COUNT_W'(count)) begin
            graph_inverse[graph] <= inverse(count);
          end
        end
      end
    end
  end

  // Sequence the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (start) begin
            state <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          if (setup_live == '0) begin
            state <= STATE_IDLE;
          end else if (pass_gvec) begin
            state <= STATE_PRELOAD;
          end else begin
            state <= STATE_RUN;
          end
        end
        STATE_PRELOAD: begin
          if (gvec_rsp_valid && fill_row == row_last && fill_kstep == last_kstep) begin
            state <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (accept && issue_item.group_last && group == last_group) begin
            state <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (last_write) begin
            state <= STATE_IDLE;
          end
        end
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // Read each live graph vector once, because outputs may overwrite it
  assign gvec_req_valid = (state == STATE_PRELOAD) && !preload_issued;
  assign gvec_req_addr  = FEAT_ADDR_W'({pass_gvec_buf, preload_row[0], preload_kstep});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preload_issued <= 1'b0;
      preload_row    <= '0;
      preload_kstep  <= '0;
      fill_row       <= '0;
      fill_kstep     <= '0;
    end else if (state == STATE_SETUP) begin
      preload_issued <= 1'b0;
      preload_row    <= setup_live[0] ? setup_first[0] : setup_first[1];
      preload_kstep  <= '0;
      fill_row       <= setup_live[0] ? setup_first[0] : setup_first[1];
      fill_kstep     <= '0;
    end else begin
      if (gvec_req_valid && gvec_req_ready) begin
        if (preload_kstep == last_kstep) begin
          preload_kstep <= '0;
          preload_row   <= preload_row + 1'b1;
          if (preload_row == row_last) begin
            preload_issued <= 1'b1;
          end
        end else begin
          preload_kstep <= preload_kstep + 1'b1;
        end
      end
      if (gvec_rsp_valid) begin
        if (fill_kstep == last_kstep) begin
          fill_kstep <= '0;
          fill_row   <= fill_row + 1'b1;
        end else begin
          fill_kstep <= fill_kstep + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gvec_rsp_valid) begin
      gvec_words[fill_row[0]][fill_kstep] <= gvec_rd.rsp_data[RowWidth-1:0];
    end
  end

  // Describe the item at the issue counters
  assign row_graph      = pass_gvec ? row[0] : (NODE_COUNT_W'(row) >= pass_split);
  assign row_is_last    = row == row_last;
  assign kstep_is_first = kstep == '0;
  assign kstep_is_last  = kstep == last_kstep;
  assign first_of_graph = row == graph_first[row_graph];
  assign last_of_graph  = row == graph_last[row_graph];
  assign row_offset     = FEAT_ADDR_W'(row) * FEAT_ADDR_W'(pass_wpn);

  // In an accumulating pass each column group starts with one load item a row, which
  // reads the row's old output chunk and writes its accumulator in place of the first
  // k-step
  always_comb begin
    issue_item.row           = row;
    issue_item.graph         = row_graph;
    issue_item.kstep         = kstep;
    issue_item.group         = group;
    issue_item.acc_index     = pooling ? NODE_W'(row_graph) : row;
    issue_item.fresh         = loading ||
        (kstep_is_first && !pass_acc && (!pooling || first_of_graph));
    issue_item.emit          = !loading && kstep_is_last && (!pooling || last_of_graph);
    issue_item.first_of_tile = !loading && (row == row_first);
    issue_item.group_last    = !loading && kstep_is_last && row_is_last;
    issue_item.load          = loading;
  end

  // Rows of k-step c read chunks 2c and 2c + 1, which a pass still running before this one
  // may be writing. Rows that emit also wait until that pass is over, because it may still
  // read the output region.
  assign kstep_chunks = ({1'b0, kstep, 1'b1} + 1'b1 < in_chunks) ? {1'b0, kstep, 1'b1} + 1'b1 :
      in_chunks;
  // A load item of group g waits until that pass has written chunk g, in case it writes
  // the output region.
  assign upstream_ready = loading ? (ctrl.upstream_chunks > GroupCountW'(group)) :
      (ctrl.upstream_chunks >= kstep_chunks) &&
      (!issue_item.emit || (ctrl.upstream_chunks == GroupCountW'(MAX_CHUNKS)));

  // Issue one row a cycle once its tile and input are in and its output has room
  assign tile_ready = tiles_received > tile;
  assign issue_valid = (state == STATE_RUN) && (loading || tile_ready) && upstream_ready &&
      (!issue_item.emit || credit_available);
  assign in_req_valid = issue_valid && !pass_gvec;
  assign read_base = loading ? pass_out_base : pass_in_base;
  assign read_word = loading ? FEAT_ADDR_W'(group[CHUNK_IDX_W-1:1]) : FEAT_ADDR_W'(kstep);
  assign in_req_addr = read_base + row_offset + read_word;
  assign in_req_half = !loading ? 2'b11 : group[0] ? 2'b10 : 2'b01;
  assign accept = issue_valid && (pass_gvec || in_req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row     <= '0;
      loading <= 1'b0;
      kstep   <= '0;
      group   <= '0;
      tile    <= '0;
    end else if (state == STATE_SETUP) begin
      row     <= setup_live[0] ? setup_first[0] : setup_first[1];
      loading <= pass_acc;
      kstep   <= '0;
      group   <= '0;
      tile    <= '0;
    end else if (accept) begin
      if (row_is_last) begin
        row <= row_first;
        if (loading) begin
          loading <= 1'b0;
        end else begin
          tile <= tile + 1'b1;
          if (kstep_is_last) begin
            kstep   <= '0;
            group   <= group + 1'b1;
            loading <= pass_acc;
          end else begin
            kstep <= kstep + 1'b1;
          end
        end
      end else begin
        row <= row + 1'b1;
      end
    end
  end

  // Count the useful MACs of each accepted row
  assign kstep_lanes = (pass_in_width - {kstep, 5'd0} >= 8'd32) ? 6'd32 :
      6'(pass_in_width - {kstep, 5'd0});
  assign group_lanes = (pass_out_width - {group, 4'd0} >= 8'd16) ? 5'd16 :
      5'(pass_out_width - {group, 4'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_count <= '0;
    end else if (accept && !loading) begin
      mac_count <= MacCountW'(kstep_lanes) * MacCountW'(group_lanes);
    end else begin
      mac_count <= '0;
    end
  end

  // Carry each item down the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {
        stage_valid[StageOut-1:StageData+1], data_valid, stage_valid[StageData-1:1], accept && pass_gvec
      };
    end
  end

  always_ff @(posedge clk) begin
    stage_item <= {stage_item[StageOut-1:StageData+1], data_item, stage_item[StageData-1:1], issue_item};
  end

  // Features at and beyond in_width read as zero, since a region may hold stale chunks
  // there, and a load item feeds the trees nothing
  always_comb begin
    for (int lane = 0; lane < MACS_PER_TREE; lane++) begin
      issue_mask[lane] = !loading && (6'(lane) < kstep_lanes);
    end
  end

  always_ff @(posedge clk) begin
    stage_mask <= {stage_mask[StageData-1:1], issue_mask};
  end

  // Hold each row read from the feature memory until its word returns, which takes a
  // varying number of cycles when other ports contend
  assign read_push = accept && !pass_gvec;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(item_t) + MACS_PER_TREE),
      .DEPTH(ReadsInFlight)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_push),
      .in_ready(),
      .in_data({issue_item, issue_mask}),
      .out_valid(read_waiting),
      .out_ready(in_rsp_valid),
      .out_data({read_item, read_mask}),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start the data stage from the returning word, or on time from the graph vectors
  assign data_valid = pass_gvec ? stage_valid[StageData] : in_rsp_valid;
  assign data_item = pass_gvec ? stage_item[StageData] : read_item;
  assign data_mask = pass_gvec ? stage_mask[StageData] : read_mask;

  // Select the feature word, which each tree registers
  assign in_rsp_expected = read_waiting;
  assign preloading = state == STATE_PRELOAD;
  assign feature_word = pass_gvec ? gvec_words[data_item.graph][data_item.kstep] :
      in_rd.rsp_data[RowWidth-1:0];

  for (genvar lane = 0; lane < MACS_PER_TREE; lane++) begin : g_feature
    assign features[lane] = data_mask[lane] ? feature_word[lane*DATA_W+:DATA_W] : '0;
  end

  // Weight tiles
  assign tiles_clear  = (state == STATE_IDLE) && start;
  assign tiles_enable = (state == STATE_PRELOAD) || (state == STATE_RUN);
  assign tile_advance = data_valid && data_item.first_of_tile;

  pgn_gemm_tiles #(
      .NUM_TREES    (NUM_TREES),
      .MACS_PER_TREE(MACS_PER_TREE),
      .COUNT_W      (TileCountW)
  ) u_tiles (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (tiles_clear),
      .enable    (tiles_enable),
      .tile_base (pass_tile_base),
      .tile_count(tile_count),
      .wtile     (wtile),
      .advance   (tile_advance),
      .received  (tiles_received),
      .weights   (weight_rows)
  );

  // Reduction trees
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    for (genvar lane = 0; lane < MACS_PER_TREE; lane++) begin : g_weight
      assign weights[tree][lane] = weight_rows[tree][lane*DATA_W+:DATA_W];
    end

    pgn_gemm_tree #(
        .MACS_PER_TREE(MACS_PER_TREE)
    ) u_tree (
        .clk     (clk),
        .features(features),
        .weights (weights[tree]),
        .sum     (sums[tree])
    );
  end

  // Take a load item's old chunk from its half of the word and carry it to the
  // accumulate stage
  assign old_chunk = data_item.group[0] ? in_rd.rsp_data[WORD_W-1:CHUNK_W] :
      in_rd.rsp_data[CHUNK_W-1:0];

  always_ff @(posedge clk) begin
    if (data_valid && data_item.load) begin
      old_values[StageMultiply] <= old_chunk;
    end
    for (int index = StageMultiply + 1; index < StageAccumulate; index++) begin
      old_values[index] <= old_values[index-1];
    end
  end

  // Align each lane to the accumulator, from zero at and beyond the output width
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_align
    assign old_enable[tree] = ({1'b0, stage_item[StageAccumulate-1].group, 4'(tree)} <
                               pass_out_width);

    always_ff @(posedge clk) begin
      aligned[tree] <= !old_enable[tree] ? '0 :
          LoadWidth'($signed(old_values[StageAccumulate-1][tree*DATA_W+:DATA_W])) <<<
          pass_shift[LoadShiftW-1:0];
    end
  end

  // Accumulators
  assign acc_valid = stage_valid[StageRead];
  assign acc_index = stage_item[StageRead].acc_index;

  pgn_gemm_acc #(
      .NUM_TREES (NUM_TREES),
      .SUM_WIDTH (SumWidth),
      .ACC_WIDTH (AccWidth),
      .LOAD_WIDTH(LoadWidth)
  ) u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_valid(acc_valid),
      .read_index(acc_index),
      .read_fresh(stage_item[StageRead].fresh),
      .read_write(!stage_item[StageRead].emit),
      .read_load (stage_item[StageRead].load),
      .sums      (sums),
      .loads     (aligned),
      .emitted   (emitted)
  );

  // Round each lane, zeroing lanes at and beyond the output width
  assign result_scale = mean ? graph_inverse[stage_item[StageResult-1].graph] : UnitScale;

  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_round
    assign lane_enable[tree] = ({1'b0, stage_item[StageOut].group, 4'(tree)} < pass_out_width);

    pgn_gemm_round #(
        .ACC_WIDTH  (AccWidth),
        .SCALE_WIDTH(ScaleWidth),
        .MIN_SHIFT  (InvFracBits)
    ) u_round (
        .clk     (clk),
        .acc     (emitted[tree]),
        .scale   (result_scale),
        .shift   (total_shift),
        .enable  (lane_enable[tree]),
        .value   (lane_value[tree]),
        .overflow(lane_overflow[tree])
    );
  end

  always_comb begin
    out_chunk = '0;
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      out_chunk[tree*DATA_W+:DATA_W] = lane_value[tree];
    end
  end

  // Queue the chunks. The rounding lanes end in logic, and the queue
  // registers their chunk.
  assign push                  = stage_valid[StageOut] && stage_item[StageOut].emit;
  assign push_entry.node       = stage_item[StageOut].row;
  assign push_entry.graph      = stage_item[StageOut].graph;
  assign push_entry.group      = stage_item[StageOut].group;
  assign push_entry.group_last = stage_item[StageOut].group_last;
  assign push_entry.chunk      = out_chunk;

  pgn_fifo #(
      .WIDTH(OutEntryWidth),
      .DEPTH(OutCredits)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (queue_count)
  );

  // A row that emits takes its queue entry when it is issued
  pgn_credit #(
      .CREDITS(OutCredits)
  ) u_out_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (accept && issue_item.emit),
      .give     (pop),
      .available(credit_available),
      .count    (credit_count)
  );

  // Write the chunks. In a staged pass each chunk also goes to the scatter's staging
  // buffer, and the two writes complete in either order. The output region is still
  // written, because a later pass may read it, except in an in-place pass, where the
  // update writes it from the staged chunk.
  assign out_req_valid = head_valid && !to_gvec && !head_written && !pass_stage_only;
  assign gvec_out_req_valid = head_valid && to_gvec;
  assign out_req_addr       = to_gvec ?
      FEAT_ADDR_W'({pass_gvec_buf, head.graph, head.group[CHUNK_IDX_W-1:1]}) :
      pass_out_base + FEAT_ADDR_W'(head.node) * FEAT_ADDR_W'(pass_wpn) +
      FEAT_ADDR_W'(head.group[CHUNK_IDX_W-1:1]);
  assign out_req_half = head.group[0] ? 2'b10 : 2'b01;
  assign out_req_wdata = {head.chunk, head.chunk};
  assign write_taken = to_gvec ? gvec_out_req_ready :
      (head_written || out_req_ready || pass_stage_only);
  // Use the staging buffer's ready only with a write request, because it compares the
  // head's group, which is unknown while the queue is empty
  assign stage_taken = !stage.wr_valid || stage.wr_ready;
  assign head_ready = write_taken && stage_taken;
  assign pop = head_valid && head_ready;

  assign stage.wr_valid = head_valid && pass_stage && !head_staged;
  assign stage.wr_node = head.node;
  assign stage.wr_chunk = head.group;
  assign stage.wr_last = head.group_last;
  assign stage.wr_data = head.chunk;

  always_ff @(posedge clk) begin
    if (!rst_n || pop) begin
      head_written <= 1'b0;
      head_staged  <= 1'b0;
    end else begin
      if (out_req_valid && out_req_ready) head_written <= 1'b1;
      if (stage.wr_valid && stage.wr_ready) head_staged <= 1'b1;
    end
  end
  assign last_write = pop && head.group_last && (groups_written + 1'b1 == groups);

  // Count the column groups written and finish the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_written <= '0;
      done           <= 1'b0;
    end else if (state == STATE_IDLE && start) begin
      groups_written <= '0;
      done           <= 1'b0;
    end else if (state == STATE_SETUP && setup_live == '0) begin
      groups_written <= setup_groups;
      done           <= 1'b1;
    end else begin
      if (pop && head.group_last) begin
        groups_written <= groups_written + 1'b1;
      end
      done <= last_write;
    end
  end

  // Flag saturation on the row's graph
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
    end else if (state == STATE_IDLE && start) begin
      overflow <= '0;
    end else if (push && (lane_overflow != '0)) begin
      overflow[stage_item[StageOut].graph] <= 1'b1;
    end
  end

  // Ports
  assign busy              = state != STATE_IDLE;
  assign ctrl.busy         = busy;
  assign ctrl.done         = done;
  assign ctrl.chunks_done  = groups_written;
  assign ctrl.chunks_written = groups_written;
  assign ctrl.overflow     = overflow;

  assign in_rd.req_valid   = in_req_valid;
  assign in_rd.req_write   = 1'b0;
  assign in_rd.req_addr    = in_req_addr;
  assign in_rd.req_half    = in_req_half;
  assign in_rd.req_wdata   = '0;

  assign gvec_rd.req_valid = gvec_req_valid;
  assign gvec_rd.req_write = 1'b0;
  assign gvec_rd.req_addr  = gvec_req_addr;
  assign gvec_rd.req_half  = 2'b11;
  assign gvec_rd.req_wdata = '0;

  assign out_wr.req_valid  = out_req_valid;
  assign out_wr.req_write  = 1'b1;
  assign out_wr.req_addr   = out_req_addr;
  assign out_wr.req_half   = out_req_half;
  assign out_wr.req_wdata  = out_req_wdata;

  assign gvec_wr.req_valid = gvec_out_req_valid;
  assign gvec_wr.req_write = 1'b1;
  assign gvec_wr.req_addr  = out_req_addr;
  assign gvec_wr.req_half  = out_req_half;
  assign gvec_wr.req_wdata = out_req_wdata;

endmodule
