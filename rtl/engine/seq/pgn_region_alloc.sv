// Feature region allocator

module pgn_region_alloc
  import pgn_pkg::*;
#(
    localparam int unsigned Units = FEAT_WORDS / MAX_NODES,
    localparam int unsigned UnitWidth = $clog2(Units)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // Region of wpn units, placed at a multiple of its own size
    input  logic                 alloc,
    input  logic [          2:0] alloc_wpn,
    output logic [          7:0] available,
    output logic [UnitWidth-1:0] first_unit   [8],
    // Units released this cycle
    input  logic [    Units-1:0] release_units,
    output logic [    Units-1:0] busy_units
);

  logic [Units-1:0] claim;

  // First free place for each region size
  always_comb begin
    available  = '0;
    first_unit = '{default: '0};
    for (int unsigned wpn = 1; wpn <= MAX_WPN; wpn++) begin
      logic found;
      found = 1'b0;
      first_unit[wpn] = '0;
      for (int unsigned place = 0; place + wpn <= Units; place += wpn) begin
        logic [Units-1:0] span;
        span = ((Units'(1) << wpn) - 1'b1) << place;
        if (!found && ((busy_units & span) == '0)) begin
          found = 1'b1;
          first_unit[wpn] = UnitWidth'(place);
        end
      end
      available[wpn] = found;
    end
  end

  // Units of the region taken now
  always_comb begin
    claim = '0;
    for (int unsigned wpn = 1; wpn <= MAX_WPN; wpn++) begin
      if (alloc && (alloc_wpn == 3'(wpn))) begin
        claim = ((Units'(1) << wpn) - 1'b1) << first_unit[wpn];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_units <= '0;
    end else begin
      busy_units <= (busy_units & ~release_units) | claim;
    end
  end

endmodule
