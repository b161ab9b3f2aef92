// Engine sequencer testbench plan

package tb_seq_plan;
  import pgn_pkg::*;

  localparam int unsigned GraphCount = 48;
  localparam int unsigned StrideBeats = 256;
  localparam logic [BEAT_ADDR_W-1:0] OutBase = BEAT_ADDR_W'(42'h100_0000);
  localparam int unsigned HangLoadGraph = 17;
  localparam int unsigned SlowGemmGraph = 23;
  localparam int unsigned HangWriteGraph = 28;
  localparam int unsigned LongBarrierGraph = 9;
  localparam int unsigned StallWriteGraph = 14;
  localparam int unsigned StallWriteCycles = 20000;
  // A graph that faults at load in a wave of its own, so the wave never computes
  localparam int unsigned AloneFaultGraph = 40;
  localparam int unsigned LongBarrierCycles = 30000;
  // A graph of 64 nodes, written in two requests, whose second request completes first with
  // an error that returned after an error of the first request
  localparam int unsigned ReorderWriteGraph = 5;

  // Waves of failed jobs, run after the others. A slot 1 wave whose load never finishes
  // is ended by the failed flag, then a slot 1 pair is dispatched under the flag and a
  // slot 0 wave runs beside it. Last, a slot 0 pair with one graph already faulted at
  // load waits in the compute queue behind a slot 1 wave held at the barrier, and both
  // flags rise.
  localparam int unsigned FailGraphCount = 7;
  localparam int unsigned FailHangGraph = GraphCount;
  localparam int unsigned FailLateGraph = GraphCount + 1;
  localparam int unsigned OtherSlotGraph = GraphCount + 3;
  localparam int unsigned HeldComputeGraph = GraphCount + 4;
  localparam int unsigned QueuedEndGraph = GraphCount + 5;
  localparam int unsigned OwnFaultGraph = GraphCount + 6;

  // Program A (slot 0) and B (slot 1)
  localparam int unsigned WpnA = 2;
  localparam int unsigned RegionsA = 3;
  localparam int unsigned PassesA = 4;
  localparam int unsigned WidthA = 40;
  localparam int unsigned WpnB = 1;
  localparam int unsigned RegionsB = 2;
  localparam int unsigned WidthB = 20;
  localparam int unsigned FirstGraphB = 30;

  // Graph sizes
  localparam int unsigned MaxGraphNodes = 40;
  localparam int unsigned MaxGraphEdges = 200;

  // Watchdog settings of the sequencer under test. The stand-ins make one feature memory
  // request at a time, so a routed node takes about 12 cycles a chunk (two reads of 3 cycles'
  // latency and a write). The bound counts nodes, edges and 64 more items per chunk, so 8
  // cycles an item still covers a 64-node graph without edges.
  localparam int unsigned ChunkItemCycles = 8;
  localparam int unsigned WdogMemTerm = 64;

  // The slow GEMM pass outlasts the largest compute bound of program A, a pair with the most
  // edges, so its wave always expires in compute
  localparam int unsigned MaxComputeBound =
      (2 * MAX_NODES + 2 * MaxGraphEdges) * PassesA * 2 * WpnA * ChunkItemCycles + 2 * WdogMemTerm;
  localparam int unsigned SlowGemmCycles = MaxComputeBound + 10000;

  // Graphs of each routing-table buffer, as the edge processor stand-in loaded them
  int table_graph[2][GRAPHS_PER_WAVE];

  function automatic bit load_fault(input int unsigned graph);
    return ((graph % 9 == 4) && graph != HangLoadGraph) || graph == OwnFaultGraph;
  endfunction

  function automatic bit fill_fault(input int unsigned graph);
    return (graph % 13 == 6) && graph < FirstGraphB;
  endfunction

  function automatic bit write_fault(input int unsigned graph);
    return (graph % 11 == 7) && graph < GraphCount;
  endfunction

  function automatic bit pass_overflow(input int unsigned graph);
    return (graph % 10 == 3);
  endfunction

  function automatic bit plan_load_overflow(input int unsigned graph);
    return (graph % 8 == 5);
  endfunction

  // Slots of write-fault graphs start 24 lines into a page, so that requests are cut at
  // the page as well as every 16 beats
  function automatic logic [BEAT_ADDR_W-1:0] out_addr(input int unsigned graph);
    return OutBase + BEAT_ADDR_W'(graph * StrideBeats) + BEAT_ADDR_W'(write_fault(graph) ? 24 : 0);
  endfunction

  // Beat address of the table read whose fill failed, bits [37:6]
  function automatic logic [31:0] fill_addr(input int unsigned graph);
    return 32'h4000_0000 + 32'(graph * 64) + 32'h23;
  endfunction

  // Node encoding written by the edge processor stand-in
  function automatic logic [15:0] encoding(input int unsigned graph, input int unsigned node,
                                           input int unsigned feature);
    return 16'((graph * 131 + node * 17 + feature * 3) % 1000);
  endfunction

  function automatic logic [WORD_W-1:0] program_header(input int unsigned which);
    program_header_t header;
    header = '0;
    header.magic = PROGRAM_MAGIC;
    header.version = PROGRAM_VERSION;
    if (which == 0) begin
      header.num_passes = 8'(PassesA);
      header.num_regions = 8'(RegionsA);
      header.region_wpn = 8'(WpnA);
      header.out_kind = OUT_NODE;
      header.out_region = 8'd1;
      header.out_width = 8'(WidthA);
      header.num_layers = 8'd2;
    end else begin
      header.num_passes = 8'd1;
      header.num_regions = 8'(RegionsB);
      header.region_wpn = 8'(WpnB);
      header.out_kind = OUT_GRAPH;
      header.out_region = 8'd1;
      header.out_width = 8'(WidthB);
      header.num_layers = 8'd1;
    end
    return WORD_W'(header);
  endfunction

  function automatic logic [WORD_W-1:0] program_pass(input int unsigned which,
                                                     input int unsigned index);
    pass_t pass;
    pass = '0;
    pass.const_tile = NO_CONST_TILE;
    if (which == 0) begin
      pass.out_width = 8'(WidthA);
      pass.in_width  = 8'(32 * WpnA);
      case (index)
        0: begin
          pass.gemm_en = 1'b1;
          pass.route_en = 1'b1;
          pass.gemm_in_region = 3'd0;
          pass.gemm_out_region = 3'd1;
          pass.src_region = 3'd1;
          pass.dst_region = 3'd0;
          pass.out_region = 3'd2;
          pass.agg_shift = 6'd5;
          pass.weight_tile = 10'd3;
          pass.const_tile = 10'd1;
          pass.layer_end = 1'b1;
        end
        // Update alone, then an in-place pass whose GEMM starts under it, then a GEMM
        // that starts once the in-place pass's GEMM is done
        1: begin
          pass.upd_len = 4'd2;
          pass.dst_region = 3'd2;
          pass.src_region = 3'd2;
          pass.out_region = 3'd1;
          pass.agg_shift = 6'd9;
        end
        2: begin
          pass.gemm_en = 1'b1;
          pass.gemm_in_region = 3'd1;
          pass.gemm_out_region = 3'd2;
          pass.weight_tile = 10'd0;
          pass.upd_len = 4'd2;
          pass.dst_region = 3'd2;
          pass.src_region = 3'd2;
          pass.out_region = 3'd2;
          pass.agg_shift = 6'd9;
        end
        default: begin
          pass.gemm_en = 1'b1;
          pass.gemm_in_region = 3'd2;
          pass.gemm_out_region = 3'd1;
          pass.weight_tile = 10'd2;
          pass.layer_end = 1'b1;
        end
      endcase
    end else begin
      pass.gemm_en = 1'b1;
      pass.pool = POOL_SUM;
      pass.gemm_in_region = 3'd0;
      pass.gemm_out_region = 3'd1;
      pass.in_width = 8'd32;
      pass.out_width = 8'(WidthB);
      pass.layer_end = 1'b1;
    end
    return WORD_W'(pass);
  endfunction

endpackage
