// Host interface netlist reset from X

`timescale 1ns / 1ps

module tb_gate_reset_host_if;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Outputs
  logic awready, wready, bvalid, arready, rvalid, irq;
  logic [1:0] bresp, rresp;
  logic [31:0] rdata;
  logic [19:0] wdog_mem_term;
  logic cmd_enable, cmd_errlog_ready;
  logic [95:0] cmd_ring_base;
  logic [33:0] cmd_ring_size;
  logic [31:0] cmd_ring_head, cmd_ring_tail;
  logic [47:0] cmd_cq_base;
  logic [16:0] cmd_cq_size;
  logic [15:0] cmd_cq_prod, cmd_cq_cons;

  pgn_host_if dut (
      .clk,
      .rst_n,
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(1'b0),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(1'b0),
      .irq,
      .wdog_mem_term,
      .perf_add('0),
      .\cmd.enable (cmd_enable),
      .\cmd.ring_base (cmd_ring_base),
      .\cmd.ring_size (cmd_ring_size),
      .\cmd.ring_head (cmd_ring_head),
      .\cmd.ring_tail (cmd_ring_tail),
      .\cmd.ring_advance ('0),
      .\cmd.cq_base (cmd_cq_base),
      .\cmd.cq_size (cmd_cq_size),
      .\cmd.cq_prod (cmd_cq_prod),
      .\cmd.cq_cons (cmd_cq_cons),
      .\cmd.cq_push (1'b0),
      .\cmd.errlog_valid (1'b0),
      .\cmd.errlog_ready (cmd_errlog_ready),
      .\cmd.errlog ('0),
      .\cmd.busy (1'b0),
      .\cmd.generation ('0),
      .\cmd.epoch ('0),
      .\cmd.graph_event (1'b0),
      .\cmd.job_event (1'b0)
  );

  always #1.25 clk = ~clk;

  // Name every output that must be known after reset
  function automatic int unsigned unknown_outputs();
    int unsigned count = 0;
    logic [31:0] controls;
    controls = {awready, wready, bvalid, arready, rvalid, irq, bresp, rresp, cmd_enable,
                cmd_errlog_ready};
    if ($isunknown(controls)) begin
      $display("gate-reset: unknown control output %b", controls);
      count++;
    end
    if ($isunknown({wdog_mem_term, cmd_ring_base, cmd_ring_size, cmd_ring_head, cmd_ring_tail,
                    cmd_cq_base, cmd_cq_size, cmd_cq_prod, cmd_cq_cons})) begin
      $display("gate-reset: unknown register output");
      count++;
    end
    return count;
  endfunction

  initial begin
    automatic int unsigned errors = 0;

    // Hold reset with the clock running
    $display("gate-reset: reset for %0d cycles from X", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #0.2 rst_n = 1'b1;

    // Check the outputs after each edge
    repeat (CheckCycles) begin
      @(negedge clk);
      errors += unknown_outputs();
    end
    if (errors != 0) begin
      $error("gate-reset: FAIL, %0d checks saw unknown outputs", errors);
    end else begin
      $display("gate-reset: PASS, every control and register output known for %0d cycles",
               CheckCycles);
    end
    $finish;
  end

endmodule
