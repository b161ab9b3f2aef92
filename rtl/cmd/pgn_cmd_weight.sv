// Weight image scheduler

module pgn_cmd_weight
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted jobs
    input  logic        accept,
    input  logic        accept_slot,
    input  logic        job_valid,
    output logic        job_ready,
    input  weight_job_t job,

    // Program slots still in use
    input logic [PROGRAM_SLOTS-1:0] slot_busy,

    // Weight buffer loads
    output logic                        load_valid,
    input  logic                        load_ready,
    output logic      [BEAT_ADDR_W-1:0] load_addr,
    output logic      [       TILE_W:0] load_tiles,
    output logic      [     TILE_W-1:0] load_base_tile,
    input  logic                        load_done,
    input  axi_resp_e                   load_resp,

    // Image state per slot and layer
    output logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0]             resident,
    output logic [PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0][TILE_W-1:0] image_tile,
    output logic [PROGRAM_SLOTS-1:0]                             failed,
    output logic [PROGRAM_SLOTS-1:0]                             active,
    output logic                                                 finish_pulse,
    output logic                                                 finish_slot,
    output logic                                                 fail_pulse,
    output logic                                                 fail_slot,
    output logic [             31:0]                             fail_detail
);

  typedef enum logic [2:0] {
    WEIGHT_IDLE,
    WEIGHT_SPACE,
    WEIGHT_LAYER,
    WEIGHT_ISSUE,
    WEIGHT_WAIT,
    WEIGHT_FINISH
  } weight_state_e;

  weight_state_e                                        state;
  weight_job_t                                          current;
  logic                                                 slot;
  logic          [       TILE_W-1:0]                    head;
  logic          [       TILE_W-1:0]                    cursor;
  logic          [        LAYER_W:0]                    layer;
  logic          [PROGRAM_SLOTS-1:0][TOTAL_TILES_W-1:0] slot_tiles;
  layer_t                                               layer_entry;
  logic          [  TOTAL_TILES_W:0]                    shared_tiles;

  assign job_ready = (state == WEIGHT_IDLE);
  assign layer_entry = current.layers[layer[LAYER_W-1:0]];

  // The previous job keeps its images while any of its waves is in an engine. The other slot
  // holds that job until it frees, and the next job can enter it only some cycles after this
  // scheduler has seen it free, so the wait below never mistakes the next job for the previous.
  assign shared_tiles = (TOTAL_TILES_W + 1)'(slot_tiles[!slot]) +
      (TOTAL_TILES_W + 1)'(current.total_tiles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= WEIGHT_IDLE;
      slot         <= 1'b0;
      head         <= '0;
      cursor       <= '0;
      layer        <= '0;
      slot_tiles   <= '0;
      resident     <= '0;
      failed       <= '0;
      active       <= '0;
      load_valid   <= 1'b0;
      fail_pulse   <= 1'b0;
      fail_slot    <= 1'b0;
      fail_detail  <= '0;
      finish_pulse <= 1'b0;
      finish_slot  <= 1'b0;
    end else begin
      fail_pulse   <= 1'b0;
      finish_pulse <= 1'b0;

      // A new job in a slot starts with nothing resident
      if (accept) begin
        resident[accept_slot] <= '0;
        failed[accept_slot]   <= 1'b0;
        active[accept_slot]   <= 1'b1;
      end

      case (state)
        WEIGHT_IDLE: begin
          if (job_valid) begin
            slot <= job.prog_slot;
            cursor <= head;
            head <= head + TILE_W'(job.total_tiles);
            layer <= '0;
            slot_tiles[job.prog_slot] <= job.total_tiles;
            state <= WEIGHT_SPACE;
          end
        end

        WEIGHT_SPACE: begin
          if (!slot_busy[!slot] || shared_tiles <= (TOTAL_TILES_W + 1)'(WBUF_TILES)) begin
            state <= WEIGHT_LAYER;
          end
        end

        WEIGHT_LAYER: begin
          if (failed[slot] || layer == current.num_layers) begin
            state <= WEIGHT_FINISH;
          end else begin
            image_tile[slot][layer[LAYER_W-1:0]] <= cursor;
            if (layer_entry.image_tiles == '0) begin
              resident[slot][layer[LAYER_W-1:0]] <= 1'b1;
              layer <= layer + 1'b1;
            end else begin
              load_valid <= 1'b1;
              state      <= WEIGHT_ISSUE;
            end
          end
        end

        WEIGHT_ISSUE: begin
          if (load_ready) begin
            load_valid <= 1'b0;
            cursor     <= cursor + TILE_W'(layer_entry.image_tiles);
            state      <= WEIGHT_WAIT;
          end
        end

        WEIGHT_WAIT: begin
          if (load_done) begin
            if (load_resp == RESP_OKAY || load_resp == RESP_EXOKAY) begin
              resident[slot][layer[LAYER_W-1:0]] <= 1'b1;
              layer <= layer + 1'b1;
            end else begin
              failed[slot] <= 1'b1;
              fail_pulse   <= 1'b1;
              fail_slot    <= slot;
              fail_detail  <= load_addr[31:0];
            end
            state <= WEIGHT_LAYER;
          end
        end

        WEIGHT_FINISH: begin
          active[slot] <= 1'b0;
          finish_pulse <= 1'b1;
          finish_slot  <= slot;
          state        <= WEIGHT_IDLE;
        end

        default: state <= WEIGHT_IDLE;
      endcase
    end
  end

  // Job fields and the load request
  always_ff @(posedge clk) begin
    if (state == WEIGHT_IDLE && job_valid) begin
      current <= job;
    end
    if (state == WEIGHT_LAYER) begin
      load_addr      <= current.weight_base + BEAT_ADDR_W'({layer_entry.image_offset, 4'd0});
      load_tiles     <= (TILE_W + 1)'(layer_entry.image_tiles);
      load_base_tile <= cursor;
    end
  end

  // Header fields the scheduler does not use
  logic unused_weight;
  assign unused_weight = ^{layer_entry.reserved, layer_entry.edge_words,
                           layer_entry.edge_word_offset, current.prog_slot};

endmodule
