// Encoding cache table configuration and epoch

module pgn_enc_cache_config
  import pgn_pkg::*;
  import pgn_enc_cache_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load_valid,
    input  logic                             load_slot,
    input  logic         [   JOB_WORD_W-1:0] load_index,
    input  logic         [       WORD_W-1:0] load_data,
    input  logic         [      EPOCH_W-1:0] job_epoch,
    input  logic                             job_epoch_start,
    output cache_table_t [PROGRAM_SLOTS-1:0] tables,
    output logic         [      EPOCH_W-1:0] current_epoch,
    output logic                             epoch_start
);

  localparam int unsigned TableWords = $bits(table_cfg_t) / WORD_W;
  localparam int unsigned TableWordW = $clog2(TableWords);
  localparam int unsigned ByteAddrBits = $clog2(BEAT_BYTES);

  logic                  table_load;
  logic [TableWordW-1:0] table_word;

  // Table words of the job broadcast
  assign table_load = rst_n && load_valid && (32'(load_index) >= JOB_WORD_TABLE) &&
      (32'(load_index) < JOB_WORD_TABLE + TableWords);
  assign table_word = TableWordW'(32'(load_index) - JOB_WORD_TABLE);

  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_slot
    // Reserved fields, vocabularies and counts the cache does not use are kept
    // here and trimmed by synthesis.
    /* verilator lint_off UNUSEDSIGNAL */
    logic       [TableWords-1:0][WORD_W-1:0] words;
    table_cfg_t                              config_view;
    /* verilator lint_on UNUSEDSIGNAL */

    // Capture the slot's words
    always_ff @(posedge clk) begin
      if (table_load && (load_slot == 1'(slot))) begin
        words[table_word] <= load_data;
      end
    end

    assign config_view = table_cfg_t'(words);

    // Pick the fields the fills need, with table bases as beat addresses
    always_comb begin
      for (int unsigned group = 0; group < NODE_GROUPS; group++) begin
        tables[slot].group_count[group] = config_view.groups[group].count;
        tables[slot].group_attrs[group] = config_view.groups[group].attrs;
      end
      tables[slot].node_width      = config_view.node_width;
      tables[slot].edge_row_words  = config_view.edge_row_words;
      tables[slot].edge_attr_count = config_view.edge_attr_count;
      for (int unsigned attr = 0; attr < NODE_ATTRS; attr++) begin
        tables[slot].node_base[attr] = config_view.node_tables[attr].base[AXI_ADDR_W-1:ByteAddrBits];
      end
      for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
        tables[slot].edge_base[attr] = config_view.edge_tables[attr].base[AXI_ADDR_W-1:ByteAddrBits];
      end
    end
  end

  // Epoch of the running job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_epoch <= '0;
    end else if (job_epoch_start) begin
      current_epoch <= job_epoch;
    end
  end

  assign epoch_start = rst_n && job_epoch_start;

endmodule
