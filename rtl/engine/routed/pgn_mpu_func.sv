// MPU function side queue

module pgn_mpu_func
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
  import pgn_func_table_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  operand_bank_t bank,
    input  mpu_item_t     in_item,
    output logic          out_valid,
    input  logic          out_ready,
    output mpu_item_t     out_item
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam logic [2:0] TargetX = 3'd4;
  localparam int unsigned CountWidth = SIDE_W + 1;

  typedef struct packed {
    logic [2:0]      target;
    func_e           func;
    logic [LANE_W:0] received;
    logic            overflow;
  } side_state_t;

  // Entries, each holding its item and the operand that its results replace lane by lane
  mpu_item_t                                               entry_item    [SIDE_DEPTH];
  side_state_t                                             entry_state   [SIDE_DEPTH];
  logic        [SIDE_DEPTH-1:0][NUM_LANES-1:0][DATA_W-1:0] entry_vector;

  // Pointers
  logic        [    SIDE_W-1:0]                            tail;
  logic        [    SIDE_W-1:0]                            feed_ptr;
  logic        [    SIDE_W-1:0]                            head;
  logic        [CountWidth-1:0]                            stored;
  logic        [CountWidth-1:0]                            unfed;
  logic        [    LANE_W-1:0]                            lane;

  // Push decode. Operand B of a table op is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                                     op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    push;
  side_state_t                                             push_state;
  logic        [   CHUNK_W-1:0]                            push_vector;

  // Feed and results
  logic                                                    feed;
  logic                                                    feed_last;
  logic                                                    pop;
  logic                                                    unit_valid;
  logic signed [    DATA_W-1:0]                            unit_y;
  logic                                                    unit_overflow;
  // The tag carries the entry in the low bits of its id
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [FUNC_TAG_W-1:0]                            unit_tag;
  side_state_t                                             head_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    SIDE_W-1:0]                            result_entry;
  logic        [    LANE_W-1:0]                            result_lane;

  // Decode the arriving item
  assign push = in_item.valid;
  assign op   = in_item.op;

  always_comb begin
    push_state = '0;
    push_state.func = FUNC_SQRT;
    push_state.target = TargetX;
    push_vector = in_item.x;
    if (!in_item.sqrt) begin
      push_state.target = {1'b0, op.dst};
      push_state.func = func_e'(op.opcode[1:0] - 2'd3);
      push_vector = operand_value(in_item, in_item.select_a, bank);
    end
  end

  // Feed one lane a cycle
  assign feed = (unfed != '0);
  assign feed_last = feed && (lane == LANE_W'(NUM_LANES - 1));

  pgn_func_unit #(
      .TAG_WIDTH(FUNC_TAG_W)
  ) u_func (
      .clk(clk),
      .rst_n(rst_n),
      .advance(1'b1),
      .in_valid(feed),
      .in_func(entry_state[feed_ptr].func),
      .in_x(entry_vector[feed_ptr][lane]),
      .in_tag({FUNC_ID_W'(feed_ptr), lane}),
      .out_valid(unit_valid),
      .out_y(unit_y),
      .out_overflow(unit_overflow),
      .out_tag(unit_tag)
  );

  assign result_entry = unit_tag[LANE_W+:SIDE_W];
  assign result_lane = unit_tag[LANE_W-1:0];

  // Retire the oldest entry once every lane is back
  assign head_state = entry_state[head];
  assign out_valid = (stored != '0) && (head_state.received == (LANE_W + 1)'(NUM_LANES));
  assign pop = out_valid && out_ready;

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail     <= '0;
      feed_ptr <= '0;
      head     <= '0;
      stored   <= '0;
      unfed    <= '0;
      lane     <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      stored <= stored + CountWidth'(push) - CountWidth'(pop);
      unfed  <= unfed + CountWidth'(push) - CountWidth'(feed_last);
      if (feed_last) begin
        feed_ptr <= feed_ptr + 1'b1;
        lane     <= '0;
      end else if (feed) begin
        lane <= lane + 1'b1;
      end
    end
  end

  // Store arriving items and write results into their entries
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SIDE_DEPTH; entry++) begin
      if (push && (tail == SIDE_W'(entry))) begin
        entry_item[entry]   <= in_item;
        entry_state[entry]  <= push_state;
        entry_vector[entry] <= push_vector;
      end else if (unit_valid && (result_entry == SIDE_W'(entry))) begin
        entry_vector[entry][result_lane] <= unit_y;
        entry_state[entry].received <= entry_state[entry].received + 1'b1;
        entry_state[entry].overflow <= entry_state[entry].overflow || unit_overflow;
      end
    end
  end

  // Merge the result into the leaving item
  always_comb begin
    out_item = entry_item[head];
    out_item.valid = out_valid;
    if (head_state.target == TargetX) begin
      out_item.x    = entry_vector[head];
      out_item.sqrt = 1'b0;
    end else begin
      out_item.temps[head_state.target[1:0]] = entry_vector[head];
      out_item.pc = entry_item[head].pc + 1'b1;
    end
    out_item.overflow = entry_item[head].overflow || head_state.overflow;
  end

endmodule
