// Synchronous FIFO

module pgn_fifo #(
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

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxFlopDepth = 32;
  localparam bit UseRam = (DEPTH * WIDTH > FlopBits) || (DEPTH > MaxFlopDepth);

  if (!UseRam) begin : g_flops
    pgn_fifo_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .PASS_THROUGH(PASS_THROUGH)
    ) u_fifo (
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

  end else begin : g_ram
    localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);
    localparam int unsigned PointerWidth = $clog2(DEPTH);
    localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
    localparam int unsigned PrefetchDepth = 3;
    localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

    logic                          push;
    logic                          pop;
    logic [      PointerWidth-1:0] write_pointer;
    logic [      PointerWidth-1:0] read_pointer;
    logic [        CountWidth-1:0] ram_count;
    logic [             WIDTH-1:0] ram_rdata;
    logic                          ram_read;
    logic                          read_returning;
    logic [PrefetchCountWidth-1:0] prefetch_count;
    logic [PrefetchCountWidth-1:0] prefetch_reserved;

    // Accept while not full and out of reset, or also while full and popping when passing through
    if (PASS_THROUGH) begin : g_pass_through
      assign in_ready = rst_n && ((count != Full) || (out_valid && out_ready));
    end else begin : g_registered_ready
      assign in_ready = rst_n && (count != Full);
    end

    assign push = in_valid && in_ready;
    assign pop = out_valid && out_ready;

    // Issue a RAM read whenever the prefetch buffer has room for its data
    assign prefetch_reserved = prefetch_count + PrefetchCountWidth'(read_returning);
    assign ram_read = (ram_count != '0) && (prefetch_reserved < PrefetchCountWidth'(PrefetchDepth));

    // Occupancy, RAM pointers and the count of words held in the RAM
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count          <= '0;
        write_pointer  <= '0;
        read_pointer   <= '0;
        ram_count      <= '0;
        read_returning <= 1'b0;
      end else begin
        if (push && !pop) begin
          count <= count + 1'b1;
        end else if (pop && !push) begin
          count <= count - 1'b1;
        end
        if (push) begin
          write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + 1'b1;
        end
        if (ram_read) begin
          read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + 1'b1;
        end
        if (push && !ram_read) begin
          ram_count <= ram_count + 1'b1;
        end else if (ram_read && !push) begin
          ram_count <= ram_count - 1'b1;
        end
        read_returning <= ram_read;
      end
    end

    pgn_ram_1r1w #(
        .WORDS(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ren  (ram_read),
        .raddr(read_pointer),
        .rdata(ram_rdata),
        .wen  (push),
        .waddr(write_pointer),
        .wdata(in_data)
    );

    // Prefetch buffer in front of the output. Its in_ready is left open
    // because a read issues only when the buffer has room for the data.
    /* verilator lint_off PINCONNECTEMPTY */
    pgn_fifo_flops #(
        .WIDTH(WIDTH),
        .DEPTH(PrefetchDepth)
    ) u_prefetch (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(read_returning),
        .in_ready(),
        .in_data(ram_rdata),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(prefetch_count)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
