// Scalar table

module pgn_scalar_table
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     table_buf,
    input  logic                     init_valid,
    input  logic                     init_buf,
    input  logic [       NODE_W-1:0] init_node,
    input  logic [SCALAR_WORD_W-1:0] init_word,
    output logic                     busy,
    input  logic                     src_read,
    input  logic [  CHUNK_IDX_W-1:0] src_chunk,
    input  logic [       NODE_W-1:0] src_node,
    output logic [SCALAR_WORD_W-1:0] src_word,
    input  logic                     dst_read,
    input  logic [  CHUNK_IDX_W-1:0] dst_chunk,
    input  logic [       NODE_W-1:0] dst_node,
    output logic [SCALAR_WORD_W-1:0] dst_word,
    output logic [       DATA_W-1:0] dst_inv,
    input  logic                     write_valid,
    output logic                     write_ready,
    input  logic [  CHUNK_IDX_W-1:0] write_chunk,
    input  logic [       NODE_W-1:0] write_node,
    input  logic [SCALAR_WORD_W-1:0] write_word,
    output logic                     idle
);

  localparam int unsigned Words = 2 * MAX_NODES;
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned InvIndex = 1;

  typedef struct packed {
    logic                     buffer;
    logic [CHUNK_IDX_W-1:0]   chunk;
    logic [NODE_W-1:0]        node;
    logic [SCALAR_WORD_W-1:0] word;
  } write_t;

  // Writes queued until their chunk's RAM is free
  logic                                                    queued_valid;
  write_t                                                  queued;
  logic                                                    queued_pop;

  // Chunk RAMs
  logic   [ MAX_CHUNKS-1:0]                                ram_en;
  logic   [ MAX_CHUNKS-1:0]                                ram_we;
  logic   [ MAX_CHUNKS-1:0][    AddrWidth-1:0]             ram_addr;
  logic   [ MAX_CHUNKS-1:0][SCALAR_WORD_W-1:0]             ram_wdata;
  logic   [ MAX_CHUNKS-1:0][SCALAR_WORD_W-1:0]             ram_rdata;
  logic   [ MAX_CHUNKS-1:0]                                write_here;
  logic   [CHUNK_IDX_W-1:0]                                src_chunk_read;
  logic   [CHUNK_IDX_W-1:0]                                dst_chunk_read;

  // Inverse degree of each node, kept as loaded so that SCW never changes it
  logic   [            1:0][    MAX_NODES-1:0][DATA_W-1:0] inv_store;
  logic   [     DATA_W-1:0]                                inv_read;

  assign busy = init_valid;
  assign idle = !queued_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WriteDepth)
  ) u_writes (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(write_valid),
      .in_ready(write_ready),
      .in_data({table_buf, write_chunk, write_node, write_word}),
      .out_valid(queued_valid),
      .out_ready(queued_pop),
      .out_data(queued),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Initial words go to every chunk, then reads, then queued writes
  always_comb begin
    for (int chunk = 0; chunk < MAX_CHUNKS; chunk++) begin
      write_here[chunk] = queued_valid && (queued.chunk == CHUNK_IDX_W'(chunk)) && !init_valid &&
          !(src_read && (src_chunk == CHUNK_IDX_W'(chunk))) &&
          !(dst_read && (dst_chunk == CHUNK_IDX_W'(chunk)));
      ram_en[chunk] = init_valid || write_here[chunk] ||
          (src_read && (src_chunk == CHUNK_IDX_W'(chunk))) ||
          (dst_read && (dst_chunk == CHUNK_IDX_W'(chunk)));
      ram_we[chunk] = init_valid || write_here[chunk];
      ram_wdata[chunk] = init_valid ? init_word : queued.word;
      if (init_valid) begin
        ram_addr[chunk] = {init_buf, init_node};
      end else if (src_read && (src_chunk == CHUNK_IDX_W'(chunk))) begin
        ram_addr[chunk] = {table_buf, src_node};
      end else if (dst_read && (dst_chunk == CHUNK_IDX_W'(chunk))) begin
        ram_addr[chunk] = {table_buf, dst_node};
      end else begin
        ram_addr[chunk] = {queued.buffer, queued.node};
      end
    end
  end

  assign queued_pop = (write_here != '0);

  for (genvar chunk = 0; chunk < MAX_CHUNKS; chunk++) begin : g_chunk
    pgn_ram_sp #(
        .WORDS(Words),
        .WIDTH(SCALAR_WORD_W)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .en(ram_en[chunk]),
        .we(ram_we[chunk]),
        .addr(ram_addr[chunk]),
        .wdata(ram_wdata[chunk]),
        .rdata(ram_rdata[chunk])
    );
  end

  always_ff @(posedge clk) begin
    if (init_valid) begin
      inv_store[init_buf][init_node] <= init_word[DATA_W*InvIndex+:DATA_W];
    end
  end

  // Register the read data, two cycles after the request
  always_ff @(posedge clk) begin
    src_chunk_read <= src_chunk;
    dst_chunk_read <= dst_chunk;
    inv_read <= inv_store[table_buf][dst_node];
    src_word <= ram_rdata[src_chunk_read];
    dst_word <= ram_rdata[dst_chunk_read];
    dst_inv <= inv_read;
  end

endmodule
