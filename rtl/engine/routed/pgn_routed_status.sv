// Route stage pass status

module pgn_routed_status
  import pgn_pkg::*;
#(
    parameter int unsigned MPUS = NUM_MPUS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  logic                                            config_ready,
    input  logic                                            skip,
    input  logic [      CHUNK_IDX_W:0]                      num_chunks,
    input  logic [      MAX_NODES-1:0]                      node_live,
    input  logic [GRAPHS_PER_WAVE-1:0]                      graph_live,
    input  logic                                            scatter_done,
    input  logic                                            scalar_idle,
    input  logic [           MPUS-1:0][GRAPHS_PER_WAVE-1:0] mpu_overflow,
    input  logic                                            chunk_write,
    input  logic [    CHUNK_IDX_W-1:0]                      chunk_write_index,
    output logic                                            run,
    output logic                                            busy,
    output logic                                            done,
    output logic [GRAPHS_PER_WAVE-1:0]                      overflow,
    output logic [      CHUNK_IDX_W:0]                      chunks_written
);

  logic                       finishing;
  logic [GRAPHS_PER_WAVE-1:0] overflow_now;
  logic [   NODE_COUNT_W-1:0] chunk_writes [MAX_CHUNKS];
  logic [   NODE_COUNT_W-1:0] live_nodes;
  logic                       next_written;

  assign run = config_ready && !skip;

  // Merge the MPUs' overflow flags
  always_comb begin
    overflow_now = '0;
    for (int unit = 0; unit < MPUS; unit++) begin
      overflow_now |= mpu_overflow[unit];
    end
  end

  // Busy from start until every result and scalar write has landed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finishing <= 1'b0;
      busy      <= 1'b0;
      done      <= 1'b0;
      overflow  <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy     <= 1'b1;
        overflow <= '0;
      end else if (config_ready && skip) begin
        busy <= 1'b0;
        done <= 1'b1;
      end else if (finishing && scalar_idle) begin
        finishing <= 1'b0;
        busy      <= 1'b0;
        done      <= 1'b1;
      end
      if (scatter_done) begin
        finishing <= 1'b1;
      end
      if (!start) begin
        overflow <= overflow | (overflow_now & graph_live);
      end
    end
  end

  // Count the result writes of each chunk. A GEMM pass that reads this pass's output region
  // may start once the sequencer sees the chunks it needs complete, so a chunk counts only
  // when every live node has written it, and chunks are counted in order.
  assign next_written = (chunks_written < num_chunks) && (live_nodes != '0) &&
      (chunk_writes[chunks_written[CHUNK_IDX_W-1:0]] == live_nodes);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      live_nodes     <= '0;
      chunks_written <= '0;
      for (int chunk = 0; chunk < MAX_CHUNKS; chunk++) begin
        chunk_writes[chunk] <= '0;
      end
    end else begin
      if (config_ready) begin
        live_nodes <= NODE_COUNT_W'($countones(node_live));
      end
      if (chunk_write) begin
        chunk_writes[chunk_write_index] <= chunk_writes[chunk_write_index] + 1'b1;
      end
      if (next_written) begin
        chunks_written <= chunks_written + 1'b1;
      end
    end
  end

endmodule
