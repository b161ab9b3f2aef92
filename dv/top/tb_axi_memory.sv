// AXI4 memory model

module tb_axi_memory
  import pgn_pkg::*;
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [    STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  class ReadBurst;
    int unsigned id;
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    bit held;
    Range release_on;
  endclass

  class BResp;
    int unsigned id;
    longint unsigned due;
    int resp;
    WriteBurst burst;
  endclass

  ReadBurst reads[$];
  WriteBurst aw_queue[$];
  WriteBurst w_target[$];
  BResp b_queue[$];
  word_t w_data[$];
  strb_t w_strb[$];
  logic w_last[$];
  ReadBurst current;
  BResp b_current;
  int serial = 0;
  int read_ids[int unsigned];
  int write_ids[int unsigned];

  // rst_n as sampled at the last two edges, newest in bit 0
  logic [1:0] released = '0;

  // Statistics
  longint unsigned read_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned write_beats = 0;
  longint unsigned interleaves = 0;
  longint unsigned reorders = 0;

  function automatic bit chance(input string key, input int fallback);
    return $urandom_range(99) < setting(key, fallback);
  endfunction

  function automatic int latency();
    int most = setting("latency_max", 400);
    int least = setting("latency_min", 1);
    if (most <= least) return least;
    return $urandom_range(most, least);
  endfunction

  task automatic reset_state();
    reads.delete();
    aw_queue.delete();
    w_target.delete();
    b_queue.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    read_ids.delete();
    write_ids.delete();
    current   = null;
    b_current = null;
    awready <= 1'b0;
    wready <= 1'b0;
    arready <= 1'b0;
    bvalid <= 1'b0;
    rvalid <= 1'b0;
    rlast <= 1'b0;
    rid <= '0;
    bid <= '0;
    rresp <= '0;
    bresp <= '0;
    rdata <= '0;
  endtask

  // Oldest burst of its ID that is due, or null
  function automatic ReadBurst pick_read();
    ReadBurst ready[$];
    int unsigned seen[int unsigned];
    foreach (reads[i]) begin
      if (seen.exists(reads[i].id)) continue;
      seen[reads[i].id] = 1;

      // Move a triggered hold's release into the burst once its trigger has come
      if (reads[i].release_on != null && reads[i].release_on.release_at != 0) begin
        if (reads[i].due < reads[i].release_on.release_at) begin
          reads[i].due = reads[i].release_on.release_at;
        end
        reads[i].release_on = null;
      end
      if (!reads[i].held && reads[i].release_on == null && reads[i].due <= cycle) begin
        ready.push_back(reads[i]);
      end
    end
    if (ready.size() == 0) return null;
    if (ready[0] != reads[0]) reorders++;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function automatic BResp pick_b();
    BResp ready[$];
    int unsigned seen[int unsigned];
    foreach (b_queue[i]) begin
      if (seen.exists(b_queue[i].id)) continue;
      seen[b_queue[i].id] = 1;
      if (b_queue[i].due <= cycle) ready.push_back(b_queue[i]);
    end
    if (ready.size() == 0) return null;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  // Match buffered W beats to bursts whose AW has arrived
  task automatic take_w_beats();
    while (w_data.size() > 0 && w_target.size() > 0) begin
      WriteBurst burst = w_target[0];
      addr_t addr = burst.addr + 64 * burst.beats;
      word_t data = w_data.pop_front();
      strb_t strb = w_strb.pop_front();
      logic last = w_last.pop_front();
      int resp;
      burst.beats++;
      write_beats++;
      if (last != (burst.beats == burst.len + 1)) begin
        error($sformatf(
              "WLAST %0b on beat %0d of a %0d-beat burst at %h",
              last,
              burst.beats,
              burst.len + 1,
              burst.addr
              ));
      end
      write_beat(burst, addr, data, strb);
      resp = write_resp(addr, addr + 64);

      // A beat that fails leaves memory unchanged
      if (resp == RESP_OKAY) write_word(addr, data, strb);
      else burst.resp = resp;
      if (burst.beats == burst.len + 1) begin
        BResp b = new;
        b.id = burst.id;
        b.due = cycle + $urandom_range(setting("b_latency_max", 40), 1) +
            write_delay(burst.addr, burst.addr + 64 * (burst.len + 1));
        b.resp = burst.resp;
        b.burst = burst;
        if (!write_hold(burst.addr, burst.addr + 64 * (burst.len + 1))) b_queue.push_back(b);
        void'(w_target.pop_front());
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    released <= {released[0], rst_n};
    if (!rst_n) begin
      reset_state();
    end else begin
      // Handshakes of the last cycle
      if (arvalid && arready) begin
        automatic ReadBurst burst = new;
        automatic bit failed = 0;
        automatic int slow = 0;
        burst.id   = arid;
        burst.addr = araddr;
        burst.len  = arlen;
        burst.beat = 0;
        burst.due  = cycle + latency();
        burst.held = 0;
        for (int beat = 0; beat <= arlen; beat++) begin
          automatic int resp = read_resp(araddr + 64 * beat);
          if (read_delay(araddr + 64 * beat) > slow) slow = read_delay(araddr + 64 * beat);
          if (resp < 0) burst.held = 1;
          if (resp > 0) failed = 1;
        end
        burst.due = burst.due + slow;
        if (failed) begin
          automatic Range range = new;
          range.low  = araddr;
          range.high = araddr + 64 * (arlen + 1);
          failed_reads.push_back(range);
        end
        begin
          automatic Range hold = read_hold(araddr, araddr + 64 * (arlen + 1));
          if (hold != null) begin
            $display("%s [%0d]: read of held range %0h taken", tb_name, cycle, hold.low);
          end
          if (hold == null) begin
          end else if (hold.trigger_high != 0 || hold.aimed) begin
            burst.release_on = hold;
          end else if (hold.skip == 0) begin
            burst.held = 1;
          end else if (longint'(burst.due) < longint'(hold.skip)) begin
            burst.due = hold.skip;
          end
        end
        fire_triggers(araddr, araddr + 64 * (arlen + 1));
        count_reads(araddr, araddr + 64 * (arlen + 1));
        note_watches(araddr, araddr + 64 * (arlen + 1));
        if (read_ids.exists(arid)) begin
          error($sformatf("read ID %0d reused while a read with it is outstanding", arid));
        end
        read_ids[arid] = 1;
        reads.push_back(burst);
        read_bursts++;
      end
      if (awvalid && awready) begin
        automatic WriteBurst burst = new;
        burst.serial = serial++;
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.resp = RESP_OKAY;
        if (write_ids.exists(awid) && setting("unique_write_ids", 1) != 0) begin
          error($sformatf("write ID %0d reused while a write with it is outstanding", awid));
        end
        write_ids[awid] = 1;
        aw_queue.push_back(burst);
        w_target.push_back(burst);
        write_bursts++;
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last.push_back(wlast);
      end
      take_w_beats();
      if (rvalid && rready) begin
        read_beats++;
        note_read_beat(current.addr + 64 * current.beat);
        if (rlast) begin
          foreach (reads[i]) begin
            if (reads[i] == current) begin
              reads.delete(i);
              break;
            end
          end
          read_ids.delete(current.id);
          current = null;
        end else begin
          current.beat++;
        end
      end
      if (bvalid && bready) begin
        foreach (b_queue[i]) begin
          if (b_queue[i] == b_current) begin
            b_queue.delete(i);
            break;
          end
        end
        write_ids.delete(b_current.id);
        write_done(b_current.burst, b_current.resp);
        foreach (aw_queue[i]) begin
          if (aw_queue[i] == b_current.burst) begin
            aw_queue.delete(i);
            break;
          end
        end
        b_current = null;
      end

      // Ready signals with random backpressure
      awready <= chance("aw_ready", 70);
      wready  <= chance("w_ready", 70);
      arready <= chance("ar_ready", 70);

      // Take nothing before edge 3 after rst_n rises, as a memory system reset with the
      // block does, because the block's valid outputs may still show transfers from before
      // the reset until then. The draws above still run, so that a long reset leaves the
      // random stream where it was.
      if (released != 2'b11) begin
        awready <= 1'b0;
        wready  <= 1'b0;
        arready <= 1'b0;
      end

      // Read data, switching bursts between beats where interleaving is allowed
      if (!(rvalid && !rready)) begin
        if (current != null && current.beat > 0 && chance("r_interleave", 0)) begin
          automatic ReadBurst other = pick_read();
          if (other != null && other != current && other.id != current.id) begin
            current = other;
            interleaves++;
          end
        end
        if (current == null) current = pick_read();
        if (current != null && chance("r_valid", 85)) begin
          automatic addr_t addr = current.addr + 64 * current.beat;
          automatic int resp = read_resp(addr);
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(current.id);
          rdata <= read_word(addr);
          rresp <= 2'(resp < 0 ? 0 : resp);
          rlast <= (current.beat == current.len);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // Write responses
      if (!(bvalid && !bready)) begin
        b_current = pick_b();
        if (b_current != null && chance("b_valid", 85)) begin
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(b_current.id);
          bresp <= 2'(b_current.resp);
        end else begin
          b_current = null;
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
