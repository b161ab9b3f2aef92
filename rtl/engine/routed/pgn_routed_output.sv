// Routed block result writer

module pgn_routed_output
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS     = NUM_MPUS,
    localparam int unsigned MpuWidth = $clog2(MPUS)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic              [         MPUS-1:0] in_valid,
    output logic              [         MPUS-1:0] in_ready,
    input  out_entry_t        [         MPUS-1:0] in_data,
           pgn_fbuf_if.client                     out_wr,
           pgn_fbuf_if.client                     gvec_wr,
    output logic                                  scalar_valid,
    input  logic                                  scalar_ready,
    output logic              [  CHUNK_IDX_W-1:0] scalar_chunk,
    output logic              [       NODE_W-1:0] scalar_node,
    output logic              [SCALAR_WORD_W-1:0] scalar_word,
    // Result chunks taken by the feature memory
    output logic                                  chunk_write,
    output logic              [  CHUNK_IDX_W-1:0] chunk_write_index
);

  logic       [    MPUS-1:0] request;
  logic       [    MPUS-1:0] grant;
  logic                      grant_valid;
  logic       [MpuWidth-1:0] grant_index;
  logic                      waiting;
  // The parity of an entry is counted inside its MPU
  /* verilator lint_off UNUSEDSIGNAL */
  out_entry_t                entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      present;
  logic                      accept;

  // A result that writes a scalar word waits for room in the scalar queue
  always_comb begin
    for (int unit = 0; unit < MPUS; unit++) begin
      request[unit] = in_valid[unit] && (scalar_ready || !in_data[unit].scw || in_data[unit].pool);
    end
  end

  // Keep the grant while the memory has not taken the write
  pgn_rr_arb #(
      .N(MPUS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .hold(waiting),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign entry = in_data[grant_index];
  assign present = grant_valid;
  assign accept = present && (entry.pool ? gvec_wr.req_ready : out_wr.req_ready);
  assign in_ready = accept ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= present && !accept;
    end
  end

  // Chunk writes place the chunk in both halves and enable one
  assign out_wr.req_valid = present && !entry.pool;
  assign out_wr.req_write = 1'b1;
  assign out_wr.req_addr = entry.addr;
  assign out_wr.req_half = entry.chunk[0] ? 2'b10 : 2'b01;
  assign out_wr.req_wdata = {entry.data, entry.data};

  assign gvec_wr.req_valid = present && entry.pool;
  assign gvec_wr.req_write = 1'b1;
  assign gvec_wr.req_addr = entry.addr;
  assign gvec_wr.req_half = entry.chunk[0] ? 2'b10 : 2'b01;
  assign gvec_wr.req_wdata = {entry.data, entry.data};

  assign chunk_write = accept && !entry.pool;
  assign chunk_write_index = entry.chunk;

  assign scalar_valid = accept && entry.scw && !entry.pool;
  assign scalar_chunk = entry.chunk;
  assign scalar_node = entry.node;
  assign scalar_word = entry.scalar;

endmodule
