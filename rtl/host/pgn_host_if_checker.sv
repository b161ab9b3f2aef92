// Host interface checker

module pgn_host_if_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic        cq_push,
    input logic        coal_fire,
    input logic [31:0] coal_pending,
    input logic [31:0] coal_elapsed,
    input logic [31:0] irq_coal_timer,
    input logic        completion
);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // Nothing accepted in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_arready);

  // Completion is raised only by a batch that fires
  a_completion_source :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(completion) |-> $past(coal_fire));

  a_fire_sets_completion :
  assert property (@(posedge clk) disable iff (!rst_n) coal_fire |=> completion);

  // An entry always belongs to a batch
  a_push_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |=> coal_pending != '0);

  // A batch never outlives its timer
  a_timer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      coal_pending != '0 && coal_elapsed >= irq_coal_timer |-> coal_fire);

endmodule

bind pgn_host_if pgn_host_if_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .cq_push(cmd.cq_push),
    .coal_fire(coal_fire),
    .coal_pending(coal_pending),
    .coal_elapsed(coal_elapsed),
    .irq_coal_timer(irq_coal_timer),
    .completion(irq_status[IRQ_COMPLETION])
);
