// FIFO and skid buffer harness

module tb_fifo_harness #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter bit PASS_THROUGH = 1'b0,
    parameter bit SKID = 1'b0,
    parameter string NAME = "fifo"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned pops,
    output int unsigned full_cycles,
    output int unsigned empty_cycles
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned Capacity = SKID ? 2 : DEPTH;
  localparam int unsigned Warmup = 2 * Capacity + 8;

  // A single registered entry can only alternate push and pop
  localparam bit FullThroughput = SKID || PASS_THROUGH || DEPTH > 1;

  typedef enum int unsigned {
    PhaseRandom,
    PhaseFlow,
    PhaseFill,
    PhaseDrain,
    PhaseStall
  } phase_e;

  logic                         in_valid = 1'b0;
  logic                         in_ready;
  logic        [     WIDTH-1:0] in_data = '0;
  logic                         out_valid;
  logic                         out_ready = 1'b0;
  logic        [     WIDTH-1:0] out_data;
  logic        [CountWidth-1:0] count;

  logic        [     WIDTH-1:0] expected            [$];
  int unsigned                  sequence_number = 0;
  phase_e                       phase = PhaseRandom;
  int unsigned                  phase_left = 0;
  int unsigned                  phase_age = 0;
  int unsigned                  flow_stalls = 0;

  initial begin
    errors = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
  end

  if (SKID) begin : g_skid
    pgn_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
    assign count = CountWidth'(expected.size());
  end else begin : g_fifo
    pgn_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .PASS_THROUGH(PASS_THROUGH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end

  // Report one error
  task automatic fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t %s: %s", $time, NAME, message);
    end
  endtask

  // Draw a new data word, numbered so that loss and reordering show
  function automatic logic [WIDTH-1:0] next_word();
    logic [WIDTH-1:0] word;
    word = WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
    word[WIDTH-1-:8] = 8'(sequence_number);
    sequence_number++;
    return word;
  endfunction

  // Check, model and drive, all at the clock edge
  always @(posedge clk) begin
    bit accepted;
    bit flowing;
    accepted = 1'b0;

    if (!rst_n) begin
      if (in_ready) begin
        fail("in_ready while in reset");
      end
      expected.delete();
    end else begin
      if (!SKID && count !== CountWidth'(expected.size())) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      if (expected.size() == Capacity) begin
        full_cycles++;
      end
      if (expected.size() == 0) begin
        empty_cycles++;
      end
      flowing = phase == PhaseFlow && phase_age > Warmup;
      if (FullThroughput && flowing && !(out_valid && in_ready)) begin
        flow_stalls++;
        fail("transfer lost while both sides were ready");
      end

      // Pop and compare
      if (out_valid && out_ready) begin
        pops++;
        if (expected.size() == 0) begin
          fail("pop from an empty queue");
        end else begin
          if (out_data !== expected[0]) begin
            fail($sformatf("out_data %h, expected %h", out_data, expected[0]));
          end
          void'(expected.pop_front());
        end
      end

      // Push
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        accepted = 1'b1;
      end
    end

    // Pick the traffic phase, and warm up again after a reset
    if (!rst_n) begin
      phase_age <= 0;
    end else if (phase_left == 0) begin
      phase <= phase_e'($urandom_range(4));
      phase_left <= $urandom_range(400, 40);
      phase_age <= 0;
    end else begin
      phase_left <= phase_left - 1;
      phase_age  <= phase_age + 1;
    end

    // Hold the offered word until taken, and keep offering through reset
    if (!rst_n) begin
      if (!in_valid) begin
        in_valid <= 1'b1;
        in_data  <= next_word();
      end
    end else if (!in_valid || accepted) begin
      case (phase)
        PhaseFlow, PhaseFill: in_valid <= 1'b1;
        PhaseDrain: in_valid <= ($urandom_range(9) == 0);
        PhaseStall: in_valid <= ($urandom_range(1) == 0);
        default: in_valid <= ($urandom_range(9) < 6);
      endcase
      in_data <= next_word();
    end

    case (phase)
      PhaseFlow, PhaseDrain: out_ready <= 1'b1;
      PhaseFill: out_ready <= ($urandom_range(9) == 0);
      PhaseStall: out_ready <= 1'b0;
      default: out_ready <= ($urandom_range(9) < 6);
    endcase
  end

endmodule
