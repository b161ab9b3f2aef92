// GEMM and routed block stand-in

module tb_unit_stub
  import pgn_pkg::*;
  import tb_seq_plan::*;
#(
    parameter bit ROUTED = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
          pgn_pass_if.unit    ctrl,
          pgn_fbuf_if.client  in_rd,
          pgn_fbuf_if.client  out_wr,
          pgn_fbuf_if.client  gvec_wr,
          pgn_wtile_if.engine wtile
);

  int unsigned passes = 0;
  int unsigned tiles = 0;
  int unsigned flushes = 0;
  bit aborted = 0;
  bit running = 0;

  // Abandon the pass in flight when a flush resets the unit
  always @(posedge clk) begin
    if (!rst_n && ctrl.busy) begin
      aborted = 1;
      flushes++;
      ctrl.busy = 0;
      ctrl.done = 0;
    end
  end

  // A start that the stand-in misses would look like a hung unit
  always @(posedge clk) begin
    if (rst_n && ctrl.start && running) begin
      if (ROUTED) $display("ERROR %0t: routed pass started while the last one runs", $time);
      else $display("ERROR %0t: GEMM pass started while the last one runs", $time);
      tb_engine_seq.errors++;
    end
  end

  initial begin
    ctrl.busy = 0;
    ctrl.done = 0;
    ctrl.chunks_done = '0;
    ctrl.chunks_written = '0;
    ctrl.overflow = '0;
    in_rd.req_valid = 0;
    in_rd.req_write = 0;
    in_rd.req_half = 2'b11;
    in_rd.req_addr = '0;
    in_rd.req_wdata = '0;
    out_wr.req_valid = 0;
    out_wr.req_write = 1;
    out_wr.req_half = 2'b11;
    out_wr.req_addr = '0;
    out_wr.req_wdata = '0;
    gvec_wr.req_valid = 0;
    gvec_wr.req_write = 1;
    gvec_wr.req_half = 2'b11;
    gvec_wr.req_addr = '0;
    gvec_wr.req_wdata = '0;
    wtile.req_valid = 0;
    wtile.req_tile = '0;
  end

  task automatic read_word(input logic [FEAT_ADDR_W-1:0] address, output logic [WORD_W-1:0] data);
    in_rd.req_valid = 1;
    in_rd.req_addr  = address;
    do @(posedge clk); while (!in_rd.req_ready);
    #1;
    in_rd.req_valid = 0;
    // The memory drops the read of a flushed unit
    do @(posedge clk); while (!in_rd.rsp_valid && rst_n);
    data = in_rd.rsp_data;
    #1;
  endtask

  task automatic write_chunk(input bit gvec, input logic [FEAT_ADDR_W-1:0] address,
                             input int unsigned half, input logic [CHUNK_W-1:0] chunk);
    if (gvec) begin
      gvec_wr.req_valid = 1;
      gvec_wr.req_addr  = address;
      gvec_wr.req_half  = 2'(1 << half);
      gvec_wr.req_wdata = {2{chunk}};
      do @(posedge clk); while (!gvec_wr.req_ready);
      #1;
      gvec_wr.req_valid = 0;
    end else begin
      out_wr.req_valid = 1;
      out_wr.req_addr  = address;
      out_wr.req_half  = 2'(1 << half);
      out_wr.req_wdata = {2{chunk}};
      do @(posedge clk); while (!out_wr.req_ready);
      #1;
      out_wr.req_valid = 0;
    end
  endtask

  task automatic fetch_tile(input logic [TILE_W-1:0] tile);
    wtile.req_valid = 1;
    wtile.req_tile  = tile;
    do @(posedge clk); while (!wtile.req_ready);
    #1;
    wtile.req_valid = 0;
    do @(posedge clk); while (!wtile.rsp_valid);
    if (wtile.rsp_tile !== tile || wtile.rsp_data[3] !== {16{tile, 22'h15a5a}}) begin
      $display("ERROR %0t: tile %0d answered with tile %0d", $time, tile, wtile.rsp_tile);
      tb_engine_seq.errors++;
    end
    tiles++;
    #1;
  endtask

  always @(posedge clk) begin
    if (rst_n && ctrl.start) begin
      pass_ctx_t context_word;
      int unsigned chunks;
      bit slow;
      context_word = ctrl.ctx;
      #1;
      passes++;
      running = 1;
      aborted = 0;
      ctrl.busy = 1;
      ctrl.chunks_done = '0;
      ctrl.chunks_written = '0;
      ctrl.overflow = '0;
      chunks = (context_word.pass.out_width + 15) / 16;
      slow = 0;
      for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
        int graph;
        graph = table_graph[context_word.table_buf][g];
        if (graph >= 0 && context_word.graph_live[g] && pass_overflow(graph)) begin
          ctrl.overflow[g] = 1;
        end
        if (!ROUTED && graph == SlowGemmGraph) slow = 1;
      end

      // A GEMM started while the pass before it runs waits for that pass to end, which
      // keeps the stand-in simple
      if (!ROUTED) begin
        while (ctrl.upstream_chunks != (CHUNK_IDX_W + 1)'(MAX_CHUNKS) && !aborted) @(posedge clk);
        #1;
      end

      // Weights or constants
      if (!ROUTED) begin
        fetch_tile(context_word.image_tile + context_word.pass.weight_tile);
      end else if (context_word.pass.const_tile != NO_CONST_TILE) begin
        fetch_tile(context_word.image_tile + context_word.pass.const_tile);
      end

      for (int unsigned chunk = 0; chunk < chunks && !aborted; chunk++) begin
        if (ROUTED) begin
          while (ctrl.upstream_chunks <= chunk && !aborted) @(posedge clk);
          #1;
          if (aborted) break;
        end
        if (!ROUTED && context_word.pass.pool != POOL_NONE) begin
          // Pooled sums to the graph vector store
          for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
            logic [CHUNK_W-1:0] sum;
            int unsigned first;
            int unsigned last;
            sum   = '0;
            first = (g == 0) ? 0 : context_word.split;
            last  = (g == 0) ? context_word.split : context_word.num_nodes;
            if (context_word.graph_live[g] && !aborted) begin
              for (int unsigned n = first; n < last && !aborted; n++) begin
                logic [WORD_W-1:0] word;
                read_word(
                    context_word.gemm_in_base + FEAT_ADDR_W'(n * context_word.wpn + chunk / 2),
                    word);
                for (int unsigned lane = 0; lane < 16; lane++) begin
                  if (16 * chunk + lane < context_word.pass.out_width) begin
                    sum[lane*16+:16] = sum[lane*16+:16] + word[(chunk%2)*256+lane*16+:16];
                  end
                end
              end
              if (aborted) break;
              write_chunk(1, FEAT_ADDR_W'({context_word.gvec_buf, 1'(g), 2'(chunk / 2)}), chunk % 2,
                          sum);
            end
          end
        end else begin
          // Stop at the next node once flushed, as the unit in reset issues nothing more
          for (int unsigned n = 0; n < context_word.num_nodes && !aborted; n++) begin
            logic [WORD_W-1:0] word;
            logic [CHUNK_W-1:0] result;
            logic [WORD_W-1:0] other;
            logic [FEAT_ADDR_W-1:0] source;
            logic [FEAT_ADDR_W-1:0] target;
            int unsigned graph;
            graph = (n >= context_word.split) ? 1 : 0;
            if (!context_word.graph_live[graph]) continue;
            if (ROUTED) begin
              source = context_word.dst_base;
              target = context_word.out_base;
            end else begin
              source = context_word.gemm_in_base;
              target = context_word.gemm_out_base;
            end
            read_word(source + FEAT_ADDR_W'(n * context_word.wpn + chunk / 2), word);
            if (ROUTED) begin
              read_word(context_word.src_base + FEAT_ADDR_W'(n * context_word.wpn + chunk / 2),
                        other);
            end
            if (aborted) break;
            for (int unsigned lane = 0; lane < 16; lane++) begin
              logic [15:0] x;
              int unsigned f;
              f = 16 * chunk + lane;
              x = word[(chunk%2)*256+lane*16+:16];
              if (f >= context_word.pass.out_width) begin
                result[lane*16+:16] = '0;
              end else if (ROUTED) begin
                result[lane*16+:16] = 16'(x * 2 + other[(chunk%2)*256+lane*16+:16] +
                                          context_word.pass.agg_shift);
              end else begin
                result[lane*16+:16] = 16'(x + f + 1);
              end
            end
            write_chunk(0, target + FEAT_ADDR_W'(n * context_word.wpn + chunk / 2), chunk % 2,
                        result);
          end
        end
        if (!aborted) begin
          ctrl.chunks_done = ctrl.chunks_done + 1'b1;
          ctrl.chunks_written = ctrl.chunks_written + 1'b1;
        end
      end
      if (slow) begin
        for (
            int unsigned wait_cycle = 0; wait_cycle < SlowGemmCycles && !aborted; wait_cycle++
        ) begin
          @(posedge clk);
        end
      end
      @(posedge clk);
      #1;
      if (!aborted) begin
        ctrl.done = 1;
        @(posedge clk);
        #1;
        ctrl.done = 0;
        ctrl.busy = 0;
      end
      running = 0;
    end
  end

endmodule
