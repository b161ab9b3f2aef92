// Routed stage cost per chunk

// Busy terms of the cost, measured while a pass runs. The round trip is the MPU's
// shortest multicast to retire time plus the scatter's own part, which is fixed by its
// pipeline: three cycles from a take to the multicast, one to see the retirement and
// one to take the next round's first source.
localparam int ScatterTurn = 5;
localparam int CostSlack = 20;
longint release_cycle[$];
int mpu_turn;
longint idle_since[NUM_MPUS];
bit idle_sample[NUM_MPUS];
logic [CHUNK_IDX_W:0] chunks_seen;

// Chunk releases, and the shortest multicast to retire time of an idle MPU
always @(posedge clk) begin
  chunks_seen <= ctrl.chunks_done;
  if (rst_n && ctrl.chunks_done > chunks_seen) begin
    release_cycle.push_back(cycle);
  end
  for (int unit = 0; unit < NUM_MPUS; unit++) begin
    if (rst_n && dut.u_scatter.multicast && dut.u_scatter.needed[unit] &&
          dut.u_scatter.outstanding[unit] == '0) begin
      idle_since[unit]  <= cycle;
      idle_sample[unit] <= 1'b1;
    end else if (rst_n && idle_sample[unit] && dut.u_scatter.retire[unit]) begin
      idle_sample[unit] <= 1'b0;
      if (mpu_turn == 0 || int'(cycle - idle_since[unit]) < mpu_turn) begin
        mpu_turn <= int'(cycle - idle_since[unit]);
      end
    end
  end
end

// Build a graph without edges
function automatic void edgeless_wave(input bit buffer);
  clear_tables(buffer);
  num_nodes = 64;
  split = 64;
  num_edges = 0;
  live = 2'b01;
endfunction

// Build 32 slots of one source each, every source feeding two destinations
function automatic void single_source_wave(input bit buffer);
  clear_tables(buffer);
  num_nodes = 64;
  split = 64;
  for (int slot = 0; slot < MAX_SLOTS; slot++) begin
    add_edge(buffer, slot, slot + 32, slot);
    add_edge(buffer, slot, (slot + 45) % 64, slot);
  end
  num_edges = edge_src.size();
  live = 2'b01;
endfunction

// Run a GIN-like pass of 8 chunks and hold its cycles per chunk to the largest of the
// busiest MPU's targets, the pairs plus a round trip per two rounds, and the destination
// loads, plus the slack. A staged pass reads both pieces from the staging buffer, which
// the GEMM stand-in fills at one chunk a cycle.
task automatic check_cost(input string label, input bit staged = 0);
  pass_plan_t plan;
  int targets[NUM_MPUS];
  int busiest;
  int pairs;
  int rounds;
  int loads;
  int round_trip;
  int pair_term;
  int bound;
  real measured;
  random_plan(plan, 1);
  plan.pass.gemm_en = 1'b0;
  plan.wpn = 3'd4;
  plan.src_base = 10'd0;
  plan.dst_base = 10'd256;
  plan.out_base = 10'd512;
  plan.pass.out_width = 8'd128;
  plan.pass.msg_len = 4'd2;
  plan.pass.upd_len = 4'd2;
  plan.pass.upd_ops[0] = make_op(OP_ADD, 0, OPD_AGG, OPD_DST, 0);
  plan.pass.upd_ops[1] = make_op(OP_RELU, 0, OPD_T0, OPD_ZERO, 0);
  if (staged) begin
    plan.pass.gemm_en = 1'b1;
    plan.dst_base = plan.src_base;
    plan.stage_mode = StageSource;
    stage_stall_percent = 0;
  end
  foreach (targets[unit]) targets[unit] = 0;
  foreach (edge_dst[e]) targets[edge_dst[e]%NUM_MPUS]++;
  busiest = 0;
  foreach (targets[unit]) if (targets[unit] > busiest) busiest = targets[unit];
  pairs  = count_pairs();
  rounds = $countones(present[table_buf]);
  loads  = num_nodes;
  release_cycle.delete();
  mpu_turn = 0;
  run_pass(plan, label);
  round_trip = ScatterTurn + mpu_turn;
  pair_term = pairs + ((rounds + 1) / 2) * round_trip;
  bound = busiest;
  if (pair_term > bound) bound = pair_term;
  if (loads > bound) bound = loads;
  bound += CostSlack;
  if (release_cycle.size() != 8) begin
    $display("ERROR: %s: %0d chunk releases seen, expected 8", label, release_cycle.size());
    errors++;
    return;
  end
  measured = real'(release_cycle[7] - release_cycle[0]) / 7.0;
  if (staged != last_pass_staged) begin
    $display("ERROR: %s: pass staged %0d, expected %0d", label, last_pass_staged, staged);
    errors++;
  end
  $display(
      "cost %s: busiest MPU %0d targets, %0d pairs in %0d rounds, round trip %0d, %0d loads, bound %0d, measured %0.1f cycles per chunk",
      label, busiest, pairs, rounds, round_trip, loads, bound, measured);
  if (measured > real'(bound)) begin
    $display("ERROR: %s: %0.1f cycles per chunk, above the bound of %0d", label, measured, bound);
    errors++;
  end
endtask

// Cost of the routed stage on the four graphs of the review
task automatic cost_graphs();
  ready_percent = 100;
  extra_percent = 0;
  init_percent  = 0;
  molecule_wave(!table_buf);
  start_wave("cost, molecule");
  check_cost("molecule");
  check_cost("molecule, staged", 1);
  star_wave(!table_buf);
  start_wave("cost, star");
  check_cost("star");
  check_cost("star, staged", 1);
  edgeless_wave(!table_buf);
  start_wave("cost, no edges");
  check_cost("no edges");
  single_source_wave(!table_buf);
  start_wave("cost, single-source slots");
  check_cost("single-source slots");
endtask
