// Wave contexts and the reports of their graphs

module pgn_seq_context
  import pgn_pkg::*;
  import pgn_seq_pkg::*;
#(
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned ContextWidth = WAVE_W,
    localparam int unsigned UnitWidth = $clog2(FEAT_WORDS / MAX_NODES),
    localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN)
) (
    input logic clk,
    input logic rst_n,
    // Dispatch and load
    input wave_t wave,
    input logic [Waves-1:0] taken,
    input logic new_table_buf,
    input logic [2:0] new_wpn,
    input logic [UnitWidth-1:0] alloc_first[8],
    input logic [ContextWidth-1:0] load_context,
    input logic load_end,
    input logic flush_end,
    input err_code_e load_code[GRAPHS_PER_WAVE],
    input logic [31:0] load_detail[GRAPHS_PER_WAVE],
    input logic [GRAPHS_PER_WAVE-1:0] load_overflow,
    input logic [GRAPHS_PER_WAVE-1:0] live_after_load,
    // Compute
    input logic compute_queue_pop,
    input logic [ContextWidth-1:0] compute_queue_head,
    input logic [ContextWidth-1:0] current,
    input logic [PASS_W-1:0] pass_index,
    input logic [LAYER_W-1:0] layer,
    input logic counting,
    input logic finish,
    input logic compute_alloc,
    input logic [2:0] compute_wpn,
    input logic [REGION_W-1:0] region_index,
    input logic gvec_take,
    input logic new_gvec_buf,
    input logic weight_fault,
    input logic [GRAPHS_PER_WAVE-1:0] pass_overflow,
    input logic slot_fetch_done,
    input logic [ContextWidth-1:0] fetch_owner,
    input logic [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow,
    input logic [GRAPHS_PER_WAVE-1:0] slot_fetch_error,
    input err_code_e slot_fetch_code[GRAPHS_PER_WAVE],
    input logic [31:0] slot_fetch_detail[GRAPHS_PER_WAVE],
    // Drain and write-back
    input logic drain_queue_pop,
    input logic [ContextWidth-1:0] drain_queue_head,
    input logic [ContextWidth-1:0] drain_context,
    input logic wb_start,
    input logic wb_data_done,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_complete,
    input err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_code,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] wb_offset,
    // Watchdog and completions
    input logic [Waves-1:0] expire,
    input logic [PROGRAM_SLOTS-1:0] slot_failed,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] done_pick,
    // Program headers
    input logic [PROGRAM_SLOTS-1:0] out_graph,
    input logic [REGION_W-1:0] kept_region[Waves],
    // Graphs not yet reported
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] live,
    input logic [Waves-1:0] dead,
    // The contexts
    output context_state_e state[Waves],
    output logic [Waves-1:0] expired,
    output logic [Waves-1:0] prog_slot,
    output logic [Waves-1:0] table_buf,
    output logic [Waves-1:0] gvec_buf,
    output logic [Waves-1:0] gvec_held,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] graph_valid,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] reported,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] done_pending,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] overflow,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] overflow_now,
    output err_code_e code[Waves][GRAPHS_PER_WAVE],
    output logic [31:0] detail[Waves][GRAPHS_PER_WAVE],
    output logic [31:0] graph_index[Waves][GRAPHS_PER_WAVE],
    output logic [NODE_COUNT_W-1:0] nodes[Waves][GRAPHS_PER_WAVE],
    output logic [NODE_W-1:0] node_base[Waves][GRAPHS_PER_WAVE],
    output logic [BEAT_ADDR_W-1:0] out_addr[Waves][GRAPHS_PER_WAVE],
    output logic [UnitWidth-1:0] region_unit[Waves][MAX_REGIONS],
    output logic [Waves-1:0][MAX_REGIONS-1:0] region_held,
    output logic [Waves-1:0] retire_now,
    output logic [Waves-1:0] start_compute,
    output logic [Waves-1:0] start_drain,
    output logic [Waves-1:0] watchdog_run,
    // Waves ended because their job failed
    output logic [Waves-1:0] end_now,
    output logic [Waves-1:0] ended,
    output logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] end_reported
);

  localparam int unsigned Graphs = GRAPHS_PER_WAVE;

  logic      [Waves-1:0][Graphs-1:0] report_now;
  logic      [Waves-1:0][Graphs-1:0] wb_wait;
  err_code_e                         report_code  [Waves][Graphs];
  logic      [     31:0]             report_detail[Waves][Graphs];

  // End a wave of a failed job that has not reached compute. An expiry in the same cycle
  // goes first.
  for (genvar c = 0; c < Waves; c++) begin : g_end
    assign end_now[c] = slot_failed[prog_slot[c]] && (live[c] != '0) && !expire[c] &&
        ((state[c] == CTX_LOAD) || (state[c] == CTX_QUEUED));
  end

  // Reports and flags of each graph
  always_comb begin
    for (int unsigned c = 0; c < Waves; c++) begin
      for (int unsigned g = 0; g < Graphs; g++) begin
        report_now[c][g]    = 1'b0;
        report_code[c][g]   = ERR_NONE;
        report_detail[c][g] = '0;
        overflow_now[c][g]  = 1'b0;

        // Watchdog, load faults, fill errors of a slot fetch, then the write-back's result
        if (expire[c]) begin
          report_now[c][g] = 1'b1;
          report_code[c][g] = ERR_WATCHDOG;
          report_detail[c][g] = {
            state[c] == CTX_LOAD,
            state[c] == CTX_COMPUTE,
            (state[c] == CTX_DRAIN) || (state[c] == CTX_RETIRE),
            13'd0,
            state[c] == CTX_COMPUTE ? 8'(pass_index) : 8'd0,
            state[c] == CTX_COMPUTE ? 8'(layer) : 8'd0
          };
        end else if (load_end && (load_context == ContextWidth'(c)) &&
                     (load_code[g] != ERR_NONE)) begin
          report_now[c][g]    = 1'b1;
          report_code[c][g]   = load_code[g];
          report_detail[c][g] = load_detail[g];
        end else if (weight_fault && (current == ContextWidth'(c))) begin
          report_now[c][g]  = 1'b1;
          report_code[c][g] = ERR_WEIGHT_BUS;
        end else if (slot_fetch_error[g] && (fetch_owner == ContextWidth'(c))) begin
          report_now[c][g]    = 1'b1;
          report_code[c][g]   = slot_fetch_code[g];
          report_detail[c][g] = slot_fetch_detail[g];
        end else if (end_now[c]) begin
          report_now[c][g]  = 1'b1;
          report_code[c][g] = ERR_WEIGHT_BUS;
        end else if (wb_complete[c][g]) begin
          report_now[c][g]    = 1'b1;
          report_code[c][g]   = wb_code[c][g];
          report_detail[c][g] = out_addr[c][g][31:0] + 32'(wb_offset[c][g]);
        end

        if (load_end && (load_context == ContextWidth'(c)) && load_overflow[g]) begin
          overflow_now[c][g] = 1'b1;
        end
        if (slot_fetch_done && (fetch_owner == ContextWidth'(c)) && slot_fetch_overflow[g]) begin
          overflow_now[c][g] = 1'b1;
        end
        if ((current == ContextWidth'(c)) && pass_overflow[g]) begin
          overflow_now[c][g] = 1'b1;
        end
      end
    end
  end

  // Context registers
  for (genvar c = 0; c < Waves; c++) begin : g_context
    logic here;
    assign here = (current == ContextWidth'(c));
    assign retire_now[c] = (state[c] == CTX_RETIRE) && (done_pending[c] == '0) &&
        (wb_wait[c] == '0);
    assign start_compute[c] = compute_queue_pop && (compute_queue_head == ContextWidth'(c));
    assign start_drain[c] = wb_start && (drain_queue_head == ContextWidth'(c));

    // Graphs and their reports
    for (genvar g = 0; g < Graphs; g++) begin : g_graph
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reported[c][g]     <= 1'b0;
          done_pending[c][g] <= 1'b0;
          overflow[c][g]     <= 1'b0;
          wb_wait[c][g]      <= 1'b0;
          code[c][g]         <= ERR_NONE;
          detail[c][g]       <= '0;
          end_reported[c][g] <= 1'b0;
        end else if (taken[c]) begin
          reported[c][g]     <= 1'b0;
          done_pending[c][g] <= 1'b0;
          overflow[c][g]     <= 1'b0;
          wb_wait[c][g]      <= 1'b0;
          code[c][g]         <= ERR_NONE;
          detail[c][g]       <= '0;
          end_reported[c][g] <= 1'b0;
        end else begin
          if (report_now[c][g] && live[c][g]) begin
            reported[c][g]     <= 1'b1;
            done_pending[c][g] <= 1'b1;
            code[c][g]         <= report_code[c][g];
            detail[c][g]       <= report_detail[c][g];
            end_reported[c][g] <= (report_code[c][g] == ERR_WEIGHT_BUS) && end_now[c];
          end else if (done_pick[c][g]) begin
            done_pending[c][g] <= 1'b0;
          end
          if (overflow_now[c][g]) begin
            overflow[c][g] <= 1'b1;
          end
          // An expiry stops the wait for write responses that may never return
          if (expire[c]) begin
            wb_wait[c][g] <= 1'b0;
          end else if (wb_start && (drain_queue_head == ContextWidth'(c)) && live[c][g]) begin
            wb_wait[c][g] <= 1'b1;
          end else if (wb_complete[c][g]) begin
            wb_wait[c][g] <= 1'b0;
          end
        end
      end
    end

    // Wave description
    always_ff @(posedge clk) begin
      if (taken[c]) begin
        prog_slot[c] <= wave.prog_slot;
        table_buf[c] <= new_table_buf;
        for (int unsigned g = 0; g < Graphs; g++) begin
          graph_index[c][g] <= wave.graphs[g].graph_index;
          nodes[c][g]       <= wave.graphs[g].num_nodes;
          node_base[c][g]   <= wave.graphs[g].node_base;
          out_addr[c][g]    <= wave.graphs[g].out_addr;
        end
        region_unit[c][0] <= alloc_first[new_wpn];
      end
      if (compute_alloc && here) begin
        region_unit[c][region_index] <= alloc_first[compute_wpn];
      end
      if (gvec_take && here) begin
        gvec_buf[c] <= new_gvec_buf;
      end
    end

    // State
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[c]       <= CTX_FREE;
        expired[c]     <= 1'b0;
        ended[c]       <= 1'b0;
        graph_valid[c] <= '0;
        region_held[c] <= '0;
        gvec_held[c]   <= 1'b0;
      end else begin
        if (expire[c]) begin
          expired[c] <= 1'b1;
        end
        if (end_now[c]) begin
          ended[c] <= 1'b1;
        end
        if (compute_alloc && here) begin
          region_held[c][region_index] <= 1'b1;
        end
        if (gvec_take && here) begin
          gvec_held[c] <= 1'b1;
        end
        case (state[c])
          CTX_FREE: begin
            if (taken[c]) begin
              state[c]       <= CTX_LOAD;
              expired[c]     <= 1'b0;
              ended[c]       <= 1'b0;
              graph_valid[c] <= wave.graph_valid;
              region_held[c] <= MAX_REGIONS'(1);
              gvec_held[c]   <= 1'b0;
            end
          end
          CTX_LOAD: begin
            if (load_end && (load_context == ContextWidth'(c))) begin
              if (live_after_load == '0) begin
                state[c]       <= CTX_RETIRE;
                region_held[c] <= '0;
              end else begin
                state[c] <= CTX_QUEUED;
              end
            end else if (flush_end && (load_context == ContextWidth'(c))) begin
              state[c]       <= CTX_RETIRE;
              region_held[c] <= '0;
            end
          end
          CTX_QUEUED: begin
            if (compute_queue_pop && (compute_queue_head == ContextWidth'(c))) begin
              state[c] <= CTX_COMPUTE;
            end
          end
          CTX_COMPUTE: begin
            if (finish && here) begin
              if (dead[c]) begin
                state[c]       <= CTX_RETIRE;
                region_held[c] <= '0;
                gvec_held[c]   <= 1'b0;
              end else begin
                state[c] <= CTX_WB_WAIT;
                region_held[c] <= out_graph[prog_slot[c]] ? '0 :
                    (MAX_REGIONS'(1) << kept_region[c]);
                if (!out_graph[prog_slot[c]]) begin
                  gvec_held[c] <= 1'b0;
                end
              end
            end
          end
          CTX_WB_WAIT: begin
            if (drain_queue_pop && (drain_queue_head == ContextWidth'(c))) begin
              if (dead[c]) begin
                state[c]       <= CTX_RETIRE;
                region_held[c] <= '0;
                gvec_held[c]   <= 1'b0;
              end else begin
                state[c] <= CTX_DRAIN;
              end
            end
          end
          CTX_DRAIN: begin
            if (wb_data_done && (drain_context == ContextWidth'(c))) begin
              state[c]       <= CTX_RETIRE;
              region_held[c] <= '0;
              gvec_held[c]   <= 1'b0;
            end
          end
          CTX_RETIRE: begin
            if (retire_now[c]) begin
              state[c]       <= CTX_FREE;
              graph_valid[c] <= '0;
            end
          end
          default: state[c] <= CTX_FREE;
        endcase
      end
    end

    // Count every cycle of the wave's own work until its graphs are reported
    always_comb begin
      case (state[c])
        CTX_LOAD: watchdog_run[c] = 1'b1;
        CTX_COMPUTE: watchdog_run[c] = counting;
        CTX_DRAIN: watchdog_run[c] = 1'b1;
        CTX_RETIRE: watchdog_run[c] = (wb_wait[c] & live[c]) != '0;
        default: watchdog_run[c] = 1'b0;
      endcase
    end
  end

endmodule
