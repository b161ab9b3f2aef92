// Feature region allocator checker

module pgn_region_alloc_checker
  import pgn_pkg::*;
#(
    parameter int unsigned UNITS = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             alloc,
    input logic [      2:0] alloc_wpn,
    input logic [      7:0] available,
    input logic [UNITS-1:0] claim,
    input logic [UNITS-1:0] release_units,
    input logic [UNITS-1:0] busy_units
);

  // Allocate only a size that fits somewhere
  a_alloc_fits :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      alloc |-> (alloc_wpn >= 3'd1) && (alloc_wpn <= 3'(MAX_WPN)) && available[alloc_wpn]);

  // Never hand out a busy unit, never release a free one
  a_claim_free :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (claim & busy_units) == '0);

  a_release_busy :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (release_units & ~busy_units) == '0);

  a_claim_not_released :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (claim & release_units) == '0);

endmodule

bind pgn_region_alloc pgn_region_alloc_checker #(
    .UNITS(Units)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_wpn(alloc_wpn),
    .available(available),
    .claim(claim),
    .release_units(release_units),
    .busy_units(busy_units)
);
