// Memory engine read routing checker

module pgn_mem_read_route_checker
  import pgn_pkg::*;
#(
    parameter  int unsigned CLIENTS   = RD_CLIENTS,
    localparam int unsigned BeatWidth = MEM_REQ_BEATS_W - 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        CLIENTS-1:0] req_valid,
    input logic [        CLIENTS-1:0] req_ready,
    input logic [MEM_REQ_BEATS_W-1:0] req_beats[CLIENTS],
    input logic [      MEM_TAG_W-1:0] req_tag  [CLIENTS],
    input logic [         WAVE_W-1:0] req_wave [CLIENTS],
    input logic [        CLIENTS-1:0] rsp_valid,
    input logic [      MEM_TAG_W-1:0] rsp_tag,
    input logic [         WAVE_W-1:0] rsp_wave,
    input logic [      BeatWidth-1:0] rsp_beat
);

  localparam int unsigned KeyWidth = MEM_TAG_W + WAVE_W + BeatWidth;

  typedef logic [KeyWidth-1:0] key_t;

  // Beats each client has asked for and not yet received, by tag, wave and place
  int unsigned               awaited     [CLIENTS][key_t];
  logic        [CLIENTS-1:0] expected;
  key_t                      answer_key;
  key_t                      request_key;

  assign answer_key = {rsp_tag, rsp_wave, rsp_beat};

  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      expected[client] = awaited[client].exists(answer_key) && (awaited[client][answer_key] != 0);
    end
  end

  // Step the model with blocking assignments, because a beat can be answered and asked
  // for again in one cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        awaited[client].delete();
      end
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (rsp_valid[client] && expected[client]) begin
          awaited[client][answer_key] = awaited[client][answer_key] - 1;
        end
        if (req_valid[client] && req_ready[client]) begin
          for (int beat = 0; beat < int'(req_beats[client]); beat++) begin
            request_key = {req_tag[client], req_wave[client], BeatWidth'(beat)};
            if (awaited[client].exists(request_key)) begin
              awaited[client][request_key] = awaited[client][request_key] + 1;
            end else begin
              awaited[client][request_key] = 1;
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Every beat reaches the client that asked for it, with its tag, wave and place, and
  // no beat arrives twice
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    a_beat_awaited :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) rsp_valid[client] |-> expected[client]);
  end

endmodule

bind pgn_mem_read pgn_mem_read_route_checker #(
    .CLIENTS(CLIENTS)
) u_route_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_beats(req_beats),
    .req_tag(req_tag),
    .req_wave(req_wave),
    .rsp_valid(rsp_valid),
    .rsp_tag(rsp_tag),
    .rsp_wave(rsp_wave),
    .rsp_beat(rsp_beat)
);
