// Error log merge

module pgn_cmd_errlog
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write responses that failed, never stalled
    input logic    write_error_valid,
    input errlog_t write_error,

    // Job-level errors
    input  logic    job_error_valid,
    output logic    job_error_ready,
    input  errlog_t job_error,

    // Graph records with an error code
    input  logic    graph_error_valid,
    output logic    graph_error_ready,
    input  errlog_t graph_error,

    // Host error log
    output logic    errlog_valid,
    input  logic    errlog_ready,
    output errlog_t errlog
);

  localparam int unsigned Sources = 3;
  localparam int unsigned WriteDepth = WRITE_TAGS + 1;

  logic    [Sources-1:0] queued_valid;
  logic    [Sources-1:0] queued_ready;
  errlog_t [Sources-1:0] queued;
  logic                  write_in_ready;
  logic    [Sources-1:0] pick;

  // One queue per source
  pgn_fifo #(
      .WIDTH($bits(errlog_t)),
      .DEPTH(WriteDepth)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(write_error_valid),
      .in_ready(write_in_ready),
      .in_data(write_error),
      .out_valid(queued_valid[0]),
      .out_ready(queued_ready[0]),
      .out_data(queued[0]),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pgn_fifo #(
      .WIDTH($bits(errlog_t)),
      .DEPTH(2)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_error_valid),
      .in_ready(job_error_ready),
      .in_data(job_error),
      .out_valid(queued_valid[1]),
      .out_ready(queued_ready[1]),
      .out_data(queued[1]),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pgn_fifo #(
      .WIDTH($bits(errlog_t)),
      .DEPTH(2)
  ) u_graph_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(graph_error_valid),
      .in_ready(graph_error_ready),
      .in_data(graph_error),
      .out_valid(queued_valid[2]),
      .out_ready(queued_ready[2]),
      .out_data(queued[2]),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Fixed priority, write errors first since they cannot wait
  assign pick = queued_valid & (~queued_valid + 1'b1);
  assign queued_ready = pick & {Sources{errlog_ready}};
  assign errlog_valid = (queued_valid != '0);

  always_comb begin
    errlog = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (pick[source]) begin
        errlog |= queued[source];
      end
    end
  end

  // The write queue holds one entry for every write that can be in flight
  logic unused_errlog;
  assign unused_errlog = write_in_ready;

endmodule
