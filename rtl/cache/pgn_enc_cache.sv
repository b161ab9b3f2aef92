// Encoding cache

module pgn_enc_cache
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
#(
    parameter int unsigned PORTS = NUM_ENGINES
) (
    input  logic                clk,
    input  logic                rst_n,
           pgn_enc_if.cache     port        [PORTS],
           pgn_mem_rd_if.client mem,
           pgn_job_if.listener  job,
    output logic                lookup_event,
    output logic                hit_event,
    output logic                miss_event,
    output logic                merge_event
);

  // Ports, flattened
  logic           [        PORTS-1:0]                   port_req_valid;
  logic           [        PORTS-1:0]                   port_req_ready;
  cache_request_t [        PORTS-1:0]                   port_request;
  logic           [        PORTS-1:0]                   port_rsp_valid;
  response_meta_t [        PORTS-1:0]                   port_rsp_meta;
  logic           [       WORD_W-1:0]                   port_rsp_data;
  logic           [        PORTS-1:0][ BEAT_ADDR_W-1:0] port_rsp_addr;

  // Configuration
  cache_table_t   [PROGRAM_SLOTS-1:0]                   tables;
  logic           [      EPOCH_W-1:0]                   current_epoch;
  logic                                                 epoch_start;

  // Lookup outcome
  logic                                                 alloc_valid;
  logic           [       MSHR_W-1:0]                   alloc_mshr;
  logic           [      ENTRY_W-1:0]                   alloc_entry;
  cache_key_t                                           alloc_key;
  fill_plan_t                                           alloc_plan;
  logic                                                 merge_valid;
  logic           [       MSHR_W-1:0]                   merge_mshr;
  logic           [       PORT_W-1:0]                   waiter_port;
  waiter_t                                              waiter;
  logic                                                 hit_valid;
  hit_job_t                                             hit_job;
  logic                                                 refuse_valid;
  logic           [       PORT_W-1:0]                   refuse_port;
  logic           [ WAITER_TAG_W-1:0]                   refuse_tag;
  logic           [        PORTS-1:0]                   refuse_sent;

  // MSHR state
  logic           [  CACHE_MSHRS-1:0]                   mshr_busy;
  logic           [  CACHE_MSHRS-1:0]                   mshr_free;
  logic           [  CACHE_MSHRS-1:0]                   mshr_mergeable;
  cache_key_t     [  CACHE_MSHRS-1:0]                   mshr_key;
  fill_plan_t     [  CACHE_MSHRS-1:0]                   mshr_plan;
  logic           [  CACHE_MSHRS-1:0][     ENTRY_W-1:0] mshr_entry;
  logic           [  CACHE_MSHRS-1:0][       PORTS-1:0] mshr_waiting;
  logic           [  CACHE_MSHRS-1:0][      PORT_W-1:0] mshr_first_port;
  waiter_t        [  CACHE_MSHRS-1:0]                   mshr_first_waiter;
  logic           [      ENTRIES-1:0]                   entry_locked;
  logic           [  CACHE_MSHRS-1:0]                   install_ready;
  logic           [  CACHE_MSHRS-1:0]                   deliver_ready;
  logic                                                 set_valid;
  logic           [      ENTRY_W-1:0]                   set_valid_entry;
  logic           [        PORTS-1:0]                   error_valid;
  logic           [        PORTS-1:0][WAITER_TAG_W-1:0] error_tag;
  cache_status_e  [        PORTS-1:0]                   error_status;
  logic           [        PORTS-1:0][ BEAT_ADDR_W-1:0] error_addr;
  logic           [        PORTS-1:0]                   error_take;

  // Memory requests
  logic                                                 mem_req_valid;

  // Waves of each port that have expired, and MSHRs left without waiters
  logic           [        PORTS-1:0][    WAVE_IDS-1:0] wave_dead;
  logic           [        PORTS-1:0]                   kill_valid;
  logic           [        PORTS-1:0][CACHE_WAVE_W-1:0] kill_wave;
  logic           [  CACHE_MSHRS-1:0]                   mshr_closed;

  // Fill beats
  logic                                                 arrive_valid;
  fill_tag_t                                            arrive_tag;
  logic           [   ACC_BEAT_W-1:0]                   arrive_beat;
  axi_resp_e                                            arrive_resp;
  logic                                                 arrive_live;
  logic                                                 beat_final;
  logic           [  CACHE_MSHRS-1:0]                   acc_busy;
  logic                                                 fill_done_valid;
  logic           [       MSHR_W-1:0]                   fill_done_mshr;

  // Sequencer
  logic           [  HIT_COUNT_W-1:0]                   hit_count;
  logic                                                 hit_pop;
  logic                                                 install_start;
  logic           [       MSHR_W-1:0]                   install_start_mshr;
  logic                                                 install_end;
  logic           [       MSHR_W-1:0]                   install_end_mshr;
  logic                                                 deliver_take;
  logic           [       MSHR_W-1:0]                   deliver_take_mshr;
  logic                                                 install_read;
  logic           [       MSHR_W-1:0]                   install_read_mshr;
  logic           [   ACC_BEAT_W-1:0]                   install_read_beat;
  logic                                                 install_read_grant;
  logic                                                 install_read_touched;
  logic           [   ACC_DATA_W-1:0]                   acc_rdata;
  logic                                                 word_valid;
  logic           [       PORT_W-1:0]                   word_port;
  response_meta_t                                       word_meta;
  logic           [       WORD_W-1:0]                   word_data;

  // Flatten the engine ports
  for (genvar index = 0; index < PORTS; index++) begin : g_port
    assign port_req_valid[index] = port[index].req_valid;
    assign port[index].req_ready = rst_n && port_req_ready[index];
    assign port_request[index] = '{
            kind: port[index].req_kind,
            prog_slot: port[index].req_prog_slot,
            epoch: port[index].req_epoch,
            group: port[index].req_group,
            codes: port[index].req_codes,
            word_offset: port[index].req_word_offset,
            word_count: port[index].req_word_count,
            tag: {port[index].req_wave, port[index].req_tag}
        };

    assign port[index].rsp_valid = port_rsp_valid[index] && rst_n;
    assign port[index].rsp_tag = port_rsp_meta[index].tag[CACHE_TAG_W-1:0];
    assign port[index].rsp_wave = port_rsp_meta[index].tag[WAITER_TAG_W-1-:CACHE_WAVE_W];
    assign port[index].rsp_status = port_rsp_meta[index].status;
    assign port[index].rsp_hit = port_rsp_meta[index].hit;
    assign port[index].rsp_word = port_rsp_meta[index].word;
    assign port[index].rsp_last = port_rsp_meta[index].last;
    assign port[index].rsp_data = port_rsp_data;
    assign port[index].rsp_overflow = port_rsp_meta[index].overflow;
    assign port[index].rsp_addr = port_rsp_addr[index];
  end

  // Mark a wave dead when its engine kills it, and live again at its next lookup. The
  // engine kills the wave again once a lookup held at its port has been taken, so only
  // a later load of the same wave context makes it live.
  for (genvar index = 0; index < PORTS; index++) begin : g_dead
    assign kill_valid[index] = port[index].kill_valid;
    assign kill_wave[index]  = port[index].kill_wave;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wave_dead[index] <= '0;
      end else begin
        if (port_req_valid[index] && port_req_ready[index]) begin
          wave_dead[index][port[index].req_wave] <= 1'b0;
        end
        if (kill_valid[index]) begin
          wave_dead[index][kill_wave[index]] <= 1'b1;
        end
      end
    end
  end

  pgn_enc_cache_config u_config (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(job.load_valid),
      .load_slot(job.load_slot),
      .load_index(job.load_index),
      .load_data(job.load_data),
      .job_epoch(job.epoch),
      .job_epoch_start(job.epoch_start),
      .tables(tables),
      .current_epoch(current_epoch),
      .epoch_start(epoch_start)
  );

  pgn_enc_cache_lookup #(
      .PORTS(PORTS)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(port_req_valid),
      .req_ready(port_req_ready),
      .request(port_request),
      .tables(tables),
      .epoch_start(epoch_start),
      .mshr_busy(mshr_busy),
      .mshr_free(mshr_free),
      .mshr_mergeable(mshr_mergeable),
      .mshr_key(mshr_key),
      .mshr_waiting(mshr_waiting),
      .mshr_closed(mshr_closed),
      .entry_locked(entry_locked),
      .alloc_valid(alloc_valid),
      .alloc_mshr(alloc_mshr),
      .alloc_entry(alloc_entry),
      .alloc_key(alloc_key),
      .alloc_plan(alloc_plan),
      .merge_valid(merge_valid),
      .merge_mshr(merge_mshr),
      .waiter_port(waiter_port),
      .waiter(waiter),
      .hit_valid(hit_valid),
      .hit_job(hit_job),
      .refuse_valid(refuse_valid),
      .refuse_port(refuse_port),
      .refuse_tag(refuse_tag),
      .hit_pop(hit_pop),
      .refuse_sent(refuse_sent),
      .set_valid(set_valid),
      .set_valid_entry(set_valid_entry),
      .lookup_event(lookup_event),
      .hit_event(hit_event),
      .miss_event(miss_event),
      .merge_event(merge_event)
  );

  pgn_enc_cache_mshr #(
      .PORTS(PORTS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_mshr(alloc_mshr),
      .alloc_entry(alloc_entry),
      .alloc_key(alloc_key),
      .alloc_plan(alloc_plan),
      .merge_valid(merge_valid),
      .merge_mshr(merge_mshr),
      .waiter_port(waiter_port),
      .waiter(waiter),
      .current_epoch(current_epoch),
      .epoch_start(epoch_start),
      .hit_count(hit_count),
      .hit_pop(hit_pop),
      .wave_dead(wave_dead),
      .mshr_busy(mshr_busy),
      .mshr_free(mshr_free),
      .mshr_closed(mshr_closed),
      .mshr_mergeable(mshr_mergeable),
      .mshr_key(mshr_key),
      .mshr_plan(mshr_plan),
      .mshr_entry(mshr_entry),
      .mshr_waiting(mshr_waiting),
      .mshr_first_port(mshr_first_port),
      .mshr_first_waiter(mshr_first_waiter),
      .entry_locked(entry_locked),
      .install_ready(install_ready),
      .deliver_ready(deliver_ready),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem.req_ready),
      .mem_req_addr(mem.req_addr),
      .mem_req_beats(mem.req_beats),
      .mem_req_tag(mem.req_tag),
      .arrive_valid(arrive_valid),
      .arrive_tag(arrive_tag),
      .arrive_beat(arrive_beat),
      .arrive_resp(arrive_resp),
      .arrive_live(arrive_live),
      .beat_final(beat_final),
      .acc_busy(acc_busy),
      .fill_done_valid(fill_done_valid),
      .fill_done_mshr(fill_done_mshr),
      .install_start(install_start),
      .install_start_mshr(install_start_mshr),
      .install_end(install_end),
      .install_end_mshr(install_end_mshr),
      .deliver_take(deliver_take),
      .deliver_take_mshr(deliver_take_mshr),
      .set_valid(set_valid),
      .set_valid_entry(set_valid_entry),
      .error_valid(error_valid),
      .error_tag(error_tag),
      .error_status(error_status),
      .error_addr(error_addr),
      .error_take(error_take)
  );

  // Fill reads are not engine traffic
  assign mem.req_valid = mem_req_valid && rst_n;
  assign mem.req_wave  = '0;

  pgn_enc_cache_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_valid(mem.rsp_valid),
      .rsp_data(mem.rsp_data),
      .rsp_tag(mem.rsp_tag[$bits(fill_tag_t)-1:0]),
      .rsp_beat(mem.rsp_beat[ACC_BEAT_W-1:0]),
      .rsp_resp(mem.rsp_resp),
      .alloc_valid(alloc_valid),
      .alloc_mshr(alloc_mshr),
      .arrive_valid(arrive_valid),
      .arrive_tag(arrive_tag),
      .arrive_beat(arrive_beat),
      .arrive_resp(arrive_resp),
      .arrive_live(arrive_live),
      .beat_final(beat_final),
      .acc_busy(acc_busy),
      .fill_done_valid(fill_done_valid),
      .fill_done_mshr(fill_done_mshr),
      .install_read(install_read),
      .install_read_mshr(install_read_mshr),
      .install_read_beat(install_read_beat),
      .install_read_grant(install_read_grant),
      .install_read_touched(install_read_touched),
      .acc_rdata(acc_rdata)
  );

  pgn_enc_cache_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .hit_push(hit_valid),
      .hit_push_job(hit_job),
      .hit_count(hit_count),
      .hit_pop(hit_pop),
      .install_ready(install_ready),
      .deliver_ready(deliver_ready),
      .mshr_key(mshr_key),
      .mshr_plan(mshr_plan),
      .mshr_entry(mshr_entry),
      .mshr_first_port(mshr_first_port),
      .mshr_first_waiter(mshr_first_waiter),
      .install_start(install_start),
      .install_start_mshr(install_start_mshr),
      .install_end(install_end),
      .install_end_mshr(install_end_mshr),
      .deliver_take(deliver_take),
      .deliver_take_mshr(deliver_take_mshr),
      .install_read(install_read),
      .install_read_mshr(install_read_mshr),
      .install_read_beat(install_read_beat),
      .install_read_grant(install_read_grant),
      .install_read_touched(install_read_touched),
      .acc_rdata(acc_rdata),
      .word_valid(word_valid),
      .word_port(word_port),
      .word_meta(word_meta),
      .word_data(word_data)
  );

  pgn_enc_cache_respond #(
      .PORTS(PORTS)
  ) u_respond (
      .clk(clk),
      .rst_n(rst_n),
      .refuse_valid(refuse_valid),
      .refuse_port(refuse_port),
      .refuse_tag(refuse_tag),
      .refuse_sent(refuse_sent),
      .error_valid(error_valid),
      .error_tag(error_tag),
      .error_status(error_status),
      .error_addr(error_addr),
      .error_take(error_take),
      .word_valid(word_valid),
      .word_port(word_port),
      .word_meta(word_meta),
      .word_data(word_data),
      .rsp_valid(port_rsp_valid),
      .rsp_meta(port_rsp_meta),
      .rsp_addr(port_rsp_addr),
      .rsp_data(port_rsp_data)
  );

endmodule
