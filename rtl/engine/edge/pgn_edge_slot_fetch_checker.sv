// Slot fetch checker

module pgn_edge_slot_fetch_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         start,
    input logic                                         active,
    input logic                                         done,
    input logic                                         response_ok,
    input logic                                         response_end,
    input logic [   CACHE_WORD_W-1:0]                   rsp_word,
    input logic [   CACHE_WORD_W-1:0]                   offset,
    input logic [                2:0]                   words,
    input logic [GRAPHS_PER_WAVE-1:0][SLOT_COUNT_W-1:0] outstanding,
    input logic                                         issue,
    input logic                                         issue_owner,
    input logic                                         response_owner,
    input logic                                         response_owner_valid,
    input logic [GRAPHS_PER_WAVE-1:0]                   drop,
    input logic [GRAPHS_PER_WAVE-1:0]                   issue_dropped,
    input logic [GRAPHS_PER_WAVE-1:0]                   error,
    input logic                                         all_clear,
    input logic                                         abandoned,
    input logic                                         kill_request,
    input logic                                         kill_ack
);

  // A fetch starts only when the last one is done
  a_start_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) start |-> !active);

  a_done_single :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) done |=> !done);

  // Response words lie in the layer's window
  a_word_in_window :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response_ok |-> (rsp_word >= offset) && (32'(rsp_word - offset) < 32'(words)));

  // Responses never outnumber requests
  a_no_underflow :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response_end |-> (outstanding[response_owner] != '0) ||
      (issue && (issue_owner == response_owner)));

  // Responses come only during a fetch, for a present slot
  a_response_active :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response_end |-> active && response_owner_valid);

  // A failed lookup faults its graph in the next cycle, whatever else is outstanding
  for (genvar graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin : g_graph
    a_error_at_answer :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) drop[graph] |=> error[graph]);
  end

  // A graph whose lookups were dropped makes no further lookup
  a_dropped_not_issued :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) issue |-> !issue_dropped[issue_owner]);

  // An error is shown only while the fetch runs, up to its done
  a_error_while_active :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (error != '0) |-> active || done);

  // A fetch that dropped lookups asks for its kill only when nothing else is outstanding,
  // and reports done only after the kill
  a_kill_when_clear :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) kill_request |-> all_clear);

  a_done_after_kill :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) done && abandoned |-> $past(
      kill_request && kill_ack
  ));

endmodule

bind pgn_edge_slot_fetch pgn_edge_slot_fetch_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .active(active),
    .done(done),
    .response_ok(response_ok),
    .response_end(response_end),
    .rsp_word(rsp_word),
    .offset(offset),
    .words(words),
    .outstanding(outstanding),
    .issue(issue),
    .issue_owner(issue_owner),
    .response_owner(response_owner),
    .response_owner_valid(slot_present[table_q][response_slot]),
    .drop(drop),
    .issue_dropped(dropped[table_q]),
    .error(error),
    .all_clear(all_clear),
    .abandoned(abandoned),
    .kill_request(kill_request),
    .kill_ack(kill_ack)
);
