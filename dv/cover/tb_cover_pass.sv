// Pass cover points

module tb_cover_pass
  import pgn_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  setup,
    input logic  early_start,
    input pass_t pass
);

  typedef enum int {
    KIND_BYPASS_BYPASS,
    KIND_GEMM_BYPASS,
    KIND_BYPASS_ROUTED,
    KIND_GEMM_ROUTED
  } kind_e;

  typedef enum int {
    FORM_PLAIN,
    FORM_ACCUMULATING,
    FORM_GRAPH_VECTOR_INPUT,
    FORM_IN_PLACE
  } form_e;

  typedef enum int {
    SEQUENCE_MESSAGE,
    SEQUENCE_UPDATE
  } sequence_e;

  covergroup cg_pass with function sample (kind_e kind, pool_e pool, form_e form, logic early);
    cp_kind: coverpoint kind {
      bins bypass_bypass = {KIND_BYPASS_BYPASS};
      bins gemm_bypass = {KIND_GEMM_BYPASS};
      bins bypass_routed = {KIND_BYPASS_ROUTED};
      bins gemm_routed = {KIND_GEMM_ROUTED};
    }
    cp_pool: coverpoint pool {
      bins none = {POOL_NONE}; bins sum = {POOL_SUM}; bins mean = {POOL_MEAN};
    }
    cp_form: coverpoint form {
      bins plain = {FORM_PLAIN};
      bins accumulating = {FORM_ACCUMULATING};
      bins graph_vector_input = {FORM_GRAPH_VECTOR_INPUT};
      bins in_place = {FORM_IN_PLACE};
    }
    cp_early_gemm: coverpoint early {
      bins after_pass_before = {1'b0}; bins under_pass_before = {1'b1};
    }
  endgroup

  covergroup cg_op with function sample (opcode_e opcode, sequence_e sequence_kind);
    cp_opcode: coverpoint opcode {
      bins nop = {OP_NOP};
      bins add = {OP_ADD};
      bins sub = {OP_SUB};
      bins mul = {OP_MUL};
      bins relu = {OP_RELU};
      bins lrelu = {OP_LRELU};
      bins min = {OP_MIN};
      bins max = {OP_MAX};
      bins bcast = {OP_BCAST};
      bins shr = {OP_SHR};
      bins shl = {OP_SHL};
      bins exp = {OP_EXP};
      bins log = {OP_LOG};
      bins sqrt = {OP_SQRT};
      bins recip = {OP_RECIP};
      bins scw = {OP_SCW};
    }
    cp_sequence: coverpoint sequence_kind {
      bins message = {SEQUENCE_MESSAGE}; bins update = {SEQUENCE_UPDATE};
    }
    x_opcode_sequence: cross cp_opcode, cp_sequence;
  endgroup

  covergroup cg_scaler with function sample (agg_e aggregator, logic [1:0] scaler);
    cp_aggregator: coverpoint aggregator {
      bins sum = {AGG_SUM};
      bins min = {AGG_MIN};
      bins max = {AGG_MAX};
      bins mean = {AGG_MEAN};
      bins std = {AGG_STD};
    }
    cp_scaler: coverpoint scaler {
      bins s0_inv_sqrt_degree = {2'd0};
      bins s1_inv_degree = {2'd1};
      bins s2_log_degree = {2'd2};
      bins s3_degree = {2'd3};
    }
    x_aggregator_scaler: cross cp_aggregator, cp_scaler;
  endgroup

  cg_pass   pass_cover = new;
  cg_op     op_cover = new;
  cg_scaler scaler_cover = new;

  kind_e    kind;
  form_e    form;
  logic     early_seen;

  always_comb begin
    kind = kind_e'({pass.route_en, pass.gemm_en});
    if (pass.gemm_acc) form = FORM_ACCUMULATING;
    else if (pass.gemm_in_gvec) form = FORM_GRAPH_VECTOR_INPUT;
    else if (pass.gemm_en && !pass.route_en && (pass.upd_len != '0) && (pass.pool == POOL_NONE) &&
             (pass.out_region == pass.gemm_out_region))
      form = FORM_IN_PLACE;
    else form = FORM_PLAIN;
  end

  // Scalar values that an op reads
  function automatic void sample_scalers(input op_t op);
    if (op.src_a == OPD_SSC || op.src_a == OPD_DSC || op.src_b == OPD_SSC || op.src_b == OPD_DSC) begin
      scaler_cover.sample(pass.aggregator, op.imm[1:0]);
    end
  endfunction

  // Sample each pass as it is set up, with the ops of its sequences
  always @(posedge clk) begin
    if (!rst_n) begin
      early_seen <= 1'b0;
    end else begin
      if (early_start) early_seen <= 1'b1;
      if (setup) begin
        pass_cover.sample(kind, pass.pool, form, early_seen);
        early_seen <= 1'b0;
        for (int unsigned index = 0; index < MSG_OPS; index++) begin
          if (pass.route_en && index < 32'(pass.msg_len)) begin
            op_cover.sample(pass.msg_ops[index].opcode, SEQUENCE_MESSAGE);
            sample_scalers(pass.msg_ops[index]);
          end
        end
        for (int unsigned index = 0; index < UPD_OPS; index++) begin
          if (index < 32'(pass.upd_len)) begin
            op_cover.sample(pass.upd_ops[index].opcode, SEQUENCE_UPDATE);
            if (pass.route_en) sample_scalers(pass.upd_ops[index]);
          end
        end
      end
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_pass.cp_kind %0.1f%% (%m)", pass_cover.cp_kind.get_coverage());
      $display("cover: cg_pass.cp_pool %0.1f%% (%m)", pass_cover.cp_pool.get_coverage());
      $display("cover: cg_pass.cp_form %0.1f%% (%m)", pass_cover.cp_form.get_coverage());
      $display("cover: cg_pass.cp_early_gemm %0.1f%% (%m)",
               pass_cover.cp_early_gemm.get_coverage());
      $display("cover: cg_op.cp_opcode %0.1f%% (%m)", op_cover.cp_opcode.get_coverage());
      $display("cover: cg_op.cp_sequence %0.1f%% (%m)", op_cover.cp_sequence.get_coverage());
      $display("cover: cg_op.x_opcode_sequence %0.1f%% (%m)",
               op_cover.x_opcode_sequence.get_coverage());
      $display("cover: cg_scaler.cp_aggregator %0.1f%% (%m)",
               scaler_cover.cp_aggregator.get_coverage());
      $display("cover: cg_scaler.cp_scaler %0.1f%% (%m)", scaler_cover.cp_scaler.get_coverage());
      $display("cover: cg_scaler.x_aggregator_scaler %0.1f%% (%m)",
               scaler_cover.x_aggregator_scaler.get_coverage());
    end
  end
`endif

endmodule

bind pgn_seq_compute tb_cover_pass u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .setup(state == COMPUTE_SETUP),
    .early_start(ahead == AHEAD_START),
    .pass(pass)
);
