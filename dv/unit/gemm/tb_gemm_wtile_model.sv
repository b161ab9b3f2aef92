// Weight buffer port model

module tb_gemm_wtile_model
  import pgn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pgn_wtile_if.buffer port,
    // Percent of cycles that take a request, and the response latency range
    input int unsigned        ready_percent,
    input int unsigned        min_latency,
    input int unsigned        extra_latency
);

  typedef logic [NUM_TREES-1:0][WORD_W-1:0] tile_t;

  tile_t                        tiles        [WBUF_TILES];
  longint unsigned              cycle = 0;
  longint unsigned              due_queue    [         $];
  logic            [TILE_W-1:0] tile_queue   [         $];
  longint unsigned              last_due = 0;
  int unsigned                  requests = 0;

  always @(posedge clk) begin
    port.req_ready <= ($urandom_range(99) < ready_percent);
  end

  // Accept requests and answer each once, in order, after its latency
  always @(posedge clk) begin
    longint unsigned due;
    cycle++;
    if (!rst_n) begin
      due_queue.delete();
      tile_queue.delete();
      port.rsp_valid <= 1'b0;
      port.rsp_tile  <= 'x;
      port.rsp_data  <= 'x;
      last_due = 0;
    end else begin
      if (port.req_valid && port.req_ready) begin
        due = cycle + min_latency - 1 + (extra_latency == 0 ? 0 : $urandom_range(extra_latency));
        if (due <= last_due) begin
          due = last_due + 1;
        end
        last_due = due;
        due_queue.push_back(due);
        tile_queue.push_back(port.req_tile);
        requests++;
      end
      if (due_queue.size() != 0 && due_queue[0] <= cycle) begin
        port.rsp_valid <= 1'b1;
        port.rsp_tile  <= tile_queue[0];
        port.rsp_data  <= tiles[tile_queue[0]];
        void'(due_queue.pop_front());
        void'(tile_queue.pop_front());
      end else begin
        port.rsp_valid <= 1'b0;
        port.rsp_tile  <= 'x;
        port.rsp_data  <= 'x;
      end
    end
  end

endmodule
