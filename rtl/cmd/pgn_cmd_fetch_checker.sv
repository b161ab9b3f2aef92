// Job fetch checker

module pgn_cmd_fetch_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             read_valid,
    input logic                                             read_ready,
    input logic       [    BEAT_ADDR_W-1:0]                 read_addr,
    input logic       [MEM_REQ_BEATS_W-1:0]                 read_beats,
    input read_kind_e                                       read_kind,
    input logic       [                1:0]                 ring_advance,
    input logic                                             ring,
    input logic       [                1:0][AXI_ADDR_W-1:0] ring_base,
    input logic       [                1:0][          15:0] ring_tail,
    input logic                                             epoch_start,
    input logic       [        EPOCH_W-1:0]                 epoch,
    input logic                                             job_push,
    input logic                                             accept,
    input logic                                             load_valid,
    input logic       [     JOB_WORD_W-1:0]                 load_index
);

  // Read requests
  a_read_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) read_valid && !read_ready |=> read_valid && $stable(
      read_addr
  ) && $stable(
      read_beats
  ) && $stable(
      read_kind
  ));

  a_read_size :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) read_valid |-> (read_beats != '0) && (read_beats <= MEM_REQ_BEATS_W'(MEM_MAX_REQ_BEATS)));

  // The descriptor read addresses the ring's current entry, although its
  // address was summed a cycle ahead of the pick
  a_entry_addr :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) read_valid && read_kind == READ_JOB |-> read_addr ==
      ring_base[ring][AXI_ADDR_W-1:6] + BEAT_ADDR_W'(ring_tail[ring]));

  // One ring entry at a time
  a_one_advance :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(ring_advance));

  // The epoch moves by one, and only with epoch_start
  a_epoch_step :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) epoch_start |-> epoch == $past(
      epoch
  ) + 1'b1);

  // The disable covers only the edges that sample the reset low, so at the first edge after
  // a reset the epoch is held to its reset value, not to the value from before the reset
  a_epoch_only_at_start :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      !epoch_start |-> ($past(rst_n) ? $stable(epoch) : epoch == '0));

  // Every accepted job takes a context, and broadcast words stay in range
  a_accept_pushes :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) accept |-> job_push);

  a_load_index :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_valid |-> load_index < JOB_WORD_W'(JOB_WORDS));

endmodule

bind pgn_cmd_fetch pgn_cmd_fetch_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_addr(read_addr),
    .read_beats(read_beats),
    .read_kind(read_kind),
    .ring_advance(ring_advance),
    .ring(ring),
    .ring_base(ring_base),
    .ring_tail(ring_tail),
    .epoch_start(epoch_start),
    .epoch(epoch),
    .job_push(job_push),
    .accept(accept),
    .load_valid(load_valid),
    .load_index(load_index)
);
