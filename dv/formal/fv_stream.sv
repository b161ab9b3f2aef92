// Stream buffer properties

module fv_stream #(
    parameter int unsigned KIND = 0,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4,
    parameter bit PASS_THROUGH = 1'b0,
    parameter int unsigned LATENCY = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             mark
);

  localparam int unsigned KindFifo = 0;
  localparam int unsigned Capacity = (KIND == KindFifo) ? DEPTH : 2;
  localparam int unsigned OccupancyWidth = $clog2(Capacity + 1);
  localparam int unsigned WaitWidth = $clog2(LATENCY + 2);

  logic                      in_ready;
  logic                      out_valid;
  logic [         WIDTH-1:0] out_data;
  logic                      push;
  logic                      pop;
  logic [OccupancyWidth-1:0] occupancy;
  logic                      marked;
  logic [         WIDTH-1:0] marked_data;
  logic [OccupancyWidth-1:0] ahead;
  logic [     WaitWidth-1:0] waiting;
  // Starts low in a proof, and the first reset sets it
  logic                      started = 1'b0;

  // Design under proof
  if (KIND == KindFifo) begin : g_fifo
    logic [$clog2(DEPTH + 1)-1:0] count;

    pgn_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .PASS_THROUGH(PASS_THROUGH)
    ) u_dut (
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

    // Check the count and the ready against the entries held
    a_count :
    assert property (@(posedge clk) !started || !rst_n || (count == occupancy));
    a_ready_when_room :
    assert property (@(posedge clk) !started || !rst_n || (occupancy == Capacity) || in_ready);

    // Lemmas of the RAM form, which let induction close without walking the whole depth
    if ((DEPTH * WIDTH > 4096) || (DEPTH > 32)) begin : g_ram_lemmas
      localparam int unsigned PrefetchDepth = 3;

      int unsigned ram_count;
      int unsigned read_pointer;
      int unsigned write_pointer;
      int unsigned returning;
      int unsigned prefetched;
      int unsigned prefetch_read;
      int unsigned prefetch_write;
      int unsigned position;
      logic        in_prefetch;
      logic        in_flight;
      logic        in_ram;

      assign ram_count = 32'(u_dut.g_ram.ram_count);
      assign read_pointer = 32'(u_dut.g_ram.read_pointer);
      assign write_pointer = 32'(u_dut.g_ram.write_pointer);
      assign returning = 32'(u_dut.g_ram.read_returning);
      assign prefetched = 32'(u_dut.g_ram.prefetch_count);
      assign prefetch_read = 32'(u_dut.g_ram.u_prefetch.read_pointer);
      assign prefetch_write = 32'(u_dut.g_ram.u_prefetch.write_pointer);

      // Locate the marked entry
      assign in_prefetch = marked && (32'(ahead) < prefetched);
      assign in_flight = marked && (returning != 0) && (32'(ahead) == prefetched);
      assign in_ram = marked && (32'(ahead) >= prefetched + returning);
      assign position = (read_pointer + 32'(ahead) - prefetched - returning) % DEPTH;

      l_split :
      assert property (@(posedge clk) !started || !rst_n ||
                       (32'(count) == ram_count + returning + prefetched));
      l_ram_pointers :
      assert property (@(posedge clk) !started || !rst_n ||
                       ((read_pointer < DEPTH) && (write_pointer == (read_pointer + ram_count) % DEPTH)));
      l_prefetch_room :
      assert property (@(posedge clk) !started || !rst_n ||
                       (prefetched + returning <= PrefetchDepth));
      l_prefetch_pointers :
      assert property (@(posedge clk) !started || !rst_n || ((prefetch_read < PrefetchDepth) &&
                       (prefetch_write == (prefetch_read + prefetched) % PrefetchDepth)));
      l_marked_held :
      assert property (@(posedge clk) !started || !rst_n || !marked || (ahead < occupancy));
      for (genvar slot = 0; slot < PrefetchDepth; slot++) begin : g_prefetch_slot
        l_marked_prefetch :
        assert property (@(posedge clk) !started || !rst_n || !in_prefetch ||
                         ((prefetch_read + 32'(ahead)) % PrefetchDepth != slot) ||
                         (u_dut.g_ram.u_prefetch.u_storage.words[slot] == marked_data));
      end
      l_marked_in_flight :
      assert property (@(posedge clk) !started || !rst_n || !in_flight ||
                       (u_dut.g_ram.ram_rdata == marked_data));
      for (genvar word = 0; word < DEPTH; word++) begin : g_ram_word
        l_marked_ram :
        assert property (@(posedge clk) !started || !rst_n || !in_ram || (position != word) ||
                         (u_dut.g_ram.u_ram.u_storage.words[word] == marked_data));
      end
    end
  end else begin : g_skid
    pgn_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Count the entries held and follow one marked entry to the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      marked    <= 1'b0;
      ahead     <= '0;
      waiting   <= '0;
    end else begin
      occupancy <= occupancy + OccupancyWidth'(push) - OccupancyWidth'(pop);
      if (marked && pop) begin
        if (ahead == '0) begin
          marked <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end else if (!marked && mark && push) begin
        marked      <= 1'b1;
        marked_data <= in_data;
        ahead       <= occupancy - OccupancyWidth'(pop);
      end
      waiting <= (occupancy != '0 && !out_valid) ? waiting + 1'b1 : '0;
    end
  end

  // The marked entry leaves after those ahead of it, with its own data
  a_order_and_data :
  assert property (@(posedge clk) !started || !rst_n || !(marked && pop && ahead == '0) ||
                   (out_data == marked_data));

  // Nothing is offered that was not written
  a_no_invented_entry :
  assert property (@(posedge clk) !started || !rst_n || !out_valid || (occupancy != '0));

  // No entry beyond the capacity
  a_capacity :
  assert property (@(posedge clk) !started || !rst_n || (occupancy <= Capacity));

  // A held entry is offered within the latency
  a_progress :
  assert property (@(posedge clk) !started || !rst_n || (waiting <= LATENCY));

  // Nothing is taken in reset
  a_reset_not_ready :
  assert property (@(posedge clk) !started || rst_n || !in_ready);

endmodule

// Storage words that the RAM form's lemmas read
bind pgn_fifo_flops fv_storage #(
    .WORDS(DEPTH),
    .WIDTH(WIDTH)
) u_storage (.storage(storage));

bind pgn_ram_1r1w fv_storage #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_storage (.storage(g_flops.memory));
