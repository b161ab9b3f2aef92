// Scatter staging buffer checker

module pgn_scatter_stage_checker
  import pgn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   write,
    input logic                   write_valid,
    input logic                   write_ready,
    input logic [     NODE_W-1:0] write_node,
    input logic [CHUNK_IDX_W-1:0] write_chunk,
    input logic                   write_last,
    input logic                   release_slot,
    input logic                   src_read,
    input logic [FEAT_ADDR_W-1:0] src_addr,
    input logic                   dst_read,
    input logic [FEAT_ADDR_W-1:0] dst_addr
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_FULL
  } slot_state_e;

  // Slot states kept apart from the design's counters
  slot_state_e                   state          [2];
  logic        [CHUNK_IDX_W-1:0] group          [2];
  logic        [  CHUNK_IDX_W:0] next_release;
  logic                          release_parity;
  logic                          write_slot;
  logic                          src_slot;
  logic                          dst_slot;

  assign write_slot = write_chunk[0];
  assign src_slot = src_addr[NODE_W];
  assign dst_slot = dst_addr[NODE_W];
  assign release_parity = next_release[0];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      state[0]     <= SLOT_FREE;
      state[1]     <= SLOT_FREE;
      group[0]     <= '0;
      group[1]     <= '0;
      next_release <= '0;
    end else begin
      if (write) begin
        state[write_slot] <= write_last ? SLOT_FULL : SLOT_FILLING;
        group[write_slot] <= write_chunk;
      end
      if (release_slot) begin
        state[release_parity] <= SLOT_FREE;
        next_release <= next_release + 1'b1;
      end
    end
  end

  // A slot is overwritten only after the scatter released its last group
  a_no_overwrite :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n || start
  )) write |-> (state[write_slot] == SLOT_FREE) ||
      ((state[write_slot] == SLOT_FILLING) && (group[write_slot] == write_chunk)));

  // A waiting write holds still
  a_write_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_valid && !write_ready |=> write_valid && $stable(
      {write_node, write_chunk, write_last}
  ));

  // Groups arrive in order, one slot each
  a_group_order :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n || start
  )) write && (state[write_slot] == SLOT_FREE) |-> {1'b0, write_chunk} >= next_release);

  // A group is read only when it is complete
  a_src_complete :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n || start
  )) src_read |-> state[src_slot] == SLOT_FULL);

  a_dst_complete :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n || start
  )) dst_read |-> state[dst_slot] == SLOT_FULL);

  // Only a complete group is released, in order
  a_release_full :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n || start
  )) release_slot |-> (state[release_parity] == SLOT_FULL) &&
      (group[release_parity] == next_release[CHUNK_IDX_W-1:0]));

  // The GEMM never writes a RAM in the cycle the scatter reads it
  a_write_alone :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write |-> !(src_read && (src_slot == write_slot)) && !(dst_read && (dst_slot == write_slot)));

  c_overlap :
  cover property (@(posedge clk) disable iff ($sampled(!rst_n)) write && src_read);

endmodule

bind pgn_scatter_stage pgn_scatter_stage_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .write(write),
    .write_valid(wr.wr_valid),
    .write_ready(wr.wr_ready),
    .write_node(wr.wr_node),
    .write_chunk(wr.wr_chunk),
    .write_last(wr.wr_last),
    .release_slot(release_slot),
    .src_read(src_rd.req_valid),
    .src_addr(src_rd.req_addr),
    .dst_read(dst_rd.req_valid),
    .dst_addr(dst_rd.req_addr)
);
