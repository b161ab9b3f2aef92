// Feature memory read port model with random stalls and latency

module tb_fbuf_read_model
  import pgn_pkg::*;
#(
    parameter int MAX_EXTRA = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input int                             ready_percent,
    input int                             extra_percent,
    input logic              [WORD_W-1:0] lookup,
          pgn_fbuf_if.memory              port
);

  typedef struct {
    longint due;
    logic [WORD_W-1:0] data;
  } response_t;

  response_t queue[$];
  longint now = 0;
  longint last_due = 0;
  int errors = 0;
  logic waiting = 1'b0;
  logic [FEAT_ADDR_W+1:0] held;

  initial begin
    port.req_ready = 1'b0;
    port.rsp_valid = 1'b0;
    port.rsp_data  = '0;
  end

  always @(negedge clk) begin
    port.req_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  // Responses in request order, one to four cycles after the request is taken
  always @(posedge clk) begin
    response_t response;
    now <= now + 1;
    port.rsp_valid <= 1'b0;
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (queue.size() != 0 && queue[0].due <= now) begin
        port.rsp_valid <= 1'b1;
        port.rsp_data  <= queue[0].data;
        void'(queue.pop_front());
      end
      if (port.req_valid && port.req_ready) begin
        response.due = now + 1 +
            (($urandom_range(99) < extra_percent) ? $urandom_range(MAX_EXTRA) : 0);
        if (response.due <= last_due) response.due = last_due + 1;
        last_due = response.due;
        response.data = lookup;
        queue.push_back(response);
      end
      if (port.req_valid && port.req_write) begin
        $display("ERROR: write on a read port");
        errors++;
      end
      if (waiting && (!port.req_valid || {port.req_addr, port.req_half} != held)) begin
        $display("ERROR: read request changed while waiting");
        errors++;
      end
    end
    waiting <= rst_n && port.req_valid && !port.req_ready;
    held <= {port.req_addr, port.req_half};
  end

endmodule
