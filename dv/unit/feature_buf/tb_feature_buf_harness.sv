// Feature memory testbench harness

module tb_feature_buf_harness
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned WORDS_USED = 1024,
    parameter int unsigned BANKS = 1,
    parameter int unsigned WAIT_LIMIT = PORTS,
    parameter bit READY_FROM_STATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] served,
    input logic [PORTS-1:0] flush,
    pgn_fbuf_if.client port[PORTS]
);

  typedef enum int unsigned {
    TRAFFIC_RANDOM,
    TRAFFIC_CONTEND,
    TRAFFIC_SAME_HALF
  } traffic_e;

  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned Latency = 2;
  localparam int unsigned BankWords = WORDS_USED / BANKS;

  int unsigned                              errors = 0;
  int unsigned                              reads = 0;
  int unsigned                              writes = 0;
  int unsigned                              conflicts = 0;
  int unsigned                              worst_wait = 0;
  int unsigned                              worst_service = 0;
  int unsigned                              contended_cycles = 0;
  int unsigned                              ordering_errors = 0;
  int unsigned                              ordered_pairs = 0;
  int unsigned                              flushes = 0;
  int unsigned                              flushed_queued = 0;
  int unsigned                              flushed_in_flight = 0;
  int unsigned                              reads_after_flush = 0;
  traffic_e                                 traffic = TRAFFIC_RANDOM;

  // Flat copies of the port signals
  logic        [PORTS-1:0]                  req_valid;
  logic        [PORTS-1:0]                  req_ready;
  logic        [PORTS-1:0]                  req_write;
  logic        [PORTS-1:0][FEAT_ADDR_W-1:0] req_addr;
  logic        [PORTS-1:0][            1:0] req_half;
  logic        [PORTS-1:0][     WORD_W-1:0] req_wdata;
  logic        [PORTS-1:0]                  rsp_valid;
  logic        [PORTS-1:0][     WORD_W-1:0] rsp_data;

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

  // Reference memory and the expected responses of each port
  logic [HalfWidth-1:0] model[WORDS_USED][2];
  bit   [HalfWidth-1:0] known[WORDS_USED][2];
  typedef struct {
    int unsigned due;
    logic [1:0] half;
    logic [WORD_W-1:0] data;
    bit [WORD_W-1:0] check;
  } expect_t;
  expect_t expected[PORTS][$];
  typedef struct {
    int unsigned accepted;
    logic write;
    int unsigned word;
    logic [1:0] half;
    logic [WORD_W-1:0] wdata;
  } request_t;
  request_t queued[PORTS][$];
  logic [PORTS-1:0] ready_early;
  logic [PORTS-1:0] flush_before = '0;
  bit [PORTS-1:0] fresh = '0;
  logic rst_n_early = 1'b0;
  int unsigned cycle = 0;
  int unsigned wait_cycles[PORTS];
  int unsigned flush_end[PORTS];
  int unsigned hot_base = 0;

  // Traffic phases
  function automatic void random_traffic();
    traffic = TRAFFIC_RANDOM;
  endfunction

  function automatic void contend();
    traffic = TRAFFIC_CONTEND;
  endfunction

  function automatic void same_half();
    traffic = TRAFFIC_SAME_HALF;
  endfunction

  // Random requests, held until accepted
  task automatic new_request(input int unsigned p);
    int unsigned kind;
    logic [FEAT_ADDR_W-1:0] address;
    kind = $urandom_range(99);
    if (traffic == TRAFFIC_RANDOM && kind < 40) begin
      req_valid[p] = 1'b0;
      return;
    end
    // Cluster most addresses so that ports meet on banks and words
    if (traffic == TRAFFIC_SAME_HALF) begin
      address = FEAT_ADDR_W'((hot_base / BankWords) * BankWords + $urandom_range(BankWords - 1));
    end else if ($urandom_range(99) < 60) begin
      address = FEAT_ADDR_W'((hot_base + $urandom_range(7)) % WORDS_USED);
    end else begin
      address = FEAT_ADDR_W'($urandom_range(WORDS_USED - 1));
    end
    req_valid[p] = 1'b1;
    req_write[p] = ($urandom_range(99) < 45);
    req_addr[p]  = address;
    case ($urandom_range(
        2
    ))
      0: req_half[p] = 2'b01;
      1: req_half[p] = 2'b10;
      default: req_half[p] = 2'b11;
    endcase
    if (traffic == TRAFFIC_SAME_HALF) begin
      req_half[p] = 2'b01;
    end
    for (int unsigned w = 0; w < WORD_W / 32; w++) begin
      req_wdata[p][w*32+:32] = $urandom();
    end
  endtask

  initial begin
    for (int unsigned w = 0; w < WORDS_USED; w++) begin
      known[w][0] = '0;
      known[w][1] = '0;
    end
    req_valid = '0;
    req_write = '0;
    req_addr  = '0;
    req_half  = '0;
    req_wdata = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      wait_cycles[p] = 0;
    end
  end

  // Model the requests in the order the memory serves them and check the responses
  always @(posedge clk) begin
    logic [PORTS-1:0] taken;
    int unsigned waiting_heads;
    cycle++;
    taken = req_valid & req_ready;
    if (!rst_n) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        expected[p].delete();
        queued[p].delete();
        wait_cycles[p] = 0;
      end
    end else begin
      // Check ready came from state alone
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (READY_FROM_STATE && rst_n_early && req_ready[p] !== ready_early[p]) begin
          errors++;
          $display("ERROR %0t: port %0d ready changed with this cycle's requests", $time, p);
        end
      end

      // Check responses due now. A flushed client takes no responses, and every one that
      // comes after its flush must answer a read made after it.
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (flush[p]) begin
          continue;
        end
        if (expected[p].size() != 0 && expected[p][0].due == cycle) begin
          expect_t item;
          item = expected[p].pop_front();
          if (rsp_valid[p] !== 1'b1) begin
            errors++;
            $display("ERROR %0t: port %0d read response missing", $time, p);
          end else if (((rsp_data[p] ^ item.data) & item.check) != '0) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR %0t: port %0d read data %h, expected %h", $time, p, rsp_data[p],
                       item.data);
            end
          end else if (fresh[p]) begin
            reads_after_flush++;
            fresh[p] = 1'b0;
          end
        end else if (rsp_valid[p] === 1'b1) begin
          errors++;
          if (flushes != 0) begin
            $display("ERROR %0t: port %0d read response not expected, %0d cycles after a flush",
                     $time, p, cycle - flush_end[p]);
          end else begin
            $display("ERROR %0t: port %0d read response not expected", $time, p);
          end
        end
      end

      // Queue the accepted requests
      waiting_heads = 0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (queued[p].size() != 0 && !flush[p]) waiting_heads++;
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (flush[p]) begin
          wait_cycles[p] = 0;
        end else if (taken[p]) begin
          request_t request;
          request.accepted = cycle;
          request.write = req_write[p];
          request.word = int'(req_addr[p]) % WORDS_USED;
          request.half = req_half[p];
          request.wdata = req_wdata[p];
          queued[p].push_back(request);
          if (wait_cycles[p] > worst_wait) begin
            worst_wait = wait_cycles[p];
          end
          wait_cycles[p] = 0;
        end else if (req_valid[p]) begin
          wait_cycles[p]++;
          conflicts++;
        end
      end
      if (waiting_heads > 1) contended_cycles++;

      // Serve the granted heads, reads seeing the memory before this cycle's writes
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (served[p]) begin
          request_t request;
          if (queued[p].size() == 0) begin
            if (!flush[p]) begin
              errors++;
              $display("ERROR %0t: port %0d served with nothing queued", $time, p);
            end
            continue;
          end
          request = queued[p][0];
          if (cycle - request.accepted > worst_service) worst_service = cycle - request.accepted;

          // Check no older access to the same word and half waits on another port, other
          // than one that a flush drops
          for (int unsigned q = 0; q < PORTS; q++) begin
            foreach (queued[q][i]) begin
              if (q != p && !flush[q] && queued[q][i].accepted < request.accepted &&
                  queued[q][i].word == request.word && (queued[q][i].half & request.half) != 0 &&
                  (queued[q][i].write || request.write)) begin
                ordering_errors++;
                errors++;
                if (ordering_errors <= 5) begin
                  $display("ERROR %0t: port %0d word %0d served before an older access of port %0d",
                           $time, p, request.word, q);
                end
              end
            end
          end
          if (!request.write) begin
            expect_t item;
            item.due = cycle + Latency;
            item.half = request.half;
            item.data = {model[request.word][1], model[request.word][0]};
            item.check = {
              (request.half[1] ? known[request.word][1] : {HalfWidth{1'b0}}),
              (request.half[0] ? known[request.word][0] : {HalfWidth{1'b0}})
            };
            expected[p].push_back(item);
            reads++;
          end
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (served[p] && queued[p].size() != 0) begin
          request_t request;
          request = queued[p].pop_front();
          if (request.write) begin
            for (int unsigned h = 0; h < 2; h++) begin
              if (request.half[h]) begin
                model[request.word][h] = request.wdata[h*HalfWidth+:HalfWidth];
                known[request.word][h] = '1;
              end
            end
            writes++;
          end
        end
      end
      if (waiting_heads != 0 && served == '0) begin
        errors++;
        $display("ERROR %0t: requests queued and none served", $time);
      end

      // Forget what a flushed client asked for, as a unit held in reset does
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (flush[p]) begin
          if (!flush_before[p]) begin
            flushes++;
            if (queued[p].size() != 0) flushed_queued++;
            if (expected[p].size() != 0) flushed_in_flight++;
          end
          queued[p].delete();
          expected[p].delete();
          fresh[p] = 1'b1;
          flush_end[p] = cycle;
        end
      end
    end
    flush_before = flush;

    // Next requests, after the edge and after ready has settled from state
    #1;
    ready_early = req_ready;
    rst_n_early = rst_n;
    if (cycle % 64 == 0) begin
      hot_base = $urandom_range(WORDS_USED - 1);
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (!rst_n || flush[p]) begin
        req_valid[p] = 1'b0;
      end else if (!req_valid[p] || taken[p]) begin
        new_request(p);
      end
    end
  end

  // Wait bound of the rotation
  always @(posedge clk) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (wait_cycles[p] > WAIT_LIMIT) begin
        errors++;
        $display("ERROR %0t: port %0d waited %0d cycles", $time, p, wait_cycles[p]);
      end
    end
  end

endmodule
