// Graph vector store checker

module pgn_gvec_store_checker
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned HALVES = 8,
    parameter int unsigned ADDR_WIDTH = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [ PORTS-1:0]                 req_valid,
    input logic [ PORTS-1:0]                 req_write,
    input logic [ PORTS-1:0][ADDR_WIDTH-1:0] req_word,
    input logic [ PORTS-1:0][    HALVES-1:0] req_need,
    input logic [ PORTS-1:0][    WORD_W-1:0] req_wdata,
    input logic [ PORTS-1:0]                 accept,
    input logic [ PORTS-1:0]                 read_second,
    input logic [HALVES-1:0][     PORTS-1:0] owner
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Requests name at least one half
    a_half_named :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) req_valid[p] |-> (req_need[p] != '0));

    // A waiting request holds still
    a_request_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        req_valid[p] && !accept[p] |=> req_valid[p] && $stable(
        req_write[p]
    ) && $stable(
        req_word[p]
    ) && $stable(
        req_need[p]
    ));

    // Write data too, a read's data lanes are free
    a_write_data_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        req_valid[p] && req_write[p] && !accept[p] |=> $stable(
        req_wdata[p]
    ));

    // Every request is served within one rotation
    a_no_starvation :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) req_valid[p] |-> ##[0:PORTS-1] accept[p]);

    // Read data returns exactly FBUF_LATENCY cycles after acceptance
    a_read_latency :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        accept[p] && !req_write[p] |-> ##FBUF_LATENCY read_second[p]);

    a_no_spurious_response :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_second[p] |-> $past(
        accept[p] && !req_write[p], FBUF_LATENCY
    ));

    a_accept_only_requests :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) accept[p] |-> req_valid[p]);
  end

  // A bank half serves one port a cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_half_exclusive :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(owner[h]));
  end

endmodule

bind pgn_gvec_store pgn_gvec_store_checker #(
    .PORTS(PORTS),
    .HALVES(Halves),
    .ADDR_WIDTH(BankAddrWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_write(req_write),
    .req_word(req_word),
    .req_need(req_need),
    .req_wdata(req_wdata),
    .accept(accept),
    .read_second(read_second),
    .owner(owner)
);
