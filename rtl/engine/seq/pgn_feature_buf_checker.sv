// Feature memory checker

module pgn_feature_buf_checker
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned HALVES = 8,
    parameter int unsigned ADDR_WIDTH = 8,
    parameter int unsigned PORT_WIDTH = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [ PORTS-1:0]                 port_flush,
    input logic [ PORTS-1:0]                 req_valid,
    input logic [ PORTS-1:0]                 req_ready,
    input logic [ PORTS-1:0]                 req_write,
    input logic [ PORTS-1:0][ADDR_WIDTH-1:0] req_word,
    input logic [ PORTS-1:0][    HALVES-1:0] req_need,
    input logic [ PORTS-1:0][    WORD_W-1:0] req_wdata,
    input logic [ PORTS-1:0]                 head_valid,
    input logic [ PORTS-1:0]                 head_write,
    input logic [ PORTS-1:0]                 eligible,
    input logic [ PORTS-1:0]                 grant,
    input logic [ PORTS-1:0][    HALVES-1:0] head_need,
    input logic [PORT_WIDTH-1:0]             rotation,
    input logic [ PORTS-1:0]                 read_second,
    input logic [HALVES-1:0][     PORTS-1:0] owner
);

  // Reads taken from a client and not yet answered: two queued, one in the RAM, one answering
  localparam int unsigned MaxOutstanding = 4;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    int unsigned outstanding;
    logic read_taken;
    logic [1:0] read_young;

    // Count reads between acceptance and response. A flush drops them all, and the count
    // restarts with the port's first read after the flush.
    assign read_taken = req_valid[p] && req_ready[p] && !req_write[p] && !port_flush[p];

    always_ff @(posedge clk) begin
      if (!rst_n || port_flush[p]) begin
        outstanding <= 0;
      end else begin
        outstanding <= outstanding + 32'(read_taken) - 32'(read_second[p]);
      end
    end

    // Reads of the last two cycles, which are too young to be answered
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_young <= '0;
      end else begin
        read_young <= {read_young[0], read_taken};
      end
    end

    // No response reaches a client after its flush for a read made before it. A read
    // answers three cycles after its acceptance at the soonest, so a response that
    // finds only younger reads counted belongs to a read from before the flush.
    a_no_response_after_flush :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        read_second[p] && !port_flush[p] |->
        outstanding > 32'(read_young[0]) + 32'(read_young[1]));

    // A flushed port is silent from the second cycle of its flush
    a_flush_silent :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        port_flush[p] && $past(port_flush[p]) |-> !read_second[p]);

    a_flush_no_grant :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        port_flush[p] && $past(port_flush[p]) |-> !grant[p]);

    a_flush_empties :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) port_flush[p] |=> !head_valid[p]);

    // Requests name at least one half
    a_half_named :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) req_valid[p] |-> (req_need[p] != '0));

    // A waiting request holds still, unless its client is flushed
    a_request_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        req_valid[p] && !req_ready[p] && !port_flush[p] |=> req_valid[p] && $stable(
        req_write[p]
    ) && $stable(
        req_word[p]
    ) && $stable(
        req_need[p]
    ));

    // Write data too, a read's data lanes are free
    a_write_data_held :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        req_valid[p] && req_write[p] && !req_ready[p] && !port_flush[p] |=> $stable(
        req_wdata[p]
    ));

    // Every queue head is granted in time, which the stamps' range relies on
    a_wait_bound :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        head_valid[p] |-> ##[0:2*PORTS*PORTS] (grant[p] || port_flush[p]));

    a_eligible_head :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) eligible[p] |-> head_valid[p]);

    // Read data returns two cycles after the grant, unless a flush discards it
    a_read_latency :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n))
        grant[p] && !head_write[p] && !port_flush[p] |-> ##2 (read_second[p] || $past(
        port_flush[p]
    )));

    a_no_spurious_response :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_second[p] |-> $past(
        grant[p] && !head_write[p], 2
    ));

    a_grant_only_heads :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) grant[p] |-> head_valid[p]);

    // Keep the reads in flight within what a client must track
    a_outstanding_bound :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) outstanding <= MaxOutstanding);

    a_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !req_ready[p]);
  end

  // Grant exactly what a serial walk over the rotation grants
  logic [PORTS-1:0] expected_grant;

  always_comb begin
    logic [HALVES-1:0] taken;
    int unsigned port;
    expected_grant = '0;
    taken = '0;
    for (int unsigned step = 0; step < PORTS; step++) begin
      port = (int'(rotation) + step) % PORTS;
      if (eligible[port] && ((head_need[port] & taken) == '0)) begin
        expected_grant[port] = 1'b1;
        taken = taken | head_need[port];
      end
    end
  end

  a_greedy_grant :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) grant == expected_grant);

  // A bank half serves one port a cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_half_exclusive :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(owner[h]));
  end

endmodule

bind pgn_feature_buf pgn_feature_buf_checker #(
    .PORTS(PORTS),
    .HALVES(Halves),
    .ADDR_WIDTH(BankAddrWidth),
    .PORT_WIDTH(PortWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .port_flush(port_flush),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_write(req_write),
    .req_word(req_word),
    .req_need(req_need),
    .req_wdata(req_wdata),
    .head_valid(head_valid),
    .head_write(head_write),
    .eligible(eligible),
    .grant(grant),
    .head_need(head_need),
    .rotation(rotation),
    .read_second(read_second),
    .owner(owner)
);
