// Memory engine read port model

module tb_edge_mem_model
  import pgn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          pgn_mem_rd_if.server rd
);

  // One AXI burst of a client request
  typedef struct {
    longint unsigned      address;
    int unsigned          first_beat;
    int unsigned          length;
    int unsigned          sent;
    logic [MEM_TAG_W-1:0] tag;
    logic [WAVE_W-1:0]    wave;
    longint unsigned      ready_at;
  } burst_t;

  logic            [WORD_W-1:0] store              [longint unsigned];
  axi_resp_e                    error_at           [longint unsigned];
  burst_t                       bursts             [$];
  longint unsigned              cycle = 0;
  int                           current = -1;
  int unsigned                  errors = 0;
  int unsigned                  requests = 0;
  int unsigned                  beats_sent = 0;

  // Knobs
  int unsigned                  ready_percent = 70;
  int unsigned                  beat_percent = 85;
  int unsigned                  min_latency = 1;
  int unsigned                  max_latency = 400;

  task automatic write_beat(input longint unsigned address, input logic [WORD_W-1:0] data);
    store[address] = data;
  endtask

  task automatic set_error(input longint unsigned address, input axi_resp_e resp);
    error_at[address] = resp;
  endtask

  task automatic clear_errors();
    error_at.delete();
  endtask

  function automatic int unsigned outstanding();
    return bursts.size();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bursts.delete();
      current = -1;
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
    end else begin
      // Take a request and split it into bursts of at most 16 beats inside 4 KiB
      if (rd.req_valid && rd.req_ready) begin
        longint unsigned address;
        int unsigned beat;
        requests++;
        if (rd.req_beats == 0 || rd.req_beats > MEM_MAX_REQ_BEATS || $isunknown(rd.req_addr)) begin
          errors++;
          $display("ERROR %0t: memory model: bad request of %0d beats", $time, rd.req_beats);
        end
        address = rd.req_addr;
        beat = 0;
        while (beat < rd.req_beats) begin
          burst_t burst;
          int unsigned length;
          length = MAX_BURST_BEATS - (address % MAX_BURST_BEATS);
          if (length > rd.req_beats - beat) length = rd.req_beats - beat;
          burst.address = address;
          burst.first_beat = beat;
          burst.length = length;
          burst.sent = 0;
          burst.tag = rd.req_tag;
          burst.wave = rd.req_wave;
          burst.ready_at = cycle + min_latency + $urandom_range(max_latency - min_latency);
          bursts.push_back(burst);
          address += length;
          beat += length;
        end
      end
      rd.req_ready <= ($urandom_range(99) < ready_percent);

      // Deliver one beat of a burst that is due, bursts interleaving across IDs
      rd.rsp_valid <= 1'b0;
      if (current >= 0 && $urandom_range(99) < 40) begin
        current = -1;
      end
      if (current < 0) begin
        int due[$];
        due.delete();
        for (int index = 0; index < bursts.size(); index++) begin
          if (bursts[index].ready_at <= cycle) due.push_back(index);
        end
        if (due.size() != 0) current = due[$urandom_range(due.size()-1)];
      end
      if (current >= 0 && $urandom_range(99) < beat_percent) begin
        longint unsigned address;
        address = bursts[current].address + bursts[current].sent;
        rd.rsp_valid <= 1'b1;
        rd.rsp_data  <= store.exists(address) ? store[address] : {16{32'hdead_beef}};
        rd.rsp_tag   <= bursts[current].tag;
        rd.rsp_wave  <= bursts[current].wave;
        rd.rsp_beat  <= (MEM_REQ_BEATS_W - 1)'(bursts[current].first_beat + bursts[current].sent);
        rd.rsp_last  <= (bursts[current].sent + 1 == bursts[current].length);
        rd.rsp_resp  <= error_at.exists(address) ? error_at[address] : RESP_OKAY;
        beats_sent++;
        bursts[current].sent++;
        if (bursts[current].sent == bursts[current].length) begin
          bursts.delete(current);
          current = -1;
        end
      end
    end
  end

endmodule
