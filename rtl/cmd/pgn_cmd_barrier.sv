// Layer barrier

module pgn_cmd_barrier
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES,
    parameter int unsigned POSITION_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Engine requests
    input  logic [ENGINES-1:0]              req_valid,
    input  logic [ENGINES-1:0]              req_prog_slot,
    input  logic [ENGINES-1:0][LAYER_W-1:0] req_layer,
    input  logic [ENGINES-1:0]              layer_done,
    output logic [ENGINES-1:0]              grant,
    output logic [ENGINES-1:0][ TILE_W-1:0] grant_image_tile,
    output logic [ENGINES-1:0]              grant_fault,

    // Images
    input logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0]             resident,
    input logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0][TILE_W-1:0] image_tile,
    input logic [PROGRAM_SLOTS-1:0]                             failed,

    // Jobs entering a slot
    input logic                      accept,
    input logic                      accept_slot,
    input logic [         LAYER_W:0] accept_layers,
    input logic [    MAX_LAYERS-1:0] accept_conv,
    input logic [BARRIER_LEAD_W-1:0] accept_lead,

    // Engines in a layer, and in a layer that routes
    output logic [ENGINES-1:0] in_layer,
    output logic [ENGINES-1:0] in_conv
);

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_WAIT,
    ENGINE_HOLD
  } engine_state_e;

  engine_state_e [      ENGINES-1:0]                     state;
  logic          [      ENGINES-1:0]                     slot;
  logic          [      ENGINES-1:0][       LAYER_W-1:0] layer;
  logic          [      ENGINES-1:0][    POSITION_W-1:0] base;
  logic          [      ENGINES-1:0][    POSITION_W-1:0] position;
  logic          [      ENGINES-1:0][ PROGRAM_SLOTS-1:0] in_open;
  logic          [PROGRAM_SLOTS-1:0][    POSITION_W-1:0] open_base;
  logic          [PROGRAM_SLOTS-1:0][    POSITION_W-1:0] next_base;
  logic          [PROGRAM_SLOTS-1:0]                     open_valid;
  logic          [PROGRAM_SLOTS-1:0][         LAYER_W:0] num_layers;
  logic          [PROGRAM_SLOTS-1:0][BARRIER_LEAD_W-1:0] lead;
  logic          [PROGRAM_SLOTS-1:0][    MAX_LAYERS-1:0] conv_mask;

  logic          [      ENGINES-1:0]                     capture;
  logic          [      ENGINES-1:0][    POSITION_W-1:0] capture_base;
  logic          [      ENGINES-1:0]                     active;
  logic          [      ENGINES-1:0]                     blocked;
  logic          [      ENGINES-1:0]                     blocked_q;
  logic          [      ENGINES-1:0]                     ready_q;
  logic                                                  captured_q;
  logic          [      ENGINES-1:0]                     grant_now;
  logic          [      ENGINES-1:0]                     image_ready;
  logic          [      ENGINES-1:0]                     holding;
  logic          [      ENGINES-1:0]                     waiting;
  logic          [PROGRAM_SLOTS-1:0]                     open_step;
  logic          [PROGRAM_SLOTS-1:0]                     open_first;
  logic          [      ENGINES-1:0]                     round_open;
  logic          [      ENGINES-1:0]                     round_next;

  // True when position_a is more than the lead ahead of position_b. Positions wrap, and
  // engines of one job are never half the range apart, so the difference is signed.
  function automatic logic too_far(input logic [POSITION_W-1:0] position_a,
                                   input logic [POSITION_W-1:0] position_b,
                                   input logic [BARRIER_LEAD_W-1:0] limit);
    logic [POSITION_W-1:0] difference;
    difference = position_a - position_b;
    return !difference[POSITION_W-1] && (difference > POSITION_W'(limit));
  endfunction

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_capture
    logic request_slot;
    assign request_slot = req_prog_slot[engine];
    assign capture[engine] = (state[engine] == ENGINE_IDLE) && req_valid[engine];

    // A new wave joins the job's open round, the latest that any engine of the job has
    // started. It opens the next round when this engine's own last wave is already in the
    // open round.
    always_comb begin
      if (req_layer[engine] != '0) begin
        capture_base[engine] = (slot[engine] == request_slot) ? base[engine] :
            open_base[request_slot];
      end else if (!open_valid[request_slot]) begin
        capture_base[engine] = '0;
      end else if (in_open[engine][request_slot]) begin
        capture_base[engine] = next_base[request_slot];
      end else begin
        capture_base[engine] = open_base[request_slot];
      end
    end

    assign waiting[engine] = (state[engine] == ENGINE_WAIT);
    assign holding[engine] = (state[engine] == ENGINE_HOLD);

    // An engine between layers is inactive, so a wave that ends early never holds the others
    assign active[engine] = waiting[engine] || holding[engine];
    assign image_ready[engine] = resident[slot[engine]][layer[engine]] || failed[slot[engine]];

    // The base of the job's next round is kept in a register, so that the open round's
    // step selects a compare result instead of feeding another add
    assign round_open[engine] = (base[engine] == open_base[slot[engine]]);
    assign round_next[engine] = (base[engine] == next_base[slot[engine]]);
  end

  // Compare every pair of engines of the same job. The lowest active engine is never
  // blocked, and a granted engine does not ask again before its layer_done, so the lowest
  // engine always advances and no waiting engine holds back the one it waits for.
  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      blocked[engine] = 1'b0;
      for (int unsigned other = 0; other < ENGINES; other++) begin
        if (other != engine && active[other] && slot[other] == slot[engine] && too_far(
                position[engine], position[other], lead[slot[engine]]
            )) begin
          blocked[engine] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_q  <= '1;
      ready_q    <= '0;
      captured_q <= 1'b0;
    end else begin
      blocked_q  <= blocked;
      captured_q <= capture != '0;
      ready_q    <= image_ready;
    end
  end

  // Grant a request whose image is resident and that is at most the lead ahead of every
  // active engine of its job. The comparison is a cycle old, so a grant waits out a cycle
  // after any new request.
  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      grant_now[engine] = waiting[engine] && !blocked_q[engine] && ready_q[engine] && !captured_q;
    end
  end

  // Open rounds move with the layer-0 grants
  always_comb begin
    open_step  = '0;
    open_first = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (grant_now[engine] && layer[engine] == '0) begin
        if (!open_valid[slot[engine]]) begin
          open_first[slot[engine]] = 1'b1;
        end else if (round_next[engine]) begin
          open_step[slot[engine]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= '{default: ENGINE_IDLE};
      slot       <= '0;
      layer      <= '0;
      base       <= '0;
      position   <= '0;
      in_open    <= '0;
      open_base  <= '0;
      next_base  <= '0;
      open_valid <= '0;
      num_layers <= '0;
      lead       <= '0;
      grant      <= '0;
    end else begin
      grant <= grant_now;

      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        case (state[engine])
          ENGINE_IDLE: begin
            if (capture[engine]) begin
              state[engine]    <= ENGINE_WAIT;
              slot[engine]     <= req_prog_slot[engine];
              layer[engine]    <= req_layer[engine];
              base[engine]     <= capture_base[engine];
              // Keep the position as one number, the round's base (round x layers) plus
              // the layer, so that two engines compare with one subtraction
              position[engine] <= capture_base[engine] + POSITION_W'(req_layer[engine]);
            end
          end
          ENGINE_WAIT: begin
            // An engine whose wave expired withdraws its request
            if (grant_now[engine]) begin
              state[engine] <= ENGINE_HOLD;
            end else if (!req_valid[engine]) begin
              state[engine] <= ENGINE_IDLE;
            end
          end
          ENGINE_HOLD: begin
            if (layer_done[engine]) begin
              state[engine] <= ENGINE_IDLE;
            end
          end
          default: state[engine] <= ENGINE_IDLE;
        endcase
      end

      for (int unsigned job_slot = 0; job_slot < PROGRAM_SLOTS; job_slot++) begin
        if (open_first[job_slot]) begin
          open_valid[job_slot] <= 1'b1;
          open_base[job_slot]  <= '0;
          next_base[job_slot]  <= POSITION_W'(num_layers[job_slot]);
        end else if (open_step[job_slot]) begin
          open_base[job_slot] <= next_base[job_slot];
          next_base[job_slot] <= next_base[job_slot] + POSITION_W'(num_layers[job_slot]);
        end
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          if (grant_now[engine] && layer[engine] == '0 && slot[engine] == 1'(job_slot)) begin
            in_open[engine][job_slot] <= open_first[job_slot] ? (base[engine] == '0) :
                (open_step[job_slot] ? round_next[engine] : round_open[engine]);
          end else if (open_step[job_slot]) begin
            in_open[engine][job_slot] <= 1'b0;
          end
        end
      end

      // A job entering a slot starts its rounds afresh, with the lead it was given
      if (accept) begin
        open_valid[accept_slot] <= 1'b0;
        num_layers[accept_slot] <= accept_layers;
        lead[accept_slot]       <= accept_lead;
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          in_open[engine][accept_slot] <= 1'b0;
        end
      end
    end
  end

  // Layers that route, per program slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv_mask <= '0;
    end else if (accept) begin
      conv_mask[accept_slot] <= accept_conv;
    end
  end

  // Engine activity for the performance counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_layer <= '0;
      in_conv  <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        in_layer[engine] <= active[engine];
        in_conv[engine]  <= active[engine] && conv_mask[slot[engine]][layer[engine]];
      end
    end
  end

  // Image tile of the granted layer
  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (grant_now[engine]) begin
        grant_image_tile[engine] <= image_tile[slot[engine]][layer[engine]];
      end
    end
  end

  // Tell an engine when its image never loaded, so its graphs fault instead of computing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_fault <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        grant_fault[engine] <= grant_now[engine] && failed[slot[engine]];
      end
    end
  end

endmodule
