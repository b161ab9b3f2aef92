// Layer barrier properties

module fv_barrier
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = 2,
    parameter int unsigned LAYERS = 2,
    parameter int unsigned POSITION_W = 4,
    parameter int unsigned GRANT_BOUND = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [ENGINES-1:0]              req_valid,
    input logic [ENGINES-1:0]              req_prog_slot,
    input logic [ENGINES-1:0][LAYER_W-1:0] req_layer,
    input logic [ENGINES-1:0]              layer_done,

    input logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0]             resident,
    input logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0][TILE_W-1:0] image_tile,
    input logic [PROGRAM_SLOTS-1:0]                             failed,

    input logic                      accept,
    input logic                      accept_slot,
    input logic [         LAYER_W:0] accept_layers,
    input logic [    MAX_LAYERS-1:0] accept_conv,
    input logic [BARRIER_LEAD_W-1:0] accept_lead
);

  localparam int unsigned WaitW = $clog2(GRANT_BOUND + 2);

  logic [ENGINES-1:0]             grant;
  logic [ENGINES-1:0][TILE_W-1:0] grant_image_tile;
  logic [ENGINES-1:0]             grant_fault;
  logic [ENGINES-1:0]             in_layer;
  logic [ENGINES-1:0]             in_conv;
  logic [ENGINES-1:0]             active;
  logic [ENGINES-1:0]             beyond;
  logic [ENGINES-1:0]             slowest;
  // Starts low in a proof, and the first reset sets it
  logic                           started = 1'b0;

  pgn_cmd_barrier #(
      .ENGINES(ENGINES),
      .POSITION_W(POSITION_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_prog_slot(req_prog_slot),
      .req_layer(req_layer),
      .layer_done(layer_done),
      .grant(grant),
      .grant_image_tile(grant_image_tile),
      .grant_fault(grant_fault),
      .resident(resident),
      .image_tile(image_tile),
      .failed(failed),
      .accept(accept),
      .accept_slot(accept_slot),
      .accept_layers(accept_layers),
      .accept_conv(accept_conv),
      .accept_lead(accept_lead),
      .in_layer(in_layer),
      .in_conv(in_conv)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Every job has two layers, and asks only for them
  m_layers :
  assume property (@(posedge clk) !accept || (accept_layers == (LAYER_W + 1)'(LAYERS)));

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_inputs
    m_request_layer :
    assume property (@(posedge clk) !req_valid[engine] || (req_layer[engine] < LAYER_W'(LAYERS)));

    // An engine ends only a layer it holds
    m_done_held :
    assume property (@(posedge clk) !layer_done[engine] || u_dut.holding[engine]);

    // A job enters a slot that no engine uses or asks for
    m_accept_free :
    assume property (@(posedge clk) !accept ||
        (!(u_dut.active[engine] && u_dut.slot[engine] == accept_slot) &&
         !(req_valid[engine] && req_prog_slot[engine] == accept_slot)));
  end

  assign active = u_dut.waiting | u_dut.holding;

  // Images stay resident while an engine of the slot is active
  logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0] resident_q;
  logic [PROGRAM_SLOTS-1:0]                 failed_q;

  always_ff @(posedge clk) begin
    resident_q <= resident;
    failed_q   <= failed;
  end

  for (genvar job_slot = 0; job_slot < PROGRAM_SLOTS; job_slot++) begin : g_images
    logic slot_used;
    always_comb begin
      slot_used = 1'b0;
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (active[engine] && u_dut.slot[engine] == 1'(job_slot)) slot_used = 1'b1;
      end
    end
    m_images_kept :
    assume property (@(posedge clk) !started || !slot_used ||
        (((resident_q[job_slot] & ~resident[job_slot]) == '0) &&
         !(failed_q[job_slot] && !failed[job_slot])));
  end

  // Distance of every engine from the other active engines of its job
  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      beyond[engine]  = 1'b0;
      slowest[engine] = 1'b1;
      for (int unsigned other = 0; other < ENGINES; other++) begin
        logic        [POSITION_W-1:0] distance;
        logic signed [  POSITION_W:0] ahead;
        distance = u_dut.position[engine] - u_dut.position[other];
        ahead = $signed({distance[POSITION_W-1], distance});
        if (other != engine && active[other] && u_dut.slot[other] == u_dut.slot[engine]) begin
          if (ahead > $signed((POSITION_W + 1)'(u_dut.lead[u_dut.slot[engine]])))
            beyond[engine] = 1'b1;
          if (ahead > '0) slowest[engine] = 1'b0;
        end
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic [WaitW-1:0] waited;
    logic [WaitW-1:0] waited_slowest;

    // Count the cycles an engine waits with its image, within the lead, and ungranted
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited         <= '0;
        waited_slowest <= '0;
      end else begin
        if (u_dut.waiting[engine] && u_dut.image_ready[engine] && !beyond[engine] &&
            !u_dut.grant_now[engine]) begin
          waited <= (waited == '1) ? waited : waited + 1'b1;
        end else begin
          waited <= '0;
        end
        if (u_dut.waiting[engine] && u_dut.image_ready[engine] && slowest[engine] &&
            !u_dut.grant_now[engine]) begin
          waited_slowest <= (waited_slowest == '1) ? waited_slowest : waited_slowest + 1'b1;
        end else begin
          waited_slowest <= '0;
        end
      end
    end

    // No grant lies beyond the lead of the slowest active engine of the job
    a_within_lead :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.grant_now[engine] ||
        !beyond[engine]);

    // A grant needs the image
    a_resident :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.grant_now[engine] ||
        u_dut.image_ready[engine]);

    // Such an engine is granted within the bound, and the slowest engine always is
    a_granted_in_time :
    assert property (@(posedge clk) !started || !rst_n || (waited <= WaitW'(GRANT_BOUND)));
    a_slowest_granted :
    assert property (@(posedge clk) !started || !rst_n || (waited_slowest <= WaitW'(GRANT_BOUND)));

    // A position is the round's base plus the layer, and a base is a whole number of rounds
    a_position :
    assert property (@(posedge clk) !started || !rst_n || !active[engine] ||
        (u_dut.position[engine] == u_dut.base[engine] + POSITION_W'(u_dut.layer[engine])));
    a_round_base :
    assert property (@(posedge clk) !started || !rst_n ||
        (u_dut.base[engine] % POSITION_W'(LAYERS) == '0));
  end

  for (genvar job_slot = 0; job_slot < PROGRAM_SLOTS; job_slot++) begin : g_slot
    a_next_base :
    assert property (@(posedge clk) !started || !rst_n || !u_dut.open_valid[job_slot] ||
        (u_dut.next_base[job_slot] ==
         u_dut.open_base[job_slot] + POSITION_W'(u_dut.num_layers[job_slot])));
  end

endmodule
