// Top-level testbench state and scoreboard

package tb_top_pkg;
  import pgn_pkg::*;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef longint unsigned addr_t;

  localparam int AnyCode = 'h100;
  localparam int FlagAny = 2;
  localparam int MaxShown = 40;

  // Run state
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int settings[string];
  string tb_name = "tb_top";

  // Size of the block, from its CONFIG register once read
  int unsigned engines = NUM_ENGINES;
  int unsigned mpus = NUM_MPUS;

  // Every write beat is also logged here for later study
  int write_log = 0;

  // Memory, keyed by word address (byte address / 64)
  word_t memory[addr_t];
  int unsigned unloaded_reads = 0;

  function automatic void error(input string text);
    errors++;
    if (errors <= MaxShown) $display("ERROR [%0d] %s", cycle, text);
    if (errors == MaxShown) $display("%s: further errors are counted only", tb_name);
  endfunction

  function automatic int setting(input string key, input int fallback);
    if (settings.exists(key)) return settings[key];
    return fallback;
  endfunction

  // Error ranges
  class Range;
    addr_t low;
    addr_t high;
    int resp;
    int skip;

    // A hold released delay cycles after the first read burst touching the trigger range
    addr_t trigger_low;
    addr_t trigger_high;
    int delay;
    longint unsigned release_at;

    // A hold that the watchdog probe releases (see Aim)
    bit aimed;

    // First read burst that touched a watched range
    longint unsigned seen_at;
  endclass

  Range read_errors[$];
  Range write_errors[$];
  Range withheld[$];

  // Read ranges answered late, the extra cycles held in resp
  Range slow_reads[$];

  // Write bursts touching a range whose response comes resp cycles late
  Range slow_writes[$];

  // The first resp bursts that touch a range wait until cycle skip, or for ever when skip
  // is 0 (read bursts), or never get their write response (write bursts)
  Range held_reads[$];
  Range held_writes[$];

  function automatic Range read_hold(input addr_t low, input addr_t high);
    foreach (held_reads[i]) begin
      if (held_reads[i].resp > 0 && low < held_reads[i].high && held_reads[i].low < high) begin
        held_reads[i].resp--;
        return held_reads[i];
      end
    end
    return null;
  endfunction

  // Start the release of every triggered hold that a read burst touches
  function automatic void fire_triggers(input addr_t low, input addr_t high);
    foreach (held_reads[i]) begin
      Range hold = held_reads[i];
      if (hold.trigger_high != 0 && hold.release_at == 0 && low < hold.trigger_high &&
          hold.trigger_low < high) begin
        hold.release_at = cycle + longint'(hold.delay);
      end
    end
  endfunction

  function automatic bit write_hold(input addr_t low, input addr_t high);
    foreach (held_writes[i]) begin
      if (held_writes[i].resp > 0 && low < held_writes[i].high && held_writes[i].low < high) begin
        held_writes[i].resp--;
        return 1;
      end
    end
    return 0;
  endfunction

  // Ranges whose first read the case waits for or compares with other events
  Range watches[$];

  function automatic void note_watches(input addr_t low, input addr_t high);
    foreach (watches[i]) begin
      if (watches[i].seen_at == 0 && low < watches[i].high && watches[i].low < high) begin
        watches[i].seen_at = cycle;
      end
    end
  endfunction

  // Watchdog aims. The probe bound into each engine counts the compute cycles of the
  // engine's wave as the watchdog counts them, and releases the held read of an aim once
  // a wave of the aim's node count has counted its cycles. The wave must then expire in
  // the aim's pass (pass of the program, counted from 0), and before a wave of the same
  // node count that did not expire ended that pass. An aim with a first pass (from) takes
  // its count from that reference wave: the bound less the offset, the reference's
  // passes from the first pass up to the aimed one, and half the aimed pass.
  class Aim;
    Range hold;
    int nodes;
    longint unsigned count;
    int pass;
    longint unsigned bound;
    int from;
    longint unsigned offset;
    bit ready = 0;
    string engine = "";
    longint unsigned released_at = 0;
    bit ended = 0;
    int end_pass = -1;
    int run_exit = 0;
    longint unsigned into = 0;
    longint unsigned pass_counted = 0;
    longint unsigned end_counted = 0;
  endclass

  Aim aims[$];

  // Pass run lengths of the first wave of each aimed node count that ended unaimed
  longint unsigned reference_runs[int][$];

  // Release every aim that a computing wave has reached
  function automatic void aim_count(input string engine, input int nodes,
                                    input longint unsigned counted);
    foreach (aims[i]) begin
      Aim aim = aims[i];
      if (aim.ready && aim.released_at == 0 && aim.nodes == nodes && counted >= aim.count) begin
        aim.released_at = cycle;
        aim.hold.release_at = cycle;
        aim.engine = engine;
        $display("%s [%0d]: aim %0d, wave of %0d nodes on %s at %0d counted cycles, read of %0h released",
                 tb_name, cycle, i, nodes, engine, counted, aim.hold.low);
      end
    end
  endfunction

  // Set the counts of the aims that follow a reference wave
  function automatic void aim_from_reference(input int nodes, input longint unsigned runs[$]);
    foreach (aims[i]) begin
      Aim aim = aims[i];
      longint unsigned lead;
      if (aim.nodes != nodes || aim.from < 0 || aim.ready || runs.size() <= aim.pass) continue;
      lead = aim.offset + runs[aim.pass] / 2;
      for (int p = aim.from; p < aim.pass; p++) lead += runs[p];
      aim.count = aim.bound - lead;
      aim.ready = 1;
      $display("%s [%0d]: aim %0d, wave of %0d nodes to be released at %0d counted cycles (lead %0d)",
               tb_name, cycle, i, nodes, aim.count, lead);
    end
  endfunction

  // A wave left compute: the aimed wave's last pass, or a reference for its node count
  function automatic void wave_computed(input string engine, input int nodes,
                                        input longint unsigned counted,
                                        input longint unsigned runs[$], input int run_exit,
                                        input longint unsigned run_counted);
    foreach (aims[i]) begin
      Aim aim = aims[i];
      if (aim.released_at != 0 && !aim.ended && aim.engine == engine) begin
        aim.ended = 1;
        aim.end_pass = runs.size() - 1;
        aim.run_exit = run_exit;
        aim.into = runs.size() > 0 ? runs[$] : 0;
        aim.pass_counted = run_counted;
        aim.end_counted = counted;
        return;
      end
    end
    foreach (aims[i]) begin
      if (aims[i].nodes == nodes && !reference_runs.exists(nodes)) begin
        string text = "";
        reference_runs[nodes] = runs;
        foreach (runs[p]) text = {text, $sformatf(" %0d", runs[p])};
        $display("%s [%0d]: reference wave of %0d nodes on %s, %0d counted cycles, passes of%s cycles",
                 tb_name, cycle, nodes, engine, counted, text);
        aim_from_reference(nodes, runs);
        return;
      end
    end
  endfunction

  // Every aim released, and its wave cut off inside its pass
  function automatic void check_aims();
    foreach (aims[i]) begin
      Aim aim = aims[i];
      longint unsigned length;
      if (!aim.ready) begin
        error($sformatf("aim %0d: no reference wave of %0d nodes ran pass %0d to its end", i,
                        aim.nodes, aim.pass));
        continue;
      end
      if (aim.released_at == 0) begin
        error($sformatf("aim %0d: no wave of %0d nodes counted %0d compute cycles", i, aim.nodes,
                        aim.count));
        continue;
      end
      if (!aim.ended) begin
        error($sformatf("aim %0d: the wave of %0d nodes on %s never left compute", i, aim.nodes,
                        aim.engine));
        continue;
      end
      if (!reference_runs.exists(aim.nodes) || reference_runs[aim.nodes].size() <= aim.pass) begin
        error($sformatf("aim %0d: no wave of %0d nodes ran pass %0d to its end", i, aim.nodes,
                        aim.pass));
        continue;
      end
      length = reference_runs[aim.nodes][aim.pass];
      $display("%s: aim %0d, %0d nodes on %s: released at %0d counted cycles (bound %0d), last pass %0d began at %0d and ran %0d of the reference's %0d cycles for pass %0d, then state %0d, out of compute at %0d",
               tb_name, i, aim.nodes, aim.engine, aim.count, aim.bound, aim.end_pass,
               aim.pass_counted, aim.into, length, aim.pass, aim.run_exit, aim.end_counted);
      if (aim.end_pass != aim.pass || aim.into == 0 || aim.into >= length) begin
        error($sformatf(
              "aim %0d: the wave of %0d nodes stopped %0d cycles into pass %0d, not inside pass %0d (%0d cycles)",
              i, aim.nodes, aim.into, aim.end_pass, aim.pass, length));
      end else begin
        $display("%s: aim %0d expired %0d cycles after the start and %0d before the end of pass %0d",
                 tb_name, i, aim.into, length - aim.into, aim.pass);
      end
    end
  endfunction

  // Graph events that a triggered hold's release must follow or precede: the graph
  // recorded before the release (kind 0), or loading at the release, its arrays read
  // (watch) and its record not yet written (kind 1). A sweep (kind 2) only reports which
  // came first, and its meets must take both orders.
  class Meet;
    addr_t hold_low;
    int kind;
    int job;
    int graph;
    int watch;
  endclass

  Meet meets[$];

  // Read bursts that returned SLVERR or DECERR on any beat
  Range failed_reads[$];

  // Response of a read beat, or -1 when it is withheld
  function automatic int read_resp(input addr_t addr);
    foreach (withheld[i]) begin
      if (addr >= withheld[i].low && addr < withheld[i].high) return -1;
    end
    foreach (read_errors[i]) begin
      if (addr >= read_errors[i].low && addr < read_errors[i].high) return read_errors[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic int read_delay(input addr_t addr);
    int delay = 0;
    foreach (slow_reads[i]) begin
      if (addr >= slow_reads[i].low && addr < slow_reads[i].high && slow_reads[i].resp > delay)
        delay = slow_reads[i].resp;
    end
    return delay;
  endfunction

  function automatic int write_delay(input addr_t low, input addr_t high);
    int delay = 0;
    foreach (slow_writes[i]) begin
      if (low < slow_writes[i].high && slow_writes[i].low < high && slow_writes[i].resp > delay)
        delay = slow_writes[i].resp;
    end
    return delay;
  endfunction

  // Read rate windows: every R beat of the port between the first and the last beat of
  // the window's range, against a least rate in beats per thousand cycles
  class RateWindow;
    addr_t low;
    addr_t high;
    int least;
    longint unsigned first_at = 0;
    longint unsigned last_at = 0;
    longint unsigned port_before = 0;
    longint unsigned port_at_last = 0;
    longint unsigned beats = 0;
  endclass

  RateWindow rate_windows[$];

  // Ranges that at most resp read bursts may touch, skip counting those that did
  Range read_counts[$];

  function automatic void count_reads(input addr_t low, input addr_t high);
    foreach (read_counts[i]) begin
      if (low < read_counts[i].high && read_counts[i].low < high) read_counts[i].skip++;
    end
  endfunction

  function automatic void check_read_counts();
    foreach (read_counts[i]) begin
      $display("%s: %0d read bursts touched %h to %h, at most %0d allowed", tb_name,
               read_counts[i].skip, read_counts[i].low, read_counts[i].high, read_counts[i].resp);
      if (read_counts[i].skip > read_counts[i].resp) begin
        error($sformatf("%0d read bursts touched %h to %h, more than %0d", read_counts[i].skip,
                        read_counts[i].low, read_counts[i].high, read_counts[i].resp));
      end
    end
  endfunction
  longint unsigned port_read_beats = 0;

  function automatic void note_read_beat(input addr_t addr);
    port_read_beats++;
    foreach (rate_windows[i]) begin
      RateWindow window = rate_windows[i];
      if (addr < window.low || addr >= window.high) continue;
      if (window.first_at == 0) begin
        window.first_at = cycle;
        window.port_before = port_read_beats - 1;
      end
      window.last_at = cycle;
      window.port_at_last = port_read_beats;
      window.beats++;
    end
  endfunction

  function automatic void check_rates();
    foreach (rate_windows[i]) begin
      RateWindow window = rate_windows[i];
      longint unsigned span = window.last_at - window.first_at + 1;
      longint unsigned port = window.port_at_last - window.port_before;
      longint unsigned words = (window.high - window.low) / 64;
      if (window.first_at == 0 || window.beats < words) begin
        error($sformatf("read rate of %h to %h: %0d of its %0d beats seen", window.low,
                        window.high, window.beats, words));
        continue;
      end
      $display("%s: read rate of %h to %h: %0d port beats (%0d of the range) in %0d cycles from cycle %0d, %0d.%03d beats per cycle, least %0d.%03d",
               tb_name, window.low, window.high, port, window.beats, span, window.first_at,
               port * 1000 / span / 1000, port * 1000 / span % 1000, window.least / 1000,
               window.least % 1000);
      if (port * 1000 < longint'(window.least) * span) begin
        error($sformatf("read rate of %h to %h: %0d beats in %0d cycles, below %0d per thousand",
                        window.low, window.high, port, span, window.least));
      end
    end
  endfunction

  // Response of a write burst, consuming the skip count of a range it meets
  function automatic int write_resp(input addr_t low, input addr_t high);
    int resp = RESP_OKAY;
    foreach (write_errors[i]) begin
      if (low < write_errors[i].high && write_errors[i].low < high) begin
        if (write_errors[i].skip > 0) begin
          write_errors[i].skip--;
        end else begin
          resp = write_errors[i].resp;
        end
      end
    end
    return resp;
  endfunction

  function automatic word_t read_word(input addr_t addr);
    if (memory.exists(addr >> 6)) return memory[addr>>6];
    unloaded_reads++;
    return {(WORD_W / 64) {64'hDEAD_BEEF_0BAD_F00D}};
  endfunction

  function automatic void write_word(input addr_t addr, input word_t data, input strb_t strb);
    word_t value = read_word(addr);
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    memory[addr>>6] = value;
  endfunction

  // Expected results
  // Writes 0: no output beat, 1: the whole output answered before the record, 2: any
  // correct part of the output, for a wave that expires in its write-back
  class Outcome;
    int code;
    int flag;
    int writes;
  endclass

  class LogExp;
    int unsigned graph;
    int code;
    int sources;
    longint detail;
    longint alternatives[$];
    int required;
    bit matched;
  endclass

  class GraphExp;
    int unsigned job_id;
    int job_index;
    int unsigned index;
    addr_t status_addr;
    addr_t out_low;
    addr_t out_high;
    addr_t desc_addr = 0;
    Outcome outcomes[$];
    addr_t words[$];
    int records = 0;
    longint unsigned recorded_at = 0;
    int code = -1;
    int flag = 0;
    int writes_seen = 0;
    int writes_pending = 0;
    int words_wrong = 0;
    bit record_acked = 0;
    addr_t failed_write = 0;
    int failed_resp = 0;
  endclass

  class JobExp;
    int unsigned job_id;
    int code;
    bit records;
    int graph_count;
    int max_optional;
    int ring;
    GraphExp graphs[$];
    LogExp logs[$];
    bit submitted = 0;
    bit completed = 0;
    int records_acked = 0;
    int faulted = 0;
    bit abandoned = 0;
  endclass

  JobExp jobs[$];
  JobExp ring_queue[2][$];
  GraphExp status_owner[addr_t];
  GraphExp word_owner[addr_t];
  word_t expected[addr_t];
  strb_t covered[addr_t];
  addr_t cq_base = 0;
  int unsigned cq_size = 0;
  int unsigned completions_written = 0;
  int unsigned completions_acked = 0;
  int unsigned jobs_submitted = 0;

  // Status records and completion entries written, for the progress watchdog
  longint unsigned progress = 0;

  // Cycle of the last completion entry, which must come by end_limit when it is set,
  // and the watchdog bound that the case reports beside it
  longint unsigned last_completion = 0;
  longint unsigned end_limit = 0;
  longint unsigned end_bound = 0;

  // Graph pairs whose outputs must be equal word for word, by job and graph index
  class SamePair;
    int job_a;
    int graph_a;
    int job_b;
    int graph_b;
  endclass

  SamePair same_pairs[$];

  // Completion entries in the order they were written, and whether memory took them
  word_t completion_log[$];
  bit completion_ok[$];

  // Error-log records popped by the host
  class LogRecord;
    int unsigned job_id;
    int unsigned graph;
    int code;
    int source;
    int unsigned detail;
    bit matched;
  endclass

  LogRecord popped[$];
  int unsigned log_overflow = 0;

  // Host steps and final register checks
  class Step;
    string kind;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    word_t data;
  endclass

  Step steps[$];
  Step finals[$];

  // Performance counters that must end inside a range: index in a, low in b, high in c
  Step counter_ranges[$];

  // Jobs in which at least b graphs must take an alternative outcome, by job index in a
  Step optional_minimums[$];

  // Graphs that must not expire when their first array read, watch c, came after the
  // first WATCHDOG record (job index in a, graph in b), and how many must do so
  Step late_graphs[$];
  int unsigned late_minimum = 0;
  longint unsigned first_watchdog = 0;

  // Graphs that must not expire when the first read of watch c came more than d cycles
  // before the first WATCHDOG record (job index in a, graph in b)
  Step early_graphs[$];

  // A counter's growth between two snapshots that must exceed a share of its growth
  // between two others
  class CounterAbove;
    int counter;
    int from_a;
    int to_a;
    int from_b;
    int to_b;
    int percent;
  endclass

  CounterAbove counter_above[$];

  addr_t ring_base[2];
  int unsigned ring_size[2];
  int submits = 0;

  // Case file
  function automatic int load_memory(input string path);
    int fd;
    int count = 0;
    addr_t addr;
    word_t data;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      memory[addr>>6] = data;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  function automatic int load_case(input string path);
    int fd;
    string kind;
    JobExp job = null;
    GraphExp graph = null;
    int lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      lines++;
      if (kind == "set") begin
        string key;
        int value;
        void'($fscanf(fd, "%s %d", key, value));
        settings[key] = value;
      end else if (kind == "rings") begin
        void'($fscanf(
            fd,
            "%h %d %h %d %h %d",
            ring_base[0],
            ring_size[0],
            ring_base[1],
            ring_size[1],
            cq_base,
            cq_size
        ));
      end else if (kind == "holdr" || kind == "holdw") begin
        Range range = new;
        void'($fscanf(fd, "%h %h %d %d", range.low, range.high, range.resp, range.skip));
        if (kind == "holdr") held_reads.push_back(range);
        else held_writes.push_back(range);
      end else if (kind == "holdt") begin
        Range range = new;
        void'($fscanf(fd, "%h %h %d %h %h %d", range.low, range.high, range.resp,
                      range.trigger_low, range.trigger_high, range.delay));
        held_reads.push_back(range);
      end else if (kind == "aim") begin
        Aim aim = new;
        aim.hold = new;
        aim.hold.resp = 1;
        aim.hold.aimed = 1;
        void'($fscanf(fd, "%h %h %d %d %d %d %d %d", aim.hold.low, aim.hold.high, aim.nodes,
                      aim.count, aim.pass, aim.bound, aim.from, aim.offset));
        aim.ready = aim.from < 0;
        held_reads.push_back(aim.hold);
        aims.push_back(aim);
      end else if (kind == "meet") begin
        Meet meet = new;
        void'($fscanf(fd, "%h %d %d %d %d", meet.hold_low, meet.kind, meet.job, meet.graph,
                      meet.watch));
        meets.push_back(meet);
      end else if (kind == "errr" || kind == "errw" || kind == "hold") begin
        Range range = new;
        range.skip = 0;
        range.resp = 0;
        if (kind == "hold") begin
          void'($fscanf(fd, "%h %h", range.low, range.high));
          withheld.push_back(range);
        end else begin
          void'($fscanf(fd, "%h %h %d", range.low, range.high, range.resp));
          if (kind == "errr") read_errors.push_back(range);
          else write_errors.push_back(range);
        end
      end else if (kind == "same") begin
        SamePair pair = new;
        void'($fscanf(fd, "%d %d %d %d", pair.job_a, pair.graph_a, pair.job_b, pair.graph_b));
        same_pairs.push_back(pair);
      end else if (kind == "slow" || kind == "slowb") begin
        Range range = new;
        void'($fscanf(fd, "%h %h %d", range.low, range.high, range.resp));
        if (kind == "slow") slow_reads.push_back(range);
        else slow_writes.push_back(range);
      end else if (kind == "reads") begin
        Range range = new;
        void'($fscanf(fd, "%h %h %d", range.low, range.high, range.resp));
        range.skip = 0;
        read_counts.push_back(range);
      end else if (kind == "rate") begin
        RateWindow window = new;
        void'($fscanf(fd, "%h %h %d", window.low, window.high, window.least));
        rate_windows.push_back(window);
      end else if (kind == "skip") begin
        int skip;
        void'($fscanf(fd, "%d", skip));
        write_errors[$].skip = skip;
      end else if (kind == "job") begin
        job = new;
        void'($fscanf(
            fd,
            "%h %h %d %d %d",
            job.job_id,
            job.code,
            job.records,
            job.graph_count,
            job.max_optional
        ));
        job.ring = -1;
        jobs.push_back(job);
      end else if (kind == "graph") begin
        int alternatives;
        graph = new;
        void'($fscanf(
            fd,
            "%h %h %h %h %d",
            graph.index,
            graph.status_addr,
            graph.out_low,
            graph.out_high,
            alternatives
        ));
        graph.job_id = job.job_id;
        graph.job_index = jobs.size() - 1;
        job.graphs.push_back(graph);
        if (job.records) status_owner[graph.status_addr] = graph;
      end else if (kind == "desc") begin
        void'($fscanf(fd, "%h", graph.desc_addr));
      end else if (kind == "alt") begin
        Outcome outcome = new;
        void'($fscanf(fd, "%h %d %d", outcome.code, outcome.flag, outcome.writes));
        graph.outcomes.push_back(outcome);
      end else if (kind == "word") begin
        addr_t addr;
        word_t data;
        void'($fscanf(fd, "%h %h", addr, data));
        expected[addr>>6] = data;
        word_owner[addr>>6] = graph;
        covered[addr>>6] = '0;
        graph.words.push_back(addr);
      end else if (kind == "log") begin
        LogExp entry = new;
        void'($fscanf(
            fd,
            "%h %h %h %d %d",
            entry.graph,
            entry.code,
            entry.sources,
            entry.detail,
            entry.required
        ));
        entry.matched = 0;
        job.logs.push_back(entry);
      end else if (kind == "logor") begin
        longint detail;
        void'($fscanf(fd, "%d", detail));
        job.logs[$].alternatives.push_back(detail);
      end else if (kind == "final") begin
        Step step = new;
        step.kind = kind;
        void'($fscanf(fd, "%h %h %h", step.a, step.b, step.c));
        finals.push_back(step);
      end else if (kind == "counter") begin
        Step step = new;
        step.kind = kind;
        void'($fscanf(fd, "%d %d %d", step.a, step.b, step.c));
        counter_ranges.push_back(step);
      end else if (kind == "optional") begin
        Step step = new;
        step.kind = kind;
        void'($fscanf(fd, "%d %d", step.a, step.b));
        optional_minimums.push_back(step);
      end else if (kind == "watch") begin
        Range range = new;
        void'($fscanf(fd, "%h %h", range.low, range.high));
        range.seen_at = 0;
        watches.push_back(range);
      end else if (kind == "late") begin
        Step step = new;
        step.kind = kind;
        void'($fscanf(fd, "%d %d %d", step.a, step.b, step.c));
        late_graphs.push_back(step);
      end else if (kind == "early") begin
        Step step = new;
        step.kind = kind;
        void'($fscanf(fd, "%d %d %d %d", step.a, step.b, step.c, step.d));
        early_graphs.push_back(step);
      end else if (kind == "latemin") begin
        void'($fscanf(fd, "%d", late_minimum));
      end else if (kind == "limit") begin
        void'($fscanf(fd, "%d %d", end_limit, end_bound));
        $display("%s: last completion entry due by cycle %0d, watchdog bound %0d", tb_name,
                 end_limit, end_bound);
      end else if (kind == "above") begin
        CounterAbove above = new;
        void'($fscanf(fd, "%d %d %d %d %d %d", above.counter, above.from_a, above.to_a,
                      above.from_b, above.to_b, above.percent));
        counter_above.push_back(above);
      end else if (kind == "end") begin
        break;
      end else begin
        Step step = new;
        step.kind = kind;
        step.a = 0;
        step.b = 0;
        step.data = '0;
        if (kind == "submit") begin
          void'($fscanf(fd, "%d %h", step.a, step.b));
          if (submits >= jobs.size()) begin
            $display("ERROR: %s has more submits than jobs", path);
            return -1;
          end
          jobs[submits].ring = int'(step.a);
          step.c = submits;
          submits++;
        end else if (kind == "poke") begin
          void'($fscanf(fd, "%h %h", step.a, step.data));
        end else if (kind == "heal") begin
          void'($fscanf(fd, "%h %h", step.a, step.b));
        end else if (kind == "enable" || kind == "wait" || kind == "delay" || kind == "seen" ||
                     kind == "snap") begin
          void'($fscanf(fd, "%d", step.a));
        end else if (kind == "regw") begin
          void'($fscanf(fd, "%h %h", step.a, step.b));
        end else if (kind == "regr") begin
          void'($fscanf(fd, "%h %h %h", step.a, step.b, step.c));
        end else if (kind == "until") begin
          void'($fscanf(fd, "%h %h %h %d", step.a, step.b, step.c, step.d));
        end else if (kind == "irq") begin
          void'($fscanf(fd, "%d", step.a));
        end else
        if (kind == "reset" || kind == "perf") begin
        end else begin
          $display("ERROR: %s line %0d: unknown record %s", path, lines, kind);
          return -1;
        end
        steps.push_back(step);
      end
    end
    $fclose(fd);
    if (submits != jobs.size()) begin
      $display("ERROR: %s has %0d jobs and %0d submits", path, jobs.size(), submits);
      return -1;
    end
    return lines;
  endfunction

  // Write observation
  class WriteBurst;
    int serial;
    int unsigned id;
    addr_t addr;
    int unsigned len;
    int resp = 0;
    int beats = 0;
    GraphExp outputs[$];
    GraphExp records[$];
    JobExp completions[$];
    int completion_index[$];
    addr_t beat_addr[$];
    strb_t beat_strb[$];
  endclass

  function automatic string code_list(input GraphExp graph);
    string text = "";
    foreach (graph.outcomes[i]) text = {text, $sformatf(" %02h", graph.outcomes[i].code)};
    return text;
  endfunction

  function automatic string graph_name(input GraphExp graph);
    return $sformatf("job %0h graph %0d", graph.job_id, graph.index);
  endfunction

  function automatic bit may_write(input GraphExp graph);
    foreach (graph.outcomes[i]) if (graph.outcomes[i].writes != 0) return 1;
    return 0;
  endfunction

  function automatic bit output_complete(input GraphExp graph);
    foreach (graph.words[i]) begin
      if (covered[graph.words[i]>>6] !== '1) return 0;
    end
    return 1;
  endfunction

  function automatic void record_written(input GraphExp graph, input logic [127:0] bytes,
                                         input WriteBurst burst);
    int unsigned graph_index = bytes[31:0];
    int unsigned job_id = bytes[63:32];
    int code = int'(bytes[71:64]);
    int flags = int'(bytes[79:72]);
    int unsigned valid_word = bytes[127:96];
    Outcome chosen = null;
    string name = graph_name(graph);

    graph.records++;
    if (graph.records == 1) graph.recorded_at = cycle;
    progress++;
    burst.records.push_back(graph);
    if (graph.records > 1) begin
      error($sformatf("%s: status record written %0d times", name, graph.records));
      return;
    end
    if (valid_word != STATUS_VALID || graph_index != graph.index || job_id != graph.job_id) begin
      error($sformatf(
            "%s: status record reads graph %0d job %0h valid word %08h",
            name,
            graph_index,
            job_id,
            valid_word
            ));
    end
    foreach (graph.outcomes[i]) begin
      if (graph.outcomes[i].code == code && chosen == null) chosen = graph.outcomes[i];
    end
    graph.code = code;
    graph.flag = flags & 1;
    if (code == ERR_WATCHDOG && first_watchdog == 0) first_watchdog = cycle;
    if (chosen == null) begin
      error($sformatf("%s: status code %02h, expected one of%s", name, code, code_list(graph)));
      return;
    end
    if (chosen.flag != FlagAny && chosen.flag != (flags & 1)) begin
      error($sformatf("%s: overflow flag %0d, expected %0d", name, flags & 1, chosen.flag));
    end
    if (chosen.writes == 0 && graph.writes_seen > 0) begin
      error($sformatf(
            "%s: code %02h, but %0d output beats were written", name, code, graph.writes_seen));
    end
    if (chosen.writes == 1) begin
      if (graph.writes_pending > 0) begin
        error($sformatf(
              "%s: status record written with %0d output bursts unanswered",
              name,
              graph.writes_pending
              ));
      end else if (!output_complete(graph)) begin
        error($sformatf("%s: status record written before its whole output", name));
      end
    end
  endfunction

  function automatic JobExp completion_job(input int unsigned job_id);
    for (int ring = 0; ring < 2; ring++) begin
      if (ring_queue[ring].size() > 0) begin
        JobExp head = ring_queue[ring][0];
        if (head.job_id == job_id || (job_id == 0 && head.code == ERR_JOB_BUS)) begin
          void'(ring_queue[ring].pop_front());
          return head;
        end
      end
    end
    return null;
  endfunction

  function automatic void completion_written(input logic [127:0] bytes, input WriteBurst burst);
    int unsigned job_id = bytes[31:0];
    int code = int'(bytes[39:32]);
    int unsigned faulted = bytes[95:64];
    int unsigned valid_word = bytes[127:96];
    int counted = 0;
    JobExp job;

    progress++;
    last_completion = cycle;
    completion_log.push_back(word_t'(bytes));
    completion_ok.push_back(1'b0);
    burst.completion_index.push_back(completion_log.size() - 1);
    completions_written++;
    if (valid_word != COMPLETION_VALID) begin
      error($sformatf("completion entry of job %0h: valid word %08h", job_id, valid_word));
    end
    job = completion_job(job_id);
    if (job == null) begin
      error($sformatf(
            "completion entry for job %0h, which is not the next job of either ring", job_id));
      return;
    end
    burst.completions.push_back(job);
    job.completed = 1;
    if (code != job.code) begin
      error($sformatf("job %0h: completion code %02h, expected %02h", job.job_id, code, job.code));
    end
    if (job.records) begin
      foreach (job.graphs[i]) begin
        if (!job.graphs[i].record_acked) begin
          error($sformatf(
                "job %0h: completion entry written before the status record of graph %0d was answered",
                job.job_id,
                job.graphs[i].index
                ));
        end
        if (job.graphs[i].code > 0) counted++;
      end
    end
    job.faulted = counted;
    if (faulted != counted) begin
      error($sformatf(
            "job %0h: graphs_faulted %0d, %0d status records carry an error",
            job.job_id,
            faulted,
            counted
            ));
    end
  endfunction

  // One W beat of a burst whose AW has been seen
  function automatic void write_beat(input WriteBurst burst, input addr_t addr, input word_t data,
                                     input strb_t strb);
    addr_t word_addr = addr >> 6;
    burst.beat_addr.push_back(addr);
    burst.beat_strb.push_back(strb);
    if (write_log != 0) $fdisplay(write_log, "%h %h %h", addr, strb, data);
    if (strb == '0) return;

    // Output words
    if (word_owner.exists(word_addr)) begin
      GraphExp graph = word_owner[word_addr];
      word_t   want = expected[word_addr];
      if (!may_write(graph)) begin
        error($sformatf(
              "%s: output written at %h, but every outcome writes nothing", graph_name(graph), addr
              ));
      end
      if (graph.records > 0) begin
        error($sformatf("%s: output written at %h after its status record", graph_name(graph), addr
              ));
      end
      graph.writes_seen++;
      if (graph.writes_seen == 1 || burst.outputs.size() == 0 || burst.outputs[$] != graph) begin
        burst.outputs.push_back(graph);
        graph.writes_pending++;
      end
      for (int b = 0; b < STRB_W; b++) begin
        if (strb[b] && data[8*b+:8] !== want[8*b+:8]) begin
          graph.words_wrong++;
          error($sformatf(
                "%s: output word %h byte %0d is %02h, expected %02h (feature %0d: %04h, expected %04h)",
                graph_name(
                    graph
                ),
                addr,
                b,
                data[8*b+:8],
                want[8*b+:8],
                b / 2,
                data[16*(b/2)+:16],
                want[16*(b/2)+:16]
                ));
          break;
        end
      end
      return;
    end

    // Status records and completion entries, 16 bytes each
    for (int lane = 0; lane < 4; lane++) begin
      logic [15:0] lane_strb = strb[16*lane+:16];
      addr_t lane_addr = addr + 16 * lane;
      if (lane_strb == '0) continue;
      if (status_owner.exists(lane_addr)) begin
        if (lane_strb != '1)
          error($sformatf("status record at %h written with strobes %h", lane_addr, lane_strb));
        record_written(status_owner[lane_addr], data[128*lane+:128], burst);
      end else if (cq_size > 0 && lane_addr >= cq_base && lane_addr < cq_base + 16 * cq_size) begin
        if (lane_strb != '1)
          error($sformatf("completion entry at %h written with strobes %h", lane_addr, lane_strb));
        completion_written(data[128*lane+:128], burst);
      end else begin
        error($sformatf(
              "write at %h strobes %h lies outside every output slot, status record and completion entry",
              addr,
              strb
              ));
        return;
      end
    end
  endfunction

  // B response of a burst
  function automatic void write_done(input WriteBurst burst, input int resp);
    foreach (burst.beat_addr[i]) begin
      addr_t word_addr = burst.beat_addr[i] >> 6;
      if (word_owner.exists(word_addr)) covered[word_addr] |= burst.beat_strb[i];
    end
    foreach (burst.outputs[i]) begin
      burst.outputs[i].writes_pending--;
      if (resp != RESP_OKAY && burst.outputs[i].failed_resp == RESP_OKAY) begin
        burst.outputs[i].failed_write = burst.addr;
        burst.outputs[i].failed_resp = resp;
      end
    end
    foreach (burst.records[i]) begin
      if (!burst.records[i].record_acked) begin
        burst.records[i].record_acked = 1;
        jobs[burst.records[i].job_index].records_acked++;
      end
    end
    foreach (burst.completion_index[i]) begin
      completion_ok[burst.completion_index[i]] = resp == RESP_OKAY;
      completions_acked++;
    end
  endfunction

  // Host step that ends an error or withheld range, so later reads and writes succeed
  function automatic void heal(input addr_t low, input addr_t high);
    foreach (read_errors[i]) begin
      if (read_errors[i].low == low && read_errors[i].high == high) read_errors[i].high = low;
    end
    foreach (write_errors[i]) begin
      if (write_errors[i].low == low && write_errors[i].high == high) write_errors[i].high = low;
    end
    foreach (withheld[i]) begin
      if (withheld[i].low == low && withheld[i].high == high) withheld[i].high = low;
    end
  endfunction

  // Host has placed a job on its ring
  function automatic void job_submitted(input int index);
    jobs[index].submitted = 1;
    jobs_submitted++;
    ring_queue[jobs[index].ring].push_back(jobs[index]);
  endfunction

  // Jobs cut short by a reset are no longer expected, and nothing may write their results
  function automatic void abandon_jobs();
    foreach (jobs[i]) begin
      if (!jobs[i].submitted || jobs[i].completed) continue;
      jobs[i].abandoned = 1;
      jobs_submitted--;
      foreach (jobs[i].graphs[g]) begin
        GraphExp graph = jobs[i].graphs[g];
        if (status_owner.exists(graph.status_addr)) status_owner.delete(graph.status_addr);
        foreach (graph.words[w]) word_owner.delete(graph.words[w] >> 6);
      end
    end
    ring_queue[0].delete();
    ring_queue[1].delete();
  endfunction

  // Error log
  function automatic bit log_matches(input LogRecord record, input int unsigned job_id,
                                     input int unsigned graph, input int code);
    if (record.matched) return 0;
    if (record.job_id != job_id) return 0;
    if (graph != 32'hFFFF_FFFE && record.graph != graph) return 0;
    if (code != AnyCode && record.code != code) return 0;
    return 1;
  endfunction

  function automatic LogExp model_entry(input JobExp job, input int unsigned graph, input int code);
    foreach (job.logs[i]) begin
      if (!job.logs[i].matched && job.logs[i].required != 2 && job.logs[i].graph == graph &&
          job.logs[i].code == code) begin
        return job.logs[i];
      end
    end
    return null;
  endfunction

  // An expected detail above 32 bits carries a mask of the bits to compare in its upper half
  function automatic bit detail_matches(input int unsigned detail, input longint expected);
    logic [31:0] mask = expected[63:32] == 0 ? 32'hFFFF_FFFF : expected[63:32];
    return (detail & mask) == (expected[31:0] & mask);
  endfunction

  function automatic bit detail_allowed(input int unsigned detail, input LogExp entry);
    if (detail_matches(detail, entry.detail)) return 1;
    foreach (entry.alternatives[i]) if (detail_matches(detail, entry.alternatives[i])) return 1;
    return 0;
  endfunction

  function automatic string detail_list(input LogExp entry);
    string text = $sformatf("%0h", entry.detail);
    foreach (entry.alternatives[i]) text = {text, $sformatf(" or %0h", entry.alternatives[i])};
    return text;
  endfunction

  // Name the write burst whose error response returned first, for an expected detail of
  // FirstFailedWrite: its code must be the graph's, and its address bits [37:6] the detail
  localparam longint FirstFailedWrite = -2;

  function automatic void expect_first_failed_write(input GraphExp graph, input LogExp entry);
    int code;
    if (entry == null || entry.detail != FirstFailedWrite) return;
    if (graph.failed_resp == RESP_OKAY) begin
      error($sformatf("%s: code %02h, but no write burst of its output returned an error",
                      graph_name(graph), graph.code));
      entry.detail = -1;
      return;
    end
    code = graph.failed_resp == RESP_SLVERR ? ERR_WRITE_SLVERR : ERR_WRITE_DECERR;
    $display("%s: %s, first failed write response for the burst at %h, response %0d",
             tb_name, graph_name(graph), graph.failed_write, graph.failed_resp);
    if (graph.code != code) begin
      error($sformatf("%s: code %02h, but the first failed write response (burst at %h) gives %02h",
                      graph_name(graph), graph.code, graph.failed_write, code));
    end
    entry.detail = longint'(graph.failed_write[37:6]);
  endfunction

  function automatic void require_log(input JobExp job, input int unsigned job_id,
                                      input int unsigned graph, input int code, input LogExp entry,
                                      inout int missing);
    foreach (popped[i]) begin
      if (log_matches(popped[i], job_id, graph, code)) begin
        popped[i].matched = 1;
        if (entry != null) begin
          entry.matched = 1;
          if (((entry.sources >> popped[i].source) & 1) == 0) begin
            error($sformatf(
                  "error log: job %0h graph %0h code %02h has source %0d, expected mask %0h",
                  job_id,
                  graph,
                  popped[i].code,
                  popped[i].source,
                  entry.sources
                  ));
          end
          if (entry.detail != -1 && !detail_allowed(popped[i].detail, entry)) begin
            error($sformatf(
                  "error log: job %0h graph %0h code %02h has detail %0h, expected %s (mask in the upper half)",
                  job_id,
                  graph,
                  popped[i].code,
                  popped[i].detail,
                  detail_list(entry)
                  ));
          end
        end
        return;
      end
    end
    missing++;
    if (missing > log_overflow) begin
      error($sformatf("error log: no record of job %0h graph %0h code %02h", job_id, graph, code));
    end
  endfunction

  function automatic void check_log();
    int missing = 0;
    foreach (jobs[j]) begin
      JobExp job = jobs[j];
      if (job.abandoned || !job.completed) continue;
      if (!job.records && job.code != 0) begin
        require_log(job, job.code == ERR_JOB_BUS ? 0 : job.job_id, 32'hFFFF_FFFF, job.code,
                    model_entry(job, 32'hFFFF_FFFF, job.code), missing);
      end
      if (job.code == ERR_WEIGHT_BUS) begin
        require_log(job, job.job_id, 32'hFFFF_FFFE, ERR_WEIGHT_BUS, null, missing);
      end
      foreach (job.graphs[g]) begin
        GraphExp graph = job.graphs[g];
        if (graph.code > 0 && graph.code != ERR_WEIGHT_BUS) begin
          LogExp entry = model_entry(job, graph.index, graph.code);
          expect_first_failed_write(graph, entry);
          require_log(job, job.job_id, graph.index, graph.code, entry, missing);
        end
      end
      // Records of failed status-record and completion-entry writes
      foreach (job.logs[i]) begin
        if (job.logs[i].required == 2 && !job.logs[i].matched) begin
          job.logs[i].matched = 1;
          require_log(job, job.job_id, job.logs[i].graph, job.logs[i].code, job.logs[i], missing);
        end
      end
    end

    // Records that no outcome explains
    foreach (popped[i]) begin
      bit explained = popped[i].matched;
      foreach (jobs[j]) begin
        if (explained) break;
        if (jobs[j].job_id != popped[i].job_id) continue;
        if (jobs[j].abandoned) explained = 1;
        if (popped[i].code == ERR_WEIGHT_BUS && jobs[j].code == ERR_WEIGHT_BUS) explained = 1;
        foreach (jobs[j].logs[k]) begin
          if (jobs[j].logs[k].graph == popped[i].graph && jobs[j].logs[k].code == popped[i].code &&
              !jobs[j].logs[k].required) begin
            explained = 1;
          end
        end
      end
      if (!explained) begin
        error($sformatf(
              "error log: unexpected record job %0h graph %0h code %02h source %0d",
              popped[i].job_id,
              popped[i].graph,
              popped[i].code,
              popped[i].source
              ));
      end
    end
  endfunction

  function automatic bit in_failed_read(input addr_t addr);
    foreach (failed_reads[i]) begin
      if (addr >= failed_reads[i].low && addr < failed_reads[i].high) return 1;
    end
    return 0;
  endfunction

  function automatic bit has_outcome(input GraphExp graph, input int code);
    foreach (graph.outcomes[i]) if (graph.outcomes[i].code == code) return 1;
    return 0;
  endfunction

  // DESC_BUS on exactly the graphs whose descriptor was in a failed burst
  function automatic void check_desc_bus(input GraphExp graph);
    bit failed;
    if (graph.desc_addr == 0 || graph.records == 0) return;
    failed = in_failed_read(graph.desc_addr);
    if (graph.code == ERR_DESC_BUS && !failed) begin
      error($sformatf(
            "%s: DESC_BUS, but no failed read burst held its descriptor at %h",
            graph_name(
                graph
            ),
            graph.desc_addr
            ));
    end
    // The job's layer-image failure can record the graph first
    if (graph.code == ERR_WEIGHT_BUS && has_outcome(graph, ERR_WEIGHT_BUS)) return;
    if (graph.code != ERR_DESC_BUS && failed) begin
      error($sformatf(
            "%s: code %02h, but its descriptor at %h was in a failed read burst",
            graph_name(
                graph
            ),
            graph.code,
            graph.desc_addr
            ));
    end
  endfunction

  // Count each job's graphs by what they did
  function automatic void summarize_job(input JobExp job);
    int exact = 0;
    int faulted = 0;
    int other = 0;
    foreach (job.graphs[g]) begin
      GraphExp graph = job.graphs[g];
      if (graph.records == 0 || !has_outcome(graph, graph.code)) other++;
      else if (graph.code == 0 && graph.words_wrong == 0 && output_complete(graph)) exact++;
      else if (graph.code != 0) faulted++;
      else other++;
    end
    $display("%s: job %0h, %0d graphs: %0d bit-exact, %0d faulted with an expected code, %0d other",
             tb_name, job.job_id, job.graphs.size(), exact, faulted, other);
  endfunction

  // Outputs that must equal another run of the same graph, word for word
  function automatic void check_same();
    int equal = 0;
    foreach (same_pairs[i]) begin
      SamePair pair = same_pairs[i];
      GraphExp first = jobs[pair.job_a].graphs[pair.graph_a];
      GraphExp second = jobs[pair.job_b].graphs[pair.graph_b];
      bit match = first.code == 0 && second.code == 0 && first.words.size() > 0 &&
          first.words.size() == second.words.size();
      if (match) begin
        foreach (first.words[w]) begin
          if (read_word(first.words[w]) !== read_word(second.words[w])) match = 0;
        end
      end
      if (match) equal++;
      else
        error($sformatf(
              "%s (code %02h) differs from %s (code %02h), which must be bit-identical",
              graph_name(second),
              second.code,
              graph_name(first),
              first.code
              ));
    end
    if (same_pairs.size() > 0) begin
      $display("%s: %0d of %0d graphs bit-identical to their other run", tb_name, equal,
               same_pairs.size());
    end
  endfunction

  // Graphs whose wave started after the first expiry must not expire themselves
  function automatic void check_late();
    int unsigned started_after = 0;
    foreach (late_graphs[i]) begin
      GraphExp graph = jobs[late_graphs[i].a].graphs[late_graphs[i].b];
      Range first_read = watches[late_graphs[i].c];
      if (first_watchdog == 0 || first_read.seen_at <= first_watchdog) continue;
      started_after++;
      if (graph.code == ERR_WATCHDOG) begin
        error($sformatf(
              "%s: WATCHDOG, but its first array read at cycle %0d came after the first WATCHDOG record at %0d",
              graph_name(graph), first_read.seen_at, first_watchdog));
      end
    end
    foreach (early_graphs[i]) begin
      GraphExp graph = jobs[early_graphs[i].a].graphs[early_graphs[i].b];
      Range first_read = watches[early_graphs[i].c];
      if (graph.code == ERR_WATCHDOG && first_read.seen_at != 0 &&
          first_read.seen_at + early_graphs[i].d < first_watchdog) begin
        error($sformatf(
              "%s: WATCHDOG, but the read of %0h that fails it was taken at cycle %0d, long before the first WATCHDOG record at %0d",
              graph_name(graph), first_read.low, first_read.seen_at, first_watchdog));
      end
    end
    if (late_graphs.size() > 0) begin
      $display("%s: first WATCHDOG record at cycle %0d, %0d of %0d graphs started after it",
               tb_name, first_watchdog, started_after, late_graphs.size());
      if (started_after < late_minimum) begin
        error($sformatf("%0d graphs started after the first WATCHDOG record, at least %0d needed",
                        started_after, late_minimum));
      end
    end
  endfunction

  // Each triggered release between the graph events that the case places it
  function automatic void check_meets();
    int unsigned record_first = 0;
    int unsigned release_first = 0;
    int unsigned swept = 0;
    foreach (meets[i]) begin
      Meet meet = meets[i];
      GraphExp graph = jobs[meet.job].graphs[meet.graph];
      longint unsigned release_at = 0;
      foreach (held_reads[h]) begin
        if (held_reads[h].low == meet.hold_low && release_at == 0)
          release_at = held_reads[h].release_at;
      end
      if (release_at == 0) begin
        error($sformatf("the hold of %0h was never released", meet.hold_low));
        continue;
      end
      if (meet.kind == 2) begin
        swept++;
        if (graph.recorded_at == 0) continue;
        if (graph.recorded_at < release_at) begin
          record_first++;
          $display("%s: %s code %02h recorded at cycle %0d, %0d cycles before the release of %0h at %0d",
                   tb_name, graph_name(graph), graph.code, graph.recorded_at,
                   release_at - graph.recorded_at, meet.hold_low, release_at);
        end else begin
          release_first++;
          $display("%s: %s code %02h recorded at cycle %0d, %0d cycles after the release of %0h at %0d",
                   tb_name, graph_name(graph), graph.code, graph.recorded_at,
                   graph.recorded_at - release_at, meet.hold_low, release_at);
        end
      end else if (meet.kind == 0) begin
        if (graph.recorded_at == 0 || graph.recorded_at >= release_at) begin
          error($sformatf("%s: status record at cycle %0d, not before the release of %0h at %0d",
                          graph_name(graph), graph.recorded_at, meet.hold_low, release_at));
        end else begin
          $display("%s: %s recorded %0d cycles before the release of %0h", tb_name,
                   graph_name(graph), release_at - graph.recorded_at, meet.hold_low);
        end
      end else begin
        longint unsigned seen_at = watches[meet.watch].seen_at;
        if (seen_at == 0 || seen_at >= release_at || graph.recorded_at <= release_at) begin
          error($sformatf(
                "%s: first array read at cycle %0d and status record at %0d, not loading at the release of %0h at %0d",
                graph_name(graph), seen_at, graph.recorded_at, meet.hold_low, release_at));
        end else begin
          $display("%s: %s loading at the release of %0h, %0d cycles after its first array read and %0d before its record",
                   tb_name, graph_name(graph), meet.hold_low, release_at - seen_at,
                   graph.recorded_at - release_at);
        end
      end
    end

    // Require both orders in a sweep
    if (swept > 0) begin
      $display("%s: sweep of %0d meets, %0d recorded before their release and %0d after it",
               tb_name, swept, record_first, release_first);
      if (record_first == 0 || release_first == 0) begin
        error($sformatf("the sweep took only one order: %0d records before their release, %0d after",
                        record_first, release_first));
      end
    end
  endfunction

  // Last completion entry against the case's limit
  function automatic void check_end();
    if (end_limit == 0) return;
    $display("%s: last completion entry at cycle %0d, limit %0d, watchdog bound %0d",
             tb_name, last_completion, end_limit, end_bound);
    if (last_completion == 0 || last_completion > end_limit) begin
      error($sformatf("last completion entry at cycle %0d, after the limit of %0d",
                      last_completion, end_limit));
    end
  endfunction

  // Checks after the last job
  function automatic void check_final();
    foreach (jobs[j]) begin
      JobExp job = jobs[j];
      int optional_faults = 0;
      if (job.abandoned) continue;
      if (!job.submitted) begin
        error($sformatf("job %0h was never submitted", job.job_id));
        continue;
      end
      if (!job.completed) begin
        error($sformatf("job %0h: no completion entry", job.job_id));
        continue;
      end
      foreach (job.graphs[g]) begin
        GraphExp graph = job.graphs[g];
        if (!job.records) begin
          if (graph.records > 0)
            error($sformatf("%s: status record of a failed job", graph_name(graph)));
          continue;
        end
        if (graph.records == 0) begin
          error($sformatf("%s: no status record", graph_name(graph)));
          continue;
        end
        if (graph.outcomes.size() > 0 && graph.code != graph.outcomes[0].code) optional_faults++;
        check_desc_bus(graph);
        if (graph.words_wrong > 0) begin
          $display("%s: %0d of %0d output words differ from the model", graph_name(graph),
                   graph.words_wrong, graph.words.size());
        end
        if ((graph.code == 0 || graph.code == ERR_WRITE_SLVERR || graph.code == ERR_WRITE_DECERR)
            && !output_complete(
                graph
            )) begin
          error($sformatf("%s: output incomplete", graph_name(graph)));
        end
      end
      if (job.records) summarize_job(job);
      if (job.max_optional >= 0 && optional_faults > job.max_optional) begin
        error($sformatf(
              "job %0h: %0d graphs took an alternative outcome, at most %0d allowed",
              job.job_id,
              optional_faults,
              job.max_optional
              ));
      end
      foreach (optional_minimums[i]) begin
        if (optional_minimums[i].a == j && optional_faults < optional_minimums[i].b) begin
          error($sformatf(
                "job %0h: %0d graphs took an alternative outcome, at least %0d required",
                job.job_id,
                optional_faults,
                optional_minimums[i].b
                ));
        end
      end
    end
    check_late();
    check_aims();
    check_meets();
    check_end();
    check_same();
    check_log();
    check_rates();
    check_read_counts();
  endfunction

endpackage
