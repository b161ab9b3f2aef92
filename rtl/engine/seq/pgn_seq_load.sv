// Wave dispatch and load

module pgn_seq_load
  import pgn_pkg::*;
#(
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned ContextWidth = WAVE_W,
    localparam int unsigned UnitWidth = $clog2(FEAT_WORDS / MAX_NODES)
) (
    input logic clk,
    input logic rst_n,
    // Dispatch
    input logic wave_valid,
    input wave_t wave,
    output logic wave_ready,
    output logic accept,
    output logic [ContextWidth-1:0] free_context,
    output logic [2:0] new_wpn,
    output logic new_table_buf,
    // Room for a new wave
    input logic [Waves-1:0] context_free,
    input logic [1:0] table_busy,
    input logic [PROGRAM_SLOTS-1:0][2:0] region_wpn,
    input logic [7:0] alloc_available,
    input logic [UnitWidth-1:0] alloc_first[8],
    input logic allocating,
    input logic [Waves-1:0] expired,
    input logic [Waves-1:0] dead,
    // Edge processor
    output logic load_start,
    output wave_t load_wave,
    output logic load_buf,
    output logic [FEAT_ADDR_W-1:0] load_base,
    output logic [2:0] load_wpn,
    output logic [WAVE_W-1:0] load_wave_id,
    input logic load_busy,
    input logic load_done,
    // Progress of the load
    output logic [ContextWidth-1:0] load_context,
    output logic load_end,
    output logic flush_end,
    output logic [NODE_COUNT_W-1:0] arm_nodes,
    output logic [EDGE_COUNT_W-1:0] arm_edges
);

  localparam int unsigned UnitShift = $clog2(MAX_NODES);
  localparam int unsigned Graphs = GRAPHS_PER_WAVE;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_START,
    LOAD_RUN,
    LOAD_FLUSH
  } load_state_e;

  load_state_e                    load_state;
  logic                           free_found;
  logic        [ContextWidth-1:0] last_context;
  logic                           new_slot;
  logic        [             1:0] flush_wait;

  // Next free context after the last one taken, so wave ids are reused late
  always_comb begin
    logic [ContextWidth-1:0] candidate;
    free_found   = 1'b0;
    free_context = '0;
    for (int unsigned step = 1; step <= Waves; step++) begin
      candidate = last_context + ContextWidth'(step);
      if (!free_found && context_free[candidate]) begin
        free_found   = 1'b1;
        free_context = candidate;
      end
    end
  end

  // A wave is taken only when its load can start at once and its region 0 fits,
  // whichever program slot it names, so wave_ready never depends on the wave.
  assign new_slot = wave.prog_slot;
  assign new_wpn = region_wpn[new_slot];
  assign new_table_buf = table_busy[0];
  assign wave_ready = rst_n && (load_state == LOAD_IDLE) && !load_busy && free_found &&
      (table_busy != 2'b11) && alloc_available[region_wpn[0]] &&
      alloc_available[region_wpn[1]] && !allocating;
  assign accept = wave_valid && wave_ready;

  assign load_end = (load_state == LOAD_RUN) && load_done && !expired[load_context];
  assign flush_end = (load_state == LOAD_FLUSH) && (flush_wait == 2'b11) && !load_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state   <= LOAD_IDLE;
      load_context <= '0;
      last_context <= ContextWidth'(Waves - 1);
      flush_wait   <= '0;
    end else begin
      case (load_state)
        LOAD_IDLE: begin
          if (accept) begin
            load_state   <= LOAD_START;
            load_context <= free_context;
            last_context <= free_context;
          end
        end
        LOAD_START: load_state <= LOAD_RUN;
        LOAD_RUN: begin
          if (expired[load_context]) begin
            load_state <= LOAD_FLUSH;
            flush_wait <= '0;
          end else if (load_done) begin
            load_state <= LOAD_IDLE;
          end else if (dead[load_context]) begin
            // The wave was ended, and the edge processor drops its load at wave_end
            load_state <= LOAD_FLUSH;
            flush_wait <= '0;
          end
        end
        LOAD_FLUSH: begin
          // The edge processor drops the wave's late data, the load is over once it is idle
          if (flush_wait != 2'b11) begin
            flush_wait <= flush_wait + 1'b1;
          end else if (!load_busy) begin
            load_state <= LOAD_IDLE;
          end
        end
        default: load_state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      load_wave    <= wave;
      load_buf     <= new_table_buf;
      load_base    <= FEAT_ADDR_W'(alloc_first[new_wpn]) << UnitShift;
      load_wpn     <= new_wpn;
      load_wave_id <= free_context;
    end
  end

  assign load_start = (load_state == LOAD_START);

  // Watchdog bound from the whole wave
  always_comb begin
    arm_nodes = '0;
    arm_edges = '0;
    for (int unsigned g = 0; g < Graphs; g++) begin
      if (load_wave.graph_valid[g]) begin
        arm_nodes = arm_nodes + load_wave.graphs[g].num_nodes;
        arm_edges = arm_edges + load_wave.graphs[g].num_edges;
      end
    end
  end

endmodule
