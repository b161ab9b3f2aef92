// Encoding cache cover points

module tb_cover_cache
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                lookup_event,
    input logic                                hit_event,
    input logic                                miss_event,
    input logic                                merge_event,
    input logic                                refuse_valid,
    input logic [CACHE_MSHRS-1:0]              mshr_busy,
    input logic [CACHE_MSHRS-1:0]              mshr_orphan,
    input logic [CACHE_MSHRS-1:0]              mshr_stale,
    input logic [CACHE_MSHRS-1:0]              mshr_closed,
    input logic [CACHE_MSHRS-1:0][ENTRY_W-1:0] mshr_entry,
    input logic [    ENTRIES-1:0]              entry_valid,
    input logic                                epoch_start,
    input logic                                fill_done_valid,
    input logic [     MSHR_W-1:0]              fill_done_mshr,
    input logic                                install_end,
    input logic [     MSHR_W-1:0]              install_end_mshr
);

  typedef enum int {
    LOOKUP_HIT,
    LOOKUP_MISS,
    LOOKUP_MERGE,
    LOOKUP_REFUSED
  } lookup_e;

  typedef enum int {
    FILL_INSTALLED,
    FILL_CLOSED,
    FILL_STALE,
    FILL_ORPHANED
  } fill_e;

  typedef enum int {
    EPOCH_COLD,
    EPOCH_WARM,
    EPOCH_FILLS_IN_FLIGHT
  } epoch_e;

  covergroup cg_cache_lookup with function sample (lookup_e outcome);
    cp_outcome: coverpoint outcome {
      bins hit = {LOOKUP_HIT};
      bins miss = {LOOKUP_MISS};
      bins merge = {LOOKUP_MERGE};
      bins refused_all_busy = {LOOKUP_REFUSED};
    }
  endgroup

  covergroup cg_cache_fill with function sample (fill_e outcome);
    cp_outcome: coverpoint outcome {
      bins installed = {FILL_INSTALLED};
      bins closed = {FILL_CLOSED};
      bins stale = {FILL_STALE};
      bins orphaned = {FILL_ORPHANED};
    }
  endgroup

  covergroup cg_cache_epoch with function sample (epoch_e state);
    cp_state: coverpoint state {
      bins cold = {EPOCH_COLD};
      bins warm = {EPOCH_WARM};
      bins fills_in_flight = {EPOCH_FILLS_IN_FLIGHT};
    }
  endgroup

  covergroup cg_cache_orphan with function sample (logic way_taken);
    cp_event: coverpoint way_taken {bins orphaned = {1'b0}; bins way_taken = {1'b1};}
  endgroup

  cg_cache_lookup                                lookup_cover = new;
  cg_cache_fill                                  fill_cover = new;
  cg_cache_epoch                                 epoch_cover = new;
  cg_cache_orphan                                orphan_cover = new;

  // Orphans and the ways that later fills take from them. An orphan is freed at once, so
  // its way counts as given up until its MSHR is allocated again.
  logic           [CACHE_MSHRS-1:0]              orphan_seen;
  logic           [CACHE_MSHRS-1:0]              given_up;
  logic           [CACHE_MSHRS-1:0][ENTRY_W-1:0] given_up_entry;
  logic                                          way_taken;
  logic                                          way_taken_seen;

  always_comb begin
    way_taken = 1'b0;
    for (int unsigned first = 0; first < CACHE_MSHRS; first++) begin
      for (int unsigned second = 0; second < CACHE_MSHRS; second++) begin
        if ((mshr_orphan[first] || given_up[first]) && mshr_busy[second] &&
            !mshr_orphan[second] && (given_up_entry[first] == mshr_entry[second])) begin
          way_taken = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      orphan_seen    <= '0;
      given_up       <= '0;
      way_taken_seen <= 1'b0;
    end else begin
      // Sample lookups
      if (lookup_event && hit_event) lookup_cover.sample(LOOKUP_HIT);
      if (lookup_event && miss_event && !merge_event) lookup_cover.sample(LOOKUP_MISS);
      if (lookup_event && merge_event) lookup_cover.sample(LOOKUP_MERGE);
      if (refuse_valid && mshr_busy == '1) lookup_cover.sample(LOOKUP_REFUSED);

      // Sample fills as their reads end
      if (install_end && !mshr_stale[install_end_mshr] && !mshr_closed[install_end_mshr])
        fill_cover.sample(FILL_INSTALLED);
      if (install_end && !mshr_stale[install_end_mshr] && mshr_closed[install_end_mshr])
        fill_cover.sample(FILL_CLOSED);
      if (install_end && mshr_stale[install_end_mshr]) fill_cover.sample(FILL_STALE);
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        if (orphan_seen[mshr] && !mshr_busy[mshr]) fill_cover.sample(FILL_ORPHANED);
      end

      // Sample epoch starts
      if (epoch_start) begin
        if (mshr_busy != '0) epoch_cover.sample(EPOCH_FILLS_IN_FLIGHT);
        else if (entry_valid != '0) epoch_cover.sample(EPOCH_WARM);
        else epoch_cover.sample(EPOCH_COLD);
      end

      // Sample each new orphan and the first way taken from one
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        if (mshr_orphan[mshr] && !orphan_seen[mshr]) orphan_cover.sample(1'b0);
      end
      if (way_taken && !way_taken_seen) orphan_cover.sample(1'b1);
      orphan_seen <= mshr_orphan;
      given_up    <= mshr_orphan | (given_up & ~mshr_busy);
      for (int unsigned mshr = 0; mshr < CACHE_MSHRS; mshr++) begin
        if (mshr_orphan[mshr]) given_up_entry[mshr] <= mshr_entry[mshr];
      end
      way_taken_seen <= way_taken;
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_cache_lookup.cp_outcome %0.1f%% (%m)",
               lookup_cover.cp_outcome.get_coverage());
      $display("cover: cg_cache_fill.cp_outcome %0.1f%% (%m)",
               fill_cover.cp_outcome.get_coverage());
      $display("cover: cg_cache_epoch.cp_state %0.1f%% (%m)", epoch_cover.cp_state.get_coverage());
      $display("cover: cg_cache_orphan.cp_event %0.1f%% (%m)",
               orphan_cover.cp_event.get_coverage());
    end
  end
`endif

endmodule

bind pgn_enc_cache tb_cover_cache u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_event(lookup_event),
    .hit_event(hit_event),
    .miss_event(miss_event),
    .merge_event(merge_event),
    .refuse_valid(refuse_valid),
    .mshr_busy(mshr_busy),
    .mshr_orphan(u_mshr.orphan_q),
    .mshr_stale(u_mshr.stale_q),
    .mshr_closed(mshr_closed),
    .mshr_entry(mshr_entry),
    .entry_valid(u_lookup.valid_q),
    .epoch_start(epoch_start),
    .fill_done_valid(fill_done_valid),
    .fill_done_mshr(fill_done_mshr),
    .install_end(install_end),
    .install_end_mshr(install_end_mshr)
);
