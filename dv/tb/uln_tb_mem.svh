typedef struct {
  longint unsigned cycle;
  bit write;
  int id;
  longint unsigned addr;
  int beats;
  logic [1:0] resp;
  longint unsigned first_strobe;
} uln_tb_burst_t;

class uln_tb_region;
  string name;
  longint unsigned lo;
  longint unsigned hi;
  bit writable;
  bit forbidden;
  bit dormant;
  bit queued;
  int unsigned reads;
  int unsigned writes;
  longint unsigned first_read;
  longint unsigned last_read;

  function new(string name, longint unsigned lo, longint unsigned bytes, bit writable,
               bit forbidden);
    this.name = name;
    this.lo = lo;
    this.hi = lo + bytes;
    this.writable = writable;
    this.forbidden = forbidden;
  endfunction

  function bit overlaps_lines(longint unsigned first, longint unsigned last);
    return (lo >> 6) <= last && ((hi - 1) >> 6) >= first && hi > lo;
  endfunction
endclass

class uln_tb_err_rule;
  bit write;
  int id;
  longint unsigned lo;
  longint unsigned hi;
  int skip;
  int count;
  logic [1:0] resp;
  int hits;
endclass

// a burst whose response waits at the port until the test releases it
class uln_tb_hold;
  bit write;
  int id;
  longint unsigned lo;
  longint unsigned hi;
  logic [1:0] resp;

  // beat of a held read that carries resp, the last one when negative
  int error_beat = -1;

  // filled in by the memory model
  bit matched;
  bit waiting;
  longint unsigned addr;
  int beats;
  longint unsigned waiting_since;
  bit released;
  longint unsigned due;
  longint unsigned answered;
endclass

typedef class uln_tb_mem;

// port events the environment follows, such as descriptor fetches and completion records
virtual class uln_tb_watch;
  pure virtual function void response_done(uln_tb_mem mem, uln_tb_burst_t burst);
  pure virtual function void line_written(uln_tb_mem mem, longint unsigned line,
                                          bit [AXI_BYTES-1:0] strb);
  pure virtual function void queued_access(uln_tb_mem mem, uln_tb_region region,
                                           uln_tb_burst_t burst, bit shared);
endclass

class uln_tb_mem;
  string name;
  uln_tb_watch watch;
  bit [AXI_DATA_W-1:0] lines[longint unsigned];

  // port behaviour
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 2;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 2;
  bit interleave = 0;

  // port state, kept by the memory model
  longint unsigned cycle;
  int unsigned reads_open[AXI_IDS];
  int unsigned writes_open[AXI_IDS];
  bit write_in_burst;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned interleaved_beats;
  int unsigned reordered_bursts;
  int unsigned stalled_beats;
  int unsigned port_resets;

  uln_tb_burst_t bursts[$];
  uln_tb_burst_t requests[$];
  uln_tb_burst_t responses[$];
  uln_tb_burst_t errors_returned[$];
  uln_tb_region regions[$];
  uln_tb_err_rule rules[$];
  uln_tb_hold holds[$];

  int unsigned violations;
  string first_violation;

  // with confined set, every line of a burst must lie in a region that is neither forbidden nor
  // dormant
  bit confined;

  function new(string name);
    this.name = name;
  endfunction

  // contents
  // the line number is folded in whole, so that lines apart only in address bits 47 to 38 differ
  static function bit [AXI_DATA_W-1:0] fill_line(longint unsigned line);
    bit [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      value[32*i+:32] = 32'(line * 32'h9E37_79B9) ^ 32'((line >> 32) * 32'hC2B2_AE35) ^
          32'(i * 32'h85EB_CA6B) ^ 32'hA5A5_5A5A;
    end
    return value;
  endfunction

  function bit [AXI_DATA_W-1:0] read_line(longint unsigned line);
    if (lines.exists(line)) return lines[line];
    return fill_line(line);
  endfunction

  function void write_line(longint unsigned line, bit [AXI_DATA_W-1:0] data,
                           bit [AXI_BYTES-1:0] strb);
    bit [AXI_DATA_W-1:0] value = read_line(line);
    for (int b = 0; b < AXI_BYTES; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    lines[line] = value;
    if (watch != null) watch.line_written(this, line, strb);
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    bit [AXI_DATA_W-1:0] value = read_line(addr >> 6);
    return value[8*addr[5:0]+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned data);
    bit [AXI_DATA_W-1:0] value = read_line(addr >> 6);
    value[8*addr[5:0]+:8] = data;
    lines[addr>>6] = value;
  endfunction

  function void write_bytes(longint unsigned addr, const ref byte unsigned data[]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function bit [31:0] read_word(longint unsigned addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write_word(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  // port behaviour presets
  function void set_quiet();
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    read_latency_min = 2;
    read_latency_max = 2;
    write_latency_min = 2;
    write_latency_max = 2;
    interleave = 0;
  endfunction

  function void set_stress(int unsigned ready_pct, int unsigned latency_max);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    b_valid_pct = ready_pct;
    read_latency_min = 1;
    read_latency_max = latency_max;
    write_latency_min = 1;
    write_latency_max = latency_max;
    interleave = 1;
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function int unsigned latency(bit write);
    int unsigned low = write ? write_latency_min : read_latency_min;
    int unsigned high = write ? write_latency_max : read_latency_max;
    if (high <= low) return low;
    return low + $urandom % (high - low + 1);
  endfunction

  // error injection
  function uln_tb_err_rule add_error(bit write, int id, longint unsigned lo, longint unsigned hi,
                                     int skip, int count, logic [1:0] resp);
    uln_tb_err_rule rule = new();
    rule.write = write;
    rule.id = id;
    rule.lo = lo;
    rule.hi = hi;
    rule.skip = skip;
    rule.count = count;
    rule.resp = resp;
    rules.push_back(rule);
    return rule;
  endfunction

  function logic [1:0] burst_resp(bit write, int id, longint unsigned addr, int beats);
    longint unsigned last = addr + 64 * beats - 1;
    foreach (rules[i]) begin
      uln_tb_err_rule rule = rules[i];
      if (rule.write != write || rule.count == 0) continue;
      if (rule.id >= 0 && rule.id != id) continue;
      if (rule.hi > rule.lo && (last < rule.lo || addr >= rule.hi)) continue;
      if (rule.skip > 0) begin
        rule.skip--;
        continue;
      end
      if (rule.count > 0) rule.count--;
      rule.hits++;
      return rule.resp;
    end
    return 2'b00;
  endfunction

  // held responses
  // a read burst taken by a hold answers OKAY on every beat but one, its last unless error_beat
  // names another, which carries resp, so that one beat places the error in a chosen cycle
  function uln_tb_hold add_hold(bit write, int id, longint unsigned lo, longint unsigned hi,
                                logic [1:0] resp);
    uln_tb_hold hold = new();
    hold.write = write;
    hold.id = id;
    hold.lo = lo;
    hold.hi = hi;
    hold.resp = resp;
    holds.push_back(hold);
    return hold;
  endfunction

  // the first hold of this direction that the burst matches, or -1
  function int take_hold(bit write, int id, longint unsigned addr, int beats);
    longint unsigned last = addr + 64 * beats - 1;
    foreach (holds[i]) begin
      if (holds[i].matched || holds[i].write != write) continue;
      if (holds[i].id >= 0 && holds[i].id != id) continue;
      if (last < holds[i].lo || addr >= holds[i].hi) continue;
      holds[i].matched = 1;
      holds[i].addr = addr;
      holds[i].beats = beats;
      return i;
    end
    return -1;
  endfunction

  function logic [1:0] hold_read_resp(int index, int beat);
    uln_tb_hold hold = holds[index];
    int carrier = hold.error_beat >= 0 ? hold.error_beat : hold.beats - 1;
    return beat == carrier ? hold.resp : 2'b00;
  endfunction

  function void hold_waits(int index);
    holds[index].waiting = 1;
    holds[index].waiting_since = cycle;
  endfunction

  // the write response is placed on the bus delay cycles from now and the read's last beat skew
  // cycles after it, so both handshakes fall in one cycle at skew 0 when the DUT is ready
  function void release_pair(uln_tb_hold read, uln_tb_hold write, int unsigned delay, int skew);
    write.due = cycle + delay;
    read.due = longint'(cycle + delay) + longint'(skew);
    write.released = 1;
    read.released = 1;
  endfunction

  function void release_hold(uln_tb_hold hold, int unsigned delay);
    hold.due = cycle + delay;
    hold.released = 1;
  endfunction

  // cycle from which a held burst may place its first beat
  function bit hold_due(int index, int beat);
    uln_tb_hold hold = holds[index];
    if (!hold.released) return 0;
    if (hold.write) return cycle >= hold.due;
    return cycle + longint'(hold.beats - 1 - beat) >= hold.due;
  endfunction

  // buffer regions
  function uln_tb_region add_region(string name, longint unsigned lo, longint unsigned bytes,
                                    bit writable, bit forbidden = 0);
    uln_tb_region region = new(name, lo, bytes, writable, forbidden);
    regions.push_back(region);
    return region;
  endfunction

  function void drop_region(uln_tb_region region);
    foreach (regions[i]) begin
      if (regions[i] == region) begin
        regions.delete(i);
        return;
      end
    end
  endfunction

  function void violation(string text);
    if (violations == 0) first_violation = $sformatf("%s memory: %s", name, text);
    violations++;
    if (violations <= 10) $display("[%0d] %s memory: %s", cycle, name, text);
  endfunction

  // called by the memory model when a burst address is accepted
  function void note_burst(bit write, int id, longint unsigned addr, int beats, logic [1:0] resp);
    uln_tb_burst_t   burst;
    longint unsigned first = addr >> 6;
    longint unsigned last = first + beats - 1;
    burst.cycle = cycle;
    burst.write = write;
    burst.id = id;
    burst.addr = addr;
    burst.beats = beats;
    burst.resp = resp;
    bursts.push_back(burst);
    foreach (regions[i]) begin
      if (!regions[i].overlaps_lines(first, last)) continue;
      if (write) begin
        regions[i].writes++;
      end else begin
        if (regions[i].reads == 0) regions[i].first_read = cycle;
        regions[i].reads++;
      end
      if (regions[i].forbidden) begin
        violation($sformatf(
                  "%s burst id %0d at 0x%0h touches %s",
                  write ? "write" : "read",
                  id,
                  addr,
                  regions[i].name
                  ));
      end
    end
    if (confined) begin
      uln_tb_region noted;
      for (longint unsigned line = first; line <= last; line++) begin
        bit held = 0;
        foreach (regions[i]) begin
          if (!regions[i].forbidden && !regions[i].dormant && regions[i].overlaps_lines(
                  line, line
              )) begin
            held = 1;
            break;
          end
        end

        // A job waiting for its process is judged by the environment once the holder's record
        // shows when the process was handed over. Lines the holder's blocks cover as well are
        // passed on as shared, because such a burst may be the holder's own.
        foreach (regions[i]) begin
          if (regions[i].queued && !regions[i].forbidden && regions[i].overlaps_lines(
                  line, line
              )) begin
            if (watch != null && regions[i] != noted) begin
              noted = regions[i];
              watch.queued_access(this, regions[i], burst, held);
            end
            held = 1;
            break;
          end
        end
        if (!held) begin
          violation($sformatf(
                    "%s burst id %0d at 0x%0h reaches line 0x%0h outside the blocks of every job that holds its process",
                    write ? "write" : "read",
                    id,
                    addr,
                    line << 6
                    ));
          break;
        end
      end
    end
  endfunction

  // called by the memory model in the first cycle an address is presented
  function void note_request(bit write, int id, longint unsigned addr, int beats);
    uln_tb_burst_t burst;
    burst.cycle = cycle;
    burst.write = write;
    burst.id = id;
    burst.addr = addr;
    burst.beats = beats;
    requests.push_back(burst);
  endfunction

  function void note_response(bit write, int id, longint unsigned addr, int beats, logic [1:0] resp,
                              longint unsigned first_strobe = 0);
    uln_tb_burst_t burst;
    burst.cycle = cycle;
    burst.write = write;
    burst.id = id;
    burst.addr = addr;
    burst.beats = beats;
    burst.resp = resp;
    burst.first_strobe = first_strobe;
    responses.push_back(burst);
    if (resp != 2'b00) errors_returned.push_back(burst);
    if (watch != null) watch.response_done(this, burst);
    if (!write) begin
      foreach (regions[i]) begin
        if (regions[i].overlaps_lines(addr >> 6, (addr >> 6) + beats - 1))
          regions[i].last_read = cycle;
      end
    end
  endfunction

  // every strobed byte must fall inside a writable region
  function void check_strobes(longint unsigned line_addr, bit [AXI_BYTES-1:0] strb);
    int b = 0;
    while (b < AXI_BYTES) begin
      int first;
      bit covered = 0;
      if (!strb[b]) begin
        b++;
        continue;
      end
      first = b;
      while (b < AXI_BYTES && strb[b]) b++;
      foreach (regions[i]) begin
        if (regions[i].writable && (!regions[i].dormant || regions[i].queued) &&
            line_addr + first >= regions[i].lo &&
            line_addr + b <= regions[i].hi) begin
          covered = 1;
          break;
        end
      end
      if (!covered) begin
        violation($sformatf(
                  "write to bytes 0x%0h to 0x%0h outside every output buffer",
                  line_addr + first,
                  line_addr + b - 1
                  ));
      end
    end
  endfunction

  function int unsigned open_reads();
    int unsigned total = 0;
    foreach (reads_open[i]) total += reads_open[i];
    return total;
  endfunction

  function int unsigned open_writes();
    int unsigned total = 0;
    foreach (writes_open[i]) total += writes_open[i];
    return total;
  endfunction

  function void port_reset();
    foreach (reads_open[i]) reads_open[i] = 0;
    foreach (writes_open[i]) writes_open[i] = 0;
    write_in_burst = 0;
    port_resets++;
  endfunction
endclass
