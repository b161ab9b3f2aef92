// Node encoder checker

module pgn_edge_node_enc_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
#(
    parameter  int unsigned WRITE_DEPTH = 4,
    localparam int unsigned WriteCountW = $clog2(WRITE_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic [CACHE_TAG_W-1:0]      req_tag,
    input logic                        rsp_valid,
    input logic [NODE_SLOT_W-1:0]      response_slot,
    input logic [ NODE_SLOTS-1:0]      slot_busy,
    input logic [ NODE_SLOTS-1:0][3:0] slot_outstanding,
    input logic [ NODE_SLOTS-1:0]      lookup_up,
    input logic [ NODE_SLOTS-1:0]      lookup_down,
    input logic                        merge_read,
    input logic                        out_read,
    input logic                        write_push,
    input logic [WriteCountW-1:0]      write_count,
    input logic                        enc_ready
);

  // A request keeps its tag until the cache takes it
  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) req_valid && !req_ready |=> req_valid && $stable(
      req_tag
  ));

  // Responses belong to a slot in use, and never outnumber the lookups
  a_response_slot :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) rsp_valid |-> slot_busy[response_slot]);

  for (genvar slot = 0; slot < NODE_SLOTS; slot++) begin : g_slot
    a_no_underflow :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) lookup_down[slot] |-> (slot_outstanding[slot] != '0) || lookup_up[slot]);

    a_free_when_idle :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) !slot_busy[slot] |-> slot_outstanding[slot] == '0);
  end

  // One read of the sums a cycle, the merge first
  a_one_read :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(merge_read && out_read));

  // Words go into the write queue only with room reserved
  a_write_room :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_push |-> (write_count < WriteCountW'(WRITE_DEPTH)) || enc_ready);

endmodule

bind pgn_edge_node_enc pgn_edge_node_enc_checker #(
    .WRITE_DEPTH(WriteDepth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_tag(req_tag),
    .rsp_valid(rsp_valid),
    .response_slot(response_slot),
    .slot_busy(slot_busy),
    .slot_outstanding(slot_outstanding),
    .lookup_up(lookup_up),
    .lookup_down(lookup_down),
    .merge_read(merge_read),
    .out_read(out_read),
    .write_push(write_push),
    .write_count(write_count),
    .enc_ready(enc_wr.req_ready)
);
