// Program slot tracking

module pgn_cmd_slots
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // Job events
    input logic                     accept,
    input logic                     accept_slot,
    input logic                     frontend_done,
    input logic                     frontend_slot,
    input logic [PROGRAM_SLOTS-1:0] weight_active,

    // Graphs entering and leaving the engines
    input logic dispatched,
    input logic dispatched_slot,
    input logic dispatched_pair,
    input logic done_taken,
    input logic done_slot,

    // A slot is busy while its job may still use the program or the images
    output logic [PROGRAM_SLOTS-1:0] slot_busy
);

  // Each engine holds at most one wave per context
  localparam int unsigned InflightW = $clog2(ENGINES * (1 << WAVE_W) * GRAPHS_PER_WAVE + 1);

  logic [PROGRAM_SLOTS-1:0]                frontend_active;
  logic [PROGRAM_SLOTS-1:0][InflightW-1:0] inflight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontend_active <= '0;
      inflight        <= '0;
    end else begin
      for (int unsigned slot = 0; slot < PROGRAM_SLOTS; slot++) begin
        if (accept && accept_slot == 1'(slot)) begin
          frontend_active[slot] <= 1'b1;
        end else if (frontend_done && frontend_slot == 1'(slot)) begin
          frontend_active[slot] <= 1'b0;
        end
        inflight[slot] <= inflight[slot] +
            ((dispatched && dispatched_slot == 1'(slot)) ?
             (dispatched_pair ? InflightW'(2) : InflightW'(1)) : '0) -
            InflightW'(done_taken && done_slot == 1'(slot));
      end
    end
  end

  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_busy
    assign slot_busy[slot] = frontend_active[slot] || weight_active[slot] || (inflight[slot] != '0);
  end

endmodule
