// Edge processor stand-in

module tb_edge_stub
  import pgn_pkg::*;
  import tb_seq_plan::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    load_start,
    input  wave_t                                   load_wave,
    input  logic                                    load_buf,
    input  logic              [    FEAT_ADDR_W-1:0] load_base,
    input  logic              [                2:0] load_wpn,
    input  logic              [         WAVE_W-1:0] load_wave_id,
    output logic                                    load_busy,
    output logic                                    load_done,
    output err_code_e                               load_code           [GRAPHS_PER_WAVE],
    output logic              [               31:0] load_detail         [GRAPHS_PER_WAVE],
    output logic              [GRAPHS_PER_WAVE-1:0] load_overflow,
    input  logic                                    flush,
    input  logic              [         WAVE_W-1:0] flush_wave,
    input  logic              [    (1<<WAVE_W)-1:0] wave_end,
    input  logic                                    slot_fetch_start,
    input  logic                                    slot_fetch_buf,
    input  logic                                    slot_fetch_table_buf,
    input  logic                                    slot_fetch_prog_slot,
    input  logic              [        LAYER_W-1:0] slot_fetch_layer,
    output logic                                    slot_fetch_done,
    output logic              [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow,
    output logic              [GRAPHS_PER_WAVE-1:0] slot_fetch_error,
    output err_code_e                               slot_fetch_code     [GRAPHS_PER_WAVE],
    output logic              [               31:0] slot_fetch_detail   [GRAPHS_PER_WAVE],
           pgn_fbuf_if.client                       enc_wr
);

  int unsigned loads = 0;
  int unsigned fetches = 0;
  int unsigned flushes = 0;
  int unsigned dropped = 0;
  bit fetch_running = 0;
  bit load_running = 0;
  logic [WAVE_W-1:0] running_wave;

  initial begin
    load_busy = 0;
    load_done = 0;
    load_overflow = '0;
    slot_fetch_done = 0;
    slot_fetch_overflow = '0;
    slot_fetch_error = '0;
    for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
      load_code[g] = ERR_NONE;
      load_detail[g] = '0;
      slot_fetch_code[g] = ERR_NONE;
      slot_fetch_detail[g] = '0;
      table_graph[0][g] = -1;
      table_graph[1][g] = -1;
    end
    enc_wr.req_valid = 0;
    enc_wr.req_write = 1;
    enc_wr.req_half  = 2'b11;
    enc_wr.req_addr  = '0;
    enc_wr.req_wdata = '0;
  end

  task automatic write_word(input logic [FEAT_ADDR_W-1:0] address, input logic [WORD_W-1:0] data);
    enc_wr.req_valid = 1;
    enc_wr.req_addr  = address;
    enc_wr.req_wdata = data;
    do @(posedge clk); while (!enc_wr.req_ready);
    #1;
    enc_wr.req_valid = 0;
  endtask

  // Loads
  always @(posedge clk) begin
    if (rst_n && load_start) begin
      wave_t wave;
      logic buffer;
      logic [FEAT_ADDR_W-1:0] base;
      int unsigned wpn;
      bit hang;
      bit hang_to_end;
      bit ended;
      wave = load_wave;
      buffer = load_buf;
      base = load_base;
      wpn = load_wpn;
      running_wave = load_wave_id;
      hang = 0;
      hang_to_end = 0;
      ended = 0;
      if (load_busy) begin
        $display("ERROR %0t: load started while the last one runs", $time);
        tb_engine_seq.errors++;
      end
      #1;
      load_busy = 1;
      load_running = 1;
      loads++;
      for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
        table_graph[buffer][g] = wave.graph_valid[g] ? int'(wave.graphs[g].graph_index) : -1;
        if (wave.graph_valid[g] && wave.graphs[g].graph_index == HangLoadGraph) hang = 1;
        if (wave.graph_valid[g] && wave.graphs[g].graph_index == FailHangGraph) hang_to_end = 1;
      end
      // Drop the load at its wave's end, as the edge processor does
      if (hang_to_end) begin
        $display("tb_engine_seq: holding the load of graph %0d until its wave ends", FailHangGraph);
        do @(posedge clk); while (!wave_end[running_wave]);
        ended = 1;
      end else begin
        repeat ($urandom_range(200, 20)) begin
          @(posedge clk);
          if (wave_end[running_wave]) ended = 1;
        end
      end
      #1;
      if (ended) begin
        dropped++;
        $display("tb_engine_seq: load of wave %0d dropped at its end, cycle %0d", running_wave,
                 tb_engine_seq.cycle);
        repeat (3) @(posedge clk);
        #1;
        load_busy = 0;
        load_running = 0;
      end else if (hang) begin
        // Never finish, until the wave is flushed
        while (!(flush && flush_wave == running_wave)) @(posedge clk);
        flushes++;
        repeat (5) @(posedge clk);
        #1;
        load_busy = 0;
        load_running = 0;
      end else begin
        for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
          int unsigned graph;
          graph = wave.graphs[g].graph_index;
          if (wave.graph_valid[g] && !load_fault(graph)) begin
            for (int unsigned n = 0; n < wave.graphs[g].num_nodes; n++) begin
              for (int unsigned w = 0; w < wpn; w++) begin
                logic [WORD_W-1:0] data;
                for (int unsigned f = 0; f < 32; f++) begin
                  data[f*16+:16] = encoding(graph, n, 32 * w + f);
                end
                write_word(base + FEAT_ADDR_W'((wave.graphs[g].node_base + n) * wpn + w), data);
              end
            end
          end
        end
        @(posedge clk);
        #1;
        for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
          int unsigned graph;
          graph = wave.graphs[g].graph_index;
          load_code[g] = (wave.graph_valid[g] && load_fault(graph)) ? ERR_COL_RANGE : ERR_NONE;
          load_detail[g] = graph;
          load_overflow[g] = wave.graph_valid[g] && plan_load_overflow(graph);
        end
        load_done = 1;
        @(posedge clk);
        #1;
        load_done = 0;
        load_busy = 0;
        load_running = 0;
        for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
          load_code[g] = ERR_NONE;
          load_overflow[g] = 0;
        end
      end
    end
  end

  // Slot fetches
  always @(posedge clk) begin
    if (rst_n && slot_fetch_start) begin
      logic table_buf;
      int unsigned layer;
      table_buf = slot_fetch_table_buf;
      layer = slot_fetch_layer;
      if (fetch_running) begin
        $display("ERROR %0t: slot fetch started while the last one runs", $time);
        tb_engine_seq.errors++;
      end
      fetch_running = 1;
      fetches++;
      #1;
      repeat ($urandom_range(100, 10)) @(posedge clk);
      #1;
      for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
        slot_fetch_error[g] = (table_graph[table_buf][g] >= 0) && (layer == 1) &&
            fill_fault(table_graph[table_buf][g]);
        slot_fetch_code[g] = slot_fetch_error[g] ? ERR_FILL_SLVERR : ERR_NONE;
        slot_fetch_detail[g] = slot_fetch_error[g] ? fill_addr(table_graph[table_buf][g]) : '0;
      end
      slot_fetch_done = 1;
      @(posedge clk);
      #1;
      slot_fetch_done = 0;
      slot_fetch_error = '0;
      fetch_running = 0;
    end
  end

endmodule
