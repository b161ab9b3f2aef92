// Watchdog aim probe

module tb_wdog_probe
  import pgn_pkg::*;
  import tb_top_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [             3:0] compute_state,
    input logic [NODE_COUNT_W-1:0] num_nodes
);

  // State encodings of pgn_seq_compute, which keeps its enum local
  localparam logic [3:0] ComputeIdle = 4'd0;
  localparam logic [3:0] ComputeBarrier = 4'd4;
  localparam logic [3:0] ComputeRun = 4'd9;
  localparam logic [3:0] ComputeLeave = 4'd12;

  string engine;
  logic [3:0] last_state;
  int wave_nodes;
  longint unsigned counted;
  longint unsigned run_counted;
  longint unsigned run_start;
  logic [3:0] run_exit;
  int passes;
  longint unsigned runs[$];

  bit trace;

  initial begin
    engine = $sformatf("%m");
    trace  = $test$plusargs("wdog_probe_trace");
  end

  // Follow the computing wave of the engine. Cycles at the layer barrier are left out of
  // its count, as the watchdog leaves them out; the other waits that the watchdog skips
  // do not occur for a wave that is alone on its engine.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_state = ComputeIdle;
      wave_nodes = 0;
      counted = 0;
      passes = 0;
      runs.delete();
    end else begin
      if (trace && (compute_state != last_state)) begin
        $display("%s [%0d]: %s state %0d after %0d, wave of %0d nodes, %0d counted cycles",
                 tb_name, cycle, engine, compute_state, last_state, num_nodes, counted);
      end

      // Close the wave when the engine leaves compute
      if ((compute_state == ComputeIdle) && (last_state != ComputeIdle)) begin
        if (last_state == ComputeRun) begin
          runs.push_back(cycle - run_start);
          run_exit = compute_state;
        end
        wave_computed(engine, wave_nodes, counted, runs, int'(run_exit), run_counted);
        counted = 0;
        passes  = 0;
        runs.delete();
      end

      // Count the wave's cycles and time its passes
      if (compute_state != ComputeIdle) begin
        wave_nodes = int'(num_nodes);
        if ((compute_state != ComputeBarrier) && (compute_state != ComputeLeave)) counted++;
        if ((compute_state == ComputeRun) && (last_state != ComputeRun)) begin
          run_start   = cycle;
          run_counted = counted;
          passes++;
        end
        if ((compute_state != ComputeRun) && (last_state == ComputeRun)) begin
          runs.push_back(cycle - run_start);
          run_exit = compute_state;
        end
        aim_count(engine, wave_nodes, counted);
      end
      last_state = compute_state;
    end
  end

endmodule

bind pgn_engine tb_wdog_probe u_wdog_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .compute_state(u_seq.u_compute.state),
    .num_nodes    (u_seq.u_compute.context_word.num_nodes)
);
