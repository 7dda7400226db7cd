  task automatic run_harq(string name, output bit found);
    found = 1'b1;
    case (name)
      "harq_combine": test_harq_combine();
      "harq_rv_mid": test_harq_rv_mid();
      "harq_corners": test_harq_corners();
      "harq_lock": test_harq_lock();
      "harq_abort": test_harq_abort();
      "harq_kill_window": test_harq_kill_window();
      "harq_inv_full": test_harq_inv_full();
      "harq_bus_error": test_harq_bus_error();
      "harq_reset": test_harq_reset();
      "harq_multiblock": test_harq_multiblock();
      "harq_ncb": test_harq_ncb("harq_ncb.vec", '{12, 13}, 1);
      "harq_ncb_multiblock": test_harq_ncb("harq_ncb_large.vec", '{42, 43}, 2);
      "harq_none": test_harq_none();
      default: found = 1'b0;
    endcase
  endtask

  // jobs of a HARQ case file on one process, in file order
  function void harq_vectors(string file, int pid, ref uln_tb_vec found[$]);
    uln_tb_vec list[$];
    cases(file, list);
    found.delete();
    foreach (list[i]) begin
      if (list[i].get("harq") != 0 && list[i].get("harq_pid") == pid) found.push_back(list[i]);
    end
    if (found.size() == 0) $fatal(1, "FAIL: %s has no HARQ job on process %0d", file, pid);
  endfunction

  function uln_tb_job harq_job(uln_tb_vec vec, int ring, int pid, string label);
    uln_tb_job job = make_job(vec, ring, label);
    job.overrides["harq_pid"] = pid;
    return job;
  endfunction

  task automatic harq_wait_reads(uln_tb_job job);
    longint unsigned start = env.cycle();
    while (job.in_region.reads == 0 && !job.done && env.cycle() - start < 200_000) begin
      env.wait_cycles(2);
      if (env.cycle() % 64 < 2) env.service();
    end
    env.check(job.in_region.reads != 0, $sformatf("%s never read its input", job.name()));
  endtask

  // a killed HARQ job: its process must enter the invalid-process table
  function void harq_expect_kill(uln_tb_job job, int status);
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = status;
    job.exp_harq_invalid = 1;
    job.blocks_exact = status == int'(hdr("ULN_ST_BUS_ERROR"));
  endfunction

  // a combining job on an invalid process moves no data, and its record carries HARQ_INVALID
  function void harq_expect_invalid(uln_tb_job job);
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_HARQ_INVALID"));
    job.exp_harq_invalid = 1;
    job.no_data = 1;
  endfunction

  task automatic harq_start(uln_tb_vec defaults, bit [7:0] queues = 8'hFF);
    bit [31:0] value;
    if (!env.harq_en) $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    env.reset();
    env.read_reg("ULN_REG_CAPABILITY", value);
    $display("CAPABILITY 0x%08h, HARQ %0d", value, (value & hdr("ULN_CAP_HARQ")) != 0);
    env.check((value & hdr("ULN_CAP_HARQ")) != 0,
              "CAPABILITY.HARQ reads 0 in a build with HARQ_EN 1");
    env.start(defaults, queues);
  endtask

  // processes in the invalid-process table, read through HARQ_INV_STATUS and the entries
  task automatic harq_table(int expected[$], string what);
    bit [31:0] value;
    int found[$];
    env.read_reg("ULN_REG_HARQ_INV_STATUS", value);
    env.check(int'(value & hdr("ULN_HARQ_INV_COUNT_MASK")) == expected.size(), $sformatf(
              "%s: HARQ_INV_STATUS 0x%08h, %0d entries expected", what, value, expected.size()));
    env.check(((value & hdr("ULN_HARQ_INV_FULL")) != 0) == (expected.size() == int'(hdr(
              "ULN_HARQ_INV_ENTRIES"))), $sformatf(
              "%s: HARQ_INV_STATUS.FULL wrong with %0d entries", what, expected.size()));
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      env.axil.read(16'(uln_tb_harq_inv_entry_reg(i)), value);
      if (value & hdr("ULN_ENTRY_VALID")) begin
        found.push_back(int'(value & hdr("ULN_HARQ_INV_PID_MASK")));
      end
    end
    found.sort();
    expected.sort();
    env.check(found == expected, $sformatf(
              "%s: table holds processes %p, expected %p", what, found, expected));
  endtask

  // HARQ bursts of one direction reaching a job's soft blocks, from a cycle on
  function longint unsigned harq_first_burst(uln_tb_job job, bit write, longint unsigned since);
    longint unsigned lo = job.harq_addr;
    longint unsigned hi = lo + longint'(job.vec.c) * job.vec.soft_stride();
    foreach (env.harq_mem.bursts[i]) begin
      uln_tb_burst_t burst = env.harq_mem.bursts[i];
      if (burst.write == write && burst.cycle >= since && burst.addr >= lo && burst.addr < hi)
        return burst.cycle;
    end
    return 0;
  endfunction

  // the later job reads the process only after every write of the earlier one has its response
  function longint unsigned harq_check_handover(uln_tb_job earlier, uln_tb_job later, string what);
    longint unsigned lo = earlier.harq_addr;
    longint unsigned hi = lo + longint'(earlier.vec.c) * earlier.vec.soft_stride();
    longint unsigned first_read = harq_first_burst(later, 0, later.post_cycle);
    uln_tb_burst_t writes[$];
    uln_tb_burst_t replies[$];
    bit written[longint unsigned];

    if (first_read == 0) begin
      env.fail($sformatf("%s: the combining job never read its soft buffer", what));
      return 0;
    end
    foreach (env.harq_mem.bursts[i]) begin
      if (env.harq_mem.bursts[i].write && env.harq_mem.bursts[i].id == 1)
        writes.push_back(env.harq_mem.bursts[i]);
    end
    foreach (env.harq_mem.responses[i]) begin
      if (env.harq_mem.responses[i].write && env.harq_mem.responses[i].id == 1)
        replies.push_back(env.harq_mem.responses[i]);
    end

    // write responses of one ID return in order
    foreach (writes[i]) begin
      if (writes[i].addr < lo || writes[i].addr >= hi || writes[i].cycle > first_read) continue;
      if (i >= replies.size() || replies[i].addr != writes[i].addr ||
          replies[i].cycle >= first_read) begin
        env.fail($sformatf(
                 "%s: write at 0x%0h taken at cycle %0d has no response before the read at cycle %0d",
                 what,
                 writes[i].addr,
                 writes[i].cycle,
                 first_read
                 ));
      end
      for (int k = 0; k < writes[i].beats; k++) written[(writes[i].addr>>6)+k] = 1;
    end
    for (int r = 0; r < earlier.vec.c; r++) begin
      longint unsigned first = (lo + longint'(r) * earlier.vec.soft_stride()) >> 6;
      longint unsigned last = (lo + longint'(r) * earlier.vec.soft_stride() +
                               earlier.vec.n_cb() - 1) >> 6;
      for (longint unsigned line = first; line <= last; line++) begin
        if (!written.exists(line)) begin
          env.fail($sformatf(
                   "%s: line 0x%0h of block %0d was not yet written when the later job read at cycle %0d",
                   what,
                   line << 6,
                   r,
                   first_read
                   ));
          break;
        end
      end
    end
    return first_read;
  endfunction

  // two transmissions that fail alone and pass combined, with one rv and with rv 0 then rv 2
  task automatic test_harq_combine();
    uln_tb_vec same [$];
    uln_tb_vec mixed[$];
    harq_vectors("harq.vec", 1, same);
    harq_vectors("harq.vec", 2, mixed);
    env.check(
        same[0].expected["tb_crc_ok"] == 0 && same[1].expected["tb_crc_ok"] == 1 &&
                  mixed[0].expected["tb_crc_ok"] == 0 && mixed[1].expected["tb_crc_ok"] == 1,
        "harq.vec: processes 1 and 2 are not a failing first and a passing combination");

    env.data_mem.set_stress(70, 24);
    env.harq_mem.set_stress(60, 40);
    harq_start(same[0]);
    env.post(make_job(same[0], 1, "first, rv 0"));
    env.post(make_job(same[1], 1, "combined, rv 0"));
    env.post(make_job(mixed[0], 2, "first, rv 0"));
    env.post(make_job(mixed[1], 2, "combined, rv 2"));
    env.post(make_job(small_vector(), 0, "without HARQ"));
    env.drain(400_000, "HARQ combining");

    // the same pairs again on other processes, both on one ring
    env.post(harq_job(same[0], 3, 101, "first, rv 0, process 101"));
    env.post(harq_job(same[1], 3, 101, "combined, rv 0, process 101"));
    env.drain(400_000, "HARQ combining on process 101");
    env.post(harq_job(mixed[0], 4, 65_535, "first, process 65535"));
    env.drain(400_000, "first transmission on process 65535");
    env.post(harq_job(mixed[1], 5, 65_535, "combined, process 65535"));
    env.drain(400_000, "combining on process 65535");
    harq_table('{}, "after combining");
  endtask

  // first transmissions with rv 2 and rv 3 on a soft buffer that holds old data
  task automatic test_harq_rv_mid();
    uln_tb_vec rv2[$];
    uln_tb_vec rv3[$];
    harq_vectors("harq.vec", 3, rv2);
    harq_vectors("harq.vec", 4, rv3);
    env.harq_mem.set_stress(70, 32);
    harq_start(rv2[0]);
    env.post(make_job(rv2[0], 3, "first, rv 2"));
    env.post(make_job(rv3[0], 4, "first, rv 3"));
    env.drain(400_000, "mid-buffer first transmissions");

    // the same vectors over soft buffers written by the jobs above
    env.post(harq_job(rv2[0], 5, 4, "first, rv 2, over process 4"));
    env.post(harq_job(rv3[0], 6, 3, "first, rv 3, over process 3"));
    env.drain(400_000, "mid-buffer first transmissions over old data");
    env.check(env.harq_mem.bursts.size() != 0, "no HARQ burst at all");
    foreach (env.harq_mem.bursts[i]) begin
      if (!env.harq_mem.bursts[i].write) begin
        env.fail($sformatf(
                 "a first transmission read the soft buffer at 0x%0h", env.harq_mem.bursts[i].addr
                 ));
        break;
      end
    end
  endtask

  // saturated input, limited buffer, maximum filler, lifting size 2, and a stride too small
  task automatic test_harq_corners();
    uln_tb_vec pair[$];
    int pids[] = '{5, 6, 7, 8};
    string labels[] = '{"saturated", "limited buffer", "maximum filler", "Zc 2"};
    uln_tb_job job;
    harq_vectors("harq.vec", 5, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(60, 40);
    harq_start(pair[0]);
    foreach (pids[i]) begin
      harq_vectors("harq.vec", pids[i], pair);
      if (pair.size() != 2)
        $fatal(1, "FAIL: harq.vec has %0d jobs on process %0d", pair.size(), pids[i]);
      env.post(make_job(pair[0], i, {labels[i], ", first"}));
      env.post(make_job(pair[1], i, {labels[i], ", combined"}));
    end
    env.drain(800_000, "HARQ corner cases");
    env.check(pair[0].zc == uln_tb_lifting_min(), "harq.vec process 8 is not at the smallest lifting size");

    // C S above HARQ_STRIDE is a descriptor error
    harq_vectors("harq.vec", 10, pair);
    env.setup_harq(env.harq_base, 64);
    job = make_job(pair[0], 0, "soft blocks beyond HARQ_STRIDE");
    env.check(env.build_status(job) == int'(hdr("ULN_ST_DESC_ERROR")),
              "testbench rule does not refuse a stride below C S");
    env.post(job);
    env.drain(100_000, "HARQ stride too small");
  endtask

  task automatic harq_lock_case(string what, int ring_first, int ring_second, int ring_other,
                                int pid);
    uln_tb_vec pair[$];
    uln_tb_vec others[$];
    uln_tb_job first;
    uln_tb_job second;
    uln_tb_job other;
    longint unsigned read_cycle;
    longint unsigned other_cycle;
    harq_vectors("harq.vec", 10, pair);
    harq_vectors("harq.vec", 11, others);

    first  = harq_job(pair[0], ring_first, pid, {what, ", first"});
    second = harq_job(pair[1], ring_second, pid, {what, ", combined"});
    other  = harq_job(others[0], ring_other, pid + 1, {what, ", other process"});
    env.post(first);

    // the first job must own the process before the second can be fetched from another ring
    if (ring_first != ring_second) harq_wait_reads(first);
    env.post(second);
    env.post(other);
    env.drain(800_000, what);

    read_cycle  = harq_check_handover(first, second, what);
    other_cycle = harq_first_burst(other, 1, other.post_cycle);
    $display("%s: combining read at cycle %0d, other process first write at cycle %0d", what,
             read_cycle, other_cycle);
    env.check(other_cycle != 0 && other_cycle < read_cycle, $sformatf(
              "%s: the job on another process did not pass the waiting job", what));
  endtask

  // two jobs on one process wait for every HARQ write response, one on another process passes
  task automatic test_harq_lock();
    uln_tb_vec pair[$];
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(90, 8);
    harq_start(pair[0]);

    // slow write responses keep the first job's process held for thousands of cycles
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 4000;
    env.harq_mem.w_ready_pct = 50;
    harq_lock_case("one queue", 0, 0, 1, 200);
    harq_lock_case("two queues", 2, 3, 4, 300);
    harq_table('{}, "after the lock cases");
  endtask

  // aborts during write-back and before the first HARQ write, then the invalid-process rules
  task automatic test_harq_abort();
    uln_tb_vec pair[$];
    uln_tb_job victim;
    uln_tb_job waiting;
    uln_tb_job job;
    int outcome;
    longint unsigned start;
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(90, 8);
    harq_start(pair[0]);

    // write-back held open by slow W and B, a combining job queued behind
    env.harq_mem.w_ready_pct = 10;
    env.harq_mem.write_latency_min = 2000;
    env.harq_mem.write_latency_max = 2500;
    victim = harq_job(pair[0], 0, 20, "aborted during write-back");
    harq_expect_kill(victim, int'(hdr("ULN_ST_ABORTED")));
    waiting = harq_job(pair[1], 0, 20, "combining behind an aborted write-back");
    harq_expect_invalid(waiting);
    env.post(victim);
    env.post(waiting);
    start = env.cycle();
    while (harq_first_burst(
        victim, 1, victim.post_cycle
    ) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(2);
    env.check(!victim.done && harq_first_burst(victim, 1, victim.post_cycle) != 0,
              "no HARQ write-back seen before the abort");
    $display("[%0d] abort with %0d HARQ writes open", env.cycle(), env.harq_mem.open_writes());
    env.abort(0, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort during write-back: outcome %0d, killed expected", outcome));
    env.drain(400_000, "abort during write-back");
    harq_table('{20}, "after the abort during write-back");
    env.harq_mem.set_stress(70, 32);

    // a first transmission clears the entry, and combining works again
    env.post(harq_job(pair[0], 1, 20, "first transmission after the abort"));
    env.drain(200_000, "first transmission on an invalid process");
    harq_table('{}, "after a first transmission");
    env.post(harq_job(pair[1], 1, 20, "combining after the entry was cleared"));
    env.drain(200_000, "combining after a first transmission");

    // abort while the LLRs are read, before any HARQ write
    env.data_mem.read_latency_min = 300;
    env.data_mem.read_latency_max = 500;
    victim = harq_job(pair[0], 2, 21, "aborted before the first HARQ write");
    harq_expect_kill(victim, int'(hdr("ULN_ST_ABORTED")));
    env.post(victim);
    harq_wait_reads(victim);
    env.check(harq_first_burst(victim, 1, victim.post_cycle) == 0,
              "HARQ write issued before the LLRs arrived");
    env.abort(2, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort before the first HARQ write: outcome %0d, killed expected", outcome));
    env.drain(200_000, "abort before the first HARQ write");
    env.data_mem.set_stress(90, 8);
    harq_table('{21}, "after the abort before any HARQ write");

    // a later combining job completes HARQ invalid and moves nothing
    job = harq_job(pair[1], 3, 21, "combining on an invalid process");
    harq_expect_invalid(job);
    env.post(job);
    env.drain(200_000, "combining on an invalid process");
    harq_table('{21}, "after a combining job on an invalid process");

    // cleared by register, the buffer is loaded with the first transmission's soft values
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 21);
    harq_table('{}, "after HARQ_INV_CLEAR");
    env.harq_mem.write_bytes(env.harq_base + 21 * env.harq_stride, pair[0].harq);
    env.post(harq_job(pair[1], 3, 21, "combining after HARQ_INV_CLEAR"));
    env.drain(200_000, "combining after HARQ_INV_CLEAR");
  endtask

  // One payload beat and no reports, so the held payload response is the holder's last. The
  // completion ring is disabled before that response is let go, so the record cannot be issued
  // and the holder stays in the window between its last response and its record.
  task automatic harq_kill_in_window(uln_tb_job holder, uln_tb_job behind, string what,
                                     output longint unsigned entered);
    uln_tb_hold payload;
    longint unsigned start;
    int outcome;

    holder.overrides["report"] = 0;
    holder.out_align = 0;
    env.post(holder, 0);
    payload = env.data_mem.add_hold(1, 4, holder.out_addr, holder.out_addr + holder.out_bytes,
                                    2'b00);
    env.advance(holder.queue_id);
    harq_wait_reads(holder);
    env.post(behind);

    start = env.cycle();
    while (!payload.waiting && env.cycle() - start < 200_000) env.wait_cycles(1);
    env.check(payload.waiting, $sformatf("%s: the holder's payload write never arrived", what));
    env.check(env.harq_mem.open_writes() == 0 &&
              harq_first_burst(holder, 1, holder.post_cycle) != 0, $sformatf(
              "%s: the holder's write-back is not complete at its payload write", what));
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    env.data_mem.release_hold(payload, 1);
    start = env.cycle();
    while (payload.answered == 0 && env.cycle() - start < 10_000) env.wait_cycles(1);
    env.wait_cycles(20);
    entered = env.cycle();
    env.check(payload.answered != 0 && env.data_mem.open_writes() == 0 &&
              env.data_mem.open_reads() == 0 && env.harq_mem.open_writes() == 0,
              $sformatf("%s: the holder still has bursts open in the window", what));
    env.check(holder.record_request == 0 && !holder.done, $sformatf(
              "%s: the holder's record was written with the completion ring disabled", what));

    env.abort(holder.queue_id, holder.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "%s: abort in the window gave outcome %0d, killed expected", what, outcome));

    // the job behind must not start while the holder's record waits, and the holder's own soft
    // bursts are all answered by now, so any burst on the process from here on is the later job's
    env.wait_cycles(3000);
    env.check(behind.in_region.reads == 0 && harq_first_burst(behind, 0, entered) == 0
              && harq_first_burst(behind, 1, entered) == 0, $sformatf(
              "%s: the job behind moved data while the killed holder's record waited", what));
    $display("[%0d] %s: holder's payload response at %0d, abort at %0d, %0d LLR reads behind",
             env.cycle(), what, payload.answered, entered, behind.in_region.reads);

    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(400_000, what);
    env.check(holder.record_request != 0 && (!behind.done || behind.record_request >
              holder.record_request), $sformatf(
              "%s: record of the job behind at %0d, killed holder's record at %0d", what,
              behind.record_request, holder.record_request));
    env.data_mem.holds.delete();
  endtask

  // a holder killed after its last response and before its record, with the next job of the
  // process queued on another ring
  task automatic test_harq_kill_window();
    localparam int PROCESS = 40;
    uln_tb_vec pair[$];
    uln_tb_job holder;
    uln_tb_job behind;
    longint unsigned entered;
    longint unsigned first_write;
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_quiet();
    env.harq_mem.set_quiet();
    harq_start(pair[0], 8'h0F);

    // a combining job behind must find the process invalid
    holder = harq_job(pair[0], 0, PROCESS, "first transmission killed in the record window");
    harq_expect_kill(holder, int'(hdr("ULN_ST_ABORTED")));
    behind = harq_job(pair[1], 1, PROCESS, "combining behind the killed holder");
    harq_expect_invalid(behind);
    harq_kill_in_window(holder, behind, "combining job behind", entered);
    harq_table('{PROCESS}, "after the kill in the window");

    // a first transmission behind starts only after the holder's record
    holder = harq_job(pair[0], 2, PROCESS + 1, "second holder killed in the record window");
    harq_expect_kill(holder, int'(hdr("ULN_ST_ABORTED")));
    behind = harq_job(pair[0], 3, PROCESS + 1, "first transmission behind the killed holder");
    harq_kill_in_window(holder, behind, "first transmission behind", entered);
    first_write = harq_first_burst(behind, 1, entered);
    env.check(first_write > holder.record_request, $sformatf(
              "first transmission behind: first HARQ write at %0d, holder's record address at %0d",
              first_write, holder.record_request));
    harq_table('{PROCESS}, "after the first transmission behind the kill");

    // the buffer the first transmission left combines as the model says
    env.post(harq_job(pair[1], 3, PROCESS + 1, "combining after the first transmission"));
    env.drain(200_000, "combining after the kill in the window");
    env.check(env.harq_window_touches == 0, $sformatf(
              "%0d HARQ accesses fell between a holder's last response and its record address",
              env.harq_window_touches));
    harq_table('{PROCESS}, "at the end");
  endtask

  // eight entries fill the table, a ninth holds its completion back until one is cleared
  task automatic test_harq_inv_full();
    uln_tb_vec pair[$];
    uln_tb_job jobs[$];
    uln_tb_job last;
    int entries[$];
    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_HARQ_INV_FULL"));

    // read errors before any HARQ write
    for (int i = 0; i <= int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      uln_tb_job job = harq_job(pair[0], 0, 30 + i, "LLR read error");
      harq_expect_kill(job, int'(hdr("ULN_ST_BUS_ERROR")));
      env.post(job, 0);
      void'(env.data_mem.add_error(0, -1, job.in_addr, job.in_addr + job.in_bytes, 0, 1, 2'b10));
      jobs.push_back(job);
      if (i < int'(hdr("ULN_HARQ_INV_ENTRIES"))) begin
        env.advance(0);
        env.drain(200_000, "filling the invalid-process table");
        entries.push_back(30 + i);
      end
    end
    harq_table(entries, "table filled");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.check(env.axil.vif.irq == 0, "irq before the table overflowed");

    last = jobs[$];
    env.advance(0);
    env.wait_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"), hdr("ULN_GERR_HARQ_INV_FULL"
                 ), 100_000, "GLOBAL_ERROR.HARQ_INV_FULL");
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_HARQ_INV_FULL") | hdr("ULN_IRQ_ERROR"), hdr(
                   "ULN_IRQ_HARQ_INV_FULL") | hdr("ULN_IRQ_ERROR"));
    env.wait_cycles(4);
    env.check(env.axil.vif.irq == 1, "irq low with HARQ_INV_FULL set and enabled");
    env.wait_cycles(5000);
    env.service();
    env.check(!last.done, "a completion was written while the invalid-process table was full");

    // one clear lets the held completion through, and its process takes the free entry
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 30);
    env.wait_job(last, 100_000);
    void'(entries.pop_front());
    entries.push_back(38);
    harq_table(entries, "after the held completion");

    env.write_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"));
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_HARQ_INV_FULL"));
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_HARQ_INV_FULL") | hdr("ULN_IRQ_ERROR"));
    env.wait_cycles(4);
    env.check(env.axil.vif.irq == 0, "irq high after HARQ_INV_FULL was cleared");
    foreach (entries[i]) env.write_reg("ULN_REG_HARQ_INV_CLEAR", entries[i]);
    harq_table('{}, "after every entry was cleared");

    // a clear of a process that is not in the table changes nothing
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 30);
    harq_table('{}, "after clearing an absent process");
    env.post(harq_job(pair[0], 1, 30, "first transmission after the table emptied"));
    env.drain(200_000, "after the full table");
  endtask

  // error responses on a HARQ write and on a HARQ read fail only their own job
  task automatic test_harq_bus_error();
    uln_tb_vec pair[$];
    uln_tb_vec others[$];
    uln_tb_job victim;
    uln_tb_job first;
    uln_tb_err_rule rule;
    longint unsigned lo;
    harq_vectors("harq.vec", 10, pair);
    harq_vectors("harq.vec", 11, others);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(70, 24);
    harq_start(pair[0]);

    // write error on the first HARQ write burst of a first transmission
    victim = harq_job(pair[0], 0, 50, "HARQ write error");
    harq_expect_kill(victim, int'(hdr("ULN_ST_BUS_ERROR")));
    lo   = env.harq_base + 50 * env.harq_stride;
    rule = env.harq_mem.add_error(1, 1, lo, lo + env.harq_stride, 0, 1, 2'b10);
    env.post(victim);
    env.post(harq_job(others[0], 1, 52, "beside a HARQ write error"));
    env.post(make_job(small_vector(), 2, "beside a HARQ write error"));
    env.post(harq_job(others[0], 0, 53, "behind a HARQ write error"));
    env.drain(400_000, "HARQ write error");
    env.check(rule.hits == 1, $sformatf("HARQ write error injected %0d times", rule.hits));

    // read error on a combining job
    first = harq_job(pair[0], 3, 51, "first before a HARQ read error");
    env.post(first);
    env.drain(200_000, "first before a HARQ read error");
    victim = harq_job(pair[1], 3, 51, "HARQ read error");
    harq_expect_kill(victim, int'(hdr("ULN_ST_BUS_ERROR")));
    lo   = env.harq_base + 51 * env.harq_stride;
    rule = env.harq_mem.add_error(0, 0, lo, lo + env.harq_stride, 0, 1, 2'b11);
    env.post(victim);
    env.post(harq_job(others[0], 4, 54, "beside a HARQ read error"));
    env.post(make_job(small_vector(1), 3, "behind a HARQ read error"));
    env.drain(400_000, "HARQ read error");
    env.check(rule.hits == 1, $sformatf("HARQ read error injected %0d times", rule.hits));
    harq_table('{50, 51}, "after HARQ bus errors");
    wait_idle("after HARQ bus errors");
  endtask

  // reset with HARQ bursts open, an access in the first cycle after it, then new HARQ jobs
  task automatic test_harq_reset();
    uln_tb_vec pair[$];
    uln_tb_vec others[$];
    longint unsigned start;
    int bursts;
    harq_vectors("harq.vec", 10, pair);
    harq_vectors("harq.vec", 11, others);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(40, 40);
    harq_start(pair[0]);
    for (int i = 0; i < 6; i++) begin
      env.post(harq_job(pair[0], i, 60 + i, "before reset"));
      env.post(harq_job(pair[1], i, 60 + i, "before reset"));
      env.post(harq_job(others[0], 7, 70 + i, "before reset"));
    end
    start = env.cycle();
    while (!env.harq_mem.write_in_burst && env.cycle() - start < 200_000)
      @(posedge env.axil.vif.clk);
    env.check(env.harq_mem.write_in_burst, "no HARQ write burst was in progress for the reset");
    $display("[%0d] reset with %0d HARQ reads and %0d HARQ writes open, write burst half done %0d",
             env.cycle(), env.harq_mem.open_reads(), env.harq_mem.open_writes(),
             env.harq_mem.write_in_burst);
    env.reset(3);
    env.check(env.harq_mem.open_reads() == 0 && env.harq_mem.open_writes() == 0,
              "HARQ memory port kept bursts through reset");
    env.check_reset_values("after reset with HARQ bursts open");
    bursts = env.harq_mem.bursts.size() + env.data_mem.bursts.size();
    env.wait_cycles(500);
    env.check(env.harq_mem.bursts.size() + env.data_mem.bursts.size() == bursts,
              "bursts after reset before any job");

    env.start(pair[0], 8'hFF);
    env.post(harq_job(pair[0], 0, 60, "after reset"));
    env.post(harq_job(pair[1], 0, 60, "after reset"));
    env.post(harq_job(others[0], 1, 70, "after reset"));
    env.drain(400_000, "HARQ jobs after reset");
    harq_table('{}, "after reset");
  endtask

  // three blocks of one process on 384 lanes
  task automatic test_harq_multiblock();
    uln_tb_vec pair[$];
    harq_vectors("harq_large.vec", 40, pair);
    env.check(pair[0].c == 3, $sformatf(
              "harq_large.vec process 40 has %0d blocks, 3 expected", pair[0].c));
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(60, 40);
    harq_start(pair[0]);
    env.post(make_job(pair[0], 2, "three blocks, first"));
    env.post(make_job(pair[1], 2, "three blocks, combined"));
    env.post(harq_job(pair[0], 3, 41, "three blocks, first, process 41"));
    env.drain(2_000_000, "multi-block HARQ");
  endtask

  // The model reads a byte that no job has written as 0, and the memory model reads its fill
  // pattern there, so a test that compares the whole process clears it first.
  function void harq_clear(int pid);
    longint unsigned base = env.harq_base + longint'(pid) * env.harq_stride;
    for (longint unsigned i = 0; i < env.harq_stride; i++) env.harq_mem.write_byte(base + i, 8'h00);
  endfunction

  // every byte of the job's process, between and past its blocks too
  function void harq_check_image(uln_tb_job job);
    int stride = job.soft_stride();
    int mismatches = 0;
    env.check(job.vec.harq_image.size() != 0 && job.vec.harq_image.size() <= env.harq_stride,
              $sformatf("%s: vector holds %0d soft bytes for a HARQ_STRIDE of %0d", job.name(),
                        job.vec.harq_image.size(), env.harq_stride));
    for (longint unsigned i = 0; i < env.harq_stride; i++) begin
      byte unsigned want = i < job.vec.harq_image.size() ? job.vec.harq_image[i] : 8'h00;
      byte unsigned got = env.harq_mem.read_byte(job.harq_addr + i);
      if (got != want) begin
        if (mismatches < 4) begin
          env.fail($sformatf(
                   "%s: process byte %0d (S %0d, block %0d position %0d) is %0d, model %0d",
                   job.name(),
                   i,
                   stride,
                   i / stride,
                   i % stride,
                   $signed(
                       got
                   ),
                   $signed(
                       want
                   )
                   ));
        end
        mismatches++;
      end
    end
    if (mismatches > 4)
      env.fail($sformatf("%s: %0d bytes of the process differ", job.name(), mismatches));
  endfunction

  // Each chain sends one payload on one process with Ncb and S changed from job to job, both
  // down and up. A job is posted only when the one before it has completed, so the whole process
  // can be compared with the model after each.
  task automatic test_harq_ncb(string file, int pids[$], int blocks);
    uln_tb_vec chain[$];
    harq_vectors(file, pids[0], chain);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(60, 40);
    harq_start(chain[0]);
    foreach (pids[i]) begin
      bit smaller;
      bit larger;
      smaller = 0;
      larger  = 0;
      harq_vectors(file, pids[i], chain);
      harq_clear(pids[i]);
      foreach (chain[k]) begin
        uln_tb_job job = make_job(chain[k], i, $sformatf(
                                  "process %0d transmission %0d, Ncb %0d", pids[i], k + 1,
                                  chain[k].n_cb()));
        env.check(chain[k].c == blocks && (chain[k].get("harq_first") != 0) == (k == 0),
                  $sformatf("%s: %0d blocks and HARQ_FIRST %0d, expected %0d blocks", job.name(),
                            chain[k].c, chain[k].get("harq_first"), blocks));
        if (k > 0) begin
          smaller |= chain[k].soft_stride() < chain[k-1].soft_stride();
          larger  |= chain[k].soft_stride() > chain[k-1].soft_stride();
        end
        env.post(job);
        env.drain(1_000_000, job.name());
        harq_check_image(job);
      end
      env.check(chain.size() >= 3 && smaller && larger, $sformatf(
                "%s process %0d: %0d jobs, S never falls or never rises", file, pids[i],
                chain.size()));
    end
    harq_table('{}, "after the Ncb changes");
  endtask

  // without the combiner a HARQ job completes unsupported and only its record is written
  task automatic test_harq_none();
    uln_tb_vec list[$];
    int records = 0;
    if (env.harq_en) $fatal(1, "FAIL: harq_none needs a build without the HARQ combiner");
    cases("harq.vec", list);
    env.data_mem.set_stress(80, 16);
    env.reset();
    env.start(list[0], 8'hFF);
    foreach (list[i]) begin
      uln_tb_job job = make_job(list[i], i % NUM_QUEUES, "HARQ without combiner");
      env.check(env.build_status(job) == int'(hdr("ULN_ST_UNSUPPORTED")),
                "testbench rule does not refuse HARQ in this build");
      env.post(job);
    end
    env.drain(400_000, "HARQ without combiner");
    foreach (env.data_mem.bursts[i]) begin
      uln_tb_burst_t burst = env.data_mem.bursts[i];
      if (!burst.write) continue;
      records++;
      env.check(burst.id == 7, $sformatf("write burst on ID %0d at 0x%0h", burst.id, burst.addr));
    end
    env.check(records != 0, "no completion record written");
    env.check(env.harq_mem.bursts.size() == 0, "burst on the HARQ master");
  endtask
