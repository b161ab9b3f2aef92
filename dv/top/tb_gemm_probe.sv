// GEMM activity probe

module tb_gemm_probe
  import pgn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       layer_request,
    input logic       layer_done,
    input logic [3:0] compute_state,
    input pass_t      pass,
    input logic       gemm_run,
    input logic [2:0] gemm_state,
    input logic       accept,
    input logic       tile_ready,
    input logic       emit,
    input logic       credit_available,
    input logic [9:0] mac_count,
    input logic [6:0] num_nodes
);

  // State encodings of pgn_seq_compute and pgn_gemm, which keep their enums local
  localparam logic [3:0] ComputeIdle = 4'd0;
  localparam logic [3:0] ComputeLayer = 4'd3;
  localparam logic [3:0] ComputeBarrier = 4'd4;
  localparam logic [3:0] ComputeRun = 4'd9;
  localparam logic [3:0] ComputeLeave = 4'd12;
  localparam logic [2:0] GemmSetup = 3'd1;
  localparam logic [2:0] GemmPreload = 3'd2;
  localparam logic [2:0] GemmRun = 3'd3;
  localparam logic [2:0] GemmDrain = 3'd4;

  typedef enum int {
    SHARE_MAC,
    SHARE_TILE,
    SHARE_OUTPUT,
    SHARE_INPUT,
    SHARE_FILL,
    SHARE_DRAIN,
    SHARE_FOLLOW,
    SHARE_ROUTED,
    SHARE_UPDATE,
    SHARE_SWITCH,
    SHARE_BARRIER,
    SHARES
  } share_e;

  string names[SHARES] = '{
      "MAC issue",
      "weight tile wait",
      "output queue full",
      "feature read wait",
      "GEMM setup",
      "GEMM drain",
      "GEMM done, route stage running",
      "routed pass, no GEMM",
      "update-only pass, no GEMM",
      "pass switch",
      "barrier wait"
  };

  logic in_layer;
  longint unsigned cycles[SHARES];
  longint unsigned layer_cycles;
  longint unsigned outside_idle;
  longint unsigned outside_slot;
  longint unsigned outside_other;
  longint unsigned useful_macs;
  longint unsigned rows;
  longint unsigned routed_passes;
  longint unsigned routed_nodes;
  longint unsigned update_passes;
  longint unsigned update_nodes;
  longint unsigned gemm_passes;
  longint unsigned gemm_nodes;
  logic [3:0] last_state;
  share_e share;

  // Classify the cycle, first match wins
  always_comb begin
    if (accept) begin
      share = SHARE_MAC;
    end else if ((compute_state == ComputeBarrier) || (compute_state == ComputeLeave)) begin
      share = SHARE_BARRIER;
    end else if (compute_state != ComputeRun) begin
      share = SHARE_SWITCH;
    end else if (!gemm_run) begin
      share = pass.route_en ? SHARE_ROUTED : SHARE_UPDATE;
    end else if (gemm_state == GemmRun) begin
      if (!tile_ready) share = SHARE_TILE;
      else if (emit && !credit_available) share = SHARE_OUTPUT;
      else share = SHARE_INPUT;
    end else if ((gemm_state == GemmSetup) || (gemm_state == GemmPreload)) begin
      share = SHARE_FILL;
    end else if (gemm_state == GemmDrain) begin
      share = SHARE_DRAIN;
    end else begin
      share = SHARE_FOLLOW;
    end
  end

  // Count while the engine is in a layer, from its barrier request to its layer done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_layer      <= 1'b0;
      layer_cycles  <= 0;
      outside_idle  <= 0;
      outside_slot  <= 0;
      outside_other <= 0;
      useful_macs   <= 0;
      rows          <= 0;
      routed_passes <= 0;
      routed_nodes  <= 0;
      update_passes <= 0;
      update_nodes  <= 0;
      gemm_passes   <= 0;
      gemm_nodes    <= 0;
      last_state    <= '0;
      foreach (cycles[i]) cycles[i] <= 0;
    end else begin
      last_state <= compute_state;
      if (layer_request) in_layer <= 1'b1;
      if (layer_done) in_layer <= 1'b0;
      if (in_layer || layer_request) begin
        layer_cycles  <= layer_cycles + 1;
        cycles[share] <= cycles[share] + 1;
      end else if (compute_state == ComputeIdle) begin
        outside_idle <= outside_idle + 1;
      end else if (compute_state == ComputeLayer) begin
        outside_slot <= outside_slot + 1;
      end else begin
        outside_other <= outside_other + 1;
      end
      useful_macs <= useful_macs + longint'(mac_count);
      if (accept) rows <= rows + 1;

      // Count passes and their nodes as each one starts
      if ((compute_state == ComputeRun) && (last_state != ComputeRun)) begin
        if (gemm_run) begin
          gemm_passes <= gemm_passes + 1;
          gemm_nodes  <= gemm_nodes + longint'(num_nodes);
        end else if (pass.route_en) begin
          routed_passes <= routed_passes + 1;
          routed_nodes  <= routed_nodes + longint'(num_nodes);
        end else begin
          update_passes <= update_passes + 1;
          update_nodes  <= update_nodes + longint'(num_nodes);
        end
      end
    end
  end

  // Report the shares at the end of a run that asks for them
  final begin
    if ($test$plusargs("gemm_probe")) begin
      $display("probe %m: layer cycles %0d, rows %0d, useful MACs %0d of %0d issued", layer_cycles,
               rows, useful_macs, rows * 512);
      $display("probe %m: outside layers %0d cycles without a computing wave, %0d waiting for slot vectors, %0d other",
               outside_idle, outside_slot, outside_other);
      $display("probe %m: passes GEMM %0d (%0d nodes), routed %0d (%0d nodes), update %0d (%0d nodes)",
               gemm_passes, gemm_nodes, routed_passes, routed_nodes, update_passes,
               update_nodes);
      for (int i = 0; i < SHARES; i++) begin
        $display("probe %m: share %0d %s: %0d", i, names[i], cycles[i]);
      end
    end
  end

endmodule

bind pgn_engine tb_gemm_probe u_gemm_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .layer_request   (barrier.req_valid),
    .layer_done      (barrier.layer_done),
    .compute_state   (u_seq.u_compute.state),
    .pass            (u_seq.u_compute.pass),
    .gemm_run        (u_seq.u_compute.gemm_run),
    .gemm_state      (u_gemm.state),
    .accept          (u_gemm.accept),
    .tile_ready      (u_gemm.tile_ready),
    .emit            (u_gemm.issue_item.emit),
    .credit_available(u_gemm.credit_available),
    .mac_count       (u_gemm.mac_count),
    .num_nodes       (u_seq.u_compute.context_word.num_nodes)
);
