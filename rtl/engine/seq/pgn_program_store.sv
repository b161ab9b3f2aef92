// Program store

module pgn_program_store
  import pgn_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
           pgn_job_if.listener                                   job,
    // Header fields of each slot
    output logic               [PROGRAM_SLOTS-1:0][  PASS_W-1:0] num_passes,
    output logic               [PROGRAM_SLOTS-1:0][  REGION_W:0] num_regions,
    output logic               [PROGRAM_SLOTS-1:0][         2:0] region_wpn,
    output logic               [PROGRAM_SLOTS-1:0]               out_graph,
    output logic               [PROGRAM_SLOTS-1:0][REGION_W-1:0] out_region,
    output logic               [PROGRAM_SLOTS-1:0][         7:0] out_width,
    output logic               [PROGRAM_SLOTS-1:0][   LAYER_W:0] num_layers,
    // Pass words, read two cycles after acceptance
    input  logic                                                 read_valid,
    output logic                                                 read_ready,
    input  logic                                                 read_slot,
    input  logic               [       PASS_W-1:0]               read_pass,
    output logic                                                 pass_valid,
    output pass_t                                                pass_word
);

  localparam int unsigned StoreWords = PROGRAM_SLOTS * (MAX_PASSES + 1);
  localparam int unsigned StoreAddrWidth = $clog2(StoreWords);
  localparam int unsigned IndexWidth = $clog2(MAX_PASSES + 1);

  logic                                 program_write;
  logic                                 header_write;
  // Magic, version and the layer entries are checked and used by the command processor
  /* verilator lint_off UNUSEDSIGNAL */
  program_header_t                      header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 ram_en;
  logic                                 ram_we;
  logic            [StoreAddrWidth-1:0] ram_addr;
  logic            [        WORD_W-1:0] ram_rdata;
  logic            [               1:0] read_pipe;

  // Words 0 to 31 of each slot are the program, the rest belong to the edge processor
  assign program_write = job.load_valid && (job.load_index < JOB_WORD_W'(MAX_PASSES + 1));
  assign header_write = job.load_valid && (job.load_index == '0);
  assign header = program_header_t'(job.load_data);

  // Latch the header fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      num_passes  <= '{default: PASS_W'(1)};
      num_regions <= '{default: (REGION_W + 1)'(2)};
      region_wpn  <= '{default: 3'd1};
      out_graph   <= '0;
      out_region  <= '0;
      out_width   <= '{default: 8'd1};
      num_layers  <= '{default: (LAYER_W + 1)'(1)};
    end else if (header_write) begin
      num_passes[job.load_slot]  <= header.num_passes[PASS_W-1:0];
      num_regions[job.load_slot] <= header.num_regions[REGION_W:0];
      region_wpn[job.load_slot]  <= header.region_wpn[2:0];
      out_graph[job.load_slot]   <= (header.out_kind == OUT_GRAPH);
      out_region[job.load_slot]  <= header.out_region[REGION_W-1:0];
      out_width[job.load_slot]   <= header.out_width;
      num_layers[job.load_slot]  <= header.num_layers[LAYER_W:0];
    end
  end

  // The broadcast never waits, so a pass read gives way to it
  assign read_ready = read_valid && !program_write;
  assign ram_en = program_write || read_valid;
  assign ram_we = program_write;
  always_comb begin
    if (program_write) begin
      ram_addr = {job.load_slot, job.load_index[IndexWidth-1:0]};
    end else begin
      ram_addr = {read_slot, read_pass + 1'b1};
    end
  end

  pgn_ram_sp #(
      .WORDS(StoreWords),
      .WIDTH(WORD_W),
      .OUTPUT_REG(1'b1)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(job.load_data),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[0], read_ready};
    end
  end

  assign pass_valid = read_pipe[1];
  assign pass_word  = pass_t'(ram_rdata);

endmodule
