// GEMM unit

module pgn_gemm
  import pgn_pkg::*;
  import pgn_gemm_pkg::*;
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
  localparam int unsigned SumWidth = PROD_W + $clog2(MACS_PER_TREE);
  localparam int unsigned AccWidth = SumWidth + GEMM_KSTEP_W + NODE_W;
  localparam int unsigned InvFracBits = 14;
  localparam int unsigned ScaleWidth = InvFracBits + 1;
  localparam int unsigned ScaledWidth = AccWidth + ScaleWidth;
  localparam int unsigned ShiftWidth = $clog2(ScaledWidth);
  localparam int unsigned GroupCountW = CHUNK_IDX_W + 1;
  localparam int unsigned KStepCountW = GEMM_KSTEP_W + 1;
  localparam int unsigned LoadShiftW = $clog2(GEMM_ACC_MAX_SHIFT + 1);
  localparam int unsigned TileCountW = $clog2(MAX_CHUNKS * MAX_WPN + 1);
  localparam logic [ScaleWidth-1:0] UnitScale = ScaleWidth'(1) << InvFracBits;

  // Output queue, deep enough to cover the credit loop at one chunk a cycle
  localparam int unsigned OutCredits = 20;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_PRELOAD,
    STATE_RUN,
    STATE_DRAIN
  } state_e;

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
  logic [GEMM_KSTEP_W-1:0] last_kstep;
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
  logic [NODE_W-1:0] setup_row;

  // Issue. The checker and the testbench's probe read the loading and tile flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic loading;
  logic tile_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHUNK_IDX_W-1:0] group;
  gemm_item_t issue_item;
  logic [MACS_PER_TREE-1:0] issue_mask;
  logic accept;

  // Graph vector preload
  logic [NODE_W-1:0] preload_row;
  logic [GEMM_KSTEP_W-1:0] preload_kstep;
  logic preload_issued;
  logic [NODE_W-1:0] fill_row;
  logic [GEMM_KSTEP_W-1:0] fill_kstep;

  // Pipeline
  logic tiles_clear;
  logic tiles_enable;
  logic [TileCountW-1:0] tiles_received;

  // Output
  gemm_out_entry_t push_entry;
  logic push;
  logic push_overflow;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic credit_available;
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
  logic acc_valid;
  logic [NODE_W-1:0] acc_index;
  /* verilator lint_on UNUSEDSIGNAL */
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
      last_kstep <= GEMM_KSTEP_W'(setup_ksteps - 1'b1);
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

  assign setup_row = setup_live[0] ? setup_first[0] : setup_first[1];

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

  // Issue rows
  assign tiles_clear  = (state == STATE_IDLE) && start;
  assign tiles_enable = (state == STATE_PRELOAD) || (state == STATE_RUN);
  assign preloading   = state == STATE_PRELOAD;

  pgn_gemm_issue #(
      .MACS_PER_TREE(MACS_PER_TREE),
      .TILE_COUNT_W (TileCountW)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup           (state == STATE_SETUP),
      .run             (state == STATE_RUN),
      .pass_acc        (pass_acc),
      .pass_gvec       (pass_gvec),
      .pass_split      (pass_split),
      .pass_wpn        (pass_wpn),
      .pass_in_width   (pass_in_width),
      .pass_out_width  (pass_out_width),
      .pass_in_base    (pass_in_base),
      .pass_out_base   (pass_out_base),
      .setup_row       (setup_row),
      .row_first       (row_first),
      .row_last        (row_last),
      .graph_first     (graph_first),
      .graph_last      (graph_last),
      .last_kstep      (last_kstep),
      .in_chunks       (in_chunks),
      .pooling         (pooling),
      .upstream_chunks (ctrl.upstream_chunks),
      .tiles_received  (tiles_received),
      .credit_available(credit_available),
      .in_req_ready    (in_req_ready),
      .issue_item      (issue_item),
      .issue_mask      (issue_mask),
      .accept          (accept),
      .tile_ready      (tile_ready),
      .loading         (loading),
      .group           (group),
      .in_req_valid    (in_req_valid),
      .in_req_addr     (in_req_addr),
      .in_req_half     (in_req_half),
      .mac_count       (mac_count)
  );

  // Multiply, accumulate and round
  pgn_gemm_pipe #(
      .NUM_TREES    (NUM_TREES),
      .MACS_PER_TREE(MACS_PER_TREE),
      .TILE_COUNT_W (TileCountW),
      .SCALE_W      (ScaleWidth),
      .SHIFT_W      (ShiftWidth)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_gvec     (pass_gvec),
      .pass_out_width(pass_out_width),
      .load_shift    (pass_shift[LoadShiftW-1:0]),
      .pass_tile_base(pass_tile_base),
      .tile_count    (tile_count),
      .mean          (mean),
      .graph_inverse (graph_inverse),
      .total_shift   (total_shift),
      .tiles_clear   (tiles_clear),
      .tiles_enable  (tiles_enable),
      .issue_item    (issue_item),
      .issue_mask    (issue_mask),
      .accept        (accept),
      .in_rsp_valid  (in_rsp_valid),
      .in_rsp_data   (in_rd.rsp_data),
      .read_waiting  (in_rsp_expected),
      .gvec_rsp_valid(gvec_rsp_valid),
      .gvec_rsp_data (gvec_rd.rsp_data),
      .fill_graph    (fill_row[0]),
      .fill_kstep    (fill_kstep),
      .wtile         (wtile),
      .tiles_received(tiles_received),
      .acc_valid     (acc_valid),
      .acc_index     (acc_index),
      .push          (push),
      .push_entry    (push_entry),
      .push_overflow (push_overflow)
  );

  // Queue and write the chunks
  pgn_gemm_output #(
      .CREDITS(OutCredits)
  ) u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .pass_start        ((state == STATE_IDLE) && start),
      .pass_empty        ((state == STATE_SETUP) && (setup_live == '0)),
      .setup_groups      (setup_groups),
      .groups            (groups),
      .to_gvec           (to_gvec),
      .pass_stage        (pass_stage),
      .pass_stage_only   (pass_stage_only),
      .pass_gvec_buf     (pass_gvec_buf),
      .pass_out_base     (pass_out_base),
      .pass_wpn          (pass_wpn),
      .take              (accept && issue_item.emit),
      .credit_available  (credit_available),
      .push              (push),
      .push_entry        (push_entry),
      .push_overflow     (push_overflow),
      .push_ready        (push_ready),
      .out_req_valid     (out_req_valid),
      .out_req_ready     (out_req_ready),
      .gvec_out_req_valid(gvec_out_req_valid),
      .gvec_out_req_ready(gvec_out_req_ready),
      .out_req_addr      (out_req_addr),
      .out_req_half      (out_req_half),
      .out_req_wdata     (out_req_wdata),
      .stage             (stage),
      .groups_written    (groups_written),
      .last_write        (last_write),
      .done              (done),
      .overflow          (overflow)
  );

  // Ports
  assign busy                = state != STATE_IDLE;
  assign ctrl.busy           = busy;
  assign ctrl.done           = done;
  assign ctrl.chunks_done    = groups_written;
  assign ctrl.chunks_written = groups_written;
  assign ctrl.overflow       = overflow;

  assign in_rd.req_valid     = in_req_valid;
  assign in_rd.req_write     = 1'b0;
  assign in_rd.req_addr      = in_req_addr;
  assign in_rd.req_half      = in_req_half;
  assign in_rd.req_wdata     = '0;

  assign gvec_rd.req_valid   = gvec_req_valid;
  assign gvec_rd.req_write   = 1'b0;
  assign gvec_rd.req_addr    = gvec_req_addr;
  assign gvec_rd.req_half    = 2'b11;
  assign gvec_rd.req_wdata   = '0;

  assign out_wr.req_valid    = out_req_valid;
  assign out_wr.req_write    = 1'b1;
  assign out_wr.req_addr     = out_req_addr;
  assign out_wr.req_half     = out_req_half;
  assign out_wr.req_wdata    = out_req_wdata;

  assign gvec_wr.req_valid   = gvec_out_req_valid;
  assign gvec_wr.req_write   = 1'b1;
  assign gvec_wr.req_addr    = out_req_addr;
  assign gvec_wr.req_half    = out_req_half;
  assign gvec_wr.req_wdata   = out_req_wdata;

endmodule
