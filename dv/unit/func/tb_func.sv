// Table function unit testbench

module tb_func;
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;

  localparam int unsigned TagWidth = 12;
  localparam int unsigned Inputs = 1 << DATA_W;
  localparam int unsigned Functions = 4;
  localparam int unsigned Words = Functions * Inputs;
  localparam int unsigned MixedInputs = 20000;
  localparam int unsigned ResetAt = MixedInputs / 2;
  localparam int unsigned DrainLimit = 1000;

  // Sent inputs, oldest first
  typedef struct {
    func_e                    func;
    logic signed [DATA_W-1:0] x;
    logic [TagWidth-1:0]      tag;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance = 1'b0;
  logic in_valid = 1'b0;
  func_e in_func = FUNC_EXP;
  logic signed [DATA_W-1:0] in_x = '0;
  logic [TagWidth-1:0] in_tag = '0;
  logic out_valid;
  logic signed [DATA_W-1:0] out_y;
  logic out_overflow;
  logic [TagWidth-1:0] out_tag;

  // Overflow flag over the result, indexed by function and input bit pattern
  logic [DATA_W:0] expected[Words];
  logic [DATA_W:0] arithmetic[Words];

  item_t sent[$];

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned tag_errors = 0;
  int unsigned stalls = 0;
  int unsigned bubbles = 0;
  int unsigned next_tag = 0;

  int unsigned checked[Functions];
  int unsigned worst[Functions];
  int unsigned off_by_one[Functions];
  int unsigned value_errors[Functions];
  int unsigned flag_errors[Functions];
  int unsigned exact_errors[Functions];

  always #5 clk = ~clk;

  pgn_func_unit #(
      .TAG_WIDTH(TagWidth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .in_valid(in_valid),
      .in_func(in_func),
      .in_x(in_x),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_y(out_y),
      .out_overflow(out_overflow),
      .out_tag(out_tag)
  );

  function automatic string func_name(input int func);
    func_e code;
    code = func_e'(func);
    return code.name();
  endfunction

  // Stop at once when a reference can't be produced
  task automatic give_up(input string reason);
    $display("ERROR: %s", reason);
    $display("RESULT: FAIL (1 errors)");
    $fatal(1, "tb_func: %s", reason);
  endtask

  // Check one result
  task automatic check_result(input item_t item);
    int                 func;
    int                 index;
    int                 error;
    logic signed [15:0] want;
    logic               want_overflow;

    func = int'(item.func);
    index = func * Inputs + int'(unsigned'(item.x));
    {want_overflow, want} = expected[index];
    error = int'(out_y) - int'(want);
    if (error < 0) error = -error;
    checked[func]++;
    if (error == 1) off_by_one[func]++;
    if (error > int'(worst[func])) worst[func] = error;

    // Tag, carried through unchanged
    if (out_tag !== item.tag) begin
      tag_errors++;
      errors++;
      if (errors <= 20) $display("ERROR %0t: tag %0d, expected %0d", $time, out_tag, item.tag);
    end

    // Accuracy against the correctly rounded result
    if (out_overflow !== want_overflow) begin
      flag_errors[func]++;
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s x %0d: overflow %b, expected %b (y %0d, expected %0d)", $time,
                 func_name(func), item.x, out_overflow, want_overflow, out_y, want);
      end
    end else if ((want_overflow && out_y !== want) || error > 1) begin
      value_errors[func]++;
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s x %0d: y %0d, expected %0d (overflow %b)", $time, func_name(func),
                 item.x, out_y, want, want_overflow);
      end
    end

    // Every bit against the documented arithmetic
    if ({out_overflow, out_y} !== arithmetic[index]) begin
      exact_errors[func]++;
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: %s x %0d: y %0d overflow %b, the arithmetic gives %0d overflow %b",
                 $time, func_name(func), item.x, out_y, out_overflow,
                 $signed(arithmetic[index][DATA_W-1:0]), arithmetic[index][DATA_W]);
      end
    end
  endtask

  // Take the result that the coming edge consumes
  task automatic collect();
    item_t item;
    if (!(advance && out_valid)) return;
    if (sent.size() == 0) begin
      errors++;
      $display("ERROR %0t: result with no input outstanding (tag %0d)", $time, out_tag);
      return;
    end
    item = sent.pop_front();
    check_result(item);
  endtask

  // Offer one input for one cycle, with random stalls and bubbles
  task automatic offer(input func_e func, input logic signed [DATA_W-1:0] x, output bit taken);
    @(negedge clk);
    advance = ($urandom_range(99) >= 10);
    stalls += int'(!advance);
    if ($urandom_range(99) < 15) begin
      // Bubble, with noise on the payload
      in_valid = 1'b0;
      in_func  = func_e'($urandom_range(3));
      in_x     = DATA_W'($urandom);
      bubbles++;
    end else begin
      in_valid = 1'b1;
      in_func  = func;
      in_x     = x;
    end
    in_tag = TagWidth'(next_tag);
    collect();
    taken = advance && in_valid;
    if (taken) begin
      sent.push_back('{func: func, x: x, tag: TagWidth'(next_tag)});
      next_tag++;
    end
  endtask

  // Send one input, offering it until the unit takes it
  task automatic send(input func_e func, input logic signed [DATA_W-1:0] x);
    bit taken;
    do begin
      offer(func, x, taken);
    end while (!taken);
  endtask

  // Run until every sent input has come back
  task automatic drain();
    int unsigned cycles = 0;
    while (sent.size() != 0 && cycles < DrainLimit) begin
      @(negedge clk);
      advance  = ($urandom_range(99) >= 10);
      in_valid = 1'b0;
      collect();
      cycles++;
    end
    if (sent.size() != 0) begin
      errors++;
      $display("ERROR %0t: %0d results missing after the drain", $time, sent.size());
      sent.delete();
    end
  endtask

  // Reset in mid-traffic, then offer an input in the first cycle after it
  task automatic reset_in_traffic();
    $display("tb_func: reset with %0d results in flight", sent.size());
    @(negedge clk);
    rst_n = 1'b0;
    advance = 1'b1;
    in_valid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (out_valid !== 1'b0) begin
        errors++;
        $display("ERROR %0t: out_valid %b during reset", $time, out_valid);
      end
    end
    sent.delete();

    // Release reset with an input already offered
    @(negedge clk);
    rst_n = 1'b1;
    if (out_valid !== 1'b0) begin
      errors++;
      $display("ERROR %0t: out_valid %b after reset", $time, out_valid);
    end
    in_func = FUNC_RECIP;
    in_x    = -DATA_W'(128);
    in_tag  = TagWidth'(next_tag);
    sent.push_back('{func: in_func, x: in_x, tag: in_tag});
    next_tag++;
  endtask

  initial begin
    string expected_path;
    string arithmetic_path;
    int    status;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("expected=%s", expected_path)) expected_path = "build/func/expected.mem";
    if (!$value$plusargs("arithmetic=%s", arithmetic_path)) begin
      arithmetic_path = "build/func/arithmetic.mem";
    end
    $display("tb_func: seed %0d, latency %0d", seed, FUNC_LATENCY);
    for (int func = 0; func < Functions; func++) begin
      checked[func] = 0;
      worst[func] = 0;
      off_by_one[func] = 0;
      value_errors[func] = 0;
      flag_errors[func] = 0;
      exact_errors[func] = 0;
    end

    // Correctly rounded results, computed independently
    $display("tb_func: writing correctly rounded results to %s", expected_path);
    status = $system($sformatf("python3 dv/unit/func/gen_expected.py %s", expected_path));
    if (status != 0) give_up($sformatf("gen_expected.py exited with %0d", status));

    // Results of the documented arithmetic, from tables that match the package
    $display("tb_func: writing the arithmetic's results to %s", arithmetic_path);
    status =
        $system($sformatf("python3 rtl/gen/gen_tables.py --check --model %s", arithmetic_path));
    if (status != 0) give_up($sformatf("gen_tables.py exited with %0d", status));

    for (int index = 0; index < Words; index++) begin
      expected[index]   = 'x;
      arithmetic[index] = 'x;
    end
    $readmemh(expected_path, expected);
    $readmemh(arithmetic_path, arithmetic);
    if ($isunknown(expected[0]) || $isunknown(expected[Words-1])) begin
      give_up($sformatf("%s is incomplete", expected_path));
    end
    if ($isunknown(arithmetic[0]) || $isunknown(arithmetic[Words-1])) begin
      give_up($sformatf("%s is incomplete", arithmetic_path));
    end

    // Leave reset from the random start state
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every input of every function, back to back
    for (int func = 0; func < Functions; func++) begin
      $display("tb_func: %s, %0d inputs", func_name(func), Inputs);
      for (int pattern = 0; pattern < Inputs; pattern++) begin
        send(func_e'(func), DATA_W'(pattern));
        if (pattern % 16384 == 16383) begin
          $display("tb_func: %s, %0d sent, %0d checked, %0d errors", func_name(func), pattern + 1,
                   checked[func], errors);
        end
      end
    end
    drain();

    // Mixed functions, with a reset in the middle
    $display("tb_func: %0d mixed inputs", MixedInputs);
    for (int count = 0; count < MixedInputs; count++) begin
      if (count == ResetAt) reset_in_traffic();
      send(func_e'($urandom_range(3)), DATA_W'($urandom));
    end
    drain();

    // Report
    $display("tb_func: %0d stalls, %0d bubbles, %0d tag errors", stalls, bubbles, tag_errors);
    for (int func = 0; func < Functions; func++) begin
      $display("tb_func: %s, %0d checked, worst error %0d LSB, %0d off by one", func_name(func),
               checked[func], worst[func], off_by_one[func]);
      $display("tb_func: %s, %0d value errors, %0d flag errors, %0d arithmetic mismatches",
               func_name(func), value_errors[func], flag_errors[func], exact_errors[func]);
      if (checked[func] < Inputs) begin
        errors++;
        $display("ERROR: only %0d %s results checked", checked[func], func_name(func));
      end
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_func failed");
    end
  end

endmodule
