// Graph front end checker

module pgn_cmd_graph_fetch_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       read_valid,
    input logic                       read_ready,
    input logic [    BEAT_ADDR_W-1:0] read_addr,
    input logic [MEM_REQ_BEATS_W-1:0] read_beats,
    input logic [          STAGE_W:0] stage_used,
    input logic                       queue_push,
    input logic                       queue_in_ready,
    input logic                       beat_valid,
    input logic                       beat_expected,
    input logic                       record_valid,
    input logic                       insert_valid
);

  a_read_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) read_valid && !read_ready |=> read_valid && $stable(
      read_addr
  ) && $stable(
      read_beats
  ));

  // One request is one burst, so a failed burst is a failed request
  a_read_one_burst :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) read_valid |-> (read_beats != '0) && (read_beats <= MEM_REQ_BEATS_W'(DESC_REQ_BEATS)) &&
      ((PAGE_W + 1)'(read_addr[PAGE_W-1:0]) + read_beats <= (PAGE_W + 1)'(PAGE_BEATS)));

  // Staging and queue room are reserved before the data comes
  a_stage_bound :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) stage_used <= (STAGE_W + 1)'(STAGE_DEPTH));

  a_queue_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) queue_push |-> queue_in_ready);

  a_beat_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) beat_valid |-> beat_expected);

  a_one_output :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(record_valid && insert_valid));

endmodule

bind pgn_cmd_graph_fetch pgn_cmd_graph_fetch_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_addr(read_addr),
    .read_beats(read_beats),
    .stage_used(stage_used),
    .queue_push(read_pipe[1]),
    .queue_in_ready(queue_in_ready),
    .beat_valid(beat_valid),
    .beat_expected(request_valid[beat_request] &&
                   (request_received[beat_request] != request_size[beat_request])),
    .record_valid(record_valid),
    .insert_valid(insert_valid)
);
