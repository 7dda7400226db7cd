  task automatic run_refused(string name, output bit found);
    found = 1'b1;
    case (name)
      "refused_harq": test_refused_harq();
      "refused_harq_kill": test_refused_harq_kill();
      "refused_harq_between": test_refused_harq_between();
      default: found = 1'b0;
    endcase
  endtask

  // HARQ jobs with RETRY set, which a build without the retry refuses as unsupported
  task automatic refused_start(uln_tb_vec defaults);
    if (env.retry_en) $fatal(1, "FAIL: this test needs a build without the retry");
    harq_start(defaults);
    env.data_mem.set_quiet();
    env.harq_mem.set_quiet();
  endtask

  function uln_tb_job unsupported_harq_job(uln_tb_vec vec, int ring, int pid, string label);
    uln_tb_job job = harq_job(vec, ring, pid, label);
    job.overrides["retry"] = 1;
    expect_unsupported(job);
    env.check(env.build_status(job) == int'(hdr("ULN_ST_UNSUPPORTED")), $sformatf(
              "%s: testbench rule does not refuse RETRY in this build", job.name()));
    return job;
  endfunction

  function void refused_expect_abort(uln_tb_job job);
    expect_aborted(job);
    job.no_data = 1;
  endfunction

  // the soft buffer that the model's first transmission leaves, written into the process
  function void refused_preload(uln_tb_vec first, int pid);
    longint unsigned base = env.harq_base + longint'(pid) * env.harq_stride;
    int ncb = first.n_cb();
    if (first.get("harq_first") == 0 || first.harq.size() != first.c * ncb)
      $fatal(1, "FAIL: %s is no first transmission with a soft buffer", first.source);
    harq_clear(pid);
    for (int r = 0; r < first.c; r++) begin
      for (int i = 0; i < ncb; i++)
        env.harq_mem.write_byte(base + longint'(r) * first.soft_stride() + i, first.harq[r*ncb+i]);
    end
  endfunction

  function longint unsigned descriptor_response(uln_tb_job job);
    foreach (env.data_mem.responses[i]) begin
      uln_tb_burst_t burst = env.data_mem.responses[i];
      if (!burst.write && burst.id == 0 && burst.cycle >= job.post_cycle &&
          job.desc_addr >= burst.addr && job.desc_addr < burst.addr + 64 * burst.beats)
        return burst.cycle;
    end
    return 0;
  endfunction

  function bit in_soft_blocks(uln_tb_job job, longint unsigned line);
    for (int r = 0; r < job.vec.c; r++) begin
      longint unsigned lo = job.harq_addr + longint'(r) * job.vec.soft_stride();
      if (line >= lo >> 6 && line <= (lo + job.vec.n_cb() - 1) >> 6) return 1;
    end
    return 0;
  endfunction

  // Every HARQ burst on the process from a cycle on must be the owner's: after its descriptor
  // response and inside its soft blocks. Where a refused job has a larger Ncb than the owner, a
  // pass over its own blocks would also reach lines outside the owner's.
  function void refused_no_harq(int pid, uln_tb_job owner, longint unsigned since, string what);
    longint unsigned lo = (env.harq_base + longint'(pid) * env.harq_stride) >> 6;
    longint unsigned hi = (env.harq_base + longint'(pid + 1) * env.harq_stride - 1) >> 6;
    longint unsigned fetched = owner == null ? 0 : descriptor_response(owner);
    int stray = 0;
    foreach (env.harq_mem.bursts[i]) begin
      uln_tb_burst_t burst = env.harq_mem.bursts[i];
      longint unsigned first = burst.addr >> 6;
      longint unsigned last = first + burst.beats - 1;
      string kind = burst.write ? "write" : "read";
      bit owned;
      if (burst.cycle < since || last < lo || first > hi) continue;
      owned = owner != null && fetched != 0 && burst.cycle > fetched;
      for (longint unsigned line = first; owned && line <= last; line++)
        owned = in_soft_blocks(owner, line);
      if (!owned && stray == 0) begin
        env.fail($sformatf(
                 "%s: HARQ %s at 0x%0h, %0d beats, cycle %0d, process %0d, owner fetched at %0d",
                 what, kind, burst.addr, burst.beats, burst.cycle, pid, fetched));
      end
      stray += !owned;
    end
    if (stray > 1)
      env.fail($sformatf("%s: %0d stray HARQ bursts on process %0d", what, stray, pid));
  endfunction

  // The log prints only the first 30 errors of a run, so each case reports its own count.
  function void refused_verdict(string what, int unsigned errors);
    $display("[%0d] case %s: %0d errors", env.cycle(), what, env.failures - errors);
  endfunction

  // cycles from a port event to the job's first LLR read
  function longint dispatch_delay(uln_tb_job job, longint unsigned from);
    if (job.in_region.reads == 0 || from == 0) return -1;
    return longint'(job.in_region.first_read) - longint'(from);
  endfunction

  // The job behind a refused one may wait for the refused job's record and for nothing else. Its
  // first LLR read must therefore trail the later of its own descriptor response and that record's
  // address by no more than the same job took alone, plus a slack of 64 cycles for a second busy
  // slot.
  function void refused_dispatch(uln_tb_job refused, uln_tb_job job, longint alone, string what);
    longint unsigned fetched = descriptor_response(job);
    longint unsigned ready = fetched > refused.record_request ? fetched : refused.record_request;
    longint delay = dispatch_delay(job, ready);
    if (fetched == 0 || refused.record_request == 0 || job.in_region.reads == 0) begin
      env.fail($sformatf("%s: descriptor response %0d, refused record address %0d, %0d LLR reads",
                         what, fetched, refused.record_request, job.in_region.reads));
      return;
    end
    $display("%s: descriptor response %0d, refused record address %0d, first LLR read %0d (%0d after the later, %0d alone)",
             what, fetched, refused.record_request, job.in_region.first_read, delay, alone);
    env.check(delay <= alone + 64, $sformatf(
              "%s: first LLR read %0d cycles after the later of descriptor and record, %0d alone",
              what, delay, alone));
  endfunction

  // A refused combining job and a refused first transmission, each followed by a combining job on
  // its process that the build decodes. The refused jobs move no data and leave the soft buffer as
  // the model's first transmission left it.
  task automatic test_refused_harq();
    uln_tb_vec rescue[$];
    uln_tb_vec pair[$];
    uln_tb_job alone;
    uln_tb_job refused;
    uln_tb_job job;
    longint delay;
    int unsigned errors;
    int pid = 140;

    harq_vectors("harq.vec", 1, rescue);
    harq_vectors("harq.vec", 10, pair);
    env.check(rescue[0].expected["tb_crc_ok"] == 0 && rescue[1].expected["tb_crc_ok"] == 1,
              "harq.vec process 1 is not a failing first and a passing combination");
    env.check(pair[0].n_cb() > rescue[1].n_cb(), $sformatf(
              "refused Ncb %0d is not above the combining job's %0d", pair[0].n_cb(),
              rescue[1].n_cb()));
    refused_start(pair[0]);

    // the combining job alone
    errors = env.failures;
    refused_preload(rescue[0], pid);
    alone = harq_job(rescue[1], 3, pid, "combining alone");
    env.post(alone);
    env.drain(200_000, "combining alone");
    delay = dispatch_delay(alone, descriptor_response(alone));
    $display("combining alone: first LLR read %0d cycles after its descriptor response", delay);
    env.check(delay >= 0, "combining alone: no descriptor response or LLR read seen");
    refused_no_harq(pid, alone, alone.post_cycle, "combining alone");
    refused_verdict("combining alone", errors);

    // refused combining job and a combining job behind it in one ring
    errors = env.failures;
    pid++;
    refused_preload(rescue[0], pid);
    refused = unsupported_harq_job(pair[1], 0, pid, "refused combining");
    job = harq_job(rescue[1], 0, pid, "combining behind a refused combining job");
    env.post(refused);
    env.post(job);
    env.drain(200_000, "combining behind a refused combining job");
    refused_no_harq(pid, job, refused.post_cycle, "refused combining, one ring");
    refused_dispatch(refused, job, delay, "refused combining, one ring");
    refused_verdict("refused combining, combining job behind it in one ring", errors);

    // refused first transmission, the combining job in another ring once it is in a slot
    errors = env.failures;
    pid++;
    refused_preload(rescue[0], pid);
    refused = unsupported_harq_job(pair[0], 1, pid, "refused first transmission");
    job = harq_job(rescue[1], 2, pid, "combining behind a refused first transmission");
    env.post(refused);
    wait_consumed(8'h02, env.ring_prod[1], 50_000, "refused first transmission fetched");
    env.post(job);
    env.drain(200_000, "combining behind a refused first transmission");
    refused_no_harq(pid, job, refused.post_cycle, "refused first transmission, two rings");
    refused_dispatch(refused, job, delay, "refused first transmission, two rings");
    refused_verdict("refused first transmission, combining job in another ring", errors);

    // both refused kinds together ahead of one combining job, with random ready and latency
    errors = env.failures;
    pid++;
    refused_preload(rescue[0], pid);
    env.data_mem.set_stress(70, 32);
    env.harq_mem.set_stress(60, 40);
    refused = unsupported_harq_job(pair[0], 4, pid, "refused first transmission, backpressure");
    env.post(refused);
    env.post(unsupported_harq_job(pair[1], 4, pid, "refused combining under backpressure"));
    job = harq_job(rescue[1], 4, pid, "combining behind two refused jobs");
    env.post(job);
    env.drain(200_000, "combining behind two refused jobs");
    refused_no_harq(pid, job, refused.post_cycle, "two refused jobs");
    refused_verdict("two refused jobs ahead of a combining job, backpressure", errors);

    harq_table('{}, "after the refused jobs");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // Refused jobs killed before their record is issued: in their slot with the completion ring
  // disabled, and before their fetch. No kill enters the process, so the combining jobs behind
  // them decode, and with the table full a kill needs no entry and its record does not wait.
  task automatic test_refused_harq_kill();
    uln_tb_vec rescue[$];
    uln_tb_vec pair[$];
    uln_tb_job refused;
    uln_tb_job job;
    uln_tb_job filler;
    int entries[$];
    int outcome;
    int unsigned errors;
    int pid = 150;

    harq_vectors("harq.vec", 1, rescue);
    harq_vectors("harq.vec", 10, pair);
    refused_start(pair[0]);

    // killed in its slot with the combining job behind it in the same ring
    errors = env.failures;
    refused_preload(rescue[0], pid);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    refused = unsupported_harq_job(pair[1], 0, pid, "refused combining killed in its slot");
    refused_expect_abort(refused);
    job = harq_job(rescue[1], 0, pid, "combining behind a refused job killed in its slot");
    env.post(refused);
    env.post(job);
    wait_consumed(8'h01, env.ring_prod[0], 50_000, "refused job and combining job fetched");
    env.wait_cycles(2000);
    env.service();
    env.check(!refused.done, "a record was written while CPL_CTRL.ENABLE was clear");
    env.abort(0, refused.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a refused job whose record waits: outcome %0d, killed expected", outcome));
    env.wait_cycles(1000);
    harq_table('{}, "after the kill of a refused job in its slot");
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "refused job killed in its slot");
    refused_no_harq(pid, job, refused.post_cycle, "refused job killed in its slot");
    harq_table('{}, "after the combining job behind the killed refused job");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    refused_verdict("refused combining killed in its slot, combining job behind it", errors);

    // killed in its slot, the combining job posted on another ring after the kill
    errors = env.failures;
    pid++;
    refused_preload(rescue[0], pid);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    refused = unsupported_harq_job(pair[0], 1, pid, "refused first transmission, killed in slot");
    refused_expect_abort(refused);
    env.post(refused);
    wait_consumed(8'h02, env.ring_prod[1], 50_000, "refused first transmission fetched");
    env.wait_cycles(500);
    env.abort(1, refused.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a refused job whose record waits: outcome %0d, killed expected",
              outcome));
    job = harq_job(rescue[1], 2, pid, "combining posted after the kill of a refused job");
    env.post(job);
    wait_consumed(8'h04, env.ring_prod[2], 50_000, "combining job fetched");
    env.wait_cycles(5000);
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "combining job after the kill of a refused job");
    refused_no_harq(pid, job, refused.post_cycle, "combining posted after the kill");
    harq_table('{}, "after the combining job posted after the kill");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    refused_verdict("refused first transmission killed in its slot, combining job after it",
                    errors);

    // aborted before its fetch, the combining job right behind it
    errors = env.failures;
    pid++;
    refused_preload(rescue[0], pid);
    quiesce(1, "before the pending abort of a refused job");
    refused = unsupported_harq_job(pair[1], 3, pid, "refused combining aborted while pending");
    refused_expect_abort(refused);
    env.post(refused);
    env.abort(3, refused.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort of an unfetched refused job: outcome %0d, pending expected", outcome));
    job = harq_job(rescue[1], 3, pid, "combining behind a refused job aborted while pending");
    env.post(job);
    quiesce(0, "");
    env.drain(200_000, "refused job aborted while pending");
    expect_no_pending_abort("after the pending abort of a refused job");
    refused_no_harq(pid, job, refused.post_cycle, "refused job aborted while pending");
    harq_table('{}, "after the combining job behind the pending abort");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    refused_verdict("refused combining aborted while pending, combining job behind it", errors);

    // with eight entries taken, a killed refused job needs none
    errors = env.failures;
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      harq_read_kill(pair[0], 160 + i, "filling the table", filler);
      env.wait_job(filler, 200_000);
      entries.push_back(160 + i);
    end
    harq_table(entries, "table filled");
    pid = 170;
    quiesce(1, "before the pending abort with the table full");
    job = unsupported_harq_job(pair[0], 5, pid + 1, "refused first transmission, pending abort");
    refused_expect_abort(job);
    env.post(job);
    env.abort(5, job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort of an unfetched refused job, table full: outcome %0d, pending expected",
              outcome));
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    refused = unsupported_harq_job(pair[1], 4, pid, "refused combining killed with the table full");
    refused_expect_abort(refused);
    env.post(refused);
    quiesce(0, "");
    wait_consumed(8'h30, env.ring_prod[4] + env.ring_prod[5], 50_000,
                  "refused jobs fetched with the table full");
    env.abort(4, refused.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a refused job with the table full: outcome %0d, killed expected", outcome));
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.wait_job(refused, 20_000);
    env.wait_job(job, 20_000);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_HARQ_INV_FULL"));
    harq_table(entries, "after refused jobs killed with the table full");

    // a record wrongly held for an entry goes out once the table has room
    foreach (entries[i]) env.write_reg("ULN_REG_HARQ_INV_CLEAR", entries[i]);
    env.drain(200_000, "refused jobs killed with the table full");
    refused_no_harq(pid, null, job.post_cycle, "refused jobs killed with the table full");
    refused_no_harq(pid + 1, null, job.post_cycle, "refused jobs killed with the table full");
    harq_table('{}, "after every entry was cleared");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid + 1);
    env.write_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"));
    refused_verdict("refused jobs killed with the table full", errors);
  endtask

  // A first transmission that the build decodes, a refused job on its process, and a combining job
  // that must combine against the first transmission's buffer as the model says.
  task automatic test_refused_harq_between();
    uln_tb_vec pair[$];
    uln_tb_job first;
    uln_tb_job refused;
    uln_tb_job job;
    int outcome;
    int unsigned errors;
    int pid = 180;

    harq_vectors("harq.vec", 10, pair);
    env.check(pair[0].expected["status"] == int'(hdr("ULN_ST_OK")) &&
                  pair[0].get("harq_first") != 0 && pair[1].get("harq_first") == 0,
              "harq.vec process 10 is not a passing first transmission and a combining job");
    refused_start(pair[0]);

    // refused combining job in the ring of both transmissions
    errors = env.failures;
    first = harq_job(pair[0], 0, pid, "first transmission");
    env.post(first);
    env.drain(200_000, "first transmission");
    refused = unsupported_harq_job(pair[1], 0, pid, "refused combining in between");
    job = harq_job(pair[1], 0, pid, "combining after a refused combining job");
    env.post(refused);
    env.post(job);
    env.drain(200_000, "combining after a refused combining job");
    refused_no_harq(pid, job, first.record_request, "refused combining between");
    refused_verdict("first transmission, refused combining, combining", errors);

    // refused first transmission in another ring, once it is in a slot
    errors = env.failures;
    pid++;
    first = harq_job(pair[0], 1, pid, "first transmission");
    env.post(first);
    env.drain(200_000, "first transmission");
    refused = unsupported_harq_job(pair[0], 2, pid, "refused first transmission in between");
    env.post(refused);
    wait_consumed(8'h04, env.ring_prod[2], 50_000, "refused first transmission fetched");
    job = harq_job(pair[1], 1, pid, "combining after a refused first transmission");
    env.post(job);
    env.drain(200_000, "combining after a refused first transmission");
    refused_no_harq(pid, job, first.record_request, "refused first transmission between");
    refused_verdict("first transmission, refused first transmission, combining", errors);

    // refused combining job aborted while pending, with random ready and latency
    errors = env.failures;
    pid++;
    env.data_mem.set_stress(70, 32);
    env.harq_mem.set_stress(60, 40);
    first = harq_job(pair[0], 3, pid, "first transmission under backpressure");
    env.post(first);
    env.drain(200_000, "first transmission under backpressure");
    quiesce(1, "before the pending abort of a refused job");
    refused = unsupported_harq_job(pair[1], 3, pid, "refused combining aborted while pending");
    refused_expect_abort(refused);
    env.post(refused);
    env.abort(3, refused.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort of an unfetched refused job: outcome %0d, pending expected", outcome));
    job = harq_job(pair[1], 3, pid, "combining after a refused job aborted while pending");
    env.post(job);
    quiesce(0, "");
    env.drain(200_000, "combining after a refused job aborted while pending");
    refused_no_harq(pid, job, first.record_request, "refused combining aborted while pending");
    refused_verdict("first transmission, refused combining aborted while pending, combining",
                    errors);

    harq_table('{}, "after the combining jobs");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask
