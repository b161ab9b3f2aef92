// Scatter staging buffer model

module tb_gemm_stage_model
  import pgn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,
          pgn_stage_if.buffer stage,
    // Percent of cycles in which a free slot takes a write
    input int unsigned        ready_percent
);

  logic [CHUNK_W-1:0] staged[string];
  int unsigned writes = 0;
  int unsigned errors = 0;
  int complete = 0;
  int released = 0;
  int release_due = -1;
  logic ready_draw = 1'b0;

  function automatic string key(input int node, input int group);
    return $sformatf("%0d.%0d", node, group);
  endfunction

  // Release each complete group a few cycles later, as the scatter does
  always @(negedge clk) begin
    ready_draw <= ($urandom_range(99) < ready_percent);
  end

  assign stage.wr_ready = rst_n && ready_draw && (32'(stage.wr_chunk) < released + 2);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      complete    <= 0;
      released    <= 0;
      release_due <= -1;
      if (start) begin
        staged.delete();
        writes <= 0;
      end
    end else begin
      if (stage.wr_valid && stage.wr_ready) begin
        if (staged.exists(key(int'(stage.wr_node), int'(stage.wr_chunk)))) begin
          errors++;
          $display("ERROR %0t: staging: node %0d group %0d written twice", $time, stage.wr_node,
                   stage.wr_chunk);
        end
        if (int'(stage.wr_chunk) != complete) begin
          errors++;
          $display("ERROR %0t: staging: group %0d written while %0d is open", $time,
                   stage.wr_chunk, complete);
        end
        staged[key(int'(stage.wr_node), int'(stage.wr_chunk))] = stage.wr_data;
        writes <= writes + 1;
        if (stage.wr_last) complete <= complete + 1;
      end
      if (released < complete && release_due < 0) begin
        release_due <= $urandom_range(40);
      end else if (release_due == 0) begin
        released    <= released + 1;
        release_due <= -1;
      end else if (release_due > 0) begin
        release_due <= release_due - 1;
      end
    end
  end

endmodule
