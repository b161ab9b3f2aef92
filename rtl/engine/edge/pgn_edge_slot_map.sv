// Edge code checks and slot map

module pgn_edge_slot_map
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               start,
    input  logic                                               cancel,
    input  logic                                               load_buf,
    input  load_graph_t [  GRAPHS_PER_WAVE-1:0]                graphs,
    input  logic        [  GRAPHS_PER_WAVE-1:0][MAX_SLOTS-1:0] range_mask,
    input  logic        [EDGE_ATTR_COUNT_W-1:0]                edge_attr_count,
    input  logic        [       EDGE_ATTRS-1:0][   CODE_W-1:0] edge_vocab,
    input  logic        [  GRAPHS_PER_WAVE-1:0]                stream_faulted,
    input  logic                                               fault_clear,
    input  logic        [  GRAPHS_PER_WAVE-1:0]                clear_graphs,
    input  logic                                               edge_valid,
    input  edge_item_t                                         edge_item,
    output fault_t                                             fault,
    output logic                                               apply_valid,
    output table_edge_t                                        apply_edge,
    output logic        [                  1:0][MAX_SLOTS-1:0] slot_present,
    output logic        [                  1:0][MAX_SLOTS-1:0] slot_owner,
    input  logic                                               fetch_buf,
    input  logic        [           SLOT_W-1:0]                fetch_slot,
    output logic        [       EDGE_ATTRS-1:0][   CODE_W-1:0] fetch_codes,
    output logic                                               busy
);

  typedef logic [EDGE_ATTRS-1:0][CODE_W-1:0] codes_t;

  // Item in the lookup stage, its codes kept apart
  typedef struct packed {
    item_e             kind;
    logic              graph;
    logic [EDGE_W-1:0] edge_index;
    logic [NODE_W-1:0] source;
    logic [NODE_W-1:0] destination;
    err_code_e         code;
    logic [31:0]       detail;
  } lookup_t;

  // Slots in use of each graph
  logic       [GRAPHS_PER_WAVE-1:0][SLOT_COUNT_W-1:0] used;

  // Combinations of each buffer's slots
  codes_t                                             slot_codes   [2][MAX_SLOTS];

  // Stage 1: item in
  logic                                               check_valid;
  edge_item_t                                         check_item;
  logic                                               check_bad;
  codes_t                                             check_codes;

  // Stage 2: slot lookup
  logic                                               lookup_valid;
  lookup_t                                            lookup_item;
  logic                                               lookup_bad;
  codes_t                                             lookup_codes;
  logic       [      MAX_SLOTS-1:0]                   match;
  logic                                               hit;
  logic       [         SLOT_W-1:0]                   hit_slot;
  logic       [         SLOT_W-1:0]                   new_slot;
  logic                                               overflow;
  logic                                               lookup_graph;
  logic                                               lookup_live;
  logic                                               allocate;
  logic       [      MAX_SLOTS-1:0]                   clear_mask;

  // Stage 1: attribute codes against their vocabularies, unused codes cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= edge_valid && !start && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (edge_valid) begin
      check_item <= edge_item;
    end
  end

  always_comb begin
    check_bad   = 1'b0;
    check_codes = '0;
    for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
      if (EDGE_ATTR_COUNT_W'(attr) < edge_attr_count) begin
        check_codes[attr] = check_item.codes[attr];
        if (check_item.codes[attr] >= edge_vocab[attr]) begin
          check_bad = 1'b1;
        end
      end
    end
  end

  // Stage 2: compare against the graph's slots in parallel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= check_valid && !start && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      lookup_item.kind        <= check_item.kind;
      lookup_item.graph       <= check_item.graph;
      lookup_item.edge_index  <= check_item.edge_index;
      lookup_item.source      <= check_item.source;
      lookup_item.destination <= check_item.destination;
      lookup_item.code        <= check_item.code;
      lookup_item.detail      <= check_item.detail;
      lookup_bad              <= check_bad;
      lookup_codes            <= check_codes;
    end
  end

  assign lookup_graph = lookup_item.graph;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      match[slot] = slot_present[load_buf][slot] && range_mask[lookup_graph][slot] &&
          (slot_codes[load_buf][slot] == lookup_codes);
    end
  end

  always_comb begin
    hit_slot = '0;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      hit_slot |= match[slot] ? SLOT_W'(slot) : '0;
    end
  end

  assign hit = (match != '0);
  assign new_slot = graphs[lookup_graph].slot_base + SLOT_W'(used[lookup_graph]);
  assign overflow = (used[lookup_graph] == graphs[lookup_graph].num_slots);
  assign lookup_live = lookup_valid && (lookup_item.kind == ITEM_EDGE) &&
      !stream_faulted[lookup_graph];
  assign allocate = lookup_live && !lookup_bad && !hit && !overflow;

  // Report the first failure of the item, in stream order
  always_comb begin
    fault        = '0;
    fault.graph  = lookup_graph;
    fault.detail = 32'(lookup_item.edge_index);
    if (lookup_valid && !stream_faulted[lookup_graph]) begin
      if (lookup_item.kind == ITEM_ERROR) begin
        fault.valid  = 1'b1;
        fault.code   = lookup_item.code;
        fault.detail = lookup_item.detail;
      end else if (lookup_item.kind == ITEM_EDGE && lookup_bad) begin
        fault.valid = 1'b1;
        fault.code  = ERR_EDGE_CODE;
      end else if (lookup_item.kind == ITEM_EDGE && !hit && overflow) begin
        fault.valid = 1'b1;
        fault.code  = ERR_SLOT_OVERFLOW;
      end
    end
  end

  // Slots of the graphs that failed
  always_comb begin
    clear_mask = '0;
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      if (clear_graphs[graph]) begin
        clear_mask |= range_mask[graph];
      end
    end
  end

  // Slot table of the buffer being built
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_present <= '0;
      slot_owner   <= '0;
      used         <= '0;
    end else if (start) begin
      slot_present[load_buf] <= '0;
      used                   <= '0;
    end else begin
      if (allocate) begin
        slot_present[load_buf][new_slot] <= 1'b1;
        slot_owner[load_buf][new_slot]   <= lookup_graph;
        used[lookup_graph]               <= used[lookup_graph] + 1'b1;
      end
      if (fault_clear) begin
        slot_present[load_buf] <= slot_present[load_buf] & ~clear_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      slot_codes[load_buf][new_slot] <= lookup_codes;
    end
  end

  // Stage 3: edge or end of graph into the tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= !start && !cancel && lookup_valid && ((lookup_item.kind == ITEM_END) ||
          (lookup_live && !lookup_bad && (hit || !overflow)));
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      apply_edge.last        <= (lookup_item.kind == ITEM_END);
      apply_edge.source      <= graphs[lookup_graph].node_base + lookup_item.source;
      apply_edge.destination <= graphs[lookup_graph].node_base + lookup_item.destination;
      apply_edge.slot        <= hit ? hit_slot : new_slot;
    end
  end

  // Combination of a slot for the slot fetch
  assign fetch_codes = slot_codes[fetch_buf][fetch_slot];

  assign busy = check_valid || lookup_valid || apply_valid;

endmodule
