// Table configuration capture

module pgn_edge_job_cfg
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           pgn_job_if.listener job,
    output edge_cfg_t          cfg  [PROGRAM_SLOTS]
);

  localparam logic [JOB_WORD_W-1:0] IndexHeader = '0;
  localparam logic [JOB_WORD_W-1:0] IndexCounts = JOB_WORD_W'(JOB_WORD_TABLE);
  localparam logic [JOB_WORD_W-1:0] IndexNodeLow = JOB_WORD_W'(JOB_WORD_TABLE + 1);
  localparam logic [JOB_WORD_W-1:0] IndexNodeHigh = JOB_WORD_W'(JOB_WORD_TABLE + 2);
  localparam logic [JOB_WORD_W-1:0] IndexEdge = JOB_WORD_W'(JOB_WORD_TABLE + 3);
  localparam int unsigned HalfTables = NODE_ATTRS / 2;

  // Only some fields of the header and of the table configuration are kept
  /* verilator lint_off UNUSEDSIGNAL */
  program_header_t header;
  table_cfg_t      table_view;
  /* verilator lint_on UNUSEDSIGNAL */

  // View the broadcast word at every position of the header and of the table configuration
  assign header     = program_header_t'(job.load_data);
  assign table_view = table_cfg_t'({4{job.load_data}});

  for (genvar slot = 0; slot < PROGRAM_SLOTS; slot++) begin : g_slot
    logic selected;

    assign selected = job.load_valid && (job.load_slot == 1'(slot));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cfg[slot] <= '0;
      end else if (selected) begin
        // Edge windows of every layer
        if (job.load_index == IndexHeader) begin
          for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
            cfg[slot].windows[layer].offset <= header.layers[layer].edge_word_offset;
            cfg[slot].windows[layer].words  <= header.layers[layer].edge_words;
          end
        end

        // Counts and groups
        if (job.load_index == IndexCounts) begin
          cfg[slot].node_attr_count <= table_view.node_attr_count[ATTR_COUNT_W-1:0];
          cfg[slot].edge_attr_count <= table_view.edge_attr_count[EDGE_ATTR_COUNT_W-1:0];
          cfg[slot].group_count     <= table_view.group_count[GROUP_COUNT_W-1:0];
          cfg[slot].node_width      <= table_view.node_width;
          for (int unsigned group = 0; group < NODE_GROUPS; group++) begin
            cfg[slot].groups[group].count <= table_view.groups[group].count;
            cfg[slot].groups[group].attrs <= table_view.groups[group].attrs;
          end
        end

        // Vocabulary sizes
        if (job.load_index == IndexNodeLow) begin
          for (int unsigned attr = 0; attr < HalfTables; attr++) begin
            cfg[slot].node_vocab[attr] <= table_view.node_tables[attr].vocab;
          end
        end
        if (job.load_index == IndexNodeHigh) begin
          for (int unsigned attr = HalfTables; attr < NODE_ATTRS; attr++) begin
            cfg[slot].node_vocab[attr] <= table_view.node_tables[attr].vocab;
          end
        end
        if (job.load_index == IndexEdge) begin
          for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
            cfg[slot].edge_vocab[attr] <= table_view.edge_tables[attr].vocab;
          end
        end
      end
    end
  end

endmodule
