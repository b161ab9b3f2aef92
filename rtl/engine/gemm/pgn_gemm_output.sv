// GEMM output queue and writes

module pgn_gemm_output
  import pgn_pkg::*;
  import pgn_gemm_pkg::*;
#(
    parameter int unsigned CREDITS  = 20,
    parameter int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Pass
    input  logic                                     pass_start,
    input  logic                                     pass_empty,
    input  logic               [      CHUNK_IDX_W:0] setup_groups,
    input  logic               [      CHUNK_IDX_W:0] groups,
    input  logic                                     to_gvec,
    input  logic                                     pass_stage,
    input  logic                                     pass_stage_only,
    input  logic                                     pass_gvec_buf,
    input  logic               [    FEAT_ADDR_W-1:0] pass_out_base,
    input  logic               [                2:0] pass_wpn,
    // Credits taken at issue
    input  logic                                     take,
    output logic                                     credit_available,
    // Finished chunks
    input  logic                                     push,
    input  gemm_out_entry_t                          push_entry,
    input  logic                                     push_overflow,
    output logic                                     push_ready,
    // Writes
    output logic                                     out_req_valid,
    input  logic                                     out_req_ready,
    output logic                                     gvec_out_req_valid,
    input  logic                                     gvec_out_req_ready,
    output logic               [    FEAT_ADDR_W-1:0] out_req_addr,
    output logic               [                1:0] out_req_half,
    output logic               [         WORD_W-1:0] out_req_wdata,
           pgn_stage_if.writer                       stage,
    // Progress
    output logic               [      CHUNK_IDX_W:0] groups_written,
    output logic                                     last_write,
    output logic                                     done,
    output logic               [GRAPHS_PER_WAVE-1:0] overflow
);

  gemm_out_entry_t head;
  logic head_valid;
  logic head_ready;
  logic head_written;
  logic head_staged;
  logic write_taken;
  logic stage_taken;
  logic pop;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CREDIT_W-1:0] queue_count;
  logic [CREDIT_W-1:0] credit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue the chunks
  pgn_fifo #(
      .WIDTH($bits(gemm_out_entry_t)),
      .DEPTH(CREDITS)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (queue_count)
  );

  // A row that emits takes its queue entry when it is issued
  pgn_credit #(
      .CREDITS(CREDITS)
  ) u_out_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (take),
      .give     (pop),
      .available(credit_available),
      .count    (credit_count)
  );

  // Write the chunks. In a staged pass each chunk also goes to the scatter's staging
  // buffer, and the two writes complete in either order. The output region is still
  // written, because a later pass may read it, except in an in-place pass, where the
  // update writes it from the staged chunk.
  assign out_req_valid = head_valid && !to_gvec && !head_written && !pass_stage_only;
  assign gvec_out_req_valid = head_valid && to_gvec;
  assign out_req_addr       = to_gvec ?
      FEAT_ADDR_W'({pass_gvec_buf, head.graph, head.group[CHUNK_IDX_W-1:1]}) :
      pass_out_base + FEAT_ADDR_W'(head.node) * FEAT_ADDR_W'(pass_wpn) +
      FEAT_ADDR_W'(head.group[CHUNK_IDX_W-1:1]);
  assign out_req_half = head.group[0] ? 2'b10 : 2'b01;
  assign out_req_wdata = {head.chunk, head.chunk};
  assign write_taken = to_gvec ? gvec_out_req_ready :
      (head_written || out_req_ready || pass_stage_only);
  // Use the staging buffer's ready only with a write request, because it compares the
  // head's group, which is unknown while the queue is empty
  assign stage_taken = !stage.wr_valid || stage.wr_ready;
  assign head_ready = write_taken && stage_taken;
  assign pop = head_valid && head_ready;

  assign stage.wr_valid = head_valid && pass_stage && !head_staged;
  assign stage.wr_node = head.node;
  assign stage.wr_chunk = head.group;
  assign stage.wr_last = head.group_last;
  assign stage.wr_data = head.chunk;

  always_ff @(posedge clk) begin
    if (!rst_n || pop) begin
      head_written <= 1'b0;
      head_staged  <= 1'b0;
    end else begin
      if (out_req_valid && out_req_ready) head_written <= 1'b1;
      if (stage.wr_valid && stage.wr_ready) head_staged <= 1'b1;
    end
  end
  assign last_write = pop && head.group_last && (groups_written + 1'b1 == groups);

  // Count the column groups written and finish the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_written <= '0;
      done           <= 1'b0;
    end else if (pass_start) begin
      groups_written <= '0;
      done           <= 1'b0;
    end else if (pass_empty) begin
      groups_written <= setup_groups;
      done           <= 1'b1;
    end else begin
      if (pop && head.group_last) begin
        groups_written <= groups_written + 1'b1;
      end
      done <= last_write;
    end
  end

  // Flag saturation on the row's graph
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
    end else if (pass_start) begin
      overflow <= '0;
    end else if (push && push_overflow) begin
      overflow[push_entry.graph] <= 1'b1;
    end
  end

endmodule
