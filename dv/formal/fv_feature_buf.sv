// Feature memory port properties

module fv_feature_buf
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 2,
    parameter int unsigned WORDS = 4,
    parameter int unsigned BANKS = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [PORTS-1:0]                  port_flush,
    input logic [PORTS-1:0]                  req_valid,
    input logic [PORTS-1:0]                  req_write,
    input logic [PORTS-1:0][FEAT_ADDR_W-1:0] req_addr,
    input logic [PORTS-1:0][            1:0] req_half,
    input logic [PORTS-1:0][     WORD_W-1:0] req_wdata,
    input logic [PORTS-1:0]                  mark_write,
    input logic [PORTS-1:0]                  mark_read
);

  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned Halves = 2 * BANKS;
  localparam int unsigned BankWords = WORDS / BANKS;
  localparam int unsigned AddrWidth = $clog2(WORDS);
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned PortWidth = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned CountWidth = 3;
  localparam int unsigned MaxOutstanding = 4;
  // Two turns of the wait bound that the stamps rely on, and the read latency
  localparam int unsigned MaxWait = 4 * PORTS * PORTS + 3;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);
  // Data bits followed, the lowest and highest of each half
  localparam int unsigned Lanes = 4;

  // Data bits of a word that the proof follows
  function automatic logic [Lanes-1:0] lanes(input logic [WORD_W-1:0] word);
    return {word[WORD_W-1], word[HalfWidth], word[HalfWidth-1], word[0]};
  endfunction

  // Halves of the word that a request names
  function automatic logic [Halves-1:0] need(input logic [FEAT_ADDR_W-1:0] address,
                                             input logic [1:0] half);
    logic [Halves-1:0] mask;
    mask = Halves'(half);
    return mask << (2 * (address[AddrWidth-1:0] >> BankAddrWidth));
  endfunction

  pgn_fbuf_if port[PORTS] ();

  logic [PORTS-1:0] req_ready;
  logic [PORTS-1:0] rsp_valid;
  logic [PORTS-1:0][WORD_W-1:0] rsp_data;
  logic [PORTS-1:0] accepted;
  logic [PORTS-1:0] taken_read;
  logic [PORTS-1:0] taken_write;
  logic [PORTS-1:0][CountWidth-1:0] outstanding;
  logic [PORTS-1:0][CountWidth-1:0] queued;
  // Starts low in a proof, and the first reset sets it
  logic started = 1'b0;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign port[p].req_valid = req_valid[p];
    assign port[p].req_write = req_write[p];
    assign port[p].req_addr  = req_addr[p];
    assign port[p].req_half  = req_half[p];
    assign port[p].req_wdata = req_wdata[p];
    assign req_ready[p]      = port[p].req_ready;
    assign rsp_valid[p]      = port[p].rsp_valid;
    assign rsp_data[p]       = port[p].rsp_data;
  end

  pgn_feature_buf #(
      .PORTS(PORTS),
      .WORDS(WORDS),
      .BANKS(BANKS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_flush(port_flush),
      .port(port)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Requests that enter a queue. One taken in a flush cycle is dropped with the queue.
  assign accepted    = req_valid & req_ready;
  assign taken_read  = accepted & ~req_write & ~port_flush;
  assign taken_write = accepted & req_write & ~port_flush;

  // Count the reads awaiting an answer and the requests queued on each port
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (!rst_n || port_flush[p]) begin
        outstanding[p] <= '0;
        queued[p]      <= '0;
      end else begin
        outstanding[p] <= outstanding[p] + CountWidth'(taken_read[p]) - CountWidth'(rsp_valid[p]);
        queued[p] <= queued[p] + CountWidth'(taken_read[p] || taken_write[p]) -
            CountWidth'(u_dut.grant[p]);
      end
    end
  end

  // Follow one marked write until it reaches the memory, and note which of its halves
  // no later write has covered since
  logic                              write_marked;
  logic                              write_pending;
  logic [ PortWidth-1:0]             write_port;
  logic [ AddrWidth-1:0]             write_word;
  logic [CountWidth-1:0]             write_ahead;
  logic [    Halves-1:0]             write_live;
  logic [     Lanes-1:0]             write_lanes;

  // Follow one marked read to its answer
  logic                              read_marked;
  logic [ PortWidth-1:0]             read_port;
  logic [CountWidth-1:0]             read_ahead;
  logic [    Halves-1:0]             read_live;
  logic [     Lanes-1:0]             read_expect;
  logic [ WaitWidth-1:0]             read_wait;

  // Halves of each word that a request accepted this cycle covers
  logic [     PORTS-1:0][Halves-1:0] covered;
  logic [     PORTS-1:0]             same_word;
  logic [     PORTS-1:0][Halves-1:0] covered_by_others;
  logic [    Halves-1:0]             covered_word;
  logic [     PORTS-1:0]             answer;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      same_word[p] = req_addr[p][AddrWidth-1:0] == write_word;
      covered[p] = (accepted[p] && req_write[p]) ? need(req_addr[p], req_half[p]) : '0;
      answer[p] = read_marked && (read_port == PortWidth'(p)) && rsp_valid[p] && (read_ahead == '0);
    end
    covered_word = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      covered_by_others[p] = '0;
      if (same_word[p]) begin
        covered_word = covered_word | covered[p];
      end
      for (int unsigned q = 0; q < PORTS; q++) begin
        if (q != p && req_addr[q][AddrWidth-1:0] == req_addr[p][AddrWidth-1:0]) begin
          covered_by_others[p] = covered_by_others[p] | covered[q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_marked  <= 1'b0;
      write_pending <= 1'b0;
      read_marked   <= 1'b0;
    end else begin
      // Follow the marked write through its queue. A flush of its port before the grant
      // drops it, and the marked read then expects nothing.
      if (write_marked && write_pending) begin
        if (port_flush[write_port]) begin
          write_marked  <= 1'b0;
          write_pending <= 1'b0;
          read_live     <= '0;
        end else if (u_dut.grant[write_port]) begin
          if (write_ahead == '0) begin
            write_pending <= 1'b0;
          end else begin
            write_ahead <= write_ahead - 1'b1;
          end
        end
      end

      // A later write to the word covers its halves
      if (write_marked) begin
        write_live <= write_live & ~covered_word;
      end

      // Mark a write, less the halves that another port writes in the same cycle
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (!write_marked && !read_marked && mark_write[p] && taken_write[p]) begin
          write_marked  <= 1'b1;
          write_pending <= 1'b1;
          write_port    <= PortWidth'(p);
          write_word    <= req_addr[p][AddrWidth-1:0];
          write_ahead   <= queued[p] - CountWidth'(u_dut.grant[p]);
          write_lanes   <= lanes(req_wdata[p]);
          write_live    <= need(req_addr[p], req_half[p]) & ~covered_by_others[p];
        end
      end

      // Follow the marked read to its answer, and drop it if its port is flushed
      if (read_marked) begin
        read_wait <= read_wait + 1'b1;
        if (port_flush[read_port] || answer[read_port]) begin
          read_marked <= 1'b0;
        end else if (rsp_valid[read_port]) begin
          read_ahead <= read_ahead - 1'b1;
        end
      end

      // Mark a read taken after the marked write, and expect the write's data in the
      // halves that no other write has covered, this cycle's writes included
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (!read_marked && mark_read[p] && taken_read[p]) begin
          read_marked <= 1'b1;
          read_port   <= PortWidth'(p);
          read_ahead  <= outstanding[p] - CountWidth'(rsp_valid[p]);
          read_wait   <= '0;
          read_expect <= write_lanes;
          read_live   <= '0;
          if (write_marked && !(write_pending && port_flush[write_port]) && same_word[p]) begin
            read_live <= need(req_addr[p], req_half[p]) & write_live & ~covered_by_others[p];
          end
        end
      end
    end
  end

  // The marked read gets the marked write's data in every half that no later write covered
  logic [1:0] half_live;
  logic [Lanes-1:0] answer_lanes;

  always_comb begin
    half_live = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if ((write_word >> BankAddrWidth) == AddrWidth'(bank)) begin
        half_live = read_live[2*bank+:2];
      end
    end
    answer_lanes = lanes(rsp_data[read_port]);
  end

  a_read_data :
  assert property (@(posedge clk) !started || !rst_n || !read_marked || !answer[read_port] ||
                   ((!half_live[0] || (answer_lanes[1:0] == read_expect[1:0])) &&
                    (!half_live[1] || (answer_lanes[3:2] == read_expect[3:2]))));

  // The marked read is answered within the bound, unless its port is flushed
  a_read_answered :
  assert property (@(posedge clk) !started || !rst_n || !read_marked ||
                   (read_wait <= WaitWidth'(MaxWait)));

  for (genvar p = 0; p < PORTS; p++) begin : g_check
    // No answer without a read awaiting one, and never more reads awaiting than a
    // client tracks
    a_no_invented_answer :
    assert property (@(posedge clk) !started || !rst_n || !rsp_valid[p] || (outstanding[p] != '0));
    a_outstanding_bound :
    assert property (@(posedge clk) !started || !rst_n ||
                     (outstanding[p] <= CountWidth'(MaxOutstanding)));

    // The queue holds what was taken and not granted
    a_queued :
    assert property (@(posedge clk) !started || !rst_n || (queued[p] <= 3'd2));
  end

  // Lemmas. Each queue holds its requests in acceptance order, every request is younger
  // than the stamp's half range, and the counts match the queues and the read pipeline.
  // The marked write sits at its place in its queue until its grant and its data then
  // stays in memory while the marked read waits, because every write that could cover
  // it is younger than the read. The marked read is followed through its queue and the
  // two read stages.
  localparam int unsigned StampWidth = $clog2(4 * PORTS * PORTS);
  localparam int unsigned HalfLanes = 2;
  localparam int unsigned BankWidth = (BANKS > 1) ? $clog2(BANKS) : 1;

  typedef logic [StampWidth-1:0] stamp_t;

  // Cycles since a stamp was taken
  function automatic stamp_t age(input stamp_t taken);
    return stamp_t'(u_dut.stamp - taken);
  endfunction

  // First stamp taken before the second
  function automatic logic earlier(input stamp_t first, input stamp_t second);
    stamp_t distance;
    distance = second - first;
    return (distance != '0) && !distance[StampWidth-1];
  endfunction

  // Lanes of one half
  function automatic logic [HalfLanes-1:0] half_lanes(input logic [HalfWidth-1:0] half);
    return {half[HalfWidth-1], half[0]};
  endfunction

  logic [PORTS-1:0][1:0] held;
  logic [PORTS-1:0][1:0][StampWidth-1:0] held_stamp;
  logic [PORTS-1:0][1:0] held_write;
  logic [PORTS-1:0][1:0][BankAddrWidth-1:0] held_word;
  logic [PORTS-1:0][1:0][Halves-1:0] held_need;
  logic [PORTS-1:0][1:0][Lanes-1:0] held_lanes;
  logic [PORTS-1:0][1:0][BankWidth-1:0] held_bank;
  logic [PORTS-1:0][1:0][StampWidth-1:0] held_age;
  logic [Halves-1:0][BankWords-1:0][HalfWidth-1:0] memory;
  logic [Halves-1:0][HalfWidth-1:0] read_word;

  for (genvar p = 0; p < PORTS; p++) begin : g_view
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign held[p][slot] = u_dut.queued[p][slot];
      assign held_stamp[p][slot] = u_dut.entry[p][slot].stamp;
      assign held_write[p][slot] = u_dut.entry[p][slot].write;
      assign held_word[p][slot] = u_dut.entry[p][slot].word;
      assign held_need[p][slot] = u_dut.entry[p][slot].need;
      assign held_lanes[p][slot] = lanes(u_dut.entry[p][slot].wdata);
      assign held_bank[p][slot] = u_dut.entry[p][slot].bank;
      assign held_age[p][slot] = age(held_stamp[p][slot]);
    end
  end

  for (genvar h = 0; h < Halves; h++) begin : g_memory_view
    for (genvar w = 0; w < BankWords; w++) begin : g_word
      assign memory[h][w] = u_dut.g_half[h].u_ram.g_flops.memory[w];
    end
    assign read_word[h] = u_dut.g_half[h].u_ram.read_word;
  end

  // Places of the marked write and read
  logic                  read_queued;
  logic                  read_slot;
  logic                  read_first_marked;
  logic                  read_second_marked;
  logic [StampWidth-1:0] write_stamp;
  logic [StampWidth-1:0] read_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_queued        <= 1'b0;
      read_first_marked  <= 1'b0;
      read_second_marked <= 1'b0;
    end else begin
      read_second_marked <= read_first_marked && !port_flush[read_port];
      read_first_marked  <= 1'b0;
      if (read_queued) begin
        if (port_flush[read_port]) begin
          read_queued <= 1'b0;
        end else if (u_dut.grant[read_port]) begin
          if (read_slot == 1'b0) begin
            read_queued       <= 1'b0;
            read_first_marked <= 1'b1;
          end else begin
            read_slot <= 1'b0;
          end
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (!read_marked && mark_read[p] && taken_read[p]) begin
          read_queued <= 1'b1;
          read_slot   <= (queued[p] - CountWidth'(u_dut.grant[p])) != '0;
        end
      end
    end
  end

  assign write_stamp = held_stamp[write_port][write_ahead[0]];
  assign read_stamp  = held_stamp[read_port][read_slot];

  // Queues and counts
  logic queues_ok;

  always_comb begin
    queues_ok = 1'b1;
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic [CountWidth-1:0] reads;
      reads = CountWidth'(u_dut.read_first[p]) + CountWidth'(u_dut.read_second[p]);
      if (held[p][1] && !held[p][0]) begin
        queues_ok = 1'b0;
      end
      if (queued[p] != CountWidth'(held[p][0]) + CountWidth'(held[p][1])) begin
        queues_ok = 1'b0;
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (held[p][slot]) begin
          if (!held_write[p][slot]) begin
            reads += 1'b1;
          end
          if ((held_age[p][slot] == '0) || held_age[p][slot][StampWidth-1] ||
              (32'(held_bank[p][slot]) >= BANKS)) begin
            queues_ok = 1'b0;
          end
        end
      end
      if (held[p][1] && !earlier(held_stamp[p][0], held_stamp[p][1])) begin
        queues_ok = 1'b0;
      end
      if (outstanding[p] != reads) begin
        queues_ok = 1'b0;
      end
      if ((u_dut.read_first[p] && (32'(u_dut.bank_first[p]) >= BANKS)) ||
          (u_dut.read_second[p] && (32'(u_dut.bank_second[p]) >= BANKS))) begin
        queues_ok = 1'b0;
      end
    end
  end

  l_queues :
  assert property (@(posedge clk) !started || !rst_n || queues_ok);

  // The marked write waits at its place, or its data is in memory wherever it is live,
  // and every other queued write that covers a live half is older while it waits and
  // younger once it is written
  logic write_ok;

  always_comb begin
    write_ok = !write_marked || ((write_live & ~need(FEAT_ADDR_W'(write_word), 2'b11)) == '0);
    if (write_marked && write_pending) begin
      if ((write_ahead > 3'd1) || !held[write_port][write_ahead[0]] ||
          !held_write[write_port][write_ahead[0]] ||
          (held_word[write_port][write_ahead[0]] != write_word[BankAddrWidth-1:0]) ||
          (held_lanes[write_port][write_ahead[0]] != write_lanes) ||
          ((write_live & ~held_need[write_port][write_ahead[0]]) != '0)) begin
        write_ok = 1'b0;
      end
    end
    if (write_marked && !write_pending) begin
      for (int unsigned h = 0; h < Halves; h++) begin
        if (write_live[h] && (half_lanes(
                memory[h][write_word[BankAddrWidth-1:0]]
            ) != write_lanes[2*(h%2)+:2])) begin
          write_ok = 1'b0;
        end
      end
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (write_marked && held[p][slot] && held_write[p][slot] &&
            (held_word[p][slot] == write_word[BankAddrWidth-1:0]) &&
            ((held_need[p][slot] & write_live) != '0) &&
            !(write_pending && (PortWidth'(p) == write_port) && (slot == 32'(write_ahead))) &&
            !(write_pending && earlier(
                held_stamp[p][slot], write_stamp
            ))) begin
          write_ok = 1'b0;
        end
      end
    end
  end

  l_write :
  assert property (@(posedge clk) !started || !rst_n || write_ok);

  // The marked read waits at its place, younger than the marked write, with the write's
  // data in memory once the write is done and every write that covers it younger; then
  // its data passes the RAM output and the half register
  logic read_ok;

  always_comb begin
    read_ok = read_marked ? ((read_live & ~need(FEAT_ADDR_W'(write_word), 2'b11)) == '0) :
        !(read_queued || read_first_marked || read_second_marked);
    if (read_marked) begin
      if ((32'(read_queued) + 32'(read_first_marked) + 32'(read_second_marked)) != 1) begin
        read_ok = 1'b0;
      end
      if ((read_live != '0) && !write_marked) begin
        read_ok = 1'b0;
      end
      if (read_queued) begin
        if (!held[read_port][read_slot] || held_write[read_port][read_slot] ||
            ((read_live != '0) && (held_word[read_port][read_slot] !=
                                   write_word[BankAddrWidth-1:0])) ||
            ((read_live & ~held_need[read_port][read_slot]) != '0) ||
            (32'(read_wait) + 1 != 32'(age(
                read_stamp
            ))) || (read_ahead != CountWidth'(read_slot && !held_write[read_port][0]) + CountWidth'(
                    u_dut.read_first[read_port]) + CountWidth'(u_dut.read_second[read_port]))) begin
          read_ok = 1'b0;
        end
        if ((read_live != '0) && write_pending && !earlier(write_stamp, read_stamp)) begin
          read_ok = 1'b0;
        end
        for (int unsigned h = 0; h < Halves; h++) begin
          if (read_live[h] && !write_pending && (half_lanes(
                  memory[h][write_word[BankAddrWidth-1:0]]
              ) != read_expect[2*(h%2)+:2])) begin
            read_ok = 1'b0;
          end
        end
        for (int unsigned p = 0; p < PORTS; p++) begin
          for (int unsigned slot = 0; slot < 2; slot++) begin
            if (held[p][slot] && held_write[p][slot] &&
                (held_word[p][slot] == write_word[BankAddrWidth-1:0]) &&
                ((held_need[p][slot] & read_live) != '0) &&
                !(write_pending && (PortWidth'(p) == write_port) && (slot == 32'(write_ahead))) &&
                !earlier(
                    read_stamp, held_stamp[p][slot]
                ) && !(write_pending && earlier(
                    held_stamp[p][slot], write_stamp
                ))) begin
              read_ok = 1'b0;
            end
          end
        end
      end
      if (read_first_marked && (read_live != '0) &&
          (32'(u_dut.bank_first[read_port]) != 32'(write_word >> BankAddrWidth))) begin
        read_ok = 1'b0;
      end
      if (read_second_marked && (read_live != '0) &&
          (32'(u_dut.bank_second[read_port]) != 32'(write_word >> BankAddrWidth))) begin
        read_ok = 1'b0;
      end
      if (read_first_marked) begin
        if (!u_dut.read_first[read_port] || (read_wait > WaitWidth'(7)) ||
            (read_ahead != CountWidth'(u_dut.read_second[read_port]))) begin
          read_ok = 1'b0;
        end
        for (int unsigned h = 0; h < Halves; h++) begin
          if (read_live[h] && (half_lanes(read_word[h]) != read_expect[2*(h%2)+:2])) begin
            read_ok = 1'b0;
          end
        end
      end
      if (read_second_marked) begin
        if (!u_dut.read_second[read_port] || (read_wait > WaitWidth'(8)) ||
            (read_ahead != '0)) begin
          read_ok = 1'b0;
        end
        for (int unsigned h = 0; h < Halves; h++) begin
          if (read_live[h] && (half_lanes(u_dut.half_data[h]) != read_expect[2*(h%2)+:2])) begin
            read_ok = 1'b0;
          end
        end
      end
    end
  end

  l_read :
  assert property (@(posedge clk) !started || !rst_n || read_ok);

endmodule
