// GEMM datapath

module pgn_gemm_pipe
  import pgn_pkg::*;
  import pgn_gemm_pkg::*;
#(
    // The parameters take the package's names and default to its values
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TREES     = pgn_pkg::NUM_TREES,
    parameter int unsigned MACS_PER_TREE = pgn_pkg::MACS_PER_TREE,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned TILE_COUNT_W  = 8,
    parameter int unsigned SCALE_W       = 15,
    parameter int unsigned SHIFT_W       = 7
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Pass
    input  logic                                                  pass_gvec,
    input  logic               [                             7:0] pass_out_width,
    input  logic               [$clog2(GEMM_ACC_MAX_SHIFT+1)-1:0] load_shift,
    input  logic               [                      TILE_W-1:0] pass_tile_base,
    input  logic               [                TILE_COUNT_W-1:0] tile_count,
    input  logic                                                  mean,
    input  logic               [                     SCALE_W-1:0] graph_inverse [GRAPHS_PER_WAVE],
    input  logic               [                     SHIFT_W-1:0] total_shift,
    input  logic                                                  tiles_clear,
    input  logic                                                  tiles_enable,
    // Issued row
    input  gemm_item_t                                            issue_item,
    input  logic               [               MACS_PER_TREE-1:0] issue_mask,
    input  logic                                                  accept,
    // Feature words and graph vectors
    input  logic                                                  in_rsp_valid,
    input  logic               [                      WORD_W-1:0] in_rsp_data,
    output logic                                                  read_waiting,
    input  logic                                                  gvec_rsp_valid,
    input  logic               [                      WORD_W-1:0] gvec_rsp_data,
    input  logic                                                  fill_graph,
    input  logic               [                GEMM_KSTEP_W-1:0] fill_kstep,
    // Weight tiles
           pgn_wtile_if.engine                                    wtile,
    output logic               [                TILE_COUNT_W-1:0] tiles_received,
    // Accumulator read, seen by the checker
    output logic                                                  acc_valid,
    output logic               [                      NODE_W-1:0] acc_index,
    // Finished chunks
    output logic                                                  push,
    output gemm_out_entry_t                                       push_entry,
    output logic                                                  push_overflow
);

  // Datapath widths
  localparam int unsigned RowWidth = MACS_PER_TREE * DATA_W;
  localparam int unsigned SumWidth = PROD_W + $clog2(MACS_PER_TREE);
  localparam int unsigned AccWidth = SumWidth + GEMM_KSTEP_W + NODE_W;
  localparam int unsigned InvFracBits = 14;
  localparam int unsigned LoadWidth = DATA_W + GEMM_ACC_MAX_SHIFT;
  localparam logic [SCALE_W-1:0] UnitScale = SCALE_W'(1) << InvFracBits;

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

  logic [RowWidth-1:0] gvec_words[GRAPHS_PER_WAVE][MAX_WPN];
  logic [StageOut:1] stage_valid;
  gemm_item_t [StageOut:1] stage_item;
  logic [StageData:1][MACS_PER_TREE-1:0] stage_mask;
  logic read_push;
  gemm_item_t read_item;
  logic [MACS_PER_TREE-1:0] read_mask;
  logic data_valid;
  gemm_item_t data_item;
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
  logic [SCALE_W-1:0] result_scale;
  logic [NUM_TREES-1:0] lane_enable;
  logic signed [DATA_W-1:0] lane_value[NUM_TREES];
  logic [NUM_TREES-1:0] lane_overflow;
  logic [CHUNK_W-1:0] out_chunk;
  logic tile_advance;

  // Keep the graph vectors that the preload reads
  always_ff @(posedge clk) begin
    if (gvec_rsp_valid) begin
      gvec_words[fill_graph][fill_kstep] <= gvec_rsp_data[RowWidth-1:0];
    end
  end

  // Carry each item down the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {
        stage_valid[StageOut-1:StageData+1],
        data_valid,
        stage_valid[StageData-1:1],
        accept && pass_gvec
      };
    end
  end

  always_ff @(posedge clk) begin
    stage_item <= {
      stage_item[StageOut-1:StageData+1], data_item, stage_item[StageData-1:1], issue_item
    };
  end

  always_ff @(posedge clk) begin
    stage_mask <= {stage_mask[StageData-1:1], issue_mask};
  end

  // Hold each row read from the feature memory until its word returns, which takes a
  // varying number of cycles when other ports contend
  assign read_push = accept && !pass_gvec;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(gemm_item_t) + MACS_PER_TREE),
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
  assign feature_word = pass_gvec ? gvec_words[data_item.graph][data_item.kstep] :
      in_rsp_data[RowWidth-1:0];

  for (genvar lane = 0; lane < MACS_PER_TREE; lane++) begin : g_feature
    assign features[lane] = data_mask[lane] ? feature_word[lane*DATA_W+:DATA_W] : '0;
  end

  // Weight tiles
  assign tile_advance = data_valid && data_item.first_of_tile;

  pgn_gemm_tiles #(
      .NUM_TREES    (NUM_TREES),
      .MACS_PER_TREE(MACS_PER_TREE),
      .COUNT_W      (TILE_COUNT_W)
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
  assign old_chunk = data_item.group[0] ? in_rsp_data[WORD_W-1:CHUNK_W] : in_rsp_data[CHUNK_W-1:0];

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
          LoadWidth'($signed(old_values[StageAccumulate-1][tree*DATA_W+:DATA_W])) <<< load_shift;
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
        .SCALE_WIDTH(SCALE_W),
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

  // Hand the chunk to the output queue, which registers it
  assign push                  = stage_valid[StageOut] && stage_item[StageOut].emit;
  assign push_entry.node       = stage_item[StageOut].row;
  assign push_entry.graph      = stage_item[StageOut].graph;
  assign push_entry.group      = stage_item[StageOut].group;
  assign push_entry.group_last = stage_item[StageOut].group_last;
  assign push_entry.chunk      = out_chunk;
  assign push_overflow         = lane_overflow != '0;

endmodule
