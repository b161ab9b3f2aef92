// Slot fetch checker

module pgn_edge_slot_fetch_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    active,
    input logic                    done,
    input logic                    response_ok,
    input logic                    response_end,
    input logic [CACHE_WORD_W-1:0] rsp_word,
    input logic [CACHE_WORD_W-1:0] offset,
    input logic [             2:0] words,
    input logic [SLOT_COUNT_W-1:0] outstanding,
    input logic                    issue,
    input logic                    response_owner_valid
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
  )) response_end |-> (outstanding != '0) || issue);

  // Responses come only during a fetch, for a present slot
  a_response_active :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response_end |-> active && response_owner_valid);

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
    .response_owner_valid(slot_present[table_q][response_slot])
);
