// Feature memory access order checker

module pgn_feature_buf_order_checker
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned HALVES = 8,
    parameter int unsigned ADDR_WIDTH = 8,
    parameter int unsigned PORT_WIDTH = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [ PORTS-1:0]                 port_flush,
    input logic [ PORTS-1:0]                 req_valid,
    input logic [ PORTS-1:0]                 req_ready,
    input logic [ PORTS-1:0]                 req_write,
    input logic [ PORTS-1:0][ADDR_WIDTH-1:0] req_word,
    input logic [ PORTS-1:0][    HALVES-1:0] req_need,
    input logic [ PORTS-1:0][    WORD_W-1:0] req_wdata,
    input logic [ PORTS-1:0]                 grant,
    input logic [ PORTS-1:0]                 read_second,
    input logic [HALVES-1:0][  WORD_W/2-1:0] half_data
);

  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned CountWidth = 3;
  // Cycles a followed write waits for a read of its word before the next is followed
  localparam int unsigned Patience = 64;

  // Requests that enter a queue. One taken in a flush cycle is dropped with the queue.
  logic [PORTS-1:0]                 accepted;
  logic [PORTS-1:0]                 taken_read;
  logic [PORTS-1:0]                 taken_write;
  logic [PORTS-1:0][CountWidth-1:0] outstanding;
  logic [PORTS-1:0][CountWidth-1:0] queued;

  assign accepted    = req_valid & req_ready;
  assign taken_read  = accepted & ~req_write & ~port_flush;
  assign taken_write = accepted & req_write & ~port_flush;

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (!rst_n || port_flush[p]) begin
        outstanding[p] <= '0;
        queued[p]      <= '0;
      end else begin
        outstanding[p] <= outstanding[p] + CountWidth'(taken_read[p]) - CountWidth'(read_second[p]);
        queued[p] <= queued[p] + CountWidth'(taken_read[p] || taken_write[p]) -
            CountWidth'(grant[p]);
      end
    end
  end

  // Follow one write at a time until it reaches the memory, and note which of its
  // halves no later write has covered since
  logic                                        write_marked;
  logic                                        write_pending;
  logic        [PORT_WIDTH-1:0]                write_port;
  logic        [ADDR_WIDTH-1:0]                write_word;
  logic        [    HALVES-1:0]                write_bank;
  logic        [CountWidth-1:0]                write_ahead;
  logic        [    HALVES-1:0]                write_live;
  logic        [           1:0][HalfWidth-1:0] write_data;
  int unsigned                                 write_age;

  // Follow one read of that word to its answer
  logic                                        read_marked;
  logic        [PORT_WIDTH-1:0]                read_port;
  logic        [CountWidth-1:0]                read_ahead;
  logic        [    HALVES-1:0]                read_live;

  // Halves of each word that a request accepted this cycle covers
  logic        [     PORTS-1:0][   HALVES-1:0] covered;
  logic        [     PORTS-1:0]                same_word;
  logic        [     PORTS-1:0][   HALVES-1:0] covered_by_others;
  logic        [    HALVES-1:0]                covered_word;
  logic        [     PORTS-1:0][   HALVES-1:0] bank_of;
  logic                                        answer;

  // Mark both halves of the bank that a request names
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        bank_of[p][h] = req_need[p][h-h%2] || req_need[p][h-h%2+1];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      same_word[p] = (req_word[p] == write_word) && (bank_of[p] == write_bank);
      covered[p]   = (accepted[p] && req_write[p]) ? req_need[p] : '0;
    end
    covered_word = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      covered_by_others[p] = '0;
      if (same_word[p]) begin
        covered_word = covered_word | covered[p];
      end
      for (int unsigned q = 0; q < PORTS; q++) begin
        if ((q != p) && (req_word[q] == req_word[p]) && (bank_of[q] == bank_of[p])) begin
          covered_by_others[p] = covered_by_others[p] | covered[q];
        end
      end
    end
    answer = read_marked && read_second[read_port] && (read_ahead == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_marked  <= 1'b0;
      write_pending <= 1'b0;
      read_marked   <= 1'b0;
    end else begin
      // Step the followed write through its queue. A flush of its port before the grant
      // drops it, and the followed read then expects nothing.
      if (write_marked && write_pending) begin
        if (port_flush[write_port]) begin
          write_marked  <= 1'b0;
          write_pending <= 1'b0;
          read_live     <= '0;
        end else if (grant[write_port]) begin
          if (write_ahead == '0) begin
            write_pending <= 1'b0;
          end else begin
            write_ahead <= write_ahead - 1'b1;
          end
        end
      end

      // Remove the halves that a later write covers, and let go of a write that has no
      // live half left or found no read in time
      if (write_marked) begin
        write_live <= write_live & ~covered_word;
        write_age  <= write_age + 1;
        if (!read_marked && !write_pending &&
            (((write_live & ~covered_word) == '0) || (write_age > Patience))) begin
          write_marked <= 1'b0;
        end
      end

      // Follow the next write, less the halves that another port writes in its cycle
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (!write_marked && !read_marked && taken_write[p]) begin
          write_marked  <= 1'b1;
          write_pending <= 1'b1;
          write_port    <= PORT_WIDTH'(p);
          write_word    <= req_word[p];
          write_bank    <= bank_of[p];
          write_ahead   <= queued[p] - CountWidth'(grant[p]);
          write_data    <= req_wdata[p];
          write_live    <= req_need[p] & ~covered_by_others[p];
          write_age     <= 0;
        end
      end

      // Step the followed read to its answer, then let go of the write too
      if (read_marked) begin
        if (port_flush[read_port] || answer) begin
          read_marked  <= 1'b0;
          write_marked <= 1'b0;
        end else if (read_second[read_port]) begin
          read_ahead <= read_ahead - 1'b1;
        end
      end

      // Follow a read of the written word taken in a later cycle
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (!read_marked && write_marked && !(write_pending && port_flush[write_port]) &&
            taken_read[p] && same_word[p] &&
            ((req_need[p] & write_live & ~covered_by_others[p]) != '0)) begin
          read_marked <= 1'b1;
          read_port   <= PORT_WIDTH'(p);
          read_ahead  <= outstanding[p] - CountWidth'(read_second[p]);
          read_live   <= req_need[p] & write_live & ~covered_by_others[p];
        end
      end
    end
  end

  // A read gets the data of the last write to its word that the ports accepted before it
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_read_data :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) answer && read_live[h] |-> (half_data[h] == write_data[h%2]));
  end

endmodule

bind pgn_feature_buf pgn_feature_buf_order_checker #(
    .PORTS(PORTS),
    .HALVES(Halves),
    .ADDR_WIDTH(BankAddrWidth),
    .PORT_WIDTH(PortWidth)
) u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .port_flush(port_flush),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_write(req_write),
    .req_word(req_word),
    .req_need(req_need),
    .req_wdata(req_wdata),
    .grant(grant),
    .read_second(read_second),
    .half_data(half_data)
);
