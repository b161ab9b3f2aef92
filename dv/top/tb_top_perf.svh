// Performance counter checks

// Beats seen at the memory port since the block left reset
longint unsigned read_beats_seen = 0;
longint unsigned write_beats_seen = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    read_beats_seen  <= 0;
    write_beats_seen <= 0;
  end else begin
    if (m_axi_rvalid && m_axi_rready) read_beats_seen <= read_beats_seen + 1;
    if (m_axi_wvalid && m_axi_wready) write_beats_seen <= write_beats_seen + 1;
  end
end

// Count the records and completion entries that a reset step leaves behind

function automatic void note_reset();
  records_at_reset = 0;
  foreach (jobs[j]) begin
    foreach (jobs[j].graphs[g]) records_at_reset += longint'(jobs[j].graphs[g].records);
  end
  completions_at_reset = completions_written;
endfunction

task automatic read_counter(input int index, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(REG_PERF_BASE + 16'(8 * index), low);
  reg_read(REG_PERF_BASE + 16'(8 * index + 4), high);
  value = {high, low};
endtask

// Counter snapshots taken by the case's steps, by snapshot and counter
longint unsigned snapshot_values[int];

task automatic snap_counters(input int snapshot);
  longint unsigned value;
  string text = "";
  for (int index = 0; index < PERF_COUNTERS; index++) begin
    read_counter(index, value);
    snapshot_values[snapshot*PERF_COUNTERS+index] = value;
    text = {text, $sformatf(" %0d", value)};
  end
  $display("%s [%0d]: snapshot %0d, counters%s", tb_name, cycle, snapshot, text);
endtask

function automatic longint unsigned snapshot_growth(input int counter, input int from,
                                                   input int to);
  if (!snapshot_values.exists(from * PERF_COUNTERS + counter) ||
      !snapshot_values.exists(to * PERF_COUNTERS + counter)) begin
    error($sformatf("counter %0d: snapshot %0d or %0d was never taken", counter, from, to));
    return 0;
  end
  return snapshot_values[to*PERF_COUNTERS+counter] - snapshot_values[from*PERF_COUNTERS+counter];
endfunction

// Growth of a counter between two snapshots against its growth between two others
function automatic void check_counter_above();
  foreach (counter_above[i]) begin
    CounterAbove above = counter_above[i];
    longint unsigned first = snapshot_growth(above.counter, above.from_a, above.to_a);
    longint unsigned second = snapshot_growth(above.counter, above.from_b, above.to_b);
    $display("%s: counter %0d grew by %0d from snapshot %0d to %0d and by %0d from %0d to %0d",
             tb_name, above.counter, first, above.from_a, above.to_a, second, above.from_b,
             above.to_b);
    if (100 * first <= longint'(above.percent) * second) begin
      error($sformatf(
            "counter %0d grew by %0d from snapshot %0d to %0d, not above %0d%% of its growth %0d from %0d to %0d",
            above.counter, first, above.from_a, above.to_a, above.percent, second, above.from_b,
            above.to_b));
    end
  end
endfunction

// Compare the counters with what the testbench counted, once the block is idle
task automatic check_counters();
  longint unsigned value[PERF_COUNTERS];
  longint unsigned records = 0;
  int unsigned macs = NUM_TREES * MACS_PER_TREE;
  for (int index = 0; index < PERF_COUNTERS; index++) read_counter(index, value[index]);
  foreach (jobs[j]) begin
    foreach (jobs[j].graphs[g]) records += longint'(jobs[j].graphs[g].records);
  end
  records -= records_at_reset;
  $display("%s: counters: %0d cycles, %0d busy, %0d MACs (%0d in convolution layers), %0d layer and %0d convolution engine cycles, %0d at the barrier, cache %0d lookups %0d hits %0d misses %0d merges, %0d graphs, %0d jobs, %0d read and %0d write beats",
           tb_name, value[PERF_CYCLES], value[PERF_BUSY], value[PERF_MAC_ACTIVE],
           value[PERF_CONV_MAC], value[PERF_LAYER_BUSY], value[PERF_CONV_BUSY],
           value[PERF_BARRIER_IDLE], value[PERF_CACHE_LOOKUPS], value[PERF_CACHE_HITS],
           value[PERF_CACHE_MISSES], value[PERF_CACHE_MERGES], value[PERF_GRAPHS],
           value[PERF_JOBS], value[PERF_READ_BEATS], value[PERF_WRITE_BEATS]);

  // Counts the ports show exactly
  if (value[PERF_READ_BEATS] != read_beats_seen)
    error($sformatf("READ_BEATS %0d, %0d read beats seen", value[PERF_READ_BEATS], read_beats_seen));
  if (value[PERF_WRITE_BEATS] != write_beats_seen)
    error($sformatf("WRITE_BEATS %0d, %0d write beats seen", value[PERF_WRITE_BEATS],
                    write_beats_seen));
  if (value[PERF_GRAPHS] != records)
    error($sformatf("GRAPHS %0d, %0d status records written", value[PERF_GRAPHS], records));
  if (value[PERF_JOBS] != completions_written - completions_at_reset)
    error($sformatf("JOBS %0d, %0d completion entries written", value[PERF_JOBS],
                    completions_written - completions_at_reset));
  if (resets_done > 0 && value[PERF_CYCLES] > cycle - fall_cycle)
    error($sformatf("CYCLES %0d, only %0d cycles since rst_n was sampled low", value[PERF_CYCLES],
                    cycle - fall_cycle));

  // Relations between counters
  if (value[PERF_CACHE_LOOKUPS] != value[PERF_CACHE_HITS] + value[PERF_CACHE_MISSES])
    error($sformatf("CACHE_LOOKUPS %0d is not CACHE_HITS %0d plus CACHE_MISSES %0d",
                    value[PERF_CACHE_LOOKUPS], value[PERF_CACHE_HITS], value[PERF_CACHE_MISSES]));
  if (value[PERF_CACHE_MERGES] > value[PERF_CACHE_MISSES])
    error($sformatf("CACHE_MERGES %0d above CACHE_MISSES %0d", value[PERF_CACHE_MERGES],
                    value[PERF_CACHE_MISSES]));
  if (value[PERF_BUSY] > value[PERF_CYCLES] || value[PERF_LAYER_BUSY] > engines * value[PERF_BUSY])
    error("BUSY or LAYER_BUSY above the cycles that allow them");
  if (value[PERF_CONV_BUSY] > value[PERF_LAYER_BUSY] ||
      value[PERF_BARRIER_IDLE] > value[PERF_LAYER_BUSY])
    error($sformatf("CONV_BUSY %0d or BARRIER_IDLE %0d above LAYER_BUSY %0d",
                    value[PERF_CONV_BUSY], value[PERF_BARRIER_IDLE], value[PERF_LAYER_BUSY]));
  if (value[PERF_CONV_MAC] > value[PERF_MAC_ACTIVE] ||
      value[PERF_MAC_ACTIVE] > macs * value[PERF_LAYER_BUSY] ||
      value[PERF_CONV_MAC] > macs * value[PERF_CONV_BUSY])
    error($sformatf("MAC %0d or CONV_MAC %0d beyond 512 a cycle of LAYER_BUSY %0d or CONV_BUSY %0d",
                    value[PERF_MAC_ACTIVE], value[PERF_CONV_MAC], value[PERF_LAYER_BUSY],
                    value[PERF_CONV_BUSY]));
  if (records != 0 && value[PERF_MAC_ACTIVE] == 0 && value[PERF_LAYER_BUSY] != 0)
    error("MAC counted nothing over a run with layers");

  check_counter_above();

  // Ranges that the case gives
  foreach (counter_ranges[i]) begin
    int index = int'(counter_ranges[i].a);
    if (index >= PERF_COUNTERS) begin
      error($sformatf("counter range for counter %0d, which does not exist", index));
    end else if (value[index] < counter_ranges[i].b || value[index] > counter_ranges[i].c) begin
      error($sformatf("counter %0d reads %0d, expected %0d to %0d", index, value[index],
                      counter_ranges[i].b, counter_ranges[i].c));
    end
  end
endtask
