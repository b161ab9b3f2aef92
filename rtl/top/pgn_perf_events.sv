// Performance event sampling

module pgn_perf_events
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES    = NUM_ENGINES,
    parameter int unsigned MAC_W      = 10,
    parameter int unsigned PERF_ADD_W = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [      ENGINES-1:0][     MAC_W-1:0] mac_count,
    input  logic [      ENGINES-1:0]                 barrier_idle,
    input  logic [      ENGINES-1:0]                 layer_active,
    input  logic [      ENGINES-1:0]                 conv_active,
    input  logic                                     cache_lookup,
    input  logic                                     cache_hit,
    input  logic                                     cache_miss,
    input  logic                                     cache_merge,
    input  logic                                     read_beat,
    input  logic                                     write_beat,
    output logic [PERF_COUNTERS-1:0][PERF_ADD_W-1:0] perf_add
);

  localparam int unsigned MacSumW = MAC_W + $clog2(ENGINES);

  logic [ENGINES-1:0][MAC_W-1:0] mac_q;
  logic [ENGINES-1:0][MAC_W-1:0] conv_mac_q;
  logic [ENGINES-1:0]            barrier_idle_q;
  logic [ENGINES-1:0]            layer_active_q;
  logic [ENGINES-1:0]            conv_active_q;

  // Register the engines' events. The registers leave reset with the host interface and
  // the units whose events they carry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_q          <= '0;
      conv_mac_q     <= '0;
      barrier_idle_q <= '0;
      layer_active_q <= '0;
      conv_active_q  <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        mac_q[engine]      <= mac_count[engine];
        conv_mac_q[engine] <= conv_active[engine] ? mac_count[engine] : '0;
      end
      barrier_idle_q <= barrier_idle;
      layer_active_q <= layer_active;
      conv_active_q  <= conv_active;
    end
  end

  // Add up the engines
  function automatic logic [MacSumW-1:0] add_macs(input logic [ENGINES-1:0][MAC_W-1:0] values);
    logic [MacSumW-1:0] sum;
    sum = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      sum = sum + MacSumW'(values[engine]);
    end
    return sum;
  endfunction

  // Form the counter inputs, which the host interface registers before its counters add them
  always_comb begin
    perf_add = '0;
    perf_add[PERF_MAC_ACTIVE] = PERF_ADD_W'(add_macs(mac_q));
    perf_add[PERF_CONV_MAC] = PERF_ADD_W'(add_macs(conv_mac_q));
    perf_add[PERF_BARRIER_IDLE] = PERF_ADD_W'($countones(barrier_idle_q));
    perf_add[PERF_LAYER_BUSY] = PERF_ADD_W'($countones(layer_active_q));
    perf_add[PERF_CONV_BUSY] = PERF_ADD_W'($countones(conv_active_q));
    perf_add[PERF_CACHE_LOOKUPS] = PERF_ADD_W'(cache_lookup);
    perf_add[PERF_CACHE_HITS] = PERF_ADD_W'(cache_hit);
    perf_add[PERF_CACHE_MISSES] = PERF_ADD_W'(cache_miss);
    perf_add[PERF_CACHE_MERGES] = PERF_ADD_W'(cache_merge);
    perf_add[PERF_READ_BEATS] = PERF_ADD_W'(read_beat);
    perf_add[PERF_WRITE_BEATS] = PERF_ADD_W'(write_beat);
  end

endmodule
