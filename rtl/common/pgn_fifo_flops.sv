// Flop FIFO

module pgn_fifo_flops #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit PASS_THROUGH = 1'b0,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);
  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);

  logic                    push;
  logic                    pop;
  logic [       WIDTH-1:0] storage       [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;

  // Accept while not full and out of reset, or also while full and popping when passing through
  if (PASS_THROUGH) begin : g_pass_through
    assign in_ready = rst_n && ((count != Full) || (out_valid && out_ready));
  end else begin : g_registered_ready
    assign in_ready = rst_n && (count != Full);
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count         <= '0;
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
      if (push) begin
        write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

  assign out_valid = (count != '0);
  assign out_data  = storage[read_pointer];

endmodule
