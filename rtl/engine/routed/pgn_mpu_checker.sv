// MPU checker

module pgn_mpu_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS       = NUM_MPUS,
    localparam int unsigned LocalNodes = MAX_NODES / MPUS
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      item_valid,
    input logic                                                      item_marker,
    input logic [  LocalNodes-1:0]                                   item_targets,
    input logic [EDGE_ROUND_W-1:0]                                   item_round,
    input logic                                                      item_parity,
    input logic                                                      credit,
    input logic                                                      edge_valid,
    input logic [EDGE_ROUND_W-1:0]                                   edge_round,
    input logic                                                      dst_valid,
    input logic                                                      dst_parity,
    input logic                                                      retire,
    input logic [EDGE_ROUND_W-1:0]                                   retire_round,
    input logic                                                      message_parity,
    input logic                                                      chunk_done,
    input logic                                                      chunk_done_parity,
    input logic                                                      msg_valid,
    input logic                                                      fin_valid,
    input logic                                                      update_push,
    input logic                                                      update_ready,
    input logic                                                      out_take,
    input logic                                                      out_available,
    input logic                                                      side_take,
    input logic                                                      side_available,
    input logic                                                      update_exit,
    input logic                                                      out_ready_in,
    input logic                                                      loop_back,
    input logic                                                      take_update,
    input logic                                                      take_message,
    input logic                                                      side_valid,
    input logic                                                      side_ready,
    input logic                                                      out_valid,
    input logic                                                      out_ready,
    input logic                                                      bypass_valid,
    input logic                                                      message_push,
    input logic                                                      response_valid,
    input logic                                                      issue,
    input logic                                                      routed,
    input logic [      OP_SLOTS:0]                                   stage_at,
    input logic                                                      stage_out_valid,
    input logic                                                      side_push,
    input logic                                                      side_push_uniform,
    input logic [             1:0][  CONST_VECTORS-1:0][CHUNK_W-1:0] consts,
    input logic [             1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec
);

  localparam int unsigned QueueWidth = $clog2(MPU_QUEUE_DEPTH + 1);
  localparam int unsigned LiveWidth = OUTSTANDING_W + 2;
  localparam int unsigned ItemWidth = 8;

  logic [ QueueWidth-1:0]                queued;
  logic [EDGE_ROUNDS-1:0][LiveWidth-1:0] round_live;
  logic [            1:0][LiveWidth-1:0] parity_live;
  logic [            1:0]                marker_live;
  logic [  ItemWidth-1:0]                items;

  function automatic logic [LiveWidth-1:0] targets(input logic [LocalNodes-1:0] mask);
    logic [LiveWidth-1:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < LocalNodes; bit_index++) begin
      count += LiveWidth'(mask[bit_index]);
    end
    return count;
  endfunction

  // Messages not yet retired, by round set and by chunk parity, and open chunks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued      <= '0;
      round_live  <= '0;
      parity_live <= '0;
      marker_live <= '0;
    end else begin
      queued <= queued + QueueWidth'(item_valid) - QueueWidth'(credit);
      for (int index = 0; index < EDGE_ROUNDS; index++) begin
        round_live[index] <= round_live[index] +
            ((item_valid && !item_marker && item_round == EDGE_ROUND_W'(index)) ? targets(
            item_targets) : '0) - LiveWidth'(retire && retire_round == EDGE_ROUND_W'(index));
      end
      for (int parity = 0; parity < 2; parity++) begin
        parity_live[parity] <= parity_live[parity] +
            ((item_valid && !item_marker && item_parity == parity[0]) ? targets(
            item_targets
        ) : '0) - LiveWidth'(retire && message_parity == parity[0]);
        if (item_valid && item_marker && item_parity == parity[0]) begin
          marker_live[parity] <= 1'b1;
        end else if (chunk_done && chunk_done_parity == parity[0]) begin
          marker_live[parity] <= 1'b0;
        end
      end
    end
  end

  // No register that a queued item needs changes before the item retires
  a_edge_piece_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) edge_valid |-> round_live[edge_round] == '0);

  a_destination_set_free :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) dst_valid |-> parity_live[dst_parity] == '0 && !marker_live[dst_parity]);

  // Constants and graph vectors of a parity change only while no item of it is open, so
  // the MPU's copies, which follow a cycle late, hold the value that every item reads
  for (genvar parity = 0; parity < 2; parity++) begin : g_operands
    a_operands_free :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) (consts[parity] != $past(
        consts[parity]
    )) || (gvec[parity] != $past(
        gvec[parity]
    )) |-> parity_live[parity] == '0 && !marker_live[parity]);
  end

  // Credits bound the queue
  a_queue_credit :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) item_valid |-> queued < QueueWidth'(MPU_QUEUE_DEPTH) || credit);

  a_multicast_targets :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) item_valid && !item_marker |-> item_targets != '0);

  // A chunk ends only after its messages, and never twice
  a_chunk_done_after_messages :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) chunk_done |-> marker_live[chunk_done_parity] && parity_live[chunk_done_parity] == '0);

  // The gather takes one message or one request a cycle, and aggregates find room
  a_gather_one_a_cycle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(msg_valid && fin_valid));

  a_update_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) update_push |-> update_ready);

  // No item enters without its exit place and side queue place
  a_out_reserved :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) out_take |-> out_available);

  a_side_reserved :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) side_take |-> side_available);

  a_update_exit_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) update_exit |-> out_ready_in);

  // One item a cycle takes the entry, and looping items never wait
  a_one_entry :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) $onehot0(
      {loop_back, take_update, take_message}
  ));

  // A side queue item waits only for a passing item at the exit
  a_side_waits_for_exit :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) side_valid && !side_ready |=> side_valid);

  // Items between entry and exit, in the ring, the function stage or the side queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items <= '0;
    end else begin
      items <= items + ItemWidth'(take_update || take_message) -
          ItemWidth'(message_push || update_exit);
    end
  end

  // One item a cycle reaches each merge: the exit, the update queue and the stage's place
  a_one_at_exit :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !(bypass_valid && side_valid && side_ready));

  a_one_into_updates :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !(response_valid && issue && !routed));

  a_stage_one_place :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(stage_at));

  a_stage_empty_when_out :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) stage_at == '0 |-> !stage_out_valid);

  // The stage is switched in, out or to another place only while the MPU holds no item
  a_stage_switch_empty :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) stage_at != $past(
      stage_at
  ) |-> items == '0);

  // Lane-uniform table ops never take the side queue's unit
  a_side_sixteen_lanes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) side_push |-> !side_push_uniform);

  a_result_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_valid && !out_ready |=> out_valid);

endmodule

bind pgn_mpu pgn_mpu_checker #(
    .MPUS(MPUS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .item_valid(mcast.item_valid),
    .item_marker(mcast.item_marker),
    .item_targets(mcast.item_targets),
    .item_round(mcast.item_round),
    .item_parity(mcast.item_parity),
    .credit(mcast.credit),
    .edge_valid(mcast.edge_valid),
    .edge_round(mcast.edge_round),
    .dst_valid(mcast.dst_valid),
    .dst_parity(mcast.dst_parity),
    .retire(mcast.retire),
    .retire_round(mcast.retire_round),
    .message_parity(exit_item.parity),
    .chunk_done(mcast.chunk_done),
    .chunk_done_parity(mcast.chunk_done_parity),
    .msg_valid(agg.msg_valid),
    .fin_valid(agg.fin_valid),
    .update_push(update_push),
    .update_ready(update_ready),
    .out_take(out_take),
    .out_available(out_available),
    .side_take(side_take),
    .side_available(side_available),
    .update_exit(update_exit),
    .out_ready_in(out_ready_in),
    .loop_back(loop_back),
    .take_update(take_update),
    .take_message(take_message),
    .side_valid(side_valid),
    .side_ready(side_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .bypass_valid(bypass_valid),
    .message_push(message_push),
    .response_valid(response_valid),
    .issue(issue),
    .routed(routed),
    .stage_at(stage_at),
    .stage_out_valid(stage_out.valid),
    .side_push(side_in.valid),
    .side_push_uniform(!side_in.sqrt && side_in.active && op_uniform(
        side_in, local_cfg.msg_uniform, local_cfg.upd_uniform
    )),
    .consts(consts),
    .gvec(gvec)
);
