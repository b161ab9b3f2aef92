// Encoding cache testbench

module tb_enc_cache;
  import pgn_pkg::*;
  import tb_enc_cache_pkg::*;

  localparam int unsigned DrainLimit = 200000;
  localparam int unsigned TargetPermille = 950;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Interfaces and design
  pgn_enc_if port_if[Ports] ();
  pgn_mem_rd_if mem_if ();
  pgn_job_if job_if ();

  logic lookup_event;
  logic hit_event;
  logic miss_event;
  logic merge_event;

  pgn_enc_cache dut (
      .clk(clk),
      .rst_n(rst_n),
      .port(port_if),
      .mem(mem_if),
      .job(job_if),
      .lookup_event(lookup_event),
      .hit_event(hit_event),
      .miss_event(miss_event),
      .merge_event(merge_event)
  );

  // Memory
  int unsigned min_latency = 1;
  int unsigned max_latency = 400;
  int unsigned ready_percent = 80;
  int unsigned gap_percent = 10;
  int unsigned memory_requests;
  int unsigned memory_beats;

  tb_enc_cache_memory u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .rd(mem_if),
      .min_latency(min_latency),
      .max_latency(max_latency),
      .ready_percent(ready_percent),
      .gap_percent(gap_percent),
      .requests(memory_requests),
      .beats(memory_beats)
  );

  // Job broadcast
  logic                                  load_valid = 1'b0;
  logic                                  load_slot = 1'b0;
  logic [   JOB_WORD_W-1:0]              load_index = '0;
  logic [       WORD_W-1:0]              load_data = '0;
  logic [      EPOCH_W-1:0]              job_epoch = '0;
  logic                                  epoch_start = 1'b0;
  logic [PROGRAM_SLOTS-1:0][EPOCH_W-1:0] job_slot_epoch = '0;

  assign job_if.load_valid = load_valid;
  assign job_if.load_slot = load_slot;
  assign job_if.load_index = load_index;
  assign job_if.load_data = load_data;
  assign job_if.epoch = job_epoch;
  assign job_if.epoch_start = epoch_start;
  assign job_if.slot_epoch = job_slot_epoch;
  assign job_if.slot_failed = '0;

  // Port drive and monitor, flattened
  logic          [        Ports-1:0] drv_valid = '0;
  logic                              drv_kind       [Ports];
  logic                              drv_slot       [Ports];
  logic          [      EPOCH_W-1:0] drv_epoch      [Ports];
  logic          [      GROUP_W-1:0] drv_group      [Ports];
  codes_t                            drv_codes      [Ports];
  logic          [ CACHE_WORD_W-1:0] drv_offset     [Ports];
  logic          [CACHE_COUNT_W-1:0] drv_count      [Ports];
  logic          [  CACHE_TAG_W-1:0] drv_tag        [Ports];
  logic          [ CACHE_WAVE_W-1:0] drv_wave       [Ports];
  logic          [        Ports-1:0] drv_kill = '0;
  logic          [ CACHE_WAVE_W-1:0] drv_kill_wave  [Ports] = '{default: '0};
  logic          [ CACHE_WAVE_W-1:0] lookup_wave    [Ports] = '{default: '0};
  logic          [ CACHE_WAVE_W-1:0] mon_wave       [Ports];
  logic          [        Ports-1:0] mon_ready;
  logic          [        Ports-1:0] mon_valid;
  logic          [  CACHE_TAG_W-1:0] mon_tag        [Ports];
  cache_status_e                     mon_status     [Ports];
  logic          [        Ports-1:0] mon_hit;
  logic          [ CACHE_WORD_W-1:0] mon_word       [Ports];
  logic          [        Ports-1:0] mon_last;
  logic          [       WORD_W-1:0] mon_data       [Ports];
  logic          [        Ports-1:0] mon_overflow;
  logic          [  BEAT_ADDR_W-1:0] mon_addr       [Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign port_if[port].req_valid = drv_valid[port];
    assign port_if[port].req_kind = drv_kind[port];
    assign port_if[port].req_prog_slot = drv_slot[port];
    assign port_if[port].req_epoch = drv_epoch[port];
    assign port_if[port].req_group = drv_group[port];
    assign port_if[port].req_codes = drv_codes[port];
    assign port_if[port].req_word_offset = drv_offset[port];
    assign port_if[port].req_word_count = drv_count[port];
    assign port_if[port].req_tag = drv_tag[port];
    assign port_if[port].req_wave = drv_wave[port];
    assign port_if[port].kill_valid = drv_kill[port];
    assign port_if[port].kill_wave = drv_kill_wave[port];
    assign mon_wave[port] = port_if[port].rsp_wave;
    assign mon_ready[port] = port_if[port].req_ready;
    assign mon_valid[port] = port_if[port].rsp_valid;
    assign mon_tag[port] = port_if[port].rsp_tag;
    assign mon_status[port] = port_if[port].rsp_status;
    assign mon_hit[port] = port_if[port].rsp_hit;
    assign mon_word[port] = port_if[port].rsp_word;
    assign mon_last[port] = port_if[port].rsp_last;
    assign mon_data[port] = port_if[port].rsp_data;
    assign mon_overflow[port] = port_if[port].rsp_overflow;
    assign mon_addr[port] = port_if[port].rsp_addr;
  end

  // Requests waiting, presented and outstanding
  typedef struct {
    bit          active;
    lookup_t     lookup;
    table_cfg_t  cfg;
    int unsigned period;
    bit          current;
    longint      accepted;
    int unsigned words;
    bit          hit;
  } pending_t;

  // Finished lookups, for the check of hits
  typedef struct {
    string       key;
    int unsigned period;
    bit          current;
    longint      accepted;
    longint      answered;
    int unsigned port;
    bit          hit;
    bit          ok;
  } finished_t;

  lookup_t           queue                      [        Ports] [   $];
  lookup_t           presented                  [        Ports];
  pending_t          pending                    [        Ports] [Tags];
  bit                tag_busy                   [        Ports] [Tags];
  int unsigned       outstanding                [        Ports];
  longint            hold_until                 [        Ports];
  int unsigned       max_outstanding = 4;
  int unsigned       issue_percent = 100;
  finished_t         finished                   [            $];

  // Model state
  table_cfg_t        slot_cfg                   [PROGRAM_SLOTS];
  logic        [3:0] latest_epoch = '0;
  int unsigned       period = 0;
  longint            cycle = 0;
  int unsigned       errors = 0;
  bit                checking = 1'b0;

  // Counts of the running phase
  int unsigned       count_ok;
  int unsigned       count_hit;
  int unsigned       count_refused;
  int unsigned       count_failed;
  int unsigned       count_words;
  int unsigned       perf_lookup;
  int unsigned       perf_hit;
  int unsigned       perf_miss;
  int unsigned       perf_merge;
  longint            first_refusal;
  longint            first_fill;
  int unsigned       hits_while_refused;

  // Reset handling
  bit                first_access_wanted = 1'b0;
  bit                first_access_armed = 1'b0;
  bit                first_access_seen = 1'b0;
  lookup_t           first_access;

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, text);
    end
  endfunction

  function automatic void clear_counts();
    count_ok = 0;
    count_hit = 0;
    count_refused = 0;
    count_failed = 0;
    count_words = 0;
    perf_lookup = 0;
    perf_hit = 0;
    perf_miss = 0;
    perf_merge = 0;
    first_refusal = -1;
    first_fill = -1;
    hits_while_refused = 0;
  endfunction

  function automatic int unsigned pick_tag(input int unsigned port);
    int unsigned tag;
    tag = $urandom_range(Tags - 1);
    while (tag_busy[port][tag]) begin
      tag = (tag + 1) % Tags;
    end
    return tag;
  endfunction

  task automatic present(input int unsigned port, input lookup_t lookup);
    int unsigned tag;
    tag = pick_tag(port);
    tag_busy[port][tag] = 1'b1;
    presented[port] = lookup;
    drv_valid[port] <= 1'b1;
    drv_kind[port] <= lookup.kind;
    drv_slot[port] <= lookup.slot;
    drv_epoch[port] <= lookup.epoch;
    drv_group[port] <= lookup.group;
    drv_codes[port] <= lookup.codes;
    drv_offset[port] <= CACHE_WORD_W'(lookup.offset);
    drv_count[port] <= CACHE_COUNT_W'(lookup.count);
    drv_tag[port] <= CACHE_TAG_W'(tag);
    drv_wave[port] <= lookup_wave[port];
  endtask

  function automatic void release_tag(input int unsigned port, input int unsigned tag);
    pending[port][tag].active = 1'b0;
    tag_busy[port][tag] = 1'b0;
    outstanding[port]--;
  endfunction

  // Address of each port's last error response
  logic [BEAT_ADDR_W-1:0] last_error_addr[Ports];

  // A beat that the lookup reads and whose response is an error
  function automatic bit failing_beat(input table_cfg_t cfg, input bit kind,
                                      input logic [2:0] group, input codes_t codes,
                                      input logic [BEAT_ADDR_W-1:0] addr);
    int unsigned beats;
    longint unsigned beat_addr;
    beats = (kind == KIND_NODE) ? node_row_beats(cfg) : edge_words(cfg);
    for (int unsigned row = 0; row < row_count(cfg, kind, group); row++) begin
      for (int unsigned beat = 0; beat < beats; beat++) begin
        beat_addr = row_beat(cfg, kind, group, codes, row, beat);
        if (BEAT_ADDR_W'(beat_addr) == addr && beat_resp(beat_addr) != RESP_OKAY) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Check one response beat against the model
  function automatic void check_response(input int unsigned port);
    int unsigned              tag;
    pending_t                 entry;
    axi_resp_e                expected;
    logic        [WORD_W-1:0] data;
    bit                       overflow;
    int unsigned              word;
    bit                       last;
    finished_t                done;

    tag = mon_tag[port];
    if (!pending[port][tag].active) begin
      error($sformatf("port %0d: response for tag %0d, which has no request", port, tag));
      return;
    end
    entry = pending[port][tag];
    expected = lookup_resp(entry.cfg, entry.lookup.kind, entry.lookup.group, entry.lookup.codes);

    if (mon_status[port] == CACHE_REFUSED) begin
      if (!mon_last[port] || mon_hit[port] || entry.words != 0) begin
        error($sformatf("port %0d tag %0d: malformed refusal", port, tag));
      end
      count_refused++;
      if (first_refusal < 0) begin
        first_refusal = cycle;
      end
      release_tag(port, tag);
      if (entry.lookup.retry) begin
        queue[port].push_back(entry.lookup);
        hold_until[port] = cycle + $urandom_range(64, 16);
      end
      return;
    end

    done.key =
        key_text(entry.lookup.kind, entry.lookup.group, entry.lookup.codes, entry.lookup.epoch);
    done.period = entry.period;
    done.current = entry.current;
    done.accepted = entry.accepted;
    done.answered = cycle;
    done.port = port;

    if (mon_status[port] != CACHE_OK) begin
      // Take the code from the failed beat that the address names
      if (expected != RESP_OKAY) begin
        expected = beat_resp(longint'(mon_addr[port]));
      end
      if ((expected == RESP_SLVERR && mon_status[port] != CACHE_SLVERR) ||
          (expected == RESP_DECERR && mon_status[port] != CACHE_DECERR) ||
          (expected == RESP_OKAY)) begin
        error($sformatf(
              "port %0d tag %0d: status %s, memory gives %s",
              port,
              tag,
              mon_status[port].name(),
              expected.name()
              ));
      end
      if (!mon_last[port] || mon_hit[port] || entry.words != 0) begin
        error($sformatf("port %0d tag %0d: malformed error response", port, tag));
      end
      if (!failing_beat(
              entry.cfg, entry.lookup.kind, entry.lookup.group, entry.lookup.codes, mon_addr[port]
          )) begin
        error($sformatf(
              "port %0d tag %0d: error address %h is no failing beat of the lookup",
              port,
              tag,
              mon_addr[port]
              ));
      end
      last_error_addr[port] = mon_addr[port];
      count_failed++;
      done.hit = 1'b0;
      done.ok  = 1'b0;
      finished.push_back(done);
      release_tag(port, tag);
      return;
    end

    // Data word
    if (expected != RESP_OKAY) begin
      error($sformatf(
            "port %0d tag %0d: data for a lookup whose rows answer %s", port, tag, expected.name()
            ));
    end
    if (entry.words == 0) begin
      pending[port][tag].hit = mon_hit[port];
      if (!mon_hit[port] && first_fill < 0) begin
        first_fill = cycle;
      end
      if (mon_hit[port] && first_refusal >= 0 && first_fill < 0) begin
        hits_while_refused++;
      end
    end else if (mon_hit[port] != entry.hit) begin
      error($sformatf("port %0d tag %0d: hit flag changes within the response", port, tag));
    end
    word = entry.lookup.offset + entry.words;
    if (mon_word[port] != CACHE_WORD_W'(word)) begin
      error($sformatf("port %0d tag %0d: word %0d, expected %0d", port, tag, mon_word[port], word));
    end
    entry_word(entry.cfg, entry.lookup.kind, entry.lookup.group, entry.lookup.codes, word, data,
               overflow);
    if (mon_data[port] !== data) begin
      error($sformatf(
            "port %0d tag %0d key %s word %0d: data differs (hit %0d)",
            port,
            tag,
            done.key,
            word,
            mon_hit[port]
            ));
    end
    if (mon_overflow[port] !== overflow) begin
      error($sformatf(
            "port %0d tag %0d key %s word %0d: overflow %0d, expected %0d",
            port,
            tag,
            done.key,
            word,
            mon_overflow[port],
            overflow
            ));
    end
    count_words++;
    pending[port][tag].words++;
    last = (pending[port][tag].words == entry.lookup.count);
    if (mon_last[port] != last) begin
      error($sformatf(
            "port %0d tag %0d: last flag %0d at word %0d of %0d",
            port,
            tag,
            mon_last[port],
            pending[port][tag].words,
            entry.lookup.count
            ));
    end
    if (last || mon_last[port]) begin
      count_ok++;
      if (pending[port][tag].hit) begin
        count_hit++;
      end
      done.hit = pending[port][tag].hit;
      done.ok  = 1'b1;
      finished.push_back(done);
      release_tag(port, tag);
    end
  endfunction

  // Drive, accept and check, every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (epoch_start) begin
      period++;
    end

    if (!rst_n) begin
      // Drop everything in flight, but keep a request ready for the first cycle
      for (int unsigned port = 0; port < Ports; port++) begin
        if (mon_valid[port]) begin
          error($sformatf("port %0d: response during reset", port));
        end
        if (mon_ready[port]) begin
          error($sformatf("port %0d: ready during reset", port));
        end
        queue[port].delete();
        outstanding[port] = 0;
        hold_until[port]  = 0;
        for (int unsigned tag = 0; tag < Tags; tag++) begin
          pending[port][tag].active = 1'b0;
          tag_busy[port][tag] = 1'b0;
        end
        drv_valid[port] <= 1'b0;
      end
      if (first_access_wanted) begin
        present(0, first_access);
        first_access_armed = 1'b1;
      end
    end else begin
      // Perf pulses
      perf_lookup += int'(lookup_event);
      perf_hit += int'(hit_event);
      perf_miss += int'(miss_event);
      perf_merge += int'(merge_event);

      for (int unsigned port = 0; port < Ports; port++) begin
        bit accepted;

        if (mon_valid[port]) begin
          check_response(port);
        end

        // Accept
        accepted = drv_valid[port] && mon_ready[port];
        if (first_access_armed && port == 0) begin
          first_access_armed  = 1'b0;
          first_access_wanted = 1'b0;
          first_access_seen   = accepted;
        end
        if (accepted) begin
          int unsigned tag;
          tag = drv_tag[port];
          pending[port][tag].active = 1'b1;
          pending[port][tag].lookup = presented[port];
          pending[port][tag].cfg = slot_cfg[presented[port].slot];
          pending[port][tag].period = period;
          pending[port][tag].current = (presented[port].epoch == latest_epoch);
          pending[port][tag].accepted = cycle;
          pending[port][tag].words = 0;
          pending[port][tag].hit = 1'b0;
          outstanding[port]++;
        end

        // Present the next lookup
        if (!drv_valid[port] || accepted) begin
          if (queue[port].size() != 0 && outstanding[port] < max_outstanding &&
              cycle >= hold_until[port] && $urandom_range(
                  99
              ) < issue_percent) begin
            present(port, queue[port].pop_front());
          end else begin
            drv_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // Hazards the phases must reach, counted from inside the design
  localparam int unsigned Covers = 15;
  localparam string CoverName[Covers] = '{
      "sum forwarded from the write stage",
      "sum forwarded from an earlier write",
      "install read waiting for a fill beat",
      "install waiting for queued hits",
      "merge during an install",
      "merge into a fill of an old epoch",
      "epoch start with fills in flight",
      "refusal with every MSHR busy",
      "refusal with every way of the set filling",
      "hit queue full",
      "way taken with hits of its key queued",
      "install of a fill closed by a killed wave",
      "wave killed in an install's last cycle",
      "orphan freed while its read is out",
      "late beat while its MSHR reads again"
  };
  int unsigned cover_count[Covers];

  always @(posedge clk) begin
    if (rst_n) begin
      bit [Covers-1:0] hit_now;
      hit_now = '0;
      hit_now[0] = dut.u_fill.p2_valid && !dut.u_fill.p2_zero[0] && dut.u_fill.p3_valid &&
          dut.u_fill.p3_addr == dut.u_fill.p2_addr;
      hit_now[1] = dut.u_fill.p2_valid && !dut.u_fill.p2_zero[0] && dut.u_fill.p2_forward_lane[0] &&
          !(dut.u_fill.p3_valid && dut.u_fill.p3_addr == dut.u_fill.p2_addr);
      hit_now[2] = dut.u_seq.install_read && !dut.u_seq.install_read_grant;
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        hit_now[3] |= dut.u_mshr.phase_q[mshr] == pgn_enc_cache_pkg::MSHR_COMPLETE &&
            dut.u_mshr.barrier_q[mshr] != 0;
      end
      hit_now[4] = dut.merge_valid &&
          dut.u_mshr.phase_q[dut.merge_mshr] == pgn_enc_cache_pkg::MSHR_INSTALL;
      hit_now[5] = dut.merge_valid && dut.u_mshr.stale_q[dut.merge_mshr];
      hit_now[6] = dut.epoch_start && dut.mshr_busy != '0;
      hit_now[7] = dut.refuse_valid && dut.mshr_busy == '1;
      hit_now[8] = dut.refuse_valid && dut.mshr_busy != '1 && dut.u_lookup.mshr_match == '0;
      hit_now[9] = dut.u_seq.hit_count == pgn_enc_cache_pkg::HIT_QUEUE_DEPTH;
      hit_now[10] = dut.alloc_valid && dut.u_checker.queued_hits[dut.alloc_entry] != 0;
      hit_now[11] = dut.install_end && dut.u_checker.waiter_killed[dut.install_end_mshr];
      hit_now[12] = dut.install_end && dut.u_mshr.expiring[dut.install_end_mshr] &&
          !dut.u_mshr.closed_q[dut.install_end_mshr];
      hit_now[13] = dut.u_mshr.releasing != '0;
      hit_now[14] = dut.arrive_valid && !dut.arrive_live &&
          dut.u_mshr.phase_q[dut.arrive_tag.mshr] == pgn_enc_cache_pkg::MSHR_FILL;
      for (int unsigned index = 0; index < Covers; index++) begin
        cover_count[index] += int'(hit_now[index]);
      end
    end
  end

  task automatic check_covers();
    for (int unsigned index = 0; index < Covers; index++) begin
      $display("tb_enc_cache: cover %-42s %0d cycles", CoverName[index], cover_count[index]);
      if (cover_count[index] == 0) begin
        error($sformatf("cover not reached: %s", CoverName[index]));
      end
    end
  endtask

  // Idle when nothing waits, is presented or is outstanding
  function automatic bit idle();
    for (int unsigned port = 0; port < Ports; port++) begin
      if (queue[port].size() != 0 || drv_valid[port] || outstanding[port] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Hits only on current keys that an earlier lookup of the period filled
  longint first_miss[string];

  function automatic void check_hits(input string phase);
    string name;
    foreach (finished[index]) begin
      if (!finished[index].hit && finished[index].ok) begin
        name = $sformatf("%s/%0d", finished[index].key, finished[index].period);
        if (!first_miss.exists(name) || finished[index].accepted < first_miss[name]) begin
          first_miss[name] = finished[index].accepted;
        end
      end
    end
    foreach (finished[index]) begin
      if (finished[index].hit) begin
        name = $sformatf("%s/%0d", finished[index].key, finished[index].period);
        if (!finished[index].current) begin
          error($sformatf(
                "%s: port %0d hit key %s of an old epoch",
                phase,
                finished[index].port,
                finished[index].key
                ));
        end else if (!first_miss.exists(name) || first_miss[name] >= finished[index].accepted) begin
          error($sformatf(
                "%s: port %0d hit key %s with no fill of it in this epoch",
                phase,
                finished[index].port,
                finished[index].key
                ));
        end
      end
    end
    finished.delete();
  endfunction

  task automatic drain(input string phase);
    int unsigned waited;
    waited = 0;
    while (!idle() && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      error($sformatf("%s: lookups still open after %0d cycles", phase, DrainLimit));
    end
    repeat (4) @(posedge clk);
    check_hits(phase);
  endtask

  task automatic report(input string phase);
    $display(
        "tb_enc_cache: %s done at cycle %0d: %0d answered (%0d hits), %0d refused, %0d failed, %0d words, perf %0d/%0d/%0d/%0d, %0d errors",
        phase, cycle, count_ok, count_hit, count_refused, count_failed, count_words, perf_lookup,
        perf_hit, perf_miss, perf_merge, errors);
  endtask

  // Perf pulses agree with the answers of the phase
  task automatic check_perf(input string phase);
    if (perf_hit != count_hit || perf_lookup != count_ok + count_failed ||
        perf_miss != perf_lookup - perf_hit) begin
      error($sformatf(
            "%s: perf %0d lookups %0d hits %0d misses, answers %0d ok %0d hits %0d failed",
            phase,
            perf_lookup,
            perf_hit,
            perf_miss,
            count_ok,
            count_hit,
            count_failed
            ));
    end
  endtask

  // Table configuration broadcast and epochs
  task automatic load_table(input bit slot, input table_cfg_t cfg);
    logic [3:0][WORD_W-1:0] words;
    words = cfg;
    for (int unsigned index = 0; index < 4; index++) begin
      load_valid <= 1'b1;
      load_slot  <= slot;
      load_index <= JOB_WORD_W'(JOB_WORD_TABLE + index);
      load_data  <= words[index];
      @(posedge clk);
    end
    load_valid <= 1'b0;
    slot_cfg[slot] = cfg;
    @(posedge clk);
  endtask

  task automatic start_epoch(input bit slot);
    latest_epoch = latest_epoch + 1'b1;
    job_slot_epoch[slot] <= latest_epoch;
    job_epoch <= latest_epoch;
    epoch_start <= 1'b1;
    @(posedge clk);
    epoch_start <= 1'b0;
    @(posedge clk);
  endtask

  // Configurations
  longint unsigned next_base = TableArea;

  function automatic longint unsigned place_table(input int unsigned vocab,
                                                  input int unsigned row_beats);
    longint unsigned base;
    base = next_base;
    next_base += longint'(vocab) * row_beats * BEAT_BYTES + BEAT_BYTES * $urandom_range(64);
    return base;
  endfunction

  function automatic table_cfg_t make_config(
      input int unsigned node_attrs, input int unsigned groups, input int unsigned width,
      input int unsigned edge_attrs, input int unsigned row_words, input int unsigned vocab_min,
      input int unsigned vocab_max);
    table_cfg_t  cfg;
    int unsigned row_beats;
    cfg = '0;
    cfg.node_attr_count = 8'(node_attrs);
    cfg.edge_attr_count = 8'(edge_attrs);
    cfg.group_count = 8'(groups);
    cfg.node_width = 8'(width);
    cfg.edge_row_words = 8'(row_words);
    row_beats = (width + Lanes - 1) / Lanes;
    for (int unsigned attr = 0; attr < node_attrs; attr++) begin
      cfg.node_tables[attr].vocab = 16'($urandom_range(vocab_max, vocab_min));
      cfg.node_tables[attr].base  = 48'(place_table(cfg.node_tables[attr].vocab, row_beats));
    end
    for (int unsigned attr = 0; attr < edge_attrs; attr++) begin
      cfg.edge_tables[attr].vocab = 16'($urandom_range(vocab_max, vocab_min));
      cfg.edge_tables[attr].base  = 48'(place_table(cfg.edge_tables[attr].vocab, row_words));
    end
    for (int unsigned group = 0; group < groups; group++) begin
      cfg.groups[group].count = 3'($urandom_range(GROUP_ATTRS, 1));
      for (int unsigned slot = 0; slot < GROUP_ATTRS; slot++) begin
        cfg.groups[group].attrs[slot] = 4'($urandom_range(node_attrs - 1));
      end
    end
    return cfg;
  endfunction

  function automatic table_cfg_t random_config(input int unsigned vocab_min,
                                               input int unsigned vocab_max);
    return make_config(
        $urandom_range(
            NODE_ATTRS, 1
        ),
        $urandom_range(
            NODE_GROUPS, 1
        ),
        $urandom_range(
            MAX_FEATURES, 1
        ),
        $urandom_range(
            EDGE_ATTRS, 1
        ),
        $urandom_range(
            CACHE_ENTRY_WORDS, 1
        ),
        vocab_min,
        vocab_max
    );
  endfunction

  // Lookups
  function automatic lookup_t make_lookup(input bit slot, input bit kind, input int unsigned group,
                                          input codes_t codes);
    lookup_t     lookup;
    int unsigned words;
    lookup.kind = kind;
    lookup.slot = slot;
    lookup.epoch = job_slot_epoch[slot];
    // An edge lookup's group field is not part of its key
    lookup.group = (kind == KIND_EDGE) ? 3'($urandom_range(NODE_GROUPS - 1)) : 3'(group);
    lookup.codes = codes;
    words = entry_words(slot_cfg[slot], kind);
    lookup.offset = $urandom_range(words - 1);
    lookup.count = $urandom_range(words - lookup.offset, 1);
    lookup.retry = 1'b1;
    return lookup;
  endfunction

  function automatic codes_t random_codes(input bit slot, input bit kind, input int unsigned group,
                                          input int unsigned code_limit);
    codes_t      codes;
    table_cfg_t  cfg;
    int unsigned vocab;
    cfg   = slot_cfg[slot];
    codes = '0;
    for (int unsigned row = 0; row < row_count(cfg, kind, 3'(group)); row++) begin
      vocab = (kind == KIND_NODE) ? cfg.node_tables[cfg.groups[group].attrs[row]].vocab :
          cfg.edge_tables[row].vocab;
      codes[row] = 16'($urandom_range(((vocab < code_limit) ? vocab : code_limit) - 1));
    end
    return codes;
  endfunction

  function automatic lookup_t random_lookup(input bit slot, input int unsigned code_limit,
                                            input int unsigned edge_percent);
    bit          kind;
    int unsigned group;
    kind  = ($urandom_range(99) < edge_percent) ? KIND_EDGE : KIND_NODE;
    group = (kind == KIND_NODE) ? $urandom_range(slot_cfg[slot].group_count - 1) : 0;
    return make_lookup(slot, kind, group, random_codes(slot, kind, group, code_limit));
  endfunction

  // Serialized lookup on one port, returning its hit flag
  task automatic single_lookup(input int unsigned port, input lookup_t lookup, output bit hit);
    int unsigned earlier;
    int unsigned waited;
    earlier = finished.size();
    queue[port].push_back(lookup);
    waited = 0;
    while (!idle() && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      error("single lookup: no answer");
    end
    hit = (finished.size() > earlier) ? finished[finished.size()-1].hit : 1'b0;
  endtask

  // Phases
  task automatic phase_lru();
    table_cfg_t        cfg;
    lookup_t           lookups    [6];
    codes_t            codes;
    int unsigned       found;
    logic        [3:0] target;
    string             model      [$];
    bit                hit;
    bit                expect_hit;
    int unsigned       index;
    int                position;

    $display("tb_enc_cache: LRU within a set, one lookup at a time");
    cfg = make_config(2, 2, 40, 1, 3, 64, 400);
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs[0] = 4'd0;
    cfg.node_tables[0].vocab = 16'd400;
    load_table(0, cfg);
    start_epoch(0);
    min_latency = 10;
    max_latency = 120;
    clear_counts();

    // Six keys of one set
    target = 4'($urandom_range(15));
    found  = 0;
    for (int unsigned code = 0; code < 400 && found < 6; code++) begin
      codes = '0;
      codes[0] = 16'(code);
      if (key_set(KIND_NODE, 3'd0, codes) == target) begin
        lookups[found] = make_lookup(0, KIND_NODE, 0, codes);
        found++;
      end
    end
    if (found < 6) begin
      error("LRU: six keys of one set not found");
      return;
    end

    // Random sequence against a four-entry LRU model
    for (int unsigned step = 0; step < 48; step++) begin
      string name;
      index = (step < 4) ? step : $urandom_range(5);
      name = key_text(KIND_NODE, 3'd0, lookups[index].codes, lookups[index].epoch);
      expect_hit = 1'b0;
      position = -1;
      foreach (model[entry]) begin
        if (model[entry] == name) begin
          position = entry;
        end
      end
      if (position >= 0) begin
        expect_hit = 1'b1;
        model.delete(position);
      end
      model.push_front(name);
      if (model.size() > CACHE_WAYS) begin
        void'(model.pop_back());
      end
      single_lookup(step % Ports, lookups[index], hit);
      if (hit != expect_hit) begin
        error($sformatf("LRU: step %0d key %0d hit %0d, model %0d", step, index, hit, expect_hit));
      end

      // A lookup of another set leaves this one alone
      if (step % 5 == 4) begin
        lookup_t other;
        other = make_lookup(0, KIND_NODE, 0, '0);
        other.codes[0] = 16'(lookups[5].codes[0] + 1);
        while (key_set(
            KIND_NODE, 3'd0, other.codes
        ) == target) begin
          other.codes[0]++;
        end
        single_lookup(7, other, hit);
      end
    end
    drain("LRU");
    check_perf("LRU");
    report("LRU");
  endtask

  task automatic phase_merge();
    lookup_t     lookup;
    int unsigned requests_before;
    int unsigned words;

    $display("tb_enc_cache: eight ports ask for one key");
    load_table(0, random_config(2, 60));
    start_epoch(0);
    min_latency   = 150;
    max_latency   = 200;
    ready_percent = 100;
    gap_percent   = 0;

    for (int unsigned kind = 0; kind < 2; kind++) begin
      clear_counts();
      requests_before = memory_requests;
      lookup = random_lookup(0, 1000, (kind == 0) ? 0 : 100);
      words = entry_words(slot_cfg[0], lookup.kind);
      for (int unsigned port = 0; port < Ports; port++) begin
        lookup.offset = port % words;
        if (lookup.kind == KIND_EDGE) begin
          lookup.group = 3'(port);
        end
        lookup.count = $urandom_range(words - lookup.offset, 1);
        queue[port].push_back(lookup);
      end
      drain("merge");
      if (count_ok != Ports || count_hit != 0) begin
        error($sformatf("merge: %0d answers with %0d hits", count_ok, count_hit));
      end
      if (perf_merge != Ports - 1 || perf_miss != Ports || perf_lookup != Ports) begin
        error($sformatf(
              "merge: %0d merges, %0d misses, %0d lookups", perf_merge, perf_miss, perf_lookup));
      end
      if (memory_requests - requests_before != row_count(
              slot_cfg[0], lookup.kind, lookup.group
          )) begin
        error($sformatf(
              "merge: %0d row reads for %0d rows",
              memory_requests - requests_before,
              row_count(
                  slot_cfg[0], lookup.kind, lookup.group
              )
              ));
      end
      check_perf("merge");
      report((kind == 0) ? "merge of a node key" : "merge of an edge key");
    end
  endtask

  task automatic phase_refusal();
    lookup_t           hot;
    lookup_t           cold;
    lookup_t           refused  [$];
    string             used     [string];
    string             name;
    logic        [3:0] target;
    int unsigned       found;
    int unsigned       attempts;
    bit                hit;

    $display("tb_enc_cache: refusal with every MSHR busy, hits flowing");
    load_table(0, random_config(64, 300));
    start_epoch(0);
    min_latency   = 380;
    max_latency   = 400;
    ready_percent = 100;
    gap_percent   = 0;
    clear_counts();

    // Warm one key
    hot = random_lookup(0, 1000, 0);
    hot.offset = 0;
    hot.count = 1;
    single_lookup(7, hot, hit);
    used[key_text(hot.kind, hot.group, hot.codes, hot.epoch)] = "";
    clear_counts();

    // Twelve cold keys against eight MSHRs while port 7 keeps hitting
    max_outstanding = 2;
    for (int unsigned index = 0; index < 12; index++) begin
      attempts = 0;
      do begin
        cold = random_lookup(0, 1000, 30);
        name = key_text(cold.kind, cold.group, cold.codes, cold.epoch);
        attempts++;
      end while (used.exists(
          name
      ) && attempts < 10000);
      used[name] = "";
      cold.retry = 1'b0;
      queue[index%6].push_back(cold);
    end
    for (int unsigned index = 0; index < 300; index++) begin
      queue[7].push_back(hot);
    end
    drain("refusal");
    report("refusal");
    if (count_refused < 4) begin
      error($sformatf("refusal: %0d refusals for 12 cold keys and 8 MSHRs", count_refused));
    end
    if (hits_while_refused == 0) begin
      error("refusal: no hit was answered while the MSHRs were full");
    end
    $display("tb_enc_cache: %0d hits answered between the first refusal and the first fill",
             hits_while_refused);
    max_outstanding = 4;

    // Five cold keys of one set: the fifth finds every way filling
    clear_counts();
    target = 4'($urandom_range(15));
    found = 0;
    attempts = 0;
    while (found < 5 && attempts < 100000) begin
      attempts++;
      cold = random_lookup(0, 1000, 0);
      name = key_text(cold.kind, cold.group, cold.codes, cold.epoch);
      if (key_set(cold.kind, cold.group, cold.codes) == target && !used.exists(name)) begin
        used[name] = "";
        cold.retry = 1'b0;
        queue[found].push_back(cold);
        found++;
      end
    end
    if (found < 5) begin
      error("way refusal: five keys of one set not found");
    end
    drain("way refusal");
    report("way refusal");
    if (count_refused != 1 || count_ok != 4) begin
      error($sformatf(
            "way refusal: %0d refused and %0d answered, expected 1 and 4", count_refused, count_ok
            ));
    end
  endtask

  task automatic phase_install_order();
    table_cfg_t        cfg;
    lookup_t           resident[4];
    lookup_t           cold    [$];
    lookup_t           lookup;
    logic        [3:0] target;
    int unsigned       found;
    bit                hit;

    $display("tb_enc_cache: installs over ways with hits still queued");
    // Long edge entries stay resident, short node fills take their ways
    cfg = make_config(2, 1, 16, 1, CACHE_ENTRY_WORDS, 2, 300);
    cfg.node_tables[0].vocab = 16'd300;
    cfg.edge_tables[0].vocab = 16'd300;
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs[0] = 4'd0;
    load_table(0, cfg);
    start_epoch(0);
    min_latency = 1;
    max_latency = 3;
    ready_percent = 100;
    gap_percent = 0;
    max_outstanding = 8;
    clear_counts();

    // Keys of one set
    target = 4'($urandom_range(15));
    found  = 0;
    for (int unsigned code = 0; code < 300; code++) begin
      lookup = make_lookup(0, KIND_EDGE, 0, '0);
      lookup.codes[0] = 16'(code);
      if (found < 4 && key_set(KIND_EDGE, 3'd0, lookup.codes) == target) begin
        lookup.offset = 0;
        lookup.count = CACHE_ENTRY_WORDS;
        resident[found] = lookup;
        found++;
      end
      lookup = make_lookup(0, KIND_NODE, 0, '0);
      lookup.codes[0] = 16'(code);
      if (key_set(KIND_NODE, 3'd0, lookup.codes) == target) begin
        cold.push_back(lookup);
      end
    end
    if (found < 4 || cold.size() < 8) begin
      error("install order: keys of one set not found");
      return;
    end
    for (int unsigned index = 0; index < 4; index++) begin
      single_lookup(0, resident[index], hit);
    end

    // Long hits keep the queue full while short fills evict their ways
    for (int unsigned round = 0; round < 8; round++) begin
      for (int unsigned port = 1; port < Ports; port++) begin
        for (int unsigned index = 0; index < 8; index++) begin
          queue[port].push_back(resident[(port+index)%4]);
        end
      end
      repeat (40) @(posedge clk);
      queue[0].push_back(cold[round]);
      drain("install order");
      // Bring the evicted key back
      for (int unsigned index = 0; index < 4; index++) begin
        single_lookup(0, resident[index], hit);
      end
    end
    check_perf("install order");
    report("install order");
    max_outstanding = 4;
  endtask

  task automatic phase_errors();
    table_cfg_t  cfg;
    lookup_t     lookup;
    int unsigned row_beats;

    $display("tb_enc_cache: fill errors");
    cfg = make_config(4, 4, 100, 2, 6, 2, 40);
    row_beats = (100 + Lanes - 1) / Lanes;
    // Attribute 1 answers SLVERR, attribute 2 answers DECERR from row 8 on
    cfg.node_tables[1].base = 48'(SlverrBase + 64'h1000);
    cfg.node_tables[2].vocab = 16'd16;
    cfg.node_tables[2].base = 48'(DecerrBase - 8 * row_beats * BEAT_BYTES);
    cfg.edge_tables[1].base = 48'(DecerrBase + 64'h4000);
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs = '{default: 4'd0};
    cfg.groups[1].count = 3'd2;
    cfg.groups[1].attrs = '{default: 4'd1};
    cfg.groups[1].attrs[0] = 4'd0;
    cfg.groups[2].count = 3'd1;
    cfg.groups[2].attrs = '{default: 4'd2};
    cfg.groups[3].count = 3'd2;
    cfg.groups[3].attrs = '{default: 4'd2};
    cfg.groups[3].attrs[0] = 4'd1;
    load_table(0, cfg);
    start_epoch(0);
    min_latency   = 100;
    max_latency   = 300;
    ready_percent = 90;
    gap_percent   = 10;

    // Four ports wait on one failing fill, then ask again
    for (int unsigned round = 0; round < 2; round++) begin
      clear_counts();
      lookup = make_lookup(0, KIND_NODE, 1, random_codes(0, KIND_NODE, 1, 1000));
      for (int unsigned port = 0; port < 4; port++) begin
        queue[port].push_back(lookup);
      end
      drain("errors");
      if (count_failed != 4 || count_ok != 0) begin
        error($sformatf(
              "errors: %0d failed and %0d answered, expected 4 and 0", count_failed, count_ok));
      end
    end

    // Every group and the edge key, rows below and above the failing range
    clear_counts();
    for (int unsigned index = 0; index < 400; index++) begin
      if (index % 5 == 0) begin
        lookup = random_lookup(0, 1000, 100);
      end else begin
        lookup = make_lookup(0, KIND_NODE, index % 4, random_codes(0, KIND_NODE, index % 4, 1000));
      end
      queue[index%Ports].push_back(lookup);
    end
    drain("errors");
    check_perf("errors");
    report("errors");
    if (count_failed == 0 || count_ok == 0) begin
      error("errors: the mix did not give both failures and answers");
    end
  endtask

  task automatic phase_epoch();
    lookup_t lookups[4];
    lookup_t lookup;

    $display("tb_enc_cache: epoch change with fills in flight");
    load_table(0, random_config(2, 50));
    start_epoch(0);
    min_latency   = 300;
    max_latency   = 350;
    ready_percent = 100;
    gap_percent   = 0;
    clear_counts();

    // Old-epoch fills in flight
    for (int unsigned index = 0; index < 4; index++) begin
      lookups[index] = random_lookup(0, 1000, (index % 2 == 0) ? 0 : 100);
      queue[index].push_back(lookups[index]);
    end
    repeat (60) @(posedge clk);

    // New table configuration in the other slot and a new epoch
    load_table(1, random_config(2, 50));
    start_epoch(1);
    for (int unsigned index = 0; index < 4; index++) begin
      // The same codes under the new configuration
      lookup = lookups[index];
      lookup.slot = 1'b1;
      lookup.epoch = job_slot_epoch[1];
      if (lookup.kind == KIND_NODE) begin
        lookup.group = 3'(lookup.group % slot_cfg[1].group_count);
      end
      lookup.codes  = random_codes(1, lookup.kind, lookup.group, 1000);
      lookup.offset = 0;
      lookup.count  = 1;
      queue[4+index].push_back(lookup);
      // The old epoch asks again while its fill is in flight
      queue[index].push_back(lookups[index]);
      lookups[index] = lookup;
    end
    drain("epoch");
    report("epoch, first round");

    // New-epoch keys now hit, old-epoch keys never do
    clear_counts();
    for (int unsigned index = 0; index < 4; index++) begin
      queue[4+index].push_back(lookups[index]);
    end
    drain("epoch");
    if (count_hit != 4) begin
      error($sformatf("epoch: %0d of 4 new-epoch lookups hit after their fills", count_hit));
    end
    check_perf("epoch");
    report("epoch, second round");
  endtask

  task automatic random_traffic(input int unsigned lookups, input int unsigned code_limit,
                                input bit switch_epoch);
    bit active_slot;
    active_slot = 1'b0;
    for (int unsigned index = 0; index < lookups; index++) begin
      bit slot;
      slot = active_slot;
      // A few lookups of the previous job after the switch
      if (switch_epoch && index > lookups / 2 && $urandom_range(9) == 0) begin
        slot = !active_slot;
      end
      queue[$urandom_range(Ports-1)].push_back(random_lookup(slot, code_limit, 30));
      if (switch_epoch && index == lookups / 2) begin
        // Let part of the traffic run, then start a job on the other slot
        repeat (200) @(posedge clk);
        load_table(!active_slot, random_config(2, 30));
        start_epoch(!active_slot);
        active_slot = !active_slot;
      end
    end
  endtask

  task automatic phase_random();
    table_cfg_t cfg;

    $display("tb_enc_cache: random traffic");
    cfg = random_config(2, 30);
    // One attribute's table answers SLVERR, and group 0 reads it
    cfg.node_tables[0].base = 48'(SlverrBase + 64'h20000);
    cfg.groups[0].attrs[0] = 4'd0;
    load_table(0, cfg);
    start_epoch(0);
    min_latency = 1;
    max_latency = 400;
    ready_percent = 70;
    gap_percent = 20;
    max_outstanding = 6;
    issue_percent = 70;
    clear_counts();
    random_traffic(3000, 6, 1'b1);
    drain("random");
    report("random");
    if (count_hit == 0 || count_ok == 0 || perf_merge == 0) begin
      error("random: the traffic gave no hits, answers or merges");
    end
    issue_percent   = 100;
    max_outstanding = 4;
  endtask

  task automatic phase_reset(input int unsigned reset_cycles);
    $display(
        "tb_enc_cache: reset of %0d cycles in mid-traffic and an access in the first cycle after it",
        reset_cycles);
    load_table(0, random_config(2, 30));
    start_epoch(0);
    min_latency   = 1;
    max_latency   = 400;
    ready_percent = 80;
    gap_percent   = 10;
    clear_counts();
    random_traffic(1500, 6, 1'b0);
    repeat (700) @(posedge clk);
    if (idle()) begin
      error("reset: no traffic in flight at the reset");
    end

    // Reset, with a lookup presented in the first cycle after it
    first_access = random_lookup(0, 6, 30);
    first_access_wanted = 1'b1;
    first_access_seen = 1'b0;
    rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    period++;
    // The job broadcast starts again with the same table configuration
    job_slot_epoch[0] <= latest_epoch + 1'b1;
    latest_epoch = latest_epoch + 1'b1;
    job_epoch   <= latest_epoch;
    epoch_start <= 1'b1;
    @(posedge clk);
    epoch_start <= 1'b0;
    @(posedge clk);
    if (!first_access_seen) begin
      error("reset: the lookup presented in the first cycle after reset was not accepted");
    end
    clear_counts();
    random_traffic(1000, 6, 1'b0);
    drain("reset");
    report("after reset");
    if (count_ok + count_failed == 0) begin
      error("reset: no lookup answered after the reset");
    end
  endtask

  // The hit-rate workload of the specification
  task automatic phase_hit_rate(input int unsigned graphs);
    table_cfg_t  cfg;
    int unsigned node_vocab [9] = '{119, 5, 12, 12, 10, 6, 6, 2, 2};
    int unsigned edge_vocab [3] = '{5, 6, 2};
    int unsigned node_common[9];
    int unsigned edge_common[3];
    int unsigned layers;
    longint      permille;

    $display("tb_enc_cache: hit rate on the skewed workload, %0d graphs", graphs);
    cfg = '0;
    cfg.node_attr_count = 8'd9;
    cfg.edge_attr_count = 8'd3;
    cfg.group_count = 8'd8;
    cfg.node_width = 8'd128;
    layers = 5;
    cfg.edge_row_words = 8'(layers * MAX_FEATURES / Lanes);
    for (int unsigned attr = 0; attr < 9; attr++) begin
      cfg.node_tables[attr].vocab = 16'(node_vocab[attr]);
      cfg.node_tables[attr].base = 48'(place_table(node_vocab[attr], 4));
      node_common[attr] = $urandom_range(node_vocab[attr] - 1);
    end
    for (int unsigned attr = 0; attr < 3; attr++) begin
      cfg.edge_tables[attr].vocab = 16'(edge_vocab[attr]);
      cfg.edge_tables[attr].base = 48'(place_table(edge_vocab[attr], cfg.edge_row_words));
      edge_common[attr] = $urandom_range(edge_vocab[attr] - 1);
    end
    for (int unsigned group = 0; group < 7; group++) begin
      cfg.groups[group].count = 3'd1;
      cfg.groups[group].attrs = '{default: 4'(group)};
    end
    cfg.groups[7].count = 3'd2;
    cfg.groups[7].attrs = '{default: 4'd8};
    cfg.groups[7].attrs[0] = 4'd7;
    load_table(0, cfg);
    start_epoch(0);
    min_latency = 50;
    max_latency = 400;
    ready_percent = 90;
    gap_percent = 5;
    max_outstanding = 8;
    clear_counts();

    for (int unsigned graph = 0; graph < graphs; graph++) begin
      int unsigned port;
      int unsigned nodes;
      int unsigned attr_codes[9];
      codes_t      codes;
      codes_t      slots     [$];
      lookup_t     lookup;

      // Keep each engine a few graphs ahead at most
      port = graph % Ports;
      while (queue[port].size() > 600) begin
        @(posedge clk);
      end

      // Node lookups: every group of every node
      nodes = $urandom_range(40, 10);
      for (int unsigned node = 0; node < nodes; node++) begin
        for (int unsigned attr = 0; attr < 9; attr++) begin
          attr_codes[attr] = ($urandom_range(999) < 950) ? node_common[attr] :
              (node_common[attr] + $urandom_range(node_vocab[attr] - 1, 1)) % node_vocab[attr];
        end
        for (int unsigned group = 0; group < 8; group++) begin
          codes = '0;
          codes[0] = 16'(attr_codes[(group<7)?group : 7]);
          if (group == 7) begin
            codes[1] = 16'(attr_codes[8]);
          end
          lookup = make_lookup(0, KIND_NODE, group, codes);
          lookup.offset = 0;
          lookup.count = 1;
          queue[port].push_back(lookup);
        end
      end

      // Edge slots: the distinct bond combinations of the graph
      slots.delete();
      for (int unsigned bond = 0; bond < nodes + nodes / 10; bond++) begin
        bit known;
        codes = '0;
        for (int unsigned attr = 0; attr < 3; attr++) begin
          codes[attr] =
              16'(($urandom_range(999) < 950) ? edge_common[attr] :
                  (edge_common[attr] + $urandom_range(edge_vocab[attr] - 1, 1)) % edge_vocab[attr]);
        end
        known = 1'b0;
        foreach (slots[index]) begin
          known |= (slots[index] == codes);
        end
        if (!known) begin
          slots.push_back(codes);
        end
      end

      // Each layer fetches its window of every slot
      for (int unsigned layer = 0; layer < layers; layer++) begin
        foreach (slots[index]) begin
          lookup = make_lookup(0, KIND_EDGE, 0, slots[index]);
          lookup.offset = layer * 4;
          lookup.count = 1;
          queue[port].push_back(lookup);
        end
      end
    end
    drain("hit rate");
    check_perf("hit rate");
    report("hit rate");
    permille = (perf_lookup == 0) ? 0 : (longint'(perf_hit) * 1000) / perf_lookup;
    $display(
        "tb_enc_cache: hit rate %0d.%01d%% (%0d hits of %0d lookups, %0d merges, %0d refused), target 95%%",
        permille / 10, permille % 10, perf_hit, perf_lookup, perf_merge, count_refused);
    if (permille < TargetPermille) begin
      error($sformatf("hit rate %0d permille is below the target of %0d", permille, TargetPermille
            ));
    end
    max_outstanding = 4;
  endtask

  // Waiters of expired waves are dropped, and a fill left without waiters is orphaned and
  // freed though its read never returns
  task automatic phase_orphan();
    table_cfg_t      cfg;
    lookup_t         lookup;
    codes_t          codes;
    int unsigned     row_beats;
    longint unsigned row;
    int              held;

    $display("tb_enc_cache: a fill that never returns, whose waiters all expire");
    cfg = make_config(2, 1, 64, 1, 2, 20, 40);
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs = '{default: 4'd0};
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;

    // Hold the one row the lookup reads
    row_beats = (64 + Lanes - 1) / Lanes;
    codes = '0;
    codes[0] = 16'd3;
    lookup = make_lookup(0, KIND_NODE, 0, codes);
    row = (longint'(cfg.node_tables[0].base) / BEAT_BYTES) + 3 * row_beats;
    u_memory.hold_low = row;
    u_memory.hold_high = row + row_beats;
    u_memory.hold_count = 1;

    // Wait on it from two ports, then expire both waves
    lookup_wave[0] = 3'd5;
    lookup_wave[1] = 3'd2;
    queue[0].push_back(lookup);
    queue[1].push_back(lookup);
    repeat (400) @(posedge clk);
    if (outstanding[0] != 1 || outstanding[1] != 1) begin
      error($sformatf(
            "orphan: %0d and %0d lookups open, expected one on each port",
            outstanding[0],
            outstanding[1]
            ));
    end
    held = held_mshr(Ports'(2'b11));
    if (held < 0) begin
      error("orphan: no MSHR fills for ports 0 and 1");
      return;
    end
    drv_kill_wave[0] <= 3'd5;
    drv_kill_wave[1] <= 3'd2;
    drv_kill <= Ports'(2'b11);
    @(posedge clk);
    drv_kill <= '0;
    repeat (4) @(posedge clk);
    if (dut.mshr_busy[held]) begin
      error($sformatf("orphan: MSHR %0d is still busy after every waiter expired", held));
    end

    // Forget the expired lookups, whose answer must never come
    for (int unsigned port = 0; port < 2; port++) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (pending[port][tag].active) release_tag(port, tag);
      end
    end

    // Later lookups of the same key read the row again
    lookup_wave[0] = 3'd1;
    lookup_wave[1] = 3'd6;
    queue[0].push_back(lookup);
    queue[1].push_back(lookup);
    drain("orphan");
    report("orphan");
    if (count_ok != 2) begin
      error($sformatf("orphan: %0d lookups answered after the expiry, expected 2", count_ok));
    end
    if (dut.mshr_busy != '0) begin
      error("orphan: an MSHR is still busy once every answered lookup has drained");
    end
  endtask

  // Merges into one MSHR, counted while watching is set
  bit          watching = 1'b0;
  int unsigned watched_mshr = 0;
  int unsigned watched_merges = 0;

  always @(posedge clk) begin
    if (rst_n && watching && dut.merge_valid && dut.merge_mshr == watched_mshr) begin
      watched_merges++;
    end
  end

  // Wait until every port but one has been answered, and that one waits on one lookup
  task automatic settle(input int unsigned waiting_port, input int unsigned limit,
                        output bit settled);
    int unsigned waited;
    waited  = 0;
    settled = 1'b0;
    while (!settled && waited < limit) begin
      @(posedge clk);
      waited++;
      settled = 1'b1;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (queue[port].size() != 0 || drv_valid[port] ||
            outstanding[port] != ((port == waiting_port) ? 1 : 0)) begin
          settled = 1'b0;
        end
      end
    end
  endtask

  // A fill that never returns takes no merge once the wave of one of its waiters has
  // expired, while its other waiter still waits, and later lookups read the row again
  localparam int unsigned Rounds = 4;

  task automatic phase_held_fill();
    table_cfg_t      cfg;
    lookup_t         lookup;
    codes_t          codes;
    int unsigned     row_beats;
    longint unsigned row;
    int              held;
    bit              settled;
    int unsigned     requests_before;

    $display("tb_enc_cache: a fill held for good while every port keeps looking up its key");
    cfg = make_config(2, 1, 64, 1, 2, 20, 40);
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs = '{default: 4'd0};
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;

    // Hold the one row the lookup reads
    row_beats = (64 + Lanes - 1) / Lanes;
    codes = '0;
    codes[0] = 16'd7;
    lookup = make_lookup(0, KIND_NODE, 0, codes);
    row = (longint'(cfg.node_tables[0].base) / BEAT_BYTES) + 7 * row_beats;
    u_memory.hold_low = row;
    u_memory.hold_high = row + row_beats;
    u_memory.hold_count = 1;

    // Two waves wait on the fill, from ports 0 and 1
    lookup_wave[0] = 3'd3;
    lookup_wave[1] = 3'd4;
    queue[0].push_back(lookup);
    queue[1].push_back(lookup);
    repeat (400) @(posedge clk);
    held = -1;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (dut.u_mshr.phase_q[mshr] == pgn_enc_cache_pkg::MSHR_FILL &&
          dut.mshr_waiting[mshr][1:0] == 2'b11) begin
        held = mshr;
      end
    end
    if (held < 0) begin
      error("held fill: no MSHR waits for ports 0 and 1");
      return;
    end
    $display("tb_enc_cache: MSHR %0d holds the fill of ports 0 and 1", held);

    // Expire the wave of port 0 and watch the MSHR from the next cycle on
    drv_kill_wave[0] <= 3'd3;
    drv_kill <= Ports'(1);
    @(posedge clk);
    drv_kill <= '0;
    @(posedge clk);
    watched_mshr = held;
    watched_merges = 0;
    watching = 1'b1;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (pending[0][tag].active) release_tag(0, tag);
    end

    // Every port looks up the key again, round after round, with a new wave each time
    requests_before = memory_requests;
    for (int unsigned round = 0; round < Rounds; round++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        lookup_wave[port] = 3'((5 + round) % 8);
        queue[port].push_back(lookup);
      end
      settle(1, 20000, settled);
      if (!settled) begin
        error($sformatf("held fill: round %0d of lookups still open after 20000 cycles", round));
        break;
      end
    end
    watching = 1'b0;
    report("held fill");
    if (watched_merges != 0) begin
      error(
          $sformatf(
          "held fill: %0d lookups merged into MSHR %0d after a waiter expired", watched_merges, held
          ));
    end
    if (count_ok != Rounds * Ports) begin
      error($sformatf("held fill: %0d lookups answered, expected %0d", count_ok, Rounds * Ports));
    end
    if (memory_requests == requests_before) begin
      error("held fill: the row was not read again");
    end
    if (dut.u_mshr.phase_q[held] != pgn_enc_cache_pkg::MSHR_FILL ||
        !dut.mshr_waiting[held][1] || dut.u_mshr.orphan_q[held]) begin
      error("held fill: the MSHR no longer holds the fill of port 1");
    end

    // Expire the second wave, which frees the MSHR though its read never returns
    drv_kill_wave[1] <= 3'd4;
    drv_kill <= Ports'(2);
    @(posedge clk);
    drv_kill <= '0;
    repeat (4) @(posedge clk);
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (pending[1][tag].active) release_tag(1, tag);
    end
    if (dut.mshr_busy[held]) begin
      error("held fill: the MSHR is still busy after both waves expired");
    end
    drain("held fill");
  endtask

  // Find the MSHR that fills for exactly the given ports and still reads its rows
  function automatic int held_mshr(input logic [Ports-1:0] ports);
    held_mshr = -1;
    for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
      if (dut.u_mshr.phase_q[mshr] == pgn_enc_cache_pkg::MSHR_FILL &&
          dut.mshr_waiting[mshr] == ports) begin
        held_mshr = mshr;
      end
    end
  endfunction

  // A table of one node attribute in one group, so that a key reads one row
  function automatic table_cfg_t one_row_config(input int unsigned vocab);
    table_cfg_t cfg;
    cfg = make_config(2, 1, 64, 1, 2, vocab, vocab);
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs = '{default: 4'd0};
    return cfg;
  endfunction

  // Hold the row that a one-row node key reads
  task automatic hold_row(input table_cfg_t cfg, input codes_t codes);
    longint unsigned row;
    int unsigned     row_beats;
    row_beats = (int'(cfg.node_width) + Lanes - 1) / Lanes;
    row = (longint'(cfg.node_tables[0].base) / BEAT_BYTES) + longint'(codes[0]) * row_beats;
    u_memory.hold_low = row;
    u_memory.hold_high = row + row_beats;
    u_memory.hold_count = 1;
  endtask

  // A fill held while 16 epochs start, so that the epoch of its key comes round again
  // under a new table. The new table's lookup of the same codes must read its own rows
  // and not merge into the held fill, and the held fill must answer its own waiter with
  // the old table and install nothing.
  task automatic phase_epoch_wrap();
    table_cfg_t       old_cfg;
    table_cfg_t       new_cfg;
    lookup_t          old_lookup;
    lookup_t          new_lookup;
    codes_t           codes;
    logic       [3:0] held_epoch;
    int               held;
    bit               settled;
    bit               hit;

    $display("tb_enc_cache: a fill held while the epoch wraps under a new table");
    old_cfg = one_row_config(40);
    load_table(0, old_cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;

    // Port 0 waits on a fill whose row is held
    codes = '0;
    codes[0] = 16'd5;
    old_lookup = make_lookup(0, KIND_NODE, 0, codes);
    hold_row(old_cfg, codes);
    lookup_wave[0] = 3'd1;
    queue[0].push_back(old_lookup);
    repeat (400) @(posedge clk);
    held = held_mshr(Ports'(1));
    if (held < 0) begin
      error("epoch wrap: no MSHR holds the fill of port 0");
      return;
    end
    held_epoch = old_lookup.epoch;

    // Fifteen epochs start in the other slot, then a new table there takes the held epoch
    for (int unsigned index = 0; index < 15; index++) begin
      load_table(1, one_row_config(40));
      start_epoch(1);
    end
    new_cfg = one_row_config(40);
    load_table(1, new_cfg);
    start_epoch(1);
    $display("tb_enc_cache: MSHR %0d holds epoch %0d, the new table's epoch is %0d", held,
             held_epoch, job_slot_epoch[1]);
    if (job_slot_epoch[1] != held_epoch) begin
      error("epoch wrap: the epoch did not come round to the held fill's");
    end

    // The new table's lookup of the same codes is answered while the old fill is held
    new_lookup = make_lookup(1, KIND_NODE, 0, codes);
    watched_mshr = held;
    watched_merges = 0;
    watching = 1'b1;
    lookup_wave[1] = 3'd2;
    queue[1].push_back(new_lookup);
    settle(0, 20000, settled);
    watching = 1'b0;
    if (!settled) begin
      error("epoch wrap: the new table's lookup waits on the held fill of the old table");
    end
    if (watched_merges != 0) begin
      error($sformatf("epoch wrap: %0d lookups merged into the held MSHR %0d", watched_merges, held
            ));
    end

    // Release the held row: port 0 gets the old table's sum, and nothing is installed
    u_memory.hold_release = 1'b1;
    drain("epoch wrap");
    report("epoch wrap");
    if (count_ok != 2 || count_failed != 0) begin
      error($sformatf(
            "epoch wrap: %0d answered and %0d failed, expected 2 and 0", count_ok, count_failed));
    end
    if (dut.mshr_busy[held]) begin
      error($sformatf("epoch wrap: MSHR %0d is still busy after its read returned", held));
    end

    // Every port now hits the new table's entry
    clear_counts();
    for (int unsigned port = 0; port < Ports; port++) begin
      lookup_wave[port] = 3'd3;
      single_lookup(port, new_lookup, hit);
      if (!hit) begin
        error($sformatf("epoch wrap: port %0d missed the new table's entry", port));
      end
    end
    drain("epoch wrap");
    report("epoch wrap, hits");
  endtask

  // Hits of one entry, counted while watching_entry is set
  bit          watching_entry = 1'b0;
  int unsigned watched_entry = 0;
  int unsigned entry_hits = 0;

  always @(posedge clk) begin
    if (rst_n && watching_entry && dut.hit_valid && dut.hit_job.entry == watched_entry) begin
      entry_hits++;
    end
  end

  // Ways of a set that hold a key as valid, and the last of them
  function automatic int unsigned key_ways(input logic [3:0] set, input lookup_t lookup,
                                           output int unsigned entry);
    int unsigned ways;
    ways  = 0;
    entry = 0;
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      pgn_enc_cache_pkg::cache_key_t tag;
      tag = dut.u_lookup.tags_q[{set, 2'(way)}];
      if (dut.u_lookup.valid_q[{set, 2'(way)}] && tag.kind == lookup.kind && tag.group == '0 &&
          tag.codes == lookup.codes && tag.epoch == lookup.epoch) begin
        ways++;
        entry = {set, 2'(way)};
      end
    end
    return ways;
  endfunction

  // Kill one wave of one port by its tag for a cycle
  task automatic kill_wave(input int unsigned port, input logic [CACHE_WAVE_W-1:0] wave);
    drv_kill_wave[port] <= wave;
    drv_kill <= Ports'(1) << port;
    @(posedge clk);
    drv_kill <= '0;
  endtask

  // Forget the lookups of a port whose wave was killed, as their answers never come
  function automatic void forget_port(input int unsigned port);
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (pending[port][tag].active) release_tag(port, tag);
    end
  endfunction

  // A fill closed by an expired wave while another waiter stays, and the new fill of the
  // same key. The closed fill takes the set's highest way, which a hit would read first.
  // It answers its own waiter and installs nothing, so the key is held in the new fill's
  // way only.
  task automatic phase_two_ways();
    table_cfg_t        cfg;
    lookup_t           lookup;
    codes_t            codes;
    codes_t            other;
    logic        [3:0] set;
    int                held;
    int unsigned       older_entry;
    int unsigned       newer_entry;
    int unsigned       entry;
    int unsigned       found;
    int unsigned       ways;
    bit                settled;
    bit                hit;

    $display("tb_enc_cache: a closed fill answers its waiter and installs nothing");
    cfg = one_row_config(400);
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;

    // Three other keys take ways 0 to 2 of the key's set, which the new epoch left empty
    codes = '0;
    codes[0] = 16'd9;
    set = key_set(KIND_NODE, 3'd0, codes);
    found = 0;
    lookup_wave[0] = 3'd1;
    for (int unsigned code = 10; code < 400 && found < 3; code++) begin
      other = '0;
      other[0] = 16'(code);
      if (key_set(KIND_NODE, 3'd0, other) == set) begin
        single_lookup(0, make_lookup(0, KIND_NODE, 0, other), hit);
        found++;
      end
    end
    if (found < 3) begin
      error("two ways: three other keys of the set not found");
      return;
    end
    clear_counts();

    // Ports 0 and 1 wait on a fill whose row is held
    lookup = make_lookup(0, KIND_NODE, 0, codes);
    lookup.offset = 0;
    lookup.count = entry_words(cfg, KIND_NODE);
    hold_row(cfg, codes);
    lookup_wave[0] = 3'd3;
    lookup_wave[1] = 3'd4;
    queue[0].push_back(lookup);
    queue[1].push_back(lookup);
    repeat (400) @(posedge clk);
    held = held_mshr(Ports'(3));
    if (held < 0) begin
      error("two ways: no MSHR holds the fill of ports 0 and 1");
      return;
    end
    older_entry = dut.mshr_entry[held];
    $display("tb_enc_cache: MSHR %0d fills entry %0d (set %0d, way %0d) for ports 0 and 1", held,
             older_entry, set, older_entry % CACHE_WAYS);
    if (older_entry % CACHE_WAYS != CACHE_WAYS - 1) begin
      error("two ways: the held fill did not take the set's highest way");
    end

    // Expire the wave of port 0, which closes the fill
    kill_wave(0, 3'd3);
    repeat (2) @(posedge clk);
    forget_port(0);

    // Port 2 misses, and its own fill installs while the closed one is held
    lookup_wave[2] = 3'd5;
    queue[2].push_back(lookup);
    settle(1, 20000, settled);
    if (!settled) begin
      error("two ways: the new fill was not answered while the closed one was held");
    end
    if (key_ways(set, lookup, newer_entry) != 1) begin
      error("two ways: the new fill did not install the key in one way");
    end

    // Release the closed fill, which answers port 1 and installs nothing
    u_memory.hold_release = 1'b1;
    drain("two ways");
    report("two ways");
    if (count_ok != 2 || count_failed != 0) begin
      error($sformatf(
            "two ways: %0d answered and %0d failed, expected 2 and 0", count_ok, count_failed));
    end
    if (dut.mshr_busy[held]) begin
      error($sformatf("two ways: MSHR %0d is still busy after its read returned", held));
    end
    if (dut.u_lookup.valid_q[older_entry]) begin
      error("two ways: the closed fill made its way valid");
    end
    ways = key_ways(set, lookup, entry);
    $display("tb_enc_cache: %0d way of set %0d holds the key, entry %0d", ways, set, entry);
    if (ways != 1 || entry != newer_entry) begin
      error($sformatf("two ways: %0d ways hold the key, expected the new fill's alone", ways));
    end

    // Every port hits the key in the new fill's way, with the table's sum
    clear_counts();
    watched_entry = newer_entry;
    entry_hits = 0;
    watching_entry = 1'b1;
    for (int unsigned port = 0; port < Ports; port++) begin
      lookup_wave[port] = 3'd6;
      single_lookup(port, lookup, hit);
      if (!hit) begin
        error($sformatf("two ways: port %0d missed the key", port));
      end
    end
    watching_entry = 1'b0;
    drain("two ways");
    report("two ways, hits");
    $display("tb_enc_cache: %0d of %0d hits read the new fill's way", entry_hits, Ports);
    if (entry_hits != Ports) begin
      error("two ways: the hits did not all read the new fill's way");
    end
  endtask

  // Jobs A and B share a table generation. A's wave on port 0 and B's wave on port 1 wait
  // on one fill when A's job fails and its engine kills the wave by its tag. B's next wave
  // on the same port looks up the key again and must take a new fill, not be refused as a
  // second waiter of the closed one, and the closed fill answers B's first wave and
  // installs nothing.
  task automatic phase_killed_wave();
    table_cfg_t        cfg;
    lookup_t           lookup;
    codes_t            codes;
    logic        [3:0] set;
    int                held;
    int unsigned       older_entry;
    int unsigned       entry;
    int unsigned       ways;
    bit                settled;
    bit                hit;

    $display("tb_enc_cache: a wave killed by its tag while another wave waits on its fill");
    cfg = one_row_config(400);
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;

    // A's wave and B's wave wait on a fill whose row is held
    codes = '0;
    codes[0] = 16'd21;
    set = key_set(KIND_NODE, 3'd0, codes);
    lookup = make_lookup(0, KIND_NODE, 0, codes);
    lookup.offset = 0;
    lookup.count = entry_words(cfg, KIND_NODE);
    hold_row(cfg, codes);
    lookup_wave[0] = 3'd2;
    lookup_wave[1] = 3'd6;
    queue[0].push_back(lookup);
    queue[1].push_back(lookup);
    repeat (400) @(posedge clk);
    held = held_mshr(Ports'(3));
    if (held < 0) begin
      error("killed wave: no MSHR holds the fill of ports 0 and 1");
      return;
    end
    older_entry = dut.mshr_entry[held];
    $display("tb_enc_cache: MSHR %0d fills entry %0d for the waves of ports 0 and 1", held,
             older_entry);

    // Kill A's wave by its tag, which drops its waiter and closes the fill
    kill_wave(0, 3'd2);
    repeat (2) @(posedge clk);
    if (!dut.mshr_closed[held] || dut.mshr_waiting[held] != Ports'(2)) begin
      error($sformatf(
            "killed wave: MSHR %0d is %0s with waiters %b, expected closed with port 1",
            held,
            dut.mshr_closed[held] ? "closed" : "open",
            dut.mshr_waiting[held]
            ));
    end
    forget_port(0);

    // B's next wave looks up the key from the same port while the closed fill is held
    watched_mshr = held;
    watched_merges = 0;
    watching = 1'b1;
    lookup_wave[1] = 3'd7;
    queue[1].push_back(lookup);
    settle(1, 20000, settled);
    watching = 1'b0;
    if (!settled) begin
      error("killed wave: B's next wave was not answered while the closed fill was held");
    end
    if (watched_merges != 0 || count_refused != 0 || count_ok != 1) begin
      error($sformatf(
            "killed wave: %0d merges into MSHR %0d, %0d refused and %0d answered",
            watched_merges,
            held,
            count_refused,
            count_ok
            ));
    end
    if (key_ways(set, lookup, entry) != 1 || entry == older_entry) begin
      error("killed wave: B's new fill did not install the key in a way of its own");
    end

    // Release the closed fill, which answers B's first wave and installs nothing
    u_memory.hold_release = 1'b1;
    drain("killed wave");
    report("killed wave");
    if (count_ok != 2 || count_failed != 0) begin
      error($sformatf(
            "killed wave: %0d answered and %0d failed, expected 2 and 0", count_ok, count_failed));
    end
    if (dut.mshr_busy[held] || dut.u_lookup.valid_q[older_entry]) begin
      error("killed wave: the closed fill is still busy or made its way valid");
    end
    ways = key_ways(set, lookup, entry);
    if (ways != 1) begin
      error($sformatf("killed wave: %0d ways hold the key, expected 1", ways));
    end

    // Every port hits the key, with the table's sum
    clear_counts();
    for (int unsigned port = 0; port < Ports; port++) begin
      lookup_wave[port] = 3'd3;
      single_lookup(port, lookup, hit);
      if (!hit) begin
        error($sformatf("killed wave: port %0d missed the key", port));
      end
    end
    drain("killed wave");
    report("killed wave, hits");
  endtask

  // Install and closure of one MSHR, recorded while watching_install is set
  bit          watching_install = 1'b0;
  int unsigned install_mshr = 0;
  bit          install_made_valid = 1'b0;
  bit          install_closed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && watching_install && dut.mshr_busy[install_mshr]) begin
      if (dut.set_valid && dut.install_end_mshr == install_mshr) install_made_valid = 1'b1;
      if (dut.mshr_closed[install_mshr]) install_closed = 1'b1;
    end
  end

  // A waiter's wave is killed at each cycle of its fill's install and just after it,
  // while ports 2 and 3 look up the key around the kill. Whether the fill closes before
  // its install ends or after, the key ends up in exactly one way.
  localparam int unsigned KillDelays = 12;

  task automatic phase_install_kill();
    table_cfg_t        cfg;
    lookup_t           lookup;
    codes_t            codes;
    logic        [3:0] set;
    int                held;
    int unsigned       entry;
    int unsigned       ways;
    int unsigned       waited;
    int unsigned       closed_first;
    int unsigned       installed_first;
    bit                hit;

    $display("tb_enc_cache: a wave killed at each cycle of its fill's install");
    cfg = one_row_config(400);
    load_table(0, cfg);
    start_epoch(0);
    min_latency = 20;
    max_latency = 200;
    ready_percent = 90;
    gap_percent = 10;
    closed_first = 0;
    installed_first = 0;

    for (int unsigned delay = 0; delay < KillDelays; delay++) begin
      clear_counts();

      // Ports 0 and 1 wait on a held fill of a new key
      codes = '0;
      codes[0] = 16'(40 + delay);
      set = key_set(KIND_NODE, 3'd0, codes);
      lookup = make_lookup(0, KIND_NODE, 0, codes);
      lookup.offset = 0;
      lookup.count = entry_words(cfg, KIND_NODE);
      hold_row(cfg, codes);
      lookup_wave[0] = 3'(delay % 8);
      lookup_wave[1] = 3'((delay + 4) % 8);
      lookup_wave[2] = 3'((delay + 1) % 8);
      lookup_wave[3] = 3'((delay + 2) % 8);
      queue[0].push_back(lookup);
      queue[1].push_back(lookup);
      repeat (400) @(posedge clk);
      held = held_mshr(Ports'(3));
      if (held < 0) begin
        error($sformatf("install kill %0d: no MSHR holds the fill of ports 0 and 1", delay));
        u_memory.hold_release = 1'b1;
        drain("install kill");
        continue;
      end

      // Release the row and wait for the first cycle of the install
      install_mshr = held;
      install_made_valid = 1'b0;
      install_closed = 1'b0;
      watching_install = 1'b1;
      u_memory.hold_release = 1'b1;
      waited = 0;
      while (!(dut.install_start && dut.install_start_mshr == held) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) begin
        error($sformatf("install kill %0d: the fill never started its install", delay));
      end

      // Port 3 looks up a cycle ahead of the kill and port 2 with it
      repeat (delay) @(posedge clk);
      queue[3].push_back(lookup);
      @(posedge clk);
      queue[2].push_back(lookup);
      kill_wave(0, lookup_wave[0]);

      // Port 0's answer, if it had begun, ends soon after the MSHR is free
      waited = 0;
      while (dut.mshr_busy[held] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      watching_install = 1'b0;
      repeat (40) @(posedge clk);
      forget_port(0);
      drain("install kill");
      if (install_made_valid) begin
        installed_first++;
      end else if (install_closed) begin
        closed_first++;
      end else begin
        error($sformatf(
              "install kill %0d: MSHR %0d was never closed and installed nothing", delay, held));
      end

      // Every port then finds the key in one way
      for (int unsigned port = 0; port < Ports; port++) begin
        lookup_wave[port] = 3'((delay + 5) % 8);
        single_lookup(port, lookup, hit);
      end
      drain("install kill");
      ways = key_ways(set, lookup, entry);
      $display("tb_enc_cache: kill %0d cycles into the install: fill %0s, %0d way holds the key",
               delay, install_made_valid ? "installed" : "closed", ways);
      if (ways != 1) begin
        error($sformatf("install kill %0d: %0d ways hold the key, expected 1", delay, ways));
      end
    end

    // The sweep must straddle the install's end
    $display("tb_enc_cache: %0d fills closed before their install ended, %0d installed first",
             closed_first, installed_first);
    if (closed_first == 0 || installed_first == 0) begin
      error("install kill: the kills did not fall on both sides of the install's end");
    end
  endtask

  // Wait until a lookup of the port is open and an MSHR fills for that port alone
  task automatic wait_fill(input int unsigned port, input int unsigned limit, output int held);
    int unsigned waited;
    waited = 0;
    held   = -1;
    while (held < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
      if (outstanding[port] == 1) begin
        held = held_mshr(Ports'(1) << port);
      end
    end
  endtask

  // Wait for every open lookup to be answered, up to a limit
  task automatic wait_idle(input int unsigned limit, output bit settled);
    int unsigned waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    settled = idle();
  endtask

  // Nine fills in turn whose rows never return, each freed when its waiter's wave is
  // killed. A clean lookup then allocates and completes, and eight clean fills hold
  // every MSHR at once.
  localparam int unsigned LostFills = 9;

  task automatic phase_lost_fills();
    table_cfg_t  cfg;
    lookup_t     lookup;
    codes_t      codes;
    int          held;
    bit          settled;
    int unsigned busy_most;

    $display("tb_enc_cache: %0d fills in turn whose reads never return", LostFills);
    cfg = one_row_config(400);
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency   = 20;
    max_latency   = 60;
    ready_percent = 90;
    gap_percent   = 10;

    // Hold each fill's row and kill the wave that waits on it
    for (int unsigned fill = 0; fill < LostFills; fill++) begin
      int unsigned port;
      port = fill % Ports;
      codes = '0;
      codes[0] = 16'(200 + fill);
      lookup = make_lookup(0, KIND_NODE, 0, codes);
      hold_row(cfg, codes);
      lookup_wave[port] = 3'(fill % 8);
      queue[port].push_back(lookup);
      wait_fill(port, 3000, held);
      if (held < 0) begin
        error($sformatf("lost fills: fill %0d took no MSHR", fill));
        return;
      end
      repeat (100) @(posedge clk);
      kill_wave(port, 3'(fill % 8));
      forget_port(port);
      repeat (4) @(posedge clk);
      if (dut.mshr_busy != '0) begin
        error($sformatf(
              "lost fills: MSHRs %b still busy after the wave of fill %0d was killed",
              dut.mshr_busy,
              fill
              ));
      end
    end
    if (u_memory.bursts.size() < LostFills) begin
      error($sformatf(
            "lost fills: %0d reads held by the memory, expected %0d",
            u_memory.bursts.size(),
            LostFills
            ));
    end

    // A clean lookup allocates and completes
    codes = '0;
    codes[0] = 16'd300;
    lookup = make_lookup(0, KIND_NODE, 0, codes);
    lookup_wave[0] = 3'd1;
    queue[0].push_back(lookup);
    wait_idle(20000, settled);
    if (!settled || count_ok != 1 || count_hit != 0) begin
      error($sformatf(
            "lost fills: the clean lookup gave %0d answers (%0d hits), expected one fill",
            count_ok,
            count_hit
            ));
      return;
    end

    // Eight clean fills at once take every MSHR
    min_latency = 300;
    max_latency = 400;
    busy_most   = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      codes = '0;
      codes[0] = 16'(310 + port);
      lookup = make_lookup(0, KIND_NODE, 0, codes);
      lookup_wave[port] = 3'd2;
      queue[port].push_back(lookup);
    end
    for (int unsigned cycle_count = 0; cycle_count < 20000 && !idle(); cycle_count++) begin
      @(posedge clk);
      if ($countones(dut.mshr_busy) > busy_most) begin
        busy_most = $countones(dut.mshr_busy);
      end
    end
    drain("lost fills");
    report("lost fills");
    if (busy_most != CACHE_MSHRS || count_ok != 1 + Ports || count_refused != 0) begin
      error($sformatf(
            "lost fills: %0d MSHRs busy at most, %0d answered, %0d refused, expected %0d, %0d and 0",
            busy_most,
            count_ok,
            count_refused,
            CACHE_MSHRS,
            1 + Ports
            ));
    end
    min_latency = 20;
    max_latency = 60;
  endtask

  // A fill freed with its read held, whose MSHR then reads for another key of the same
  // row shape. The held read is answered while the new fill waits on its own, and its
  // late beats must leave the new fill's sums, count and answer alone.
  task automatic phase_late_response();
    table_cfg_t  cfg;
    lookup_t     old_lookup;
    lookup_t     new_lookup;
    codes_t      codes;
    int          held;
    int          again;
    int unsigned requests_before;
    int unsigned late_before;
    bit          settled;

    $display("tb_enc_cache: a freed fill's late answer while its MSHR reads for another key");
    cfg = one_row_config(400);
    load_table(0, cfg);
    start_epoch(0);
    clear_counts();
    min_latency = 20;
    max_latency = 60;
    ready_percent = 100;
    gap_percent = 0;

    // The old fill's row is held, and its wave is killed
    codes = '0;
    codes[0] = 16'd77;
    old_lookup = make_lookup(0, KIND_NODE, 0, codes);
    old_lookup.offset = 0;
    old_lookup.count = entry_words(cfg, KIND_NODE);
    hold_row(cfg, codes);
    lookup_wave[0] = 3'd4;
    queue[0].push_back(old_lookup);
    wait_fill(0, 3000, held);
    if (held < 0) begin
      error("late response: the old fill took no MSHR");
      return;
    end
    repeat (100) @(posedge clk);
    kill_wave(0, 3'd4);
    forget_port(0);
    repeat (4) @(posedge clk);

    // The new fill takes the freed MSHR and reads slowly
    min_latency = 300;
    max_latency = 300;
    codes = '0;
    codes[0] = 16'd78;
    new_lookup = make_lookup(0, KIND_NODE, 0, codes);
    new_lookup.offset = 0;
    new_lookup.count = entry_words(cfg, KIND_NODE);
    requests_before = memory_requests;
    lookup_wave[1] = 3'd5;
    queue[1].push_back(new_lookup);
    wait_fill(1, 3000, again);
    if (again != held) begin
      error($sformatf(
            "late response: the new fill took MSHR %0d, not the freed MSHR %0d", again, held));
    end
    while (memory_requests == requests_before) begin
      @(posedge clk);
    end

    // Answer the held read now
    late_before = u_memory.late_beats;
    u_memory.hold_release = 1'b1;
    repeat (50) @(posedge clk);
    if (u_memory.late_beats == late_before) begin
      error("late response: no late beat arrived while the new fill was reading");
    end
    if (again >= 0 && !(dut.u_mshr.phase_q[again] == pgn_enc_cache_pkg::MSHR_FILL &&
                        dut.mshr_waiting[again] == Ports'(2))) begin
      error("late response: the new fill no longer reads for port 1 after the late beats");
    end
    wait_idle(20000, settled);
    drain("late response");
    report("late response");
    if (count_ok != 1 || count_failed != 0) begin
      error($sformatf(
            "late response: %0d answered and %0d failed, expected 1 and 0", count_ok, count_failed
            ));
    end

    // The old key was never installed, so its next lookup fills again
    min_latency = 20;
    max_latency = 60;
    clear_counts();
    lookup_wave[0] = 3'd6;
    queue[0].push_back(old_lookup);
    queue[2].push_back(new_lookup);
    drain("late response");
    if (count_ok != 2 || count_hit != 1) begin
      error(
          $sformatf(
          "late response: %0d answered with %0d hits, expected 2 with one hit", count_ok, count_hit
          ));
    end
  endtask

  // A failed fill's error answer carries the address of its first failed beat to every
  // waiter, the one that allocated it and those that merged into it. The row's first beat
  // answers OKAY and the error range starts at its second.
  task automatic phase_error_address();
    table_cfg_t      cfg;
    lookup_t         lookup;
    codes_t          codes;
    longint unsigned failed_beat;
    int              held;

    $display("tb_enc_cache: the address of a failed fill's first failed beat");
    cfg = one_row_config(400);
    codes = '0;
    codes[0] = 16'd5;
    failed_beat = DecerrBase / BEAT_BYTES;
    cfg.node_tables[0].base = 48'((failed_beat - 1 - 5 * node_row_beats(cfg)) * BEAT_BYTES);
    load_table(0, cfg);
    start_epoch(0);
    min_latency   = 200;
    max_latency   = 300;
    ready_percent = 90;
    gap_percent   = 10;

    for (int unsigned round = 0; round < 2; round++) begin
      clear_counts();
      lookup = make_lookup(0, KIND_NODE, 0, codes);
      for (int unsigned port = 0; port < Ports; port++) begin
        last_error_addr[port] = '0;
      end

      // One port allocates, and the others merge while the read is out
      queue[0].push_back(lookup);
      wait_fill(0, 3000, held);
      for (int unsigned port = 1; port < Ports; port++) begin
        queue[port].push_back(lookup);
      end
      drain("error address");
      if (count_failed != Ports || perf_merge != Ports - 1) begin
        error($sformatf(
              "error address: %0d failed with %0d merges, expected %0d and %0d",
              count_failed,
              perf_merge,
              Ports,
              Ports - 1
              ));
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        if (last_error_addr[port] != BEAT_ADDR_W'(failed_beat)) begin
          error($sformatf(
                "error address: port %0d got %h, expected %h",
                port,
                last_error_addr[port],
                BEAT_ADDR_W'(failed_beat)
                ));
        end
      end
    end
    report("error address");
  endtask

  // Run
  initial begin
    int unsigned seed;
    int unsigned graphs;
    seed   = 1;
    graphs = 1024;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("graphs=%d", graphs));
    void'($urandom(seed));
    $display("tb_enc_cache: seed %0d", seed);

    // Reset
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    phase_lru();
    phase_merge();
    phase_refusal();
    phase_install_order();
    phase_errors();
    phase_epoch();
    phase_random();
    phase_reset(5);
    phase_hit_rate(graphs);
    phase_epoch_wrap();
    phase_two_ways();
    phase_killed_wave();
    phase_install_kill();

    // Each leaves reads held by the memory until the late response releases them
    phase_orphan();
    phase_held_fill();
    phase_lost_fills();
    phase_late_response();
    phase_error_address();
    phase_reset(1);

    check_covers();
    $display("tb_enc_cache: %0d cycles, %0d row reads of %0d beats since the last reset", cycle,
             memory_requests, memory_beats);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_enc_cache failed");
    end
  end

endmodule
