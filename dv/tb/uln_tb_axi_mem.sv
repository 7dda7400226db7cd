`default_nettype none

module uln_tb_axi_mem
  import uln_pkg::*;
  import uln_tb_pkg::*;
#(
    parameter string NAME = "data"
) (
    input logic clk,
    input logic rst_n,
    uln_tb_axi_if.slave bus
);

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int beat;
    logic [1:0] resp;
    longint unsigned due;
    int order;
    longint unsigned first_strobe;
    bit strobed;
    int hold;
  } burst_t;

  typedef struct {
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_BYTES-1:0] strb;
    bit last;
  } beat_t;

  uln_tb_mem mem;

  burst_t reads[AXI_IDS][$];
  burst_t writes[$];
  beat_t write_data[$];
  burst_t replies[AXI_IDS][$];

  bit aw_shown;
  int read_order;
  int read_id;
  int last_read_order;

  initial mem = uln_tb_pkg::memory(NAME);

  // a burst in progress keeps the channel unless interleaving is on
  function automatic int choose(int ready[$], int current);
    if (ready.size() == 0) return -1;
    if (!mem.interleave && current >= 0) begin
      foreach (ready[i]) if (ready[i] == current) return current;
    end
    return ready[$urandom%ready.size()];
  endfunction

  // read address and data
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < AXI_IDS; id++) reads[id].delete();
      bus.arready <= 1'b0;
      bus.rvalid <= 1'b0;
      bus.rid <= '0;
      bus.rdata <= '0;
      bus.rresp <= '0;
      bus.rlast <= 1'b0;
      read_id = -1;
    end else begin
      if (bus.arvalid && bus.arready) begin
        automatic burst_t burst;
        burst.id = int'(bus.arid);
        burst.addr = longint'(bus.araddr);
        burst.beats = int'(bus.arlen) + 1;
        burst.beat = 0;
        burst.resp = mem.burst_resp(0, burst.id, burst.addr, burst.beats);
        burst.hold = mem.take_hold(0, burst.id, burst.addr, burst.beats);
        if (burst.hold >= 0) begin
          burst.resp = mem.holds[burst.hold].resp;
          mem.hold_waits(burst.hold);
        end
        burst.due   = mem.cycle + mem.latency(0);
        burst.order = read_order++;
        mem.reads_open[burst.id]++;
        mem.note_burst(0, burst.id, burst.addr, burst.beats, burst.resp);
        reads[burst.id].push_back(burst);
      end
      bus.arready <= mem.chance(mem.ar_ready_pct);

      if (bus.rvalid && bus.rready) begin
        automatic int id = int'(bus.rid);
        mem.read_beats++;
        reads[id][0].beat++;
        if (reads[id][0].beat == reads[id][0].beats) begin
          if (reads[id][0].hold >= 0) mem.holds[reads[id][0].hold].answered = mem.cycle;
          mem.reads_open[id]--;
          mem.note_response(0, id, reads[id][0].addr, reads[id][0].beats, reads[id][0].resp);
          if (reads[id][0].order < last_read_order) mem.reordered_bursts++;
          last_read_order = reads[id][0].order;
          void'(reads[id].pop_front());
        end
      end

      if (!bus.rvalid || bus.rready) begin
        automatic int ready[$];
        automatic int busy = -1;
        automatic int id;
        automatic int held = -1;
        for (int i = 0; i < AXI_IDS; i++) begin
          if (reads[i].size() == 0) continue;
          if (reads[i][0].hold >= 0) begin
            if (mem.hold_due(reads[i][0].hold, reads[i][0].beat)) held = i;
          end else if (reads[i][0].due <= mem.cycle) begin
            ready.push_back(i);
          end
        end
        if (read_id >= 0 && reads[read_id].size() != 0 && reads[read_id][0].beat != 0)
          busy = read_id;

        // a released burst goes out one beat per cycle ahead of every other burst
        id = held >= 0 ? held : choose(ready, busy);
        if (id >= 0 && (held >= 0 || mem.chance(mem.r_valid_pct))) begin
          automatic burst_t burst = reads[id][0];
          automatic longint unsigned addr = burst.addr + 64 * burst.beat;
          automatic bit last = burst.beat == burst.beats - 1;
          if (busy >= 0 && id != busy) mem.interleaved_beats++;
          read_id = id;
          bus.rvalid <= 1'b1;
          bus.rid <= AXI_ID_W'(id);
          bus.rdata <= mem.read_line(addr >> 6);
          bus.rresp <= burst.hold >= 0 ? mem.hold_read_resp(burst.hold, burst.beat) : burst.resp;
          bus.rlast <= last;
        end else begin
          if (id >= 0) mem.stalled_beats++;
          bus.rvalid <= 1'b0;
        end
      end
    end
  end

  // write address, data and response
  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      write_data.delete();
      for (int id = 0; id < AXI_IDS; id++) replies[id].delete();
      aw_shown = 0;
      bus.awready <= 1'b0;
      bus.wready <= 1'b0;
      bus.bvalid <= 1'b0;
      bus.bid <= '0;
      bus.bresp <= '0;
      mem.port_reset();
    end else begin
      if (bus.awvalid && bus.awready) begin
        automatic burst_t burst;
        burst.id = int'(bus.awid);
        burst.addr = longint'(bus.awaddr);
        burst.beats = int'(bus.awlen) + 1;
        burst.beat = 0;
        burst.resp = mem.burst_resp(1, burst.id, burst.addr, burst.beats);
        burst.hold = mem.take_hold(1, burst.id, burst.addr, burst.beats);
        if (burst.hold >= 0) burst.resp = mem.holds[burst.hold].resp;
        burst.strobed = 0;
        mem.writes_open[burst.id]++;
        mem.note_burst(1, burst.id, burst.addr, burst.beats, burst.resp);
        writes.push_back(burst);
      end
      bus.awready <= mem.chance(mem.aw_ready_pct);
      if (bus.awvalid && !aw_shown) begin
        mem.note_request(1, int'(bus.awid), longint'(bus.awaddr), int'(bus.awlen) + 1);
      end
      aw_shown = bus.awvalid && !bus.awready;

      if (bus.wvalid && bus.wready) begin
        automatic beat_t beat;
        beat.data = bus.wdata;
        beat.strb = bus.wstrb;
        beat.last = bus.wlast;
        write_data.push_back(beat);
        mem.write_beats++;
      end
      bus.wready <= mem.chance(mem.w_ready_pct);

      // data can arrive ahead of its address
      while (writes.size() != 0 && write_data.size() != 0) begin
        automatic beat_t beat = write_data.pop_front();
        automatic longint unsigned addr = writes[0].addr + 64 * writes[0].beat;
        mem.check_strobes(addr, beat.strb);
        if (!writes[0].strobed && beat.strb != 0) begin
          writes[0].strobed = 1;
          for (int b = AXI_BYTES - 1; b >= 0; b--)
          if (beat.strb[b]) writes[0].first_strobe = addr + b;
        end
        if (writes[0].resp == 2'b00) mem.write_line(addr >> 6, beat.data, beat.strb);
        writes[0].beat++;
        if (beat.last != (writes[0].beat == writes[0].beats)) begin
          mem.violation($sformatf(
                        "wlast on beat %0d of a %0d-beat burst at 0x%0h",
                        writes[0].beat,
                        writes[0].beats,
                        writes[0].addr
                        ));
        end
        if (beat.last || writes[0].beat == writes[0].beats) begin
          automatic burst_t burst = writes.pop_front();
          burst.due = mem.cycle + mem.latency(1);
          if (burst.hold >= 0) mem.hold_waits(burst.hold);
          replies[burst.id].push_back(burst);
        end
      end
      mem.write_in_burst = writes.size() != 0 && writes[0].beat != 0;

      if (bus.bvalid && bus.bready) begin
        automatic int id = int'(bus.bid);
        if (replies[id][0].hold >= 0) mem.holds[replies[id][0].hold].answered = mem.cycle;
        mem.writes_open[id]--;
        mem.note_response(1, id, replies[id][0].addr, replies[id][0].beats, replies[id][0].resp,
                          replies[id][0].first_strobe);
        void'(replies[id].pop_front());
      end

      if (!bus.bvalid || bus.bready) begin
        automatic int ready[$];
        automatic int id;
        automatic int held = -1;
        for (int i = 0; i < AXI_IDS; i++) begin
          if (replies[i].size() == 0) continue;
          if (replies[i][0].hold >= 0) begin
            if (mem.hold_due(replies[i][0].hold, 0)) held = i;
          end else if (replies[i][0].due <= mem.cycle) begin
            ready.push_back(i);
          end
        end
        id = held >= 0 ? held : choose(ready, -1);
        if (id >= 0 && (held >= 0 || mem.chance(mem.b_valid_pct))) begin
          bus.bvalid <= 1'b1;
          bus.bid <= AXI_ID_W'(id);
          bus.bresp <= replies[id][0].resp;
        end else begin
          bus.bvalid <= 1'b0;
        end
      end
    end
  end

  // one cycle count per port, advanced after both channel blocks have run
  always @(negedge clk) mem.cycle = mem.cycle + 1;

endmodule

`default_nettype wire
