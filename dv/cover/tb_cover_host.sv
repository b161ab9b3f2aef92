// Host interface cover points

module tb_cover_host
  import pgn_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        coal_fire,
    input logic [31:0] coal_pending,
    input logic [31:0] coal_elapsed,
    input logic [31:0] coal_count,
    input logic [31:0] coal_timer,
    input logic [ 1:0] ring_advance,
    input logic [16:0] cq_size,
    input logic [15:0] cq_prod,
    input logic [15:0] cq_cons
);

  typedef enum int {
    FIRE_COUNT,
    FIRE_TIMER,
    FIRE_BOTH
  } fire_e;

  typedef enum int {
    RING_JOB_0,
    RING_JOB_1,
    RING_COMPLETION_FULL
  } ring_e;

  covergroup cg_irq_coalescing with function sample (fire_e reason);
    cp_reason: coverpoint reason {
      bins by_count = {FIRE_COUNT};
      bins by_timer = {FIRE_TIMER};
      bins count_and_timer = {FIRE_BOTH};
    }
  endgroup

  covergroup cg_rings with function sample (ring_e ring);
    cp_ring: coverpoint ring {
      bins job_ring_0 = {RING_JOB_0};
      bins job_ring_1 = {RING_JOB_1};
      bins completion_ring_full = {RING_COMPLETION_FULL};
    }
  endgroup

  cg_irq_coalescing coalescing_cover = new;
  cg_rings          ring_cover = new;

  logic             by_count;
  logic             by_timer;
  logic             cq_full;
  logic             cq_full_seen;

  assign by_count = coal_pending >= coal_count;
  assign by_timer = coal_elapsed >= coal_timer;
  assign cq_full  = (cq_size != '0) && (17'((32'(cq_prod) + 1) % 32'(cq_size)) == 17'(cq_cons));

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_full_seen <= 1'b0;
    end else begin
      // Sample the reason of each batch
      if (coal_fire && by_count && !by_timer) coalescing_cover.sample(FIRE_COUNT);
      if (coal_fire && by_timer && !by_count) coalescing_cover.sample(FIRE_TIMER);
      if (coal_fire && by_timer && by_count) coalescing_cover.sample(FIRE_BOTH);

      // Sample jobs taken from each ring and a full completion ring
      if (ring_advance[0]) ring_cover.sample(RING_JOB_0);
      if (ring_advance[1]) ring_cover.sample(RING_JOB_1);
      if (cq_full && !cq_full_seen) ring_cover.sample(RING_COMPLETION_FULL);
      cq_full_seen <= cq_full;
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_irq_coalescing.cp_reason %0.1f%% (%m)",
               coalescing_cover.cp_reason.get_coverage());
      $display("cover: cg_rings.cp_ring %0.1f%% (%m)", ring_cover.cp_ring.get_coverage());
    end
  end
`endif

endmodule

bind pgn_host_if tb_cover_host u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .coal_fire(coal_fire),
    .coal_pending(coal_pending),
    .coal_elapsed(coal_elapsed),
    .coal_count(irq_coal_count),
    .coal_timer(irq_coal_timer),
    .ring_advance(cmd.ring_advance),
    .cq_size(cmd.cq_size),
    .cq_prod(cmd.cq_prod),
    .cq_cons(cmd.cq_cons)
);
