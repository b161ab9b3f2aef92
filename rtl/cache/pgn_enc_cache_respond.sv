// Encoding cache response ports

module pgn_enc_cache_respond
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter int unsigned PORTS = NUM_ENGINES
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Refusals from the lookup
    input  logic                                                refuse_valid,
    input  logic           [      PORT_W-1:0]                   refuse_port,
    input  logic           [WAITER_TAG_W-1:0]                   refuse_tag,
    output logic           [       PORTS-1:0]                   refuse_sent,
    // Failed fills
    input  logic           [       PORTS-1:0]                   error_valid,
    input  logic           [       PORTS-1:0][WAITER_TAG_W-1:0] error_tag,
    input  cache_status_e  [       PORTS-1:0]                   error_status,
    input  logic           [       PORTS-1:0][ BEAT_ADDR_W-1:0] error_addr,
    output logic           [       PORTS-1:0]                   error_take,
    // Data words
    input  logic                                                word_valid,
    input  logic           [      PORT_W-1:0]                   word_port,
    input  response_meta_t                                      word_meta,
    input  logic           [      WORD_W-1:0]                   word_data,
    // Ports
    output logic           [       PORTS-1:0]                   rsp_valid,
    output response_meta_t [       PORTS-1:0]                   rsp_meta,
    output logic           [       PORTS-1:0][ BEAT_ADDR_W-1:0] rsp_addr,
    output logic           [      WORD_W-1:0]                   rsp_data
);

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic                    refuse_push;
    logic                    refuse_pending;
    logic [WAITER_TAG_W-1:0] refuse_head;
    logic                    data_here;

    // Refusals wait while a data response holds the port. The lookup reserves
    // room before it grants a request, so the queue is never full on a push.
    assign refuse_push = refuse_valid && (refuse_port == PORT_W'(port));

    /* verilator lint_off PINCONNECTEMPTY */
    pgn_fifo #(
        .WIDTH(WAITER_TAG_W),
        .DEPTH(REFUSE_DEPTH)
    ) u_refusals (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(refuse_push),
        .in_ready(),
        .in_data(refuse_tag),
        .out_valid(refuse_pending),
        .out_ready(refuse_sent[port]),
        .out_data(refuse_head),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Data words first, then refusals, then fill errors
    assign data_here = word_valid && (word_port == PORT_W'(port));
    assign refuse_sent[port] = !data_here && refuse_pending;
    assign error_take[port] = !data_here && !refuse_pending && error_valid[port];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_valid[port] <= 1'b0;
      end else begin
        rsp_valid[port] <= data_here || refuse_pending || error_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (data_here) begin
        rsp_meta[port] <= word_meta;
      end else if (refuse_pending) begin
        rsp_meta[port] <= '{
            tag: refuse_head,
            status: CACHE_REFUSED,
            hit: 1'b0,
            word: '0,
            last: 1'b1,
            overflow: 1'b0
        };
      end else if (error_valid[port]) begin
        rsp_meta[port] <= '{
            tag: error_tag[port],
            status: error_status[port],
            hit: 1'b0,
            word: '0,
            last: 1'b1,
            overflow: 1'b0
        };
      end
    end

    // Failed read's address, meaningful with an error status only
    always_ff @(posedge clk) begin
      if (error_take[port]) begin
        rsp_addr[port] <= error_addr[port];
      end
    end
  end

  // One data bus serves every port, since one word is read a cycle
  always_ff @(posedge clk) begin
    if (word_valid) begin
      rsp_data <= word_data;
    end
  end

endmodule
