// Constant vectors of a pass

module pgn_routed_const
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                                                                 start,
    input  logic                                                                 fetch,
    input  logic               [     TILE_W-1:0]                                 tile,
    output logic                                                                 ready,
           pgn_wtile_if.engine                                                   wconst,
    input  logic                                                                 load_valid,
    input  logic                                                                 load_parity,
    input  logic               [CHUNK_IDX_W-1:0]                                 load_chunk,
    output logic               [            1:0][CONST_VECTORS-1:0][CHUNK_W-1:0] consts
);

  localparam int unsigned WordsPerVector = NUM_TREES / CONST_VECTORS;

  typedef enum logic [1:0] {
    CONST_IDLE,
    CONST_REQUEST,
    CONST_WAIT
  } const_state_e;

  const_state_e                             state;
  logic                                     zero;
  logic         [NUM_TREES-1:0][WORD_W-1:0] store;
  logic         [   TILE_W-1:0]             requested;

  // Fetch the tile once per pass, or use zeros
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CONST_IDLE;
      ready <= 1'b0;
      zero  <= 1'b1;
    end else if (start) begin
      state <= fetch ? CONST_REQUEST : CONST_IDLE;
      ready <= !fetch;
      zero  <= !fetch;
    end else begin
      case (state)
        CONST_REQUEST: begin
          if (wconst.req_ready) begin
            state <= CONST_WAIT;
          end
        end
        CONST_WAIT: begin
          if (wconst.rsp_valid) begin
            state <= CONST_IDLE;
            ready <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      requested <= tile;
    end
    if ((state == CONST_WAIT) && wconst.rsp_valid) begin
      store <= wconst.rsp_data;
    end
  end

  assign wconst.req_valid = (state == CONST_REQUEST);
  assign wconst.req_tile  = requested;

  // Chunk g of vector j lies in word 4j + g/2, half g mod 2
  always_ff @(posedge clk) begin
    if (load_valid) begin
      for (int vector = 0; vector < CONST_VECTORS; vector++) begin
        if (zero) begin
          consts[load_parity][vector] <= '0;
        end else begin
          consts[load_parity][vector] <= load_chunk[0] ?
              store[vector*WordsPerVector+int'(load_chunk[CHUNK_IDX_W-1:1])][WORD_W-1:CHUNK_W] :
              store[vector*WordsPerVector+int'(load_chunk[CHUNK_IDX_W-1:1])][CHUNK_W-1:0];
        end
      end
    end
  end

endmodule
