// Feature memory testbench harness

module tb_feature_buf_harness
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned WORDS_USED = 1024
) (
    input logic clk,
    input logic rst_n,
    pgn_fbuf_if.client port[PORTS]
);

  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned Latency = FBUF_LATENCY;

  int unsigned                              errors = 0;
  int unsigned                              reads = 0;
  int unsigned                              writes = 0;
  int unsigned                              conflicts = 0;
  int unsigned                              worst_wait = 0;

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
  int unsigned cycle = 0;
  int unsigned wait_cycles[PORTS];
  int unsigned hot_base = 0;

  // Random requests, held until accepted
  task automatic new_request(input int unsigned p);
    int unsigned kind;
    logic [FEAT_ADDR_W-1:0] address;
    kind = $urandom_range(99);
    if (kind < 40) begin
      req_valid[p] = 1'b0;
      return;
    end
    // Cluster most addresses so that ports meet on banks and words
    if ($urandom_range(99) < 60) begin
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

  // Model the accepted requests and check the responses
  always @(posedge clk) begin
    int unsigned accepted;
    logic [PORTS-1:0] taken;
    cycle++;
    taken = req_valid & req_ready;
    if (!rst_n) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        expected[p].delete();
      end
    end else begin
      // Responses due now
      for (int unsigned p = 0; p < PORTS; p++) begin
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
          end
        end else if (rsp_valid[p] === 1'b1) begin
          errors++;
          $display("ERROR %0t: port %0d read response not expected", $time, p);
        end
      end

      // Reads see the memory before this cycle's writes, which never touch their halves
      accepted = 0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        int unsigned word;
        word = int'(req_addr[p]) % WORDS_USED;
        if (req_valid[p] && req_ready[p] && !req_write[p]) begin
          expect_t item;
          item.due = cycle + Latency;
          item.half = req_half[p];
          item.data = {model[word][1], model[word][0]};
          item.check = {
            (req_half[p][1] ? known[word][1] : {HalfWidth{1'b0}}),
            (req_half[p][0] ? known[word][0] : {HalfWidth{1'b0}})
          };
          expected[p].push_back(item);
          reads++;
        end
        if (req_valid[p] && req_ready[p]) begin
          accepted++;
          if (wait_cycles[p] > worst_wait) begin
            worst_wait = wait_cycles[p];
          end
          wait_cycles[p] = 0;
        end else if (req_valid[p]) begin
          wait_cycles[p]++;
          conflicts++;
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        int unsigned word;
        word = int'(req_addr[p]) % WORDS_USED;
        if (req_valid[p] && req_ready[p] && req_write[p]) begin
          for (int unsigned h = 0; h < 2; h++) begin
            if (req_half[p][h]) begin
              model[word][h] = req_wdata[p][h*HalfWidth+:HalfWidth];
              known[word][h] = '1;
            end
          end
          writes++;
        end
      end
      if (accepted == 0 && req_valid != '0) begin
        errors++;
        $display("ERROR %0t: requests waiting and none accepted", $time);
      end
    end

    // Next requests, after the edge
    #1;
    if (cycle % 64 == 0) begin
      hot_base = $urandom_range(WORDS_USED - 1);
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        req_valid[p] = 1'b0;
      end else if (!req_valid[p] || taken[p]) begin
        new_request(p);
      end
    end
  end

  // Wait bound of the rotation
  always @(posedge clk) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (wait_cycles[p] > PORTS) begin
        errors++;
        $display("ERROR %0t: port %0d waited %0d cycles", $time, p, wait_cycles[p]);
      end
    end
  end

endmodule
