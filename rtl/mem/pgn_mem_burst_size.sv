// Burst size at a beat address

module pgn_mem_burst_size
  import pgn_pkg::*;
#(
    localparam int unsigned PageWidth  = $clog2(4096 / BEAT_BYTES),
    localparam int unsigned BurstWidth = $clog2(MAX_BURST_BEATS + 1)
) (
    input  logic [      PageWidth-1:0] offset,
    input  logic [MEM_REQ_BEATS_W-1:0] remaining,
    output logic [     BurstWidth-1:0] beats
);

  localparam logic [MEM_REQ_BEATS_W-1:0] PageBeats = MEM_REQ_BEATS_W'(4096 / BEAT_BYTES);
  localparam logic [MEM_REQ_BEATS_W-1:0] BurstMax = MEM_REQ_BEATS_W'(MAX_BURST_BEATS);

  logic [MEM_REQ_BEATS_W-1:0] page_room;
  logic [MEM_REQ_BEATS_W-1:0] run;

  // Stop at the request end, the 4 KiB page end and the burst limit
  assign page_room = PageBeats - MEM_REQ_BEATS_W'(offset);
  assign run = (remaining < page_room) ? remaining : page_room;
  assign beats = (run > BurstMax) ? BurstWidth'(MAX_BURST_BEATS) : BurstWidth'(run);

endmodule
