// Feature memory port model

module tb_gemm_fbuf_model
  import pgn_pkg::*;
#(
    parameter int unsigned WORDS = FEAT_WORDS,
    parameter string NAME = "feature memory"
) (
    input logic              clk,
    input logic              rst_n,
          pgn_fbuf_if.memory rd,
          pgn_fbuf_if.memory wr,
    // Percent of cycles in which each port takes a request
    input int unsigned       rd_ready_percent,
    input int unsigned       wr_ready_percent
);

  logic        [WORD_W-1:0] memory     [       WORDS];
  int unsigned              write_count[       WORDS] [2];
  int unsigned              errors = 0;

  logic        [WORD_W-1:0] read_data  [FBUF_LATENCY];
  logic                     read_valid [FBUF_LATENCY];

  // Refuse requests at random, as bank conflicts do
  always @(posedge clk) begin
    rd.req_ready <= ($urandom_range(99) < rd_ready_percent);
    wr.req_ready <= ($urandom_range(99) < wr_ready_percent);
  end

  // Report a protocol error
  task automatic protocol_error(input string text);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t: %s: %s", $time, NAME, text);
    end
  endtask

  // Read port, answering FBUF_LATENCY cycles after acceptance
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FBUF_LATENCY; stage++) begin
        read_valid[stage] <= 1'b0;
      end
    end else begin
      for (int stage = 1; stage < FBUF_LATENCY; stage++) begin
        read_valid[stage] <= read_valid[stage-1];
        read_data[stage]  <= read_data[stage-1];
      end
      read_valid[0] <= rd.req_valid && rd.req_ready;
      read_data[0]  <= 'x;
      if (rd.req_valid && rd.req_ready) begin
        if (rd.req_write) begin
          protocol_error("write on the read port");
        end else if (rd.req_half == 2'b00 || $isunknown(rd.req_half)) begin
          protocol_error($sformatf("read with half mask %b", rd.req_half));
        end else if (32'(rd.req_addr) >= WORDS || $isunknown(rd.req_addr)) begin
          protocol_error($sformatf("read of word %0h", rd.req_addr));
        end else begin
          // Return unknown data in a half that was not read
          for (int half = 0; half < 2; half++) begin
            read_data[0][half*CHUNK_W+:CHUNK_W] <= rd.req_half[half] ?
                memory[rd.req_addr][half*CHUNK_W+:CHUNK_W] : 'x;
          end
        end
      end
    end
  end

  assign rd.rsp_valid = read_valid[FBUF_LATENCY-1];
  assign rd.rsp_data  = read_valid[FBUF_LATENCY-1] ? read_data[FBUF_LATENCY-1] : 'x;

  // Write port
  always @(posedge clk) begin
    if (rst_n && wr.req_valid && wr.req_ready) begin
      if (!wr.req_write) begin
        protocol_error("read on the write port");
      end else if (32'(wr.req_addr) >= WORDS || $isunknown(wr.req_addr)) begin
        protocol_error($sformatf("write of word %0h", wr.req_addr));
      end else if (wr.req_half != 2'b01 && wr.req_half != 2'b10) begin
        protocol_error($sformatf("write with half mask %b", wr.req_half));
      end else begin
        for (int half = 0; half < 2; half++) begin
          if (wr.req_half[half]) begin
            memory[wr.req_addr][half*CHUNK_W+:CHUNK_W] <= wr.req_wdata[half*CHUNK_W+:CHUNK_W];
            write_count[wr.req_addr][half] <= write_count[wr.req_addr][half] + 1;
          end
        end
      end
    end
  end

  // The write port is never read
  assign wr.rsp_valid = 1'b0;
  assign wr.rsp_data  = 'x;

endmodule
