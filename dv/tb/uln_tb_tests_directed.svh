  task automatic run_directed(string name, output bit found);
    found = 1'b1;
    case (name)
      "r13_reuse": test_r13_reuse();
      "r13_old_in_slot": test_r13_old_in_slot();
      "seq_wrap": test_seq_wrap();
      "irq_saturation": test_irq_saturation();
      "abort_error_cycle": test_abort_error_cycle();
      "rw_error_cycle": test_rw_error_cycle();
      "ncb_filler": test_ncb_filler();
      "short_g": test_short_g();
      "harq_record_window": test_harq_record_window();
      default: found = 1'b0;
    endcase
  endtask

  task automatic expect_no_pending_abort(string what);
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.expect_addr(16'(uln_tb_pending_abort_reg(i)), 0, hdr("ULN_PENDING_VALID"), what);
    end
  endtask

  task automatic quiesce(bit on, string what);
    if (on) begin
      env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
      env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_QUIESCED"), hdr("ULN_STATUS_QUIESCED"),
                   400_000, what);
    end else begin
      env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    end
  endtask

  // R13: the abort names the completed job's sequence number after its ring index was reused
  task automatic test_r13_reuse();
    uln_tb_vec vec = small_vector();
    uln_tb_job old_job;
    uln_tb_job fresh;
    uln_tb_job fillers[$];
    int outcome;

    env.reset();
    env.start(vec, 8'h04, 4, 16);

    old_job = make_job(vec, 2, "R13 completed job");
    env.post(old_job);
    env.wait_job(old_job);
    for (int i = 0; i < 3; i++) begin
      fillers.push_back(make_job(vec, 2, "R13 filler"));
      env.post(fillers[$]);
    end
    env.drain(400_000, "R13 fillers");

    // unfetched job on the reused index
    quiesce(1, "R13 quiesce");
    fresh = make_job(vec, 2, "R13 new job at a reused index, unfetched");
    env.post(fresh);
    env.check(fresh.ring_index == old_job.ring_index, $sformatf(
              "R13: new job at index %0d, completed job was at %0d", fresh.ring_index,
              old_job.ring_index));
    env.abort(2, old_job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "R13: abort of completed seq %0d with its index reused: outcome %0d, refused expected",
              old_job.seq, outcome));
    expect_no_pending_abort("R13: pending-abort entry after a refused abort");
    quiesce(0, "");
    env.drain(400_000, "R13 new job, unfetched at the abort");

    // running job on the reused index
    old_job = fresh;
    for (int i = 0; i < 3; i++) begin
      env.post(make_job(vec, 2, "R13 filler"));
    end
    env.drain(400_000, "R13 fillers");
    env.data_mem.read_latency_min = 150;
    env.data_mem.read_latency_max = 300;
    fresh = make_job(small_vector(1), 2, "R13 new job at a reused index, in a slot");
    env.post(fresh);
    env.check(fresh.ring_index == old_job.ring_index, "R13: second reuse is at another index");
    while (fresh.in_region.reads == 0 && !fresh.done) env.wait_cycles(4);
    env.check(!fresh.done, "R13: the new job completed before the abort");
    env.abort(2, old_job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "R13: abort of completed seq %0d with its index in a slot: outcome %0d, refused expected",
              old_job.seq, outcome));
    env.data_mem.read_latency_min = 1;
    env.data_mem.read_latency_max = 24;
    env.drain(400_000, "R13 new job in a slot at the abort");
    expect_no_pending_abort("R13: pending-abort entry after the jobs completed");
  endtask

  // R13 the other way: the new job on a reused index is aborted while the old one still decodes
  task automatic test_r13_old_in_slot();
    uln_tb_vec vec = small_vector();
    uln_tb_vec long_vec = small_vector(1);
    uln_tb_job old_job;
    uln_tb_job fresh;
    uln_tb_job last_filler;
    bit [31:0] seq;
    int outcome;

    env.reset();
    env.start(vec, 8'h08, 4, 16);

    for (int round = 0; round < 2; round++) begin
      string how = round == 0 ? "in a slot" : "unfetched";
      env.data_mem.read_latency_min = 200;
      env.data_mem.read_latency_max = 400;
      old_job = make_job(long_vec, 3, {"R13 old job, new one aborted ", how});
      env.post(old_job);
      for (int i = 0; i < 3; i++) begin
        last_filler = make_job(vec, 3, "R13 filler behind the old job");
        env.post(last_filler);
      end
      do begin
        env.read_ring(3, "ULN_RING_SEQ", seq);
        env.wait_cycles(8);
      end while (seq[15:0] != 16'(last_filler.seq + 1) && !old_job.done);
      if (round == 1) quiesce(1, "R13 quiesce with the old job in a slot");

      fresh = make_job(vec, 3, {"R13 new job on the old job's index, aborted ", how});
      fresh.expect_kind = EXPECT_STATUS;
      fresh.exp_status = int'(hdr("ULN_ST_ABORTED"));
      if (round == 1) fresh.no_data = 1;
      env.post(fresh);
      env.check(fresh.ring_index == old_job.ring_index, "R13: the new job is not on the old index");
      if (round == 0) begin
        do begin
          env.read_ring(3, "ULN_RING_SEQ", seq);
          env.wait_cycles(4);
        end while (seq[15:0] != 16'(fresh.seq + 1) && !old_job.done);
      end
      env.check(!old_job.done, $sformatf("R13 %s: the old job completed before the abort", how));
      env.abort(3, fresh.seq, outcome);
      env.check(outcome == int'(hdr(round == 0 ? "ULN_ABORT_KILLED" : "ULN_ABORT_PENDING")),
                $sformatf("R13 %s: abort of the new job: outcome %0d", how, outcome));
      env.check(!old_job.done, $sformatf("R13 %s: the old job completed at the abort", how));
      env.data_mem.read_latency_min = 1;
      env.data_mem.read_latency_max = 24;
      if (round == 1) quiesce(0, "");
      env.drain(600_000, {"R13 new job aborted ", how});
    end
  endtask

  // descriptor-error jobs straight from the ring, for counts that need tens of thousands of jobs
  task automatic fill_ring_with_bad(int ring);
    byte unsigned desc[64];
    uln_tb_desc_clear();
    env.set_field("opcode", 0);
    env.set_field("tag", 32'hBAD0_0000 | ring);
    uln_tb_desc_bytes(desc);
    for (int i = 0; i < env.ring_size[ring]; i++) begin
      foreach (desc[b]) env.data_mem.write_byte(env.ring_base[ring] + 64 * i + b, desc[b]);
    end
  endtask

  // post count such jobs, take and check their records, and keep software's ring state in step
  task automatic run_bad(int ring, int count, bit move_cons = 1);
    int size = env.ring_size[ring];
    int posted = 0;
    int taken = 0;
    int waiting[int];
    bit [31:0] value;
    longint unsigned last_progress = env.cycle();
    while (taken < count) begin
      int batch = size - 1 - (posted - taken);
      int prod;
      if (batch > count - posted) batch = count - posted;
      for (int i = 0; i < batch; i++) begin
        waiting[env.ring_seq[ring]] = env.ring_prod[ring];
        env.ring_seq[ring]  = (env.ring_seq[ring] + 1) & 'hFFFF;
        env.ring_prod[ring] = (env.ring_prod[ring] + 1) % size;
      end
      posted += batch;
      if (batch != 0) env.write_ring(ring, "ULN_RING_PROD", env.ring_prod[ring]);
      env.wait_cycles(64);

      env.read_reg("ULN_REG_CPL_PROD", value);
      prod = int'(value[15:0]);
      while (env.cpl_cons != prod) begin
        byte unsigned record[32];
        int seq;
        env.read_record(env.cpl_cons, record);
        seq = int'(uln_tb_cpl_field(record, "seq"));
        if (uln_tb_cpl_field(record, "queue") != ring || !waiting.exists(seq)) begin
          env.fail($sformatf("record %0d names queue %0d seq %0d, which is not outstanding",
                             env.cpl_cons, uln_tb_cpl_field(record, "queue"), seq));
        end else begin
          env.check(uln_tb_cpl_field(record, "status") == hdr("ULN_ST_DESC_ERROR") &&
                    uln_tb_cpl_field(record, "ring_index") == waiting[seq] &&
                    uln_tb_cpl_field(record, "blocks") == 0, $sformatf(
                    "record of seq %0d: status 0x%02h, index %0d (posted at %0d), blocks %0d", seq,
                    uln_tb_cpl_field(record, "status"), uln_tb_cpl_field(record, "ring_index"),
                    waiting[seq], uln_tb_cpl_field(record, "blocks")));
          waiting.delete(seq);
        end
        env.cpl_cons = (env.cpl_cons + 1) % env.cpl_size;
        env.records++;
        taken++;
        last_progress = env.cycle();
      end
      if (move_cons) env.write_reg("ULN_REG_CPL_CONS", env.cpl_cons);
      if (env.cycle() - last_progress > 200_000) begin
        env.fail($sformatf("%0d of %0d descriptor-error jobs completed, then none for 200,000 cycles",
                           taken, count));
        return;
      end
      if (env.failures > 20) return;
    end
    env.read_ring(ring, "ULN_RING_CONS", value);
    env.ring_cons[ring] = int'(value[15:0]);
  endtask

  // SEQ runs through 65,536 in one ring, and an abort is decided across the wrap
  task automatic test_seq_wrap();
    localparam int RING = 6;
    uln_tb_vec vec = small_vector();
    uln_tb_job jobs[$];
    int outcome;
    int entries;
    bit [31:0] value;
    longint unsigned start;

    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'(1 << RING), 64, 64);
    fill_ring_with_bad(RING);
    start = env.cycle();
    run_bad(RING, 65_532);
    $display("seq wrap: 65,532 descriptor-error jobs in %0d cycles", env.cycle() - start);
    env.expect_ring(RING, "ULN_RING_SEQ", 65_532);

    // six jobs across the wrap, held unfetched
    quiesce(1, "quiesce before the wrap");
    for (int i = 0; i < 6; i++) begin
      jobs.push_back(make_job(vec, RING, $sformatf("job %0d across the SEQ wrap", i)));
      env.post(jobs[$]);
    end
    env.check(jobs[3].seq == 65_535 && jobs[4].seq == 0, $sformatf(
              "software sequence numbers %0d and %0d, 65535 and 0 expected", jobs[3].seq,
              jobs[4].seq));
    foreach (jobs[i]) begin
      if (i == 3 || i == 4) begin
        env.abort(RING, jobs[i].seq, outcome);
        env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
                  "abort of unfetched seq %0d across the wrap: outcome %0d, pending expected",
                  jobs[i].seq, outcome));
        jobs[i].expect_kind = EXPECT_STATUS;
        jobs[i].exp_status = int'(hdr("ULN_ST_ABORTED"));
        jobs[i].no_data = 1;
        jobs[i].in_region.forbidden = 1;
        jobs[i].out_region.forbidden = 1;
        jobs[i].out_region.writable = 0;
      end
    end
    env.abort(RING, 2, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of seq 2, not yet posted after the wrap: outcome %0d, refused expected",
              outcome));
    env.abort(RING, 65_531, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of seq 65531, completed before the wrap: outcome %0d, refused expected",
              outcome));
    entries = 0;
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.axil.read(16'(uln_tb_pending_abort_reg(i)), value);
      if (value & hdr("ULN_PENDING_VALID")) begin
        int seq = int'(value >> hdr("ULN_PENDING_SEQ_SHIFT")) & 'hFFFF;
        entries++;
        env.check((value & 7) == RING && (seq == 65_535 || seq == 0), $sformatf(
                  "PENDING_ABORT %0d holds 0x%08h", i, value));
      end
    end
    env.check(entries == 2, $sformatf("%0d pending-abort entries, 2 expected", entries));

    quiesce(0, "");
    env.drain(400_000, "jobs across the SEQ wrap");
    env.expect_ring(RING, "ULN_RING_SEQ", 2);
    expect_no_pending_abort("pending-abort entry after the wrap");

    // a running job just after the wrap is killed by its own number only
    begin
      uln_tb_job victim = make_job(small_vector(1), RING, "running job after the wrap");
      uln_tb_job after = make_job(vec, RING, "job behind it");
      victim.overrides["early_term"] = 0;
      victim.overrides["max_iter"] = 63;
      victim.expect_kind = EXPECT_STATUS;
      victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
      env.post(victim);
      env.post(after);
      while (victim.in_region.reads == 0 || env.data_mem.open_reads() != 0) env.wait_cycles(4);
      env.abort(RING, victim.seq, outcome);
      env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
                "abort of running seq %0d: outcome %0d, killed expected", victim.seq, outcome));
      env.drain(400_000, "running job after the wrap");
    end
  endtask

  // IRQ_PENDING stops at 0xFFFF while COAL_COUNT asks for 0xFFFF completions
  task automatic test_irq_saturation();
    localparam int RING = 5;
    uln_tb_vec vec = small_vector();
    bit [31:0] value;
    longint unsigned start;

    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'(1 << RING), 64, 64);
    fill_ring_with_bad(RING);
    env.write_reg("ULN_REG_COAL_COUNT", 'hFFFF);
    env.write_reg("ULN_REG_COAL_TIMER", 0);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));

    start = env.cycle();
    run_bad(RING, 40_000);
    env.expect_reg("ULN_REG_IRQ_PENDING", 40_000);
    env.check(env.axil.vif.irq == 0, "irq high with 40,000 completions pending and COAL_COUNT 0xFFFF");
    run_bad(RING, 65_534 - 40_000);
    $display("irq: 65,534 descriptor-error jobs in %0d cycles", env.cycle() - start);
    env.expect_reg("ULN_REG_IRQ_PENDING", 65_534);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
    env.check(env.axil.vif.irq == 0, "irq high one completion short of COAL_COUNT");

    run_bad(RING, 1);
    env.wait_cycles(16);
    env.expect_reg("ULN_REG_IRQ_PENDING", 'hFFFF);
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.check(env.axil.vif.irq == 1, "irq low with IRQ_PENDING at COAL_COUNT 0xFFFF");

    // further completions are written but the count holds
    run_bad(RING, 70);
    env.expect_reg("ULN_REG_IRQ_PENDING", 'hFFFF);
    env.check(env.axil.vif.irq == 1, "irq low after IRQ_PENDING saturated");

    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.wait_cycles(4);
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.check(env.axil.vif.irq == 0, "irq high after COMPLETION was cleared");
    run_bad(RING, 3);
    env.expect_reg("ULN_REG_IRQ_PENDING", 3);
    env.post(make_job(vec, RING, "decode after the saturation"));
    env.drain(200_000, "decode after the saturation");
    env.expect_reg("ULN_REG_IRQ_PENDING", 4);
  endtask

  // first cycle at which the job table saw an abort kill and an error response, over all slots
  longint unsigned error_at;
  longint unsigned abort_at;
  bit read_write_met;

  task automatic watch_job_table();
    fork
      forever begin
        @(posedge env.axil.vif.clk);
        for (int s = 0; s < env.slots; s++) begin
          if (probe.table_bus_error(s) && error_at == 0) error_at = env.cycle();
          if (probe.table_abort_kill(s) && abort_at == 0) abort_at = env.cycle();
          if (probe.data_read_error(s) && probe.data_write_error(s)) read_write_met = 1;
        end
      end
    join_none
  endtask

  // an error response of one job reaches the job table while an abort of it is decided
  // The decision takes three cycles and ends in the cycle of the abort's kill, and an error that
  // lands in any of them came from a response in or after the ABORT write's cycle.
  task automatic test_abort_error_cycle();
    uln_tb_vec vec = small_vector(1);
    int error_delay = -1;
    int abort_delay = -1;
    int same = 0;
    int abort_first = 0;
    int error_first = 0;

    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'h02, 32, 64);
    watch_job_table();

    // error delay from PROD, then abort delay from the register write
    for (int trial = 0; trial < 2; trial++) begin
      uln_tb_job job = make_job(vec, 1, trial == 0 ? "error delay probe" : "abort delay probe");
      uln_tb_err_rule rule;
      longint unsigned start;
      int outcome;
      job.expect_kind = EXPECT_STATUS;
      job.exp_status = int'(hdr(trial == 0 ? "ULN_ST_BUS_ERROR" : "ULN_ST_ABORTED"));
      job.blocks_exact = 1;
      env.post(job, 0);
      if (trial == 0) begin
        rule = env.data_mem.add_error(0, -1, job.in_addr, job.in_addr + 1, 0, 1, 2'b10);
      end
      error_at = 0;
      abort_at = 0;
      env.advance(1);
      start = env.cycle();
      if (trial == 0) begin
        env.wait_job(job);
        error_delay = int'(error_at - start);
      end else begin
        while (job.in_region.reads == 0) env.wait_cycles(1);
        env.wait_cycles(20);
        start = env.cycle();
        env.abort(1, job.seq, outcome);
        env.wait_job(job);
        abort_delay = int'(abort_at - start);
      end
      env.data_mem.rules.delete();
      env.wait_cycles(100);
    end
    $display("abort race: error reaches the job table %0d cycles after PROD, an abort %0d cycles after its call",
             error_delay, abort_delay);
    env.check(error_delay > 0 && abort_delay > 0, "abort race: the probe runs saw no error or no abort");

    // abort calls swept over the error cycle
    for (int step = -6; step <= 6; step++) begin
      uln_tb_job job = make_job(vec, 1, $sformatf("abort and error, step %0d", step));
      uln_tb_err_rule rule;
      int outcome;
      int wait_for = error_delay - abort_delay + step;
      env.post(job, 0);
      rule = env.data_mem.add_error(0, -1, job.in_addr, job.in_addr + 1, 0, 1, 2'b10);
      error_at = 0;
      abort_at = 0;
      env.advance(1);
      if (wait_for > 0) env.wait_cycles(wait_for);
      env.abort(1, job.seq, outcome);
      env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
                "abort and error, step %0d: outcome %0d, killed expected whichever cause came first",
                step, outcome));
      env.wait_cycles(4);
      job.expect_kind = EXPECT_STATUS;
      job.blocks_exact = 1;
      if (error_at != 0 && (abort_at == 0 || error_at + 2 < abort_at)) begin
        job.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
        error_first++;
      end else begin
        job.exp_status = int'(hdr("ULN_ST_ABORTED"));
        if (error_at != 0 && error_at <= abort_at) same++;
        else abort_first++;
      end
      env.wait_job(job);
      env.data_mem.rules.delete();
      env.wait_cycles(100);
    end
    $display("abort race: %0d aborts first, %0d errors during the decision, %0d errors first",
             abort_first, same, error_first);
    env.check(same != 0, "abort race: no step put the error in the abort's decision cycles");
  endtask

  // a read and a write error response of one slot in the same cycle complete the job once
  // The job's last block has its first LLR burst held at the memory, so blocks ahead of it decode
  // and write payload while that read is open. The held read answers OKAY on every beat but its
  // last, which carries SLVERR, and the first payload burst is held for a SLVERR write response.
  // Once both wait, the write response goes out and the read's last beat skew cycles after it.
  task automatic rw_error_pair(uln_tb_vec vec, uln_tb_vec beside, int skew, output bit bus_met,
                               output bit captures_met);
    uln_tb_job job = make_job(vec, 0, $sformatf("read and write error, skew %0d", skew));
    uln_tb_job other = make_job(beside, 1, $sformatf("beside the error pair, skew %0d", skew));
    uln_tb_hold read;
    uln_tb_hold write;
    longint unsigned unit = vec.get("qm") * vec.get("layers");
    longint unsigned e_last = unit * ((vec.get("g") / unit + vec.c - 1) / vec.c);
    longint unsigned last_block;
    longint unsigned start;

    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
    job.blocks_exact = 1;
    env.post(job, 0);
    env.post(other, 0);

    // the line after the one block C-2 ends in, so the held burst is one of the last block's
    last_block = ((job.in_addr + job.in_bytes - e_last) >> 6 << 6) + 64;
    read = env.data_mem.add_hold(0, 1, last_block, job.in_addr + job.in_bytes, 2'b10);
    write = env.data_mem.add_hold(1, 4, job.out_addr, job.out_addr + job.out_bytes, 2'b10);
    read_write_met = 0;
    env.advance(0);
    env.advance(1);

    start = env.cycle();
    while (!(read.waiting && write.waiting) && env.cycle() - start < 400_000) begin
      env.wait_cycles(1);
      if (env.cycle() % 64 == 0) env.service();
    end
    env.check(read.waiting && write.waiting, $sformatf(
              "skew %0d: the held read (%0d) and write (%0d) never waited together", skew,
              read.waiting, write.waiting));
    env.data_mem.release_pair(read, write, read.beats + 8, skew);
    env.wait_job(job, 400_000);
    env.drain(1_000_000, $sformatf("job beside the error pair, skew %0d", skew));

    bus_met = read.waiting && write.waiting && read.answered == write.answered;
    captures_met = read_write_met;
    $display(
        "read and write errors: skew %0d, read of %0d beats at 0x%0h held %0d cycles, write at 0x%0h held %0d cycles, responses taken at %0d and %0d, captures met %0d",
        skew, read.beats, read.addr, write.answered - read.waiting_since, write.addr,
        write.answered - write.waiting_since, read.answered, write.answered, captures_met);
    if (read.waiting && write.waiting) begin
      env.check(longint'(read.answered) - longint'(write.answered) == longint'(skew), $sformatf(
                "skew %0d: read response taken at %0d and write response at %0d", skew,
                read.answered, write.answered));
    end
    env.data_mem.holds.delete();
  endtask

  task automatic test_rw_error_cycle();
    uln_tb_vec list[$];
    uln_tb_vec found[$];
    uln_tb_vec vec;
    uln_tb_vec beside;
    int bus_skew = 99;
    int capture_skew = 99;

    bulk("multiblock.vec", list);
    usable(list, "multiblock", found);
    foreach (found[i]) if (vec == null || found[i].c > vec.c) vec = found[i];
    foreach (found[i]) begin
      if (found[i] != vec && (beside == null || found[i].c < beside.c)) beside = found[i];
    end
    if (vec == null) $fatal(1, "FAIL: multiblock.vec has no usable job");
    if (beside == null) beside = vec;
    $display("read and write errors: %0d blocks, Zc %0d, %0d LLR bytes", vec.c, vec.zc,
             vec.llr.size());
    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'h03, 32, 64);
    watch_job_table();

    // the unit bench finds the error captures a few cycles off the bus responses, so the read is
    // swept around the write
    for (int skew = -4; skew <= 4; skew++) begin
      bit bus_met;
      bit captures_met;
      rw_error_pair(vec, beside, skew, bus_met, captures_met);
      if (bus_met && bus_skew == 99) bus_skew = skew;
      if (captures_met && capture_skew == 99) capture_skew = skew;
    end
    env.post(make_job(vec, 0, "decode after the error pairs"));
    env.post(make_job(beside, 1, "decode after the error pairs"));
    env.drain(2_000_000, "decode after the error pairs");
    $display(
        "read and write errors: responses met at the data master at skew %0d, error captures of the slot met at skew %0d",
        bus_skew, capture_skew);
    env.check(bus_skew == 0, "the read and write error responses were not taken in one cycle");
    env.check(capture_skew != 99,
              "no skew put the read and write error captures of the slot in one cycle");
  endtask

  // A combining job reaches its process after the holder's last response and before the holder's
  // record address appears, because that address waits behind another job's payload address on a
  // stopped address channel. The combining job is dispatched after the holder's record issue and
  // must match the model.
  task automatic test_harq_record_window();
    localparam int PROCESS = 50;
    uln_tb_vec pair[$];
    uln_tb_vec others[$];
    uln_tb_job first;
    uln_tb_job second;
    uln_tb_job other;
    uln_tb_hold payload;
    longint unsigned start;
    longint unsigned released;
    longint unsigned touched = 0;
    bit record_seen = 0;

    harq_vectors("harq.vec", 10, pair);
    harq_vectors("harq.vec", 11, others);
    env.data_mem.set_quiet();
    harq_start(pair[0], 8'h07);

    // the first transmission writes one payload beat and no reports, so holding that write's
    // response leaves it with no address still to send
    first = harq_job(pair[0], 0, PROCESS, "first transmission, record held back");
    first.overrides["report"] = 0;
    first.out_align = 0;
    second = harq_job(pair[1], 1, PROCESS, "combining job inside the record window");
    other = harq_job(others[0], 2, PROCESS + 1, "payload address stopped at the data master");
    env.post(first, 0);
    payload = env.data_mem.add_hold(1, 4, first.out_addr, first.out_addr + first.out_bytes, 2'b00);
    env.advance(0);
    harq_wait_reads(first);
    env.post(second);

    start = env.cycle();
    while (!payload.waiting && env.cycle() - start < 200_000) env.wait_cycles(1);
    env.check(payload.waiting, "the first transmission's payload write never arrived");

    // the other job's payload address stops the channel, so no later address is presented
    env.data_mem.aw_ready_pct = 0;
    env.post(other);
    start = env.cycle();
    forever begin
      uln_tb_burst_t request;
      if (env.data_mem.requests.size() != 0) begin
        request = env.data_mem.requests[$];
        if (other.out_region.overlaps_lines(request.addr >> 6, request.addr >> 6) ||
            (other.report_region != null &&
             other.report_region.overlaps_lines(request.addr >> 6, request.addr >> 6)))
          break;
      end
      if (env.cycle() - start > 200_000) begin
        env.fail("the other job's payload address never reached the data master");
        break;
      end
      env.wait_cycles(1);
    end

    // the record of the first job can now be issued, but its address cannot be presented
    env.data_mem.release_hold(payload, 1);
    released = env.cycle();
    start = released;
    while (touched == 0 && env.cycle() - start < 200_000) begin
      touched = harq_first_burst(second, 0, released);
      env.wait_cycles(1);
    end
    foreach (env.data_mem.requests[i]) begin
      if (env.data_mem.requests[i].id == 7 && env.data_mem.requests[i].cycle >= released)
        record_seen = 1;
    end
    $display("[%0d] record window: payload response released at %0d, combining read at %0d, record address presented %0d",
             env.cycle(), released, touched, record_seen);
    env.check(touched != 0,
              "the combining job did not read its process while the address channel was stopped");
    env.check(!record_seen, "a completion address was presented while the address channel was stopped");

    env.data_mem.aw_ready_pct = 100;
    env.drain(400_000, "record window");
    env.check(first.record_request > touched && touched > first.last_response, $sformatf(
              "combining read at %0d, holder's last response at %0d, record address at %0d",
              touched, first.last_response, first.record_request));
    env.check(env.harq_window_touches != 0,
              "no access was counted between the holder's last response and its record address");
    harq_table('{}, "after the record window");
    env.data_mem.holds.delete();
  endtask

  // a job the validation rules refuse, expected from the rule and not from the testbench's table
  task automatic refused_job(uln_tb_vec vec, string label, string key1, longint value1,
                             string key2 = "", longint value2 = 0);
    uln_tb_job job = make_job(vec, 6, label);
    job.overrides[key1] = value1;
    if (key2 != "") job.overrides[key2] = value2;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_DESC_ERROR"));
    job.no_data = 1;
    job.blocks_exact = 1;
    env.post(job);
  endtask

  // Ncb at or below K - 2 Zc through LBRM is a descriptor error
  task automatic test_ncb_filler();
    uln_tb_vec vec = small_vector();
    int k = int'(uln_tb_segment(vec.get("tbs"), int'(vec.get("bg2")), "k"));
    int zc = int'(uln_tb_segment(vec.get("tbs"), int'(vec.get("bg2")), "zc"));

    env.reset();
    env.start(vec, 8'hFF);

    // Ncb = floor(3 TBS_LBRM / 2) for one block
    env.check(vec.c == 1, "the Ncb case needs a one-block vector");
    refused_job(vec, "Ncb at the filler end", "lbrm", 1, "tbs_lbrm", 2 * (k - 2 * zc) / 3);
    refused_job(vec, "Ncb of 1", "lbrm", 1, "tbs_lbrm", 1);
    env.post(make_job(vec, 6, "valid descriptor after the Ncb errors"));
    env.drain(400_000, "Ncb errors");
  endtask

  // G with fewer symbols than blocks would leave a block with E_r = 0
  task automatic test_short_g();
    uln_tb_vec list[$];
    uln_tb_vec found[$];
    uln_tb_vec vec;
    longint unit;

    bulk("multiblock.vec", list);
    usable(list, "multiblock", found);
    if (found.size() == 0) $fatal(1, "FAIL: multiblock.vec has no usable job");
    vec = found[0];
    unit = vec.get("qm") * vec.get("layers");

    env.reset();
    env.start(vec, 8'hFF);
    refused_job(vec, "G one symbol short of C", "g", unit * (vec.c - 1));
    refused_job(vec, "G of one symbol", "g", unit);
    env.post(make_job(vec, 6, "valid descriptor after the G errors"));
    env.drain(2_000_000, "G errors");
  endtask
