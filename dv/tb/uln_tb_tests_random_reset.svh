  // The memory model stands for the interconnect port, which the integrator resets with rst_n. At
  // a reset it drops every open burst without a response, keeps the write beats it had already
  // taken, and keeps the memory contents. A job cut short by a reset may therefore have left part
  // of its output or soft-buffer writes behind, and software posts it again after reprogramming.
  // A HARQ process is restarted from its first transmission then, because the reset empties the
  // invalid-process table and the buffer may hold part of a write-back.
  string reset_kinds[$];
  int unsigned reset_lengths[$];
  int reset_rounds[$];
  int unsigned reset_delays[$];
  int reset_next;
  int unsigned reset_lost;
  int unsigned reset_again;
  int unsigned reset_kept;

  // the port state a reset is waiting for
  function bit random_reset_due(string kind);
    virtual uln_tb_axil_if vif = env.axil.vif;
    bit running = env.pending.size() != 0;
    case (kind)
      "both masters":
      return env.data_mem.open_reads() + env.data_mem.open_writes() != 0 &&
          env.harq_mem.open_reads() + env.harq_mem.open_writes() != 0;
      "HARQ write-back": return env.harq_mem.write_in_burst;
      "descriptor fetch": return env.data_mem.reads_open[0] != 0;
      "completion write": return env.data_mem.writes_open[7] != 0;
      "AXI-Lite write": return running && (vif.awvalid || vif.wvalid || vif.bvalid || vif.bready);
      "AXI-Lite read": return running && (vif.arvalid || vif.rvalid || vif.rready);
      default: return 1;
    endcase
  endfunction

  task automatic random_reset_wait(string kind, int unsigned delay);
    env.wait_cycles(delay);
    do @(posedge env.axil.vif.clk); while (!random_reset_due(kind));
  endtask

  // a register and its reset value, read in the first cycle after a reset
  function void reset_read_choice(output bit [15:0] addr, output bit [31:0] value);
    int ring = $urandom % NUM_QUEUES;
    case ($urandom % 12)
      0: begin
        addr  = 16'(hdr("ULN_REG_VERSION"));
        value = hdr("ULN_VERSION_VALUE");
      end
      1: begin
        addr  = 16'(hdr("ULN_REG_CAPABILITY"));
        value = env.capability();
      end
      2: begin
        addr  = 16'(hdr("ULN_REG_STATUS"));
        value = hdr("ULN_STATUS_IDLE");
      end
      3: begin
        addr  = 16'(hdr("ULN_REG_ARB_WEIGHT_LO"));
        value = 32'h0101_0101;
      end
      4: begin
        addr  = 16'(hdr("ULN_REG_OFFSET_BG1"));
        value = 32'h0000_0302;
      end
      5: begin
        addr  = 16'(hdr("ULN_REG_OFFSET_BG2"));
        value = 32'h0000_0203;
      end
      6: begin
        addr  = 16'(hdr("ULN_REG_COAL_COUNT"));
        value = 1;
      end
      7: begin
        addr  = 16'(hdr("ULN_REG_HARQ_INV_STATUS"));
        value = 0;
      end
      8: begin
        addr  = 16'(hdr("ULN_REG_CPL_PROD"));
        value = 0;
      end
      9: begin
        addr  = 16'(uln_tb_ring_reg(ring, hdr("ULN_RING_SEQ")));
        value = 0;
      end
      10: begin
        addr  = 16'(uln_tb_ring_reg(ring, hdr("ULN_RING_CONS")));
        value = 0;
      end
      default: begin
        addr  = 16'(hdr("ULN_REG_CONTROL"));
        value = 0;
      end
    endcase
  endfunction

  // a read-write register written in the first cycle after a reset, with its field mask
  function void reset_write_choice(output bit [15:0] addr, output bit [31:0] mask,
                                   output bit [31:0] reset_value, output string name);
    int ring = $urandom % NUM_QUEUES;
    case ($urandom % 8)
      0: begin
        name = "ULN_REG_ARB_MODE";
        mask = 32'h0000_00FF;
        reset_value = 0;
      end
      1: begin
        name = "ULN_REG_ARB_WEIGHT_LO";
        mask = '1;
        reset_value = 32'h0101_0101;
      end
      2: begin
        name = "ULN_REG_ARB_WEIGHT_HI";
        mask = '1;
        reset_value = 32'h0101_0101;
      end
      3: begin
        name = "ULN_REG_COAL_COUNT";
        mask = 32'h0000_FFFF;
        reset_value = 1;
      end
      4: begin
        name = "ULN_REG_COAL_TIMER";
        mask = '1;
        reset_value = 0;
      end
      5: begin
        name = "ULN_REG_IRQ_ENABLE";
        mask = 32'h0000_0007;
        reset_value = 0;
      end
      6: begin
        name = "ULN_REG_HARQ_STRIDE";
        mask = 32'hFFFF_FFC0;
        reset_value = 0;
      end
      default: begin
        name = $sformatf("ring %0d SIZE", ring);
        addr = 16'(uln_tb_ring_reg(ring, hdr("ULN_RING_SIZE")));
        mask = 32'h0000_FFFF;
        reset_value = 0;
        return;
      end
    endcase
    addr = 16'(hdr(name));
  endfunction

  // the soft buffer holds what the model expects before this transmission
  function bit random_buffer_kept(uln_tb_random_item item);
    if (!item.harq() || item.first()) return 1;
    for (uln_tb_random_item earlier = item.earlier; earlier != null; earlier = earlier.earlier) begin
      if (!earlier.job.done || earlier.job.status != int'(earlier.job.vec.expected["status"]) ||
          earlier.error_hit)
        return 0;
      if (earlier.first()) return 1;
    end
    return 1;
  endfunction

  // a stream made again from its first job, without fates, so every job must match the model
  function uln_tb_random_item random_again(uln_tb_random_item first);
    uln_tb_random_item head;
    uln_tb_random_item last;
    for (uln_tb_random_item old = first; old != null; old = old.later) begin
      uln_tb_vec vec = new(old.job.vec.index);
      uln_tb_random_item item = random_item(vec);
      item.job.label = "random, posted again after a reset";
      item.chain = old.chain;
      if (item.chain >= 0) item.job.overrides["harq_pid"] = item.chain;
      if (last == null) head = item;
      else begin
        last.later   = item;
        item.earlier = last;
      end
      last = item;
      reset_again++;
    end
    return head;
  endfunction

  // what is left of a round after a reset
  function void random_resume(uln_tb_random_item heads[$], ref uln_tb_random_item next[$]);
    next.delete();
    foreach (heads[s]) begin
      uln_tb_random_item first = heads[s];
      uln_tb_random_item open = heads[s];
      while (first.earlier != null) first = first.earlier;
      while (open != null && open.job.done) open = open.later;
      if (open == null) continue;
      if (open.job.posted) reset_lost++;
      if (!open.job.posted && random_buffer_kept(open)) begin
        next.push_back(open);
        if (open.earlier != null) reset_kept++;
      end else begin
        next.push_back(random_again(first));
      end
    end
  endfunction

  // one reset in the middle of the traffic, with an access in the first cycle after it
  task automatic random_reset_pulse(string kind, int unsigned length);
    virtual uln_tb_axil_if vif = env.axil.vif;
    int mode = $urandom % 4;
    bit read_on = mode != 1;
    bit write_on = mode != 0;
    bit [15:0] read_addr;
    bit [31:0] read_expected;
    bit [31:0] read_data;
    bit [15:0] write_addr;
    bit [31:0] write_data = $urandom;
    bit [31:0] write_mask;
    bit [31:0] write_reset;
    string write_name;
    int data_bursts;
    int data_requests;
    int harq_bursts;
    int done = 0;
    string what = $sformatf("random reset %0d (%s, %0d cycles)", reset_next, kind, length);

    reset_read_choice(read_addr, read_expected);
    reset_write_choice(write_addr, write_mask, write_reset, write_name);
    if (mode == 3) begin
      read_addr = write_addr;
      read_expected = write_data & write_mask;
    end
    $display("[%0d] %s: data reads %0d (fetch %0d), writes %0d (record %0d, burst half done %0d), HARQ reads %0d, writes %0d (burst half done %0d), AXI-Lite aw %0d w %0d b %0d/%0d ar %0d r %0d/%0d, %0d jobs open; first cycle after it: %s%s",
             env.cycle(), what, env.data_mem.open_reads(), env.data_mem.reads_open[0],
             env.data_mem.open_writes(), env.data_mem.writes_open[7], env.data_mem.write_in_burst,
             env.harq_mem.open_reads(), env.harq_mem.open_writes(), env.harq_mem.write_in_burst,
             vif.awvalid, vif.wvalid, vif.bvalid, vif.bready, vif.arvalid, vif.rvalid, vif.rready,
             env.pending.size(), read_on ? $sformatf("read 0x%04h ", read_addr) : "",
             write_on ? $sformatf("write 0x%08h to %s", write_data, write_name) : "");

    // the threads of the traffic were stopped where they stood
    abort_threads = 0;
    abort_busy = 0;
    foreach (random_posted[i]) begin
      uln_tb_random_item item = random_posted[i];
      if (item.abort_requested && item.outcome < 0) item.abort_cut = 1;
      if (item.rule != null) item.rule.count = 0;
    end

    // Jobs are forgotten once the reset has been sampled, because a burst handed over at the edge
    // before it is still legal. From then on no burst may reach their buffers.
    fork
      env.axil.reset(length, read_addr, read_data, write_addr, write_data, read_on, write_on);
      begin
        repeat (2) @(posedge vif.clk);
        env.forget_jobs();
        data_bursts = env.data_mem.bursts.size();
        data_requests = env.data_mem.requests.size();
        harq_bursts = env.harq_mem.bursts.size();
      end
    join
    if (read_on)
      env.check(read_data == read_expected, $sformatf(
                "%s: read of 0x%04h in the first cycle after it returned 0x%08h, expected 0x%08h",
                what, read_addr, read_data, read_expected));
    if (write_on) begin
      env.expect_addr(write_addr, write_data & write_mask, '1, $sformatf(
                      "%s written in the first cycle after %s", write_name, what));
      env.axil.write(write_addr, write_reset);
    end
    env.check(env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == 0 &&
              env.harq_mem.open_reads() == 0 && env.harq_mem.open_writes() == 0, $sformatf(
              "%s: memory model ports kept bursts through reset", what));
    env.check_reset_values($sformatf("after %s", what));

    // jobs that completed before the reset are judged up to it, the others are lost
    foreach (random_posted[i]) begin
      if (!random_posted[i].job.done) continue;
      random_judge(random_posted[i]);
      done++;
    end
    random_posted.delete();
    board.forget();

    // reprogrammed, and quiet until enabled
    env.start(random_defaults, 8'hFF, 8, 16, 0);
    env.check(env.data_mem.bursts.size() == data_bursts && env.data_mem.requests.size() ==
              data_requests && env.harq_mem.bursts.size() == harq_bursts, $sformatf(
              "%s: burst presented after the reset before CONTROL.ENABLE was set", what));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    $display("[%0d] %s: %0d jobs judged up to it, traffic resumed", env.cycle(), what, done);
  endtask

  // a round that a reset may cut short and that then resumes, until its jobs are done
  task automatic random_reset_round(int round, uln_tb_random_item streams[$]);
    uln_tb_random_item heads[$] = streams;
    uln_tb_random_item rest[$];
    bit finished;
    forever begin
      finished = 0;
      random_posted.delete();
      if (reset_next >= reset_kinds.size() || reset_rounds[reset_next] > round) begin
        random_round(round, heads, random_spare);
        return;
      end
      fork
        begin
          fork
            begin
              random_round(round, heads, random_spare);
              finished = 1;
            end
            random_reset_wait(reset_kinds[reset_next], reset_delays[reset_next]);
          join_any
          disable fork;
        end
      join
      if (finished) return;
      random_reset_pulse(reset_kinds[reset_next], reset_lengths[reset_next]);
      reset_next++;
      random_resume(heads, rest);
      heads = rest;
    end
  endtask

  // the random traffic with resets at random points of it
  task automatic test_random_reset();
    string kinds[$] = '{
        "both masters",
        "HARQ write-back",
        "descriptor fetch",
        "completion write",
        "AXI-Lite write",
        "AXI-Lite read",
        "random cycle"
    };
    int resets = kinds.size();
    void'($value$plusargs("resets=%d", resets));
    if (!env.harq_en) $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    random_plan();

    // one reset in four has the shortest length, one sampled edge
    for (int k = 0; k < resets; k++) begin
      reset_kinds.push_back(kinds[k%kinds.size()]);
      reset_lengths.push_back(k % 4 == 0 ? 1 : 2 + $urandom % 31);
    end
    reset_kinds.shuffle();
    reset_lengths.shuffle();
    // the last round is left for a reset that found no traffic of its kind in its own round
    for (int k = 0; k < resets; k++) begin
      reset_rounds.push_back(k * (random_round_count > 1 ? random_round_count - 1 : 1) / resets);
      reset_delays.push_back(1000 + $urandom % 30_000);
      $display("random reset %0d: %s, %0d cycles, round %0d, at least %0d cycles in", k,
               reset_kinds[k], reset_lengths[k], reset_rounds[k], reset_delays[k]);
    end

    for (int r = 0; r < random_round_count; r++) begin
      if (random_rounds.exists(r)) random_reset_round(r, random_rounds[r]);
    end
    for (int k = reset_next; k < reset_kinds.size(); k++)
      env.fail($sformatf("random reset %0d (%s) never came", k, reset_kinds[k]));
    $display("random reset: %0d resets, %0d streams cut short, %0d jobs posted again, %0d processes continued across a reset",
             reset_next, reset_lost, reset_again, reset_kept);
    random_summary();
  endtask
