// Pairing cover points

module tb_cover_window
  import pgn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    form,
    input logic [WINDOW_DEPTH-1:0] valid,
    input logic                    input_done,
    input logic                    partner_found,
    input logic                    partner_first
);

  typedef enum int {
    PAIR_LARGEST_FIRST,
    PAIR_PARTNER_FIRST,
    ALONE_NO_FIT,
    ALONE_ONLY_GRAPH
  } outcome_e;

  typedef enum int {
    TRIGGER_FULL,
    TRIGGER_JOB_END
  } trigger_e;

  covergroup cg_pairing with function sample (outcome_e outcome, trigger_e trigger);
    cp_outcome: coverpoint outcome {
      bins paired_largest_first = {PAIR_LARGEST_FIRST};
      bins paired_partner_first = {PAIR_PARTNER_FIRST};
      bins alone_no_partner_fits = {ALONE_NO_FIT};
      bins alone_only_graph = {ALONE_ONLY_GRAPH};
    }
    cp_trigger: coverpoint trigger {
      bins window_full = {TRIGGER_FULL}; bins job_end = {TRIGGER_JOB_END};
    }
    x_outcome_trigger: cross cp_outcome, cp_trigger;
  endgroup

  cg_pairing pairing_cover = new;

  outcome_e  outcome;
  trigger_e  trigger;

  always_comb begin
    if (partner_found) outcome = partner_first ? PAIR_PARTNER_FIRST : PAIR_LARGEST_FIRST;
    else if ($countones(valid) > 1) outcome = ALONE_NO_FIT;
    else outcome = ALONE_ONLY_GRAPH;
    trigger = (valid == '1) ? TRIGGER_FULL : TRIGGER_JOB_END;
  end

  // Sample each wave as it is formed
  always @(posedge clk) begin
    if (rst_n && form) pairing_cover.sample(outcome, trigger);
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_pairing.cp_outcome %0.1f%% (%m)",
               pairing_cover.cp_outcome.get_coverage());
      $display("cover: cg_pairing.cp_trigger %0.1f%% (%m)",
               pairing_cover.cp_trigger.get_coverage());
      $display("cover: cg_pairing.x_outcome_trigger %0.1f%% (%m)",
               pairing_cover.x_outcome_trigger.get_coverage());
    end
  end
`endif

endmodule

bind pgn_cmd_window tb_cover_window u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .form(form),
    .valid(valid),
    .input_done(input_done),
    .partner_found(partner_found),
    .partner_first(partner_found && (partner_graph.graph.num_slots < largest_graph.graph.num_slots))
);
