// Program store checker

module pgn_program_store_checker (
    input logic clk,
    input logic rst_n,
    input logic read_valid,
    input logic read_ready,
    input logic program_write,
    input logic answered
);

  // The broadcast always wins the RAM, and a read is answered two cycles after it is taken
  a_ready_needs_read :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_ready |-> read_valid && !program_write);

  a_read_answered :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) read_ready |-> ##2 answered);

endmodule

bind pgn_program_store pgn_program_store_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .program_write(program_write),
    .answered(read_pipe[1])
);
