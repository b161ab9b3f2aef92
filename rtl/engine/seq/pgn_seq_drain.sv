// Drain of computed waves into the write-back

module pgn_seq_drain
  import pgn_pkg::*;
#(
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned ContextWidth = WAVE_W,
    localparam int unsigned UnitWidth = $clog2(FEAT_WORDS / MAX_NODES)
) (
    input logic clk,
    input logic rst_n,
    // Waves that finish compute
    input logic finish,
    input logic [ContextWidth-1:0] current,
    // The waves
    input logic [Waves-1:0] dead,
    input logic [Waves-1:0] expired,
    input logic [Waves-1:0] prog_slot,
    input logic [Waves-1:0] gvec_buf,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] live,
    input logic [UnitWidth-1:0] region_unit[Waves][MAX_REGIONS],
    input logic [REGION_W-1:0] kept_region[Waves],
    input logic [NODE_W-1:0] node_base[Waves][GRAPHS_PER_WAVE],
    input logic [NODE_COUNT_W-1:0] nodes[Waves][GRAPHS_PER_WAVE],
    input logic [BEAT_ADDR_W-1:0] out_addr[Waves][GRAPHS_PER_WAVE],
    // Program headers
    input logic [PROGRAM_SLOTS-1:0] out_graph,
    input logic [PROGRAM_SLOTS-1:0][2:0] region_wpn,
    input logic [PROGRAM_SLOTS-1:0][7:0] out_width,
    // Drain in progress
    output logic drain_queue_pop,
    output logic [ContextWidth-1:0] drain_queue_head,
    output logic drain_active,
    output logic [ContextWidth-1:0] drain_context,
    // Write-back
    output logic wb_start,
    output logic [WAVE_W-1:0] wb_wave,
    output logic wb_graph_out,
    output logic [2:0] wb_wpn,
    output logic [7:0] wb_out_width,
    output logic [FEAT_ADDR_W-1:0] wb_base,
    output logic wb_gvec_buf,
    output logic [GRAPHS_PER_WAVE-1:0] wb_live,
    output logic [GRAPHS_PER_WAVE-1:0][NODE_W-1:0] wb_node_base,
    output logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] wb_nodes,
    output logic [GRAPHS_PER_WAVE-1:0][BEAT_ADDR_W-1:0] wb_out_addr,
    output logic wb_stop,
    input logic wb_busy,
    input logic wb_data_done
);

  localparam int unsigned UnitShift = $clog2(MAX_NODES);
  localparam int unsigned Graphs = GRAPHS_PER_WAVE;

  logic drain_queue_valid;

  // Waves to write back, in the order they finish compute
  pgn_fifo #(
      .WIDTH(ContextWidth),
      .DEPTH(Waves)
  ) u_drain_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish && !dead[current]),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data(current),
      .out_valid(drain_queue_valid),
      .out_ready(drain_queue_pop),
      .out_data(drain_queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Drain one wave at a time
  assign drain_queue_pop = !drain_active && !wb_busy && drain_queue_valid;
  assign wb_start = drain_queue_pop && !dead[drain_queue_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active  <= 1'b0;
      drain_context <= '0;
    end else if (wb_start) begin
      drain_active  <= 1'b1;
      drain_context <= drain_queue_head;
    end else if (wb_data_done) begin
      drain_active <= 1'b0;
    end
  end

  always_comb begin
    wb_wave = drain_queue_head;
    wb_graph_out = out_graph[prog_slot[drain_queue_head]];
    wb_wpn = region_wpn[prog_slot[drain_queue_head]];
    wb_out_width = out_width[prog_slot[drain_queue_head]];
    wb_base      = FEAT_ADDR_W'(region_unit[drain_queue_head][kept_region[drain_queue_head]]) <<
        UnitShift;
    wb_gvec_buf = gvec_buf[drain_queue_head];
    wb_live = live[drain_queue_head];
    for (int unsigned g = 0; g < Graphs; g++) begin
      wb_node_base[g] = node_base[drain_queue_head][g];
      wb_nodes[g]     = nodes[drain_queue_head][g];
      wb_out_addr[g]  = out_addr[drain_queue_head][g];
    end
  end

  assign wb_stop = drain_active && expired[drain_context];

endmodule
