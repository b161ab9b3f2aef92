// Scatter staging buffer

module pgn_scatter_stage
  import pgn_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
           pgn_stage_if.buffer                 wr,
    input  logic                               release_slot,
    output logic               [CHUNK_IDX_W:0] complete,
           pgn_fbuf_if.memory                  src_rd,
           pgn_fbuf_if.memory                  dst_rd
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Latency = 2;

  // Groups released by the scatter in this pass
  logic [CHUNK_IDX_W:0]              released;
  logic                              write;
  logic                              write_slot;
  logic                              slot_free;

  // One RAM per slot and piece kind, so the walker, the loader and the GEMM never meet
  logic [    Slots-1:0]              src_en;
  logic [    Slots-1:0]              dst_en;
  logic [    Slots-1:0][CHUNK_W-1:0] src_rdata;
  logic [    Slots-1:0][CHUNK_W-1:0] dst_rdata;
  logic [  Latency-1:0]              src_line;
  logic [  Latency-1:0]              dst_line;
  logic                              src_slot_read;
  logic                              dst_slot_read;
  logic [  CHUNK_W-1:0]              src_data;
  logic [  CHUNK_W-1:0]              dst_data;

  // Count complete and released groups
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      complete <= '0;
      released <= '0;
    end else begin
      complete <= complete + (CHUNK_IDX_W + 1)'(write && wr.wr_last);
      released <= released + (CHUNK_IDX_W + 1)'(release_slot);
    end
  end

  // Group g + 2 may overwrite slot g mod 2 only after the scatter released chunk g
  assign slot_free = ({1'b0, wr.wr_chunk} < released + (CHUNK_IDX_W + 1)'(Slots));
  assign wr.wr_ready = rst_n && slot_free;
  assign write = wr.wr_valid && wr.wr_ready;
  assign write_slot = wr.wr_chunk[0];

  // Reads are always taken, since a slot is read only while it is complete
  assign src_rd.req_ready = rst_n;
  assign dst_rd.req_ready = rst_n;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic write_here;

    assign write_here = write && (write_slot == 1'(slot));
    assign src_en[slot] = write_here || (src_rd.req_valid && (src_rd.req_addr[NODE_W] == 1'(slot)));
    assign dst_en[slot] = write_here || (dst_rd.req_valid && (dst_rd.req_addr[NODE_W] == 1'(slot)));

    pgn_ram_sp #(
        .WORDS(MAX_NODES),
        .WIDTH(CHUNK_W)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .en(src_en[slot]),
        .we(write_here),
        .addr(write_here ? wr.wr_node : src_rd.req_addr[NODE_W-1:0]),
        .wdata(wr.wr_data),
        .rdata(src_rdata[slot])
    );

    pgn_ram_sp #(
        .WORDS(MAX_NODES),
        .WIDTH(CHUNK_W)
    ) u_dst (
        .clk(clk),
        .rst_n(rst_n),
        .en(dst_en[slot]),
        .we(write_here),
        .addr(write_here ? wr.wr_node : dst_rd.req_addr[NODE_W-1:0]),
        .wdata(wr.wr_data),
        .rdata(dst_rdata[slot])
    );
  end

  // Register the RAM output, two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_line <= '0;
      dst_line <= '0;
    end else begin
      src_line <= {src_line[0], src_rd.req_valid};
      dst_line <= {dst_line[0], dst_rd.req_valid};
    end
  end

  always_ff @(posedge clk) begin
    src_slot_read <= src_rd.req_addr[NODE_W];
    dst_slot_read <= dst_rd.req_addr[NODE_W];
    if (src_line[0]) src_data <= src_rdata[src_slot_read];
    if (dst_line[0]) dst_data <= dst_rdata[dst_slot_read];
  end

  assign src_rd.rsp_valid = src_line[1];
  assign src_rd.rsp_data  = {src_data, src_data};
  assign dst_rd.rsp_valid = dst_line[1];
  assign dst_rd.rsp_data  = {dst_data, dst_data};

endmodule
