  task automatic run_spec(string name, output bit found);
    found = 1'b1;
    case (name)
      "spec_slot_limit": test_spec_slot_limit();
      "spec_arb_carry": test_spec_arb_carry();
      "spec_disabled_ring": test_spec_disabled_ring();
      "spec_fetch_drop": test_spec_fetch_drop();
      "spec_harq_invalid_first": test_spec_harq_invalid_first();
      "spec_irq_disabled": test_spec_irq_disabled();
      "spec_abort_fetch": test_spec_abort_fetch();
      "spec_cycles": test_spec_cycles();
      "spec_harq_wait_kill": test_spec_harq_wait_kill();
      "spec_harq_inv_positions": test_spec_harq_inv_positions();
      "spec_harq_ring_wait": test_spec_harq_ring_wait();
      "spec_abort_write_held": test_spec_abort_write_held();
      "spec_harq_wait_order": test_spec_harq_wait_order();
      "spec_min_rings": test_spec_min_rings();
      "spec_harq_opcode_order": test_spec_harq_opcode_order();
      "spec_abort_finished": test_spec_abort_finished();
      "spec_record_hold": test_spec_record_hold();
      "spec_quiesce_fetch": test_spec_quiesce_fetch();
      "spec_reset_state": test_spec_reset_state();
      "spec_build": test_spec_build();
      "spec_enable_rewrite": test_spec_enable_rewrite();
      default: found = 1'b0;
    endcase
  endtask

  // descriptors consumed over a set of rings
  task automatic consumed(bit [7:0] rings, output int total);
    bit [31:0] value;
    total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!rings[q]) continue;
      env.read_ring(q, "ULN_RING_CONS", value);
      total += int'(value[15:0]);
    end
  endtask

  task automatic wait_consumed(bit [7:0] rings, int count, int unsigned timeout, string what);
    int total;
    longint unsigned start = env.cycle();
    forever begin
      consumed(rings, total);
      if (total >= count) return;
      if (env.cycle() - start > timeout) begin
        env.fail($sformatf("%s: %0d descriptors consumed after %0d cycles, %0d expected", what,
                           total, timeout, count));
        return;
      end
      env.wait_cycles(env.poll_gap);
    end
  endtask

  // with records held back every slot stays taken, so fetch must stop at JOB_SLOTS
  task automatic expect_slots_full(bit [7:0] rings, string what);
    int total;
    wait_consumed(rings, env.slots, 50_000, what);
    env.wait_cycles(10_000);
    consumed(rings, total);
    env.check(total == env.slots, $sformatf(
              "%s: %0d descriptors consumed with every record held, JOB_SLOTS is %0d", what, total,
              env.slots));
  endtask

  task automatic test_spec_slot_limit();
    uln_tb_vec vec = small_vector();
    bit [31:0] value;
    int total;

    env.reset();
    env.start(vec, 8'h03);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    for (int i = 0; i < env.slots + 4; i++) env.post(make_job(vec, i % 2, "slot limit"));
    expect_slots_full(8'h03, "slot limit");
    env.expect_reg("ULN_REG_CPL_PROD", 0);
    env.expect_reg("ULN_REG_STATUS", 0, hdr("ULN_STATUS_IDLE"));

    // quiesce cannot complete while the slots hold jobs
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_cycles(3000);
    env.read_reg("ULN_REG_STATUS", value);
    env.check((value & (hdr("ULN_STATUS_QUIESCED") | hdr("ULN_STATUS_IDLE"))) == 0, $sformatf(
              "STATUS 0x%08h with every slot taken and QUIESCE set", value));

    // records released: the quiesce ends with the fetched jobs, the rest follow on resume
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_QUIESCED"), hdr("ULN_STATUS_QUIESCED"), 200_000,
                 "quiesce after the records were released");
    env.wait_cycles(500);
    env.service();
    consumed(8'h03, total);
    env.check(total == env.slots, $sformatf(
              "%0d descriptors consumed under QUIESCE, %0d expected", total, env.slots));
    env.check(env.pending.size() == 4, $sformatf(
              "%0d jobs outstanding after the quiesce, 4 unfetched expected", env.pending.size()));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.drain(400_000, "slot limit");
    wait_idle("after the slot limit");
  endtask

  // weighted round robin as specified, from a given pointer and run, one grant per step
  function void arb_grants(ref int counts[NUM_QUEUES], input int weights[NUM_QUEUES],
                           input bit [7:0] strict, ref int pointer, ref int run, input int grants,
                           ref int order[$]);
    for (int n = 0; n < grants; n++) begin
      int strict_queue = -1;
      int limit;
      for (int q = NUM_QUEUES - 1; q >= 0; q--) if (strict[q] && counts[q] != 0) strict_queue = q;
      if (strict_queue >= 0) begin
        order.push_back(strict_queue);
        counts[strict_queue]--;
        continue;
      end
      limit = weights[pointer] == 0 ? 1 : weights[pointer];
      if (strict[pointer] || counts[pointer] == 0 || run >= limit) begin
        for (int step = 1; step <= NUM_QUEUES; step++) begin
          int q = (pointer + step) % NUM_QUEUES;
          if (!strict[q] && counts[q] != 0) begin
            pointer = q;
            break;
          end
        end
        run = 0;
      end
      if (counts[pointer] == 0) return;
      order.push_back(pointer);
      counts[pointer]--;
      run++;
    end
  endfunction

  task automatic write_weights(int weights[NUM_QUEUES]);
    env.write_reg(
        "ULN_REG_ARB_WEIGHT_LO",
        32'(weights[0]) | 32'(weights[1]) << 8 | 32'(weights[2]) << 16 | 32'(weights[3]) << 24);
    env.write_reg(
        "ULN_REG_ARB_WEIGHT_HI",
        32'(weights[4]) | 32'(weights[5]) << 8 | 32'(weights[6]) << 16 | 32'(weights[7]) << 24);
  endtask

  // The slot limit stops fetch in the middle of a weighted run. The run must carry across a
  // weight change and across strict grants.
  task automatic test_spec_arb_carry();
    uln_tb_vec vec = small_vector();
    bit [7:0] strict = 8'h01;
    int first_weights[NUM_QUEUES] = '{1, 3, 2, 0, 1, 1, 1, 1};
    int later_weights[NUM_QUEUES] = '{1, 5, 1, 2, 1, 1, 1, 1};
    int counts[NUM_QUEUES] = '{0, 12, 8, 5, 0, 0, 0, 0};
    int strict_jobs = 2;
    int total = strict_jobs;
    int seen[$];
    int first_round[$];
    int later_round[$];
    int fitting = 0;
    bit continued = 0;
    string expected_text = "";

    foreach (counts[q]) total += counts[q];
    env.reset();
    env.start(vec, 8'h0F, 32, 64, 0);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    env.write_reg("ULN_REG_ARB_MODE", strict);
    write_weights(first_weights);
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      for (int n = 0; n < counts[q]; n++) env.post(make_job(vec, q, "weighted run"));
    end
    set_enable(1);
    expect_slots_full(8'h0E, "first round");
    fetch_order(0, seen);
    first_round = seen;
    $display("arbitration: first round %s", order_text(first_round));

    // strict jobs wait for a slot, then the weights change under the open run
    for (int n = 0; n < strict_jobs; n++) env.post(make_job(vec, 0, "strict between runs"));
    write_weights(later_weights);
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(600_000, "weighted run carried");
    fetch_order(0, seen);
    for (int i = first_round.size(); i < seen.size(); i++) later_round.push_back(seen[i]);
    $display("arbitration: second round %s", order_text(later_round));

    // the state before the first grant is not specified, so every start that gives the first
    // round is tried
    for (int start = 0; start < NUM_QUEUES; start++) begin
      for (int used = 0; used < 8; used++) begin
        int left[NUM_QUEUES];
        int pointer = start;
        int run = used;
        int order[$];
        int rest[$];
        left = counts;
        order.delete();
        rest.delete();
        if (strict[start] || used >= (first_weights[start] == 0 ? 1 : first_weights[start]))
          continue;
        arb_grants(left, first_weights, strict, pointer, run, first_round.size(), order);
        if (order != first_round) continue;
        fitting++;
        left[0] += strict_jobs;
        arb_grants(left, later_weights, strict, pointer, run, later_round.size(), rest);
        if (rest == later_round) continued = 1;
        expected_text = {expected_text, " ", order_text(rest)};
      end
    end
    env.check(fitting != 0, $sformatf(
              "first round %s follows no weighted round robin with weights 1 3 2 0",
              order_text(first_round)));
    env.check(fitting == 0 || continued, $sformatf(
              "second round %s, expected one of%s", order_text(later_round), expected_text));
    env.check(first_round.size() == env.slots && later_round.size() == total - env.slots,
              $sformatf("%0d and %0d descriptor reads, %0d and %0d expected", first_round.size(),
                        later_round.size(), env.slots, total - env.slots));
  endtask

  // A ring disabled with its job in a slot: the job runs on, an abort still kills it, and
  // enabling the ring again restarts CONS and SEQ but keeps PROD.
  task automatic test_spec_disabled_ring();
    uln_tb_vec vec = small_vector();
    uln_tb_job running;
    uln_tb_job aborted;
    uln_tb_job fresh[$];
    int outcome;

    env.reset();
    env.start(vec, 8'h0C);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    running = make_job(vec, 2, "in a slot when its ring was disabled");
    aborted = make_job(vec, 3, "aborted in a slot of a disabled ring");
    aborted.expect_kind = EXPECT_STATUS;
    aborted.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(running);
    env.post(aborted);
    wait_consumed(8'h0C, 2, 50_000, "both jobs fetched");
    env.write_ring(2, "ULN_RING_CTRL", 0);
    env.write_ring(3, "ULN_RING_CTRL", 0);

    env.abort(3, aborted.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a job in a slot of a disabled ring: outcome %0d, killed expected",
              outcome));
    env.abort(3, aborted.seq + 1, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of an unposted job on a disabled ring: outcome %0d, refused expected",
              outcome));
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "jobs of disabled rings");

    // fetch is stopped so that the old entry is not taken again while PROD still names it
    set_enable(0);
    for (int q = 2; q < 4; q++) begin
      env.write_ring(q, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
      env.expect_ring(q, "ULN_RING_CONS", 0);
      env.expect_ring(q, "ULN_RING_SEQ", 0);
      env.expect_ring(q, "ULN_RING_PROD", 1);
      env.write_ring(q, "ULN_RING_CTRL", 0);
      env.write_ring(q, "ULN_RING_PROD", 0);
      env.write_ring(q, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
      env.restart_ring(q);
    end
    set_enable(1);
    for (int q = 2; q < 4; q++) begin
      fresh.push_back(make_job(vec, q, "first job after the ring was enabled again"));
      env.post(fresh[$]);
    end
    env.drain(200_000, "rings enabled again");
    foreach (fresh[i]) env.check(fresh[i].seq == 0, $sformatf("%s: sequence number %0d, 0 expected",
                                                              fresh[i].name(), fresh[i].seq));
  endtask

  // Fetches dropped by a ring disable and by a fetch error must give their slots back, so all
  // JOB_SLOTS fill again afterwards.
  task automatic test_spec_fetch_drop();
    uln_tb_vec vec = small_vector();
    uln_tb_hold hold;
    uln_tb_job dropped;
    uln_tb_job blocked[$];
    longint unsigned start;
    int q_drop = 4;
    int q_error = 6;
    int q_fill = 5;

    env.reset();
    env.start(vec, 8'h70);

    // descriptor read held at the memory, ring disabled while it is open
    hold = env.data_mem.add_hold(0, 0, env.ring_base[q_drop],
                                 env.ring_base[q_drop] + 64 * env.ring_size[q_drop], 2'b00);
    dropped = make_job(vec, q_drop, "fetch in flight when its ring was disabled");
    dropped.no_data = 1;
    env.post(dropped);
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 50_000) env.wait_cycles(4);
    env.check(hold.waiting, "the descriptor read never reached the memory");
    env.write_ring(q_drop, "ULN_RING_CTRL", 0);
    env.data_mem.release_hold(hold, 2);
    env.wait_cycles(5000);
    env.service();
    env.check(!dropped.done, "a job whose fetch was in flight when its ring was disabled completed");
    env.drop_job(dropped);

    // fetch error with more descriptors of the ring in flight
    void'(env.data_mem.add_error(0, 0, env.ring_base[q_error], env.ring_base[q_error] + 64, 0, 1,
                                 2'b10));
    for (int i = 0; i < 4; i++) begin
      blocked.push_back(make_job(vec, q_error, "behind a fetch error"));
      env.post(blocked[$]);
    end
    env.wait_reg("ULN_REG_GLOBAL_ERROR", 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + q_error),
                 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + q_error), 50_000, "fetch error");
    env.wait_cycles(3000);
    env.expect_ring(q_error, "ULN_RING_CONS", 0);

    // every slot must be free again
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    for (int i = 0; i < env.slots + 2; i++) env.post(make_job(vec, q_fill, "slots after drops"));
    expect_slots_full(8'h20, "slots after dropped fetches");
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.write_ring(q_error, "ULN_RING_STATUS", hdr("ULN_RING_STATUS_FETCH_ERROR"));
    env.drain(400_000, "after dropped fetches");
    env.expect_ring(q_error, "ULN_RING_CONS", blocked.size());

    // the disabled ring starts again from sequence number 0
    env.write_ring(q_drop, "ULN_RING_PROD", 0);
    env.write_ring(q_drop, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.restart_ring(q_drop);
    env.post(make_job(vec, q_drop, "after the dropped fetch"));
    env.drain(200_000, "ring enabled after a dropped fetch");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // The invalid-process check comes before the descriptor checks: a combining job on a process
  // in the table completes HARQ invalid with BLOCKS 0 whatever its fields hold.
  task automatic spec_invalid_job(uln_tb_vec vec, int pid, string label, string key,
                                  longint value, output uln_tb_job job);
    job = harq_job(vec, 1, pid, label);
    if (key != "") job.overrides[key] = value;
    harq_expect_invalid(job);
    env.post(job);
  endtask

  task automatic test_spec_harq_invalid_first();
    uln_tb_vec pair[$];
    uln_tb_job victim;
    uln_tb_job invalid[$];
    uln_tb_job job;
    longint unsigned start;
    int pid = 26;
    int other = 27;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);

    // a pending abort of a first transmission enters the process
    quiesce(1, "before the pending abort");
    victim = harq_job(pair[0], 0, pid, "first transmission aborted while pending");
    pending_harq_abort(victim, "pending abort");
    quiesce(0, "");
    env.drain(200_000, "pending abort");
    harq_table('{pid}, "after the pending abort");

    spec_invalid_job(pair[1], pid, "combining, valid fields", "", 0, job);
    invalid.push_back(job);
    spec_invalid_job(pair[1], pid, "combining, MAX_ITER 0", "max_iter", 0, job);
    invalid.push_back(job);
    spec_invalid_job(pair[1], pid, "combining, QM 3", "qm", 3, job);
    invalid.push_back(job);
    spec_invalid_job(pair[1], pid, "combining, TBS 28", "tbs", 28, job);
    invalid.push_back(job);
    if (env.beyond_lanes(8424, pair[1].get("bg2"))) begin
      spec_invalid_job(pair[1], pid, "combining, Zc above LANES", "tbs", 8424, job);
      invalid.push_back(job);
    end
    env.drain(200_000, "combining jobs on an invalid process");
    foreach (invalid[i]) begin
      env.check(invalid[i].done && env.field(invalid[i], "blocks") == 0, $sformatf(
                "%s: BLOCKS %0d, 0 expected", invalid[i].name(), env.field(invalid[i], "blocks")));
    end
    harq_table('{pid}, "after the combining jobs");

    // descriptor errors of HARQ jobs change nothing in the table
    job = harq_job(pair[0], 2, pid, "first transmission, MAX_ITER 0");
    job.overrides["max_iter"] = 0;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_DESC_ERROR"));
    job.exp_harq_invalid = -1;
    job.no_data = 1;
    env.post(job);
    job = harq_job(pair[1], 2, other, "combining on a valid process, QM 3");
    job.overrides["qm"] = 3;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_DESC_ERROR"));
    job.exp_harq_invalid = -1;
    job.no_data = 1;
    env.post(job);
    env.drain(200_000, "HARQ jobs with descriptor errors");
    harq_table('{pid}, "after HARQ jobs with descriptor errors");

    // the entry stays while the first transmission writes, and goes with its record
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 3500;
    job = harq_job(pair[0], 0, pid, "first transmission clearing the entry");
    env.post(job);
    start = env.cycle();
    while (harq_first_burst(job, 1, job.post_cycle) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(4);
    env.check(!job.done && harq_first_burst(job, 1, job.post_cycle) != 0,
              "no HARQ write of the first transmission seen");
    harq_table('{pid}, "while the first transmission writes its soft buffer");
    env.drain(200_000, "first transmission");
    env.harq_mem.set_quiet();
    harq_table('{}, "after the first transmission");
    env.post(harq_job(pair[1], 1, pid, "combining after the entry was cleared"));
    env.drain(200_000, "combining after the entry was cleared");
    harq_table('{}, "at the end");
  endtask

  // both coalescing triggers off: records are counted but COMPLETION is never set
  task automatic test_spec_irq_disabled();
    uln_tb_vec vec = small_vector();
    bit [31:0] value;

    env.reset();
    env.start(vec, 8'h01);
    env.write_reg("ULN_REG_COAL_COUNT", 0);
    env.write_reg("ULN_REG_COAL_TIMER", 0);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    for (int i = 0; i < 3; i++) env.post(make_job(vec, 0, "no trigger"));
    env.drain(200_000, "no trigger");
    env.wait_cycles(5000);
    env.expect_reg("ULN_REG_IRQ_PENDING", 3);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
    env.check(env.axil.vif.irq == 0, "irq raised with both coalescing triggers off");

    // enabling the count trigger at or below IRQ_PENDING fires it
    env.write_reg("ULN_REG_COAL_COUNT", 3);
    env.wait_cycles(8);
    env.read_reg("ULN_REG_IRQ_STATUS", value);
    env.check((value & hdr("ULN_IRQ_COMPLETION")) != 0, $sformatf(
              "IRQ_STATUS 0x%08h after COAL_COUNT was set to IRQ_PENDING", value));
    env.check(env.axil.vif.irq == 1, "irq low after COAL_COUNT was set to IRQ_PENDING");
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq high after COMPLETION was cleared");
  endtask

  // An abort decided while the descriptor read is open is pending and consumed at the copy. A
  // sweep then moves the abort across the copy, where each outcome must give status aborted.
  task automatic test_spec_abort_fetch();
    uln_tb_vec vec = small_vector();
    uln_tb_hold hold;
    uln_tb_job victim;
    uln_tb_job job;
    longint unsigned start;
    bit [31:0] value;
    int outcome;
    int entries = 0;
    int pending = 0;
    int killed = 0;
    int refused = 0;

    env.reset();
    env.start(vec, 8'h03);

    hold = env.data_mem.add_hold(0, 0, env.ring_base[0],
                                 env.ring_base[0] + 64 * env.ring_size[0], 2'b00);
    victim = make_job(vec, 0, "aborted while its descriptor was read");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    victim.exp_harq_invalid = -1;
    victim.no_data = 1;
    env.post(victim);
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 50_000) env.wait_cycles(2);
    env.check(hold.waiting, "the descriptor read never reached the memory");
    env.abort(0, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort with the descriptor read open: outcome %0d, pending expected", outcome));
    env.expect_ring(0, "ULN_RING_SEQ", victim.seq, 'hFFFF);
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.axil.read(16'(uln_tb_pending_abort_reg(i)), value);
      if (value & hdr("ULN_PENDING_VALID")) begin
        entries++;
        env.check((value & 7) == 0 && int'(value >> hdr("ULN_PENDING_SEQ_SHIFT")) == victim.seq,
                  $sformatf("PENDING_ABORT %0d holds 0x%08h", i, value));
      end
    end
    env.check(entries == 1, $sformatf("%0d pending-abort entries, 1 expected", entries));
    env.data_mem.release_hold(hold, 2);
    env.wait_job(victim);
    expect_no_pending_abort("after the aborted job was fetched");
    env.expect_ring(0, "ULN_RING_CONS", 1);
    env.post(make_job(vec, 0, "behind the job aborted at its fetch"));
    env.drain(200_000, "abort at the fetch");

    // sweep across the copy into a slot, with slow reads to widen the pending side
    env.data_mem.read_latency_min = 40;
    env.data_mem.read_latency_max = 40;
    for (int delay = 0; delay <= 120; delay += 4) begin
      job = make_job(vec, 1, $sformatf("abort %0d cycles after posting", delay));
      job.expect_kind = EXPECT_MODEL_OR_ABORT;
      env.post(job);
      env.wait_cycles(delay);
      env.abort(1, job.seq, outcome);
      env.wait_job(job);
      if (outcome == int'(hdr("ULN_ABORT_PENDING"))) begin
        pending++;
        env.check(job.in_region.reads == 0 && job.out_region.writes == 0, $sformatf(
                  "%s: pending abort, but the job moved data", job.name()));
      end else if (outcome == int'(hdr("ULN_ABORT_KILLED"))) begin
        killed++;
      end else begin
        refused++;
      end
      if (outcome != int'(hdr("ULN_ABORT_REFUSED")))
        env.check(job.status == int'(hdr("ULN_ST_ABORTED")), $sformatf(
                  "%s: abort outcome %0d, status 0x%02h", job.name(), outcome, job.status));
      else
        env.check(job.status != int'(hdr("ULN_ST_ABORTED")), $sformatf(
                  "%s: refused abort, status aborted", job.name()));
      expect_no_pending_abort("after a job of the sweep");
    end
    $display("abort at the fetch: %0d pending, %0d killed, %0d refused", pending, killed, refused);
    env.check(pending != 0 && killed != 0, "the sweep did not straddle the copy into a slot");
  endtask

  // latest write response on a job's payload and report lines
  function longint unsigned last_write_response(uln_tb_job job);
    longint unsigned latest = 0;
    foreach (env.data_mem.responses[i]) begin
      uln_tb_burst_t burst = env.data_mem.responses[i];
      longint unsigned first = burst.addr >> 6;
      longint unsigned last = first + burst.beats - 1;
      if (!burst.write || !(burst.id inside {4, 6})) continue;
      if (job.out_region.overlaps_lines(first, last) ||
          (job.report_region != null && job.report_region.overlaps_lines(first, last)))
        if (burst.cycle > latest) latest = burst.cycle;
    end
    return latest;
  endfunction

  function longint unsigned descriptor_accept(uln_tb_job job);
    foreach (env.data_mem.bursts[i]) begin
      uln_tb_burst_t burst = env.data_mem.bursts[i];
      if (!burst.write && burst.id == 0 && burst.addr >> 6 == job.desc_addr >> 6 &&
          burst.cycle >= job.post_cycle)
        return burst.cycle;
    end
    return 0;
  endfunction

  // CYCLES counts from the fetch request to the commit point. The request lies between the
  // PROD write and the descriptor's read address, and the commit between the job's last write
  // response and its record's write address, which bounds the field from both sides. The record
  // address must also follow the last write response.
  task automatic test_spec_cycles();
    uln_tb_vec vec = small_vector();
    uln_tb_job posted[$];

    env.data_mem.set_stress(70, 32);
    env.reset();
    env.start(vec, 8'h0F);
    for (int i = 0; i < 12; i++) begin
      posted.push_back(make_job(vec, i % 4, "CYCLES bounds"));
      env.post(posted[$]);
      if (i % 3 == 2) env.wait_cycles(2000);
    end
    env.drain(400_000, "CYCLES");
    foreach (posted[i]) begin
      uln_tb_job job = posted[i];
      longint unsigned cycles = longint'(env.field(job, "cycles"));
      longint unsigned fetch = descriptor_accept(job);
      longint unsigned written = last_write_response(job);
      longint unsigned low;
      longint unsigned high;
      if (!job.done || fetch == 0 || written == 0 || job.record_request == 0) begin
        env.fail($sformatf("%s: fetch, write response or record address not seen", job.name()));
        continue;
      end
      low  = written - fetch;
      high = job.record_request - job.post_cycle + 1;
      if (i < 3) $display("cycles: %s reports %0d, bounds %0d to %0d", job.name(), cycles, low, high);
      env.check(cycles >= low && cycles <= high, $sformatf(
                "%s: CYCLES %0d outside %0d to %0d", job.name(), cycles, low, high));
      env.check(job.record_request > written, $sformatf(
                "%s: record address at cycle %0d, last write response at cycle %0d", job.name(),
                job.record_request, written));
    end
  endtask

  // A combining job killed while it waits for its process enters the process, even though the
  // holder is a first transmission still writing. The killed job was copied after the holder, so
  // the holder's record leaves the entry whichever of the two records comes first.
  task automatic test_spec_harq_wait_kill();
    uln_tb_vec pair[$];
    uln_tb_job holder;
    uln_tb_job waiting;
    longint unsigned start;
    int outcome;
    int pid = 28;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 3500;

    holder = harq_job(pair[0], 0, pid, "first transmission holding the process");
    waiting = harq_job(pair[1], 1, pid, "combining job killed while it waits");
    harq_expect_kill(waiting, int'(hdr("ULN_ST_ABORTED")));
    waiting.no_data = 1;
    env.post(holder);
    start = env.cycle();
    while (harq_first_burst(holder, 1, holder.post_cycle) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(4);
    env.check(harq_first_burst(holder, 1, holder.post_cycle) != 0,
              "no HARQ write of the holder seen");
    env.post(waiting);
    wait_consumed(8'h02, 1, 50_000, "waiting job fetched");
    env.wait_cycles(200);
    env.check(!holder.done, "the holder completed before the waiting job was aborted");
    env.abort(1, waiting.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a job waiting for its process: outcome %0d, killed expected", outcome));
    env.wait_job(waiting, 100_000);
    if (!holder.done) harq_table('{pid}, "after the waiting job was killed");
    env.drain(200_000, "holder after the kill");
    env.harq_mem.set_quiet();

    harq_table('{pid}, $sformatf("after the holder's record %0d and the killed job's record %0d",
                                 holder.cpl_index, waiting.cpl_index));
  endtask

  // invalid-process table by position, -1 for a free one
  task automatic harq_positions(int expected[$], string what);
    bit [31:0] value;
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      bit [31:0] want = expected[i] < 0 ? 0 : hdr("ULN_ENTRY_VALID") | 32'(expected[i]);
      env.axil.read(16'(uln_tb_harq_inv_entry_reg(i)), value);
      env.check(value == want, $sformatf("%s: HARQ_INV_ENTRY %0d reads 0x%08h, 0x%08h expected",
                                         what, i, value, want));
    end
  endtask

  // a first transmission killed by an LLR read error, which enters its process
  task automatic harq_read_kill(uln_tb_vec vec, int pid, string label, output uln_tb_job job);
    job = harq_job(vec, 0, pid, label);
    harq_expect_kill(job, int'(hdr("ULN_ST_BUS_ERROR")));
    env.post(job, 0);
    void'(env.data_mem.add_error(0, -1, job.in_addr, job.in_addr + job.in_bytes, 0, 1, 2'b10));
    env.advance(0);
  endtask

  task automatic test_spec_harq_inv_positions();
    uln_tb_vec pair[$];
    uln_tb_job job;
    uln_tb_job held;
    uln_tb_job other;
    int positions[$];
    int entries = int'(hdr("ULN_HARQ_INV_ENTRIES"));

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);

    // eight kills fill the positions in order
    for (int i = 0; i < entries; i++) begin
      harq_read_kill(pair[0], 60 + i, "filling the table", job);
      env.wait_job(job, 200_000);
      positions.push_back(60 + i);
    end
    harq_positions(positions, "table filled");

    // a kill on a process already in the table does not wait
    harq_read_kill(pair[0], 63, "kill on a process in the full table", job);
    env.wait_job(job, 100_000);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    harq_positions(positions, "after a kill on a process in the table");

    // a kill that needs an entry waits, and other completions pass it
    harq_read_kill(pair[0], 70, "kill waiting for an entry", held);
    env.wait_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"), hdr(
                 "ULN_GERR_HARQ_INV_FULL"), 100_000, "GLOBAL_ERROR.HARQ_INV_FULL");
    other = harq_job(pair[0], 1, 80, "first transmission beside a held completion");
    env.post(other);
    env.wait_job(other, 200_000);
    env.check(!held.done, "the completion needing an entry was written into a full table");

    // both flags are set again in every cycle the completion waits
    env.write_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"));
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_HARQ_INV_FULL"));
    env.expect_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"));
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_HARQ_INV_FULL"), hdr("ULN_IRQ_HARQ_INV_FULL"));

    // the freed position takes the held entry
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 62);
    env.wait_job(held, 100_000);
    positions[2] = 70;
    harq_positions(positions, "after the held completion");

    // cleared positions read 0, and the lowest free one is taken next
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 65);
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 61);
    positions[5] = -1;
    positions[1] = -1;
    harq_positions(positions, "after two clears");
    harq_read_kill(pair[0], 71, "kill after two clears", job);
    env.wait_job(job, 200_000);
    positions[1] = 71;
    harq_positions(positions, "after a kill with two free positions");

    env.write_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_HARQ_INV_FULL"));
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_HARQ_INV_FULL"));
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_HARQ_INV_FULL"));
    env.drain(200_000, "invalid-process positions");
  endtask

  // Jobs behind a HARQ job that waits for its process are dispatched after it, jobs of other
  // rings before it.
  task automatic test_spec_harq_ring_wait();
    uln_tb_vec pair[$];
    uln_tb_job holder;
    uln_tb_job waiting;
    uln_tb_job behind[$];
    uln_tb_job other;
    longint unsigned start;
    longint unsigned dispatch;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 3500;

    holder = harq_job(pair[0], 0, 90, "first transmission holding the process");
    waiting = harq_job(pair[1], 1, 90, "combining job waiting for its process");
    env.post(holder);
    start = env.cycle();
    while (harq_first_burst(holder, 1, holder.post_cycle) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(4);
    env.check(harq_first_burst(holder, 1, holder.post_cycle) != 0,
              "no HARQ write of the holder seen");
    env.post(waiting);
    for (int i = 0; i < 3; i++) begin
      behind.push_back(harq_job(pair[0], 1, 91 + i, "behind a job waiting for its process"));
      env.post(behind[$]);
    end
    other = harq_job(pair[0], 2, 95, "other ring beside a waiting job");
    env.post(other);
    env.drain(400_000, "ring behind a waiting job");
    env.harq_mem.set_quiet();

    dispatch = waiting.in_region.first_read;
    $display("ring wait: waiting job's first input read at cycle %0d, other ring's at %0d",
             dispatch, other.in_region.first_read);
    env.check(waiting.in_region.reads != 0, "the waiting job never read its input");
    foreach (behind[i]) begin
      env.check(behind[i].in_region.reads != 0 && behind[i].in_region.first_read > dispatch,
                $sformatf("%s: first input read at cycle %0d, the job ahead of it read at %0d",
                          behind[i].name(), behind[i].in_region.first_read, dispatch));
    end
    env.check(other.in_region.reads != 0 && other.in_region.first_read < dispatch, $sformatf(
              "job of another ring read its input at cycle %0d, after the waiting job at %0d",
              other.in_region.first_read, dispatch));
  endtask

  // An aborted job's record waits for the response of a payload write issued before the abort.
  task automatic test_spec_abort_write_held();
    uln_tb_vec vec = largest_vector();
    uln_tb_hold hold;
    uln_tb_job victim;
    longint unsigned start;
    int outcome;

    env.reset();
    env.start(vec, 8'h03);
    victim = make_job(vec, 0, "aborted with a payload write open");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(victim);
    hold = env.data_mem.add_hold(1, 4, victim.out_addr, victim.out_addr + victim.out_bytes, 2'b00);
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 200_000) env.wait_cycles(4);
    env.check(hold.waiting, "the payload write never reached the memory");
    env.abort(0, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort with a payload write open: outcome %0d, killed expected", outcome));
    env.wait_cycles(5000);
    env.service();
    env.check(!victim.done, "the aborted job's record was written before its payload write was answered");
    env.data_mem.release_hold(hold, 2);
    env.wait_job(victim, 100_000);
    env.check(hold.answered != 0 && victim.record_request > hold.answered, $sformatf(
              "record address at cycle %0d, held payload response at cycle %0d",
              victim.record_request, hold.answered));
    env.drain(100_000, "abort with a payload write open");
  endtask

  // Two jobs waiting on one process are dispatched in the order they were copied into slots.
  task automatic test_spec_harq_wait_order();
    uln_tb_vec pair[$];
    uln_tb_job holder;
    uln_tb_job first;
    uln_tb_job second;
    longint unsigned start;
    int pid = 96;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 3500;

    holder = harq_job(pair[0], 0, pid, "first transmission holding the process");
    first = harq_job(pair[1], 1, pid, "combining job copied first");
    second = harq_job(pair[0], 2, pid, "first transmission copied second");
    env.post(holder);
    start = env.cycle();
    while (harq_first_burst(holder, 1, holder.post_cycle) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(4);
    env.check(harq_first_burst(holder, 1, holder.post_cycle) != 0,
              "no HARQ write of the holder seen");
    env.post(first);
    wait_consumed(8'h02, 1, 50_000, "combining job fetched");
    env.wait_cycles(200);
    env.post(second);
    wait_consumed(8'h04, 1, 50_000, "second waiting job fetched");
    env.check(!holder.done, "the holder completed before both jobs waited");
    env.wait_job(holder, 200_000);
    env.wait_job(first, 200_000);
    env.wait_job(second, 200_000);
    env.harq_mem.set_quiet();
    $display("wait order: first input reads at cycles %0d and %0d", first.in_region.first_read,
             second.in_region.first_read);
    env.check(first.in_region.reads != 0 && second.in_region.reads != 0 &&
              first.in_region.first_read < second.in_region.first_read, $sformatf(
              "job copied second read its input at cycle %0d, the one copied first at %0d",
              second.in_region.first_read, first.in_region.first_read));
  endtask

  // rings of the smallest size hold one entry each, so every post and record waits for a wrap
  task automatic test_spec_min_rings();
    uln_tb_vec vec = small_vector();
    uln_tb_job posted[$];
    bit [31:0] value;

    env.data_mem.set_stress(80, 16);
    env.reset();
    env.start(vec, 8'h0F, 2, 2);
    for (int i = 0; i < 16; i++) begin
      posted.push_back(make_job(vec, i % 4, "rings of two entries"));
      env.post(posted[$]);
    end
    env.drain(400_000, "rings of two entries");
    foreach (posted[i]) env.check(posted[i].done, $sformatf("%s not completed", posted[i].name()));
    for (int q = 0; q < 4; q++) begin
      env.expect_ring(q, "ULN_RING_CONS", 0);
      env.expect_ring(q, "ULN_RING_SEQ", 4);
    end
    env.read_reg("ULN_REG_CPL_PROD", value);
    env.check(value == 16 % 2, $sformatf("CPL_PROD %0d after 16 records in a ring of 2", value));
    env.expect_reg("ULN_REG_IRQ_PENDING", 16);
  endtask

  // a HARQ job that fails validation: descriptor error and HARQ_INVALID clear
  task automatic spec_harq_desc_error(uln_tb_vec vec, int ring, int pid, string label, string key,
                                      longint value, ref uln_tb_job jobs[$]);
    uln_tb_job job = harq_job(vec, ring, pid, label);
    job.overrides[key] = value;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_DESC_ERROR"));
    job.exp_harq_invalid = 0;
    job.no_data = 1;
    env.check(env.build_status(job) == job.exp_status, $sformatf(
              "%s: testbench rule gives 0x%02h", label, env.build_status(job)));
    env.post(job);
    jobs.push_back(job);
  endtask

  // The OPCODE check comes before the invalid-process check, and a HARQ job ending with a
  // descriptor error leaves the table as it was.
  task automatic test_spec_harq_opcode_order();
    uln_tb_vec pair[$];
    uln_tb_job job;
    uln_tb_job opcode_errors[$];
    uln_tb_job field_errors[$];
    uln_tb_job invalid[$];
    int pid = 40;
    int other = 41;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);

    // a killed first transmission enters the process
    harq_read_kill(pair[0], pid, "first transmission killed by a read error", job);
    env.wait_job(job, 200_000);
    harq_table('{pid}, "after the kill");

    // invalid OPCODE on the process in the table
    spec_harq_desc_error(pair[1], 1, pid, "combining, OPCODE 0", "op", 0, opcode_errors);
    spec_harq_desc_error(pair[1], 1, pid, "combining, OPCODE 3", "op", 3, opcode_errors);
    spec_harq_desc_error(pair[0], 2, pid, "first transmission, OPCODE 3", "op", 3,
                         opcode_errors);

    // valid OPCODE, same process
    spec_invalid_job(pair[1], pid, "combining, valid fields", "", 0, job);
    invalid.push_back(job);
    spec_invalid_job(pair[1], pid, "combining, QM 3", "qm", 3, job);
    invalid.push_back(job);
    env.drain(200_000, "OPCODE order");
    harq_table('{pid}, "after the invalid OPCODE jobs");

    // other descriptor errors of HARQ jobs
    spec_harq_desc_error(pair[0], 2, pid, "first transmission, MAX_ITER 0", "max_iter", 0,
                         field_errors);
    spec_harq_desc_error(pair[1], 2, other, "combining on a valid process, QM 3", "qm", 3,
                         field_errors);
    spec_harq_desc_error(pair[0], 3, other, "first transmission on a valid process, TBS 28",
                         "tbs", 28, field_errors);
    env.drain(200_000, "HARQ jobs with descriptor errors");
    harq_table('{pid}, "after the descriptor errors");

    // the entry still rejects combining
    spec_invalid_job(pair[1], pid, "combining after the descriptor errors", "", 0, job);
    invalid.push_back(job);
    env.drain(200_000, "combining after the descriptor errors");
    harq_table('{pid}, "after the last combining job");

    // C cannot be computed when the OPCODE check fails first
    foreach (opcode_errors[i]) begin
      env.check(opcode_errors[i].done && env.field(opcode_errors[i], "blocks") == 0, $sformatf(
                "%s: BLOCKS %0d, 0 expected", opcode_errors[i].name(), env.field(
                opcode_errors[i], "blocks")));
    end
    foreach (field_errors[i])
      env.check(field_errors[i].done, $sformatf("%s not completed", field_errors[i].name()));
    foreach (invalid[i]) begin
      env.check(invalid[i].done && env.field(invalid[i], "blocks") == 0, $sformatf(
                "%s: BLOCKS %0d, 0 expected", invalid[i].name(), env.field(invalid[i], "blocks")));
    end

    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    harq_table('{}, "after the clear");
  endtask

  // the first usable case vector without HARQ, with reports, whose model result has this status
  function uln_tb_vec vector_with_status(int status);
    uln_tb_vec list [$];
    uln_tb_vec found[$];
    cases("lanes32.vec", list);
    usable(list, "all", found);
    foreach (found[i]) begin
      if (found[i].expected["status"] == status && found[i].get("harq") == 0 &&
          found[i].get("report") != 0 && found[i].expected["iter_total"] != 0)
        return found[i];
    end
    $fatal(1, "FAIL: lanes32.vec has no usable decode job with status 0x%02h", status);
    return null;
  endfunction

  // payload, reports and soft buffer of a job hold the model's values
  function bit outputs_landed(uln_tb_job job);
    int ncb = job.vec.n_cb();
    foreach (job.vec.payload[i])
      if (env.data_mem.read_byte(job.out_addr + i) != job.vec.payload[i]) return 0;
    if (job.value("report") != 0) begin
      foreach (job.vec.report[i])
        if (env.data_mem.read_byte(job.report_addr + i) != job.vec.report[i]) return 0;
    end
    if (job.harq_regions.size() != 0) begin
      for (int r = 0; r < job.vec.c; r++) begin
        for (int i = 0; i < ncb; i++) begin
          if (env.harq_mem.read_byte(job.harq_addr + longint'(r) * job.vec.soft_stride() + i) !=
              job.vec.harq[r*ncb+i])
            return 0;
        end
      end
    end
    return 1;
  endfunction

  function bit ports_quiet(int data_writes = 0);
    return env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == data_writes &&
        env.harq_mem.open_reads() == 0 && env.harq_mem.open_writes() == 0;
  endfunction

  // the job's outputs are in memory and every burst has its response, with its record held back
  task automatic wait_finished(uln_tb_job job, string what, int data_writes = 0);
    longint unsigned start = env.cycle();
    while (!(outputs_landed(job) && ports_quiet(data_writes)) && env.cycle() - start < 200_000)
      env.wait_cycles(16);
    env.check(outputs_landed(job), $sformatf("%s: %s did not write the model's outputs", what,
                                             job.name()));
    env.wait_cycles(2000);
    env.check(ports_quiet(data_writes), $sformatf(
              "%s: %0d data reads, %0d data writes and %0d HARQ writes open after %s finished",
              what, env.data_mem.open_reads(), env.data_mem.open_writes(),
              env.harq_mem.open_writes(), job.name()));
  endtask

  function void expect_aborted(uln_tb_job job);
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_ABORTED"));
    job.exp_harq_invalid = 0;
  endfunction

  // A job that has written all its outputs is still in its slot while its record waits, so an
  // abort kills it. Its record then carries status aborted and none of the decode results, and a
  // HARQ job enters its process although every soft-buffer write has its response.
  task automatic test_spec_abort_finished();
    uln_tb_vec pair[$];
    uln_tb_vec passing = vector_with_status(int'(hdr("ULN_ST_OK")));
    uln_tb_vec failing = vector_with_status(int'(hdr("ULN_ST_TB_CRC_FAIL")));
    uln_tb_job job;
    uln_tb_job waiting;
    int outcome;
    int full_prod;
    int pid = 120;

    harq_vectors("harq.vec", 10, pair);
    if (!env.harq_en) $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    env.reset();
    env.start(passing, 8'h0F, 32, 4);

    // completion ring disabled
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    job = make_job(passing, 0, "aborted after its last write, completion ring disabled");
    expect_aborted(job);
    env.post(job);
    wait_finished(job, "completion ring disabled");
    env.abort(0, job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a finished job whose ring is disabled: outcome %0d, killed expected",
              outcome));
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.wait_job(job, 100_000);

    // completion ring full
    env.hold_cons = 1;
    full_prod = (env.cpl_cons + env.cpl_size - 1) % env.cpl_size;
    for (int i = 0; i < env.cpl_size - 1; i++)
      env.post(make_job(passing, 1, "filling the completion ring"));
    env.wait_reg("ULN_REG_CPL_PROD", 'hFFFF, full_prod, 200_000, "completion ring filled");
    env.service();
    job = make_job(failing, 2, "aborted after its last write, completion ring full");
    expect_aborted(job);
    env.post(job);
    wait_finished(job, "completion ring full");
    env.expect_reg("ULN_REG_CPL_PROD", full_prod);
    env.abort(2, job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a finished job facing a full completion ring: outcome %0d, killed expected",
              outcome));
    env.hold_cons = 0;
    env.write_reg("ULN_REG_CPL_CONS", env.cpl_cons);
    env.wait_job(job, 100_000);

    // HARQ first transmission with every soft-buffer write answered, a combining job waiting
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    job = harq_job(pair[0], 3, pid, "first transmission aborted after its last HARQ write");
    harq_expect_kill(job, int'(hdr("ULN_ST_ABORTED")));
    waiting = harq_job(pair[1], 1, pid, "combining job behind the aborted first transmission");
    harq_expect_invalid(waiting);
    env.post(job);
    wait_finished(job, "HARQ first transmission");
    env.post(waiting);
    wait_consumed(8'h02, int'(env.ring_seq[1]), 50_000, "combining job copied into a slot");
    env.wait_cycles(1000);
    env.abort(3, job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a finished HARQ job: outcome %0d, killed expected", outcome));
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "HARQ job aborted after its writes");
    harq_table('{pid}, "after the HARQ job aborted after its writes");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    harq_table('{}, "after the clear");
  endtask

  function int record_addresses();
    int count = 0;
    foreach (env.data_mem.requests[i])
      if (env.data_mem.requests[i].write && env.data_mem.requests[i].id == 7) count++;
    return count;
  endfunction

  // CPL_PROD, IRQ_PENDING and the interrupt move with the record's write response, and STATUS.IDLE
  // stays clear while it is open. An abort after the record was issued is refused. Records behind
  // an open one may be issued, but never into a slot software has not consumed, and after an error
  // response none of them is published.
  task automatic test_spec_record_hold();
    uln_tb_vec vec = small_vector();
    uln_tb_hold hold;
    uln_tb_job first;
    uln_tb_job second;
    uln_tb_job queued[$];
    longint unsigned start;
    longint unsigned early_irq = 0;
    int outcome;
    int addresses;
    int issued;

    env.reset();
    env.start(vec, 8'h03);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    hold = env.data_mem.add_hold(1, 7, env.cpl_base, env.cpl_base + 32 * env.cpl_size, 2'b00);
    fork
      forever begin
        @(posedge env.axil.vif.clk);
        if (env.axil.vif.irq && hold.answered == 0 && early_irq == 0) early_irq = env.cycle();
      end
    join_none

    first = make_job(vec, 0, "record response held");
    env.post(first);
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 200_000) env.wait_cycles(4);
    env.check(hold.waiting, "the first record never reached the memory");

    // a second job finishes while the first record waits for its response
    second = make_job(small_vector(1), 1, "finished behind a record without response");
    env.post(second);
    start = env.cycle();
    while (!(outputs_landed(second) && env.data_mem.open_reads() == 0) &&
           env.cycle() - start < 200_000)
      env.wait_cycles(16);
    env.check(outputs_landed(second), "the second job did not write the model's outputs");
    env.wait_cycles(2000);
    env.expect_reg("ULN_REG_CPL_PROD", 0);
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_COMPLETION"));
    env.expect_reg("ULN_REG_STATUS", 0, hdr("ULN_STATUS_IDLE"));
    env.abort(0, first.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort after the record was issued: outcome %0d, refused expected", outcome));

    // quiesce cannot reach IDLE while the response is open
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_cycles(1000);
    env.expect_reg("ULN_REG_STATUS", 0, hdr("ULN_STATUS_IDLE"));
    env.data_mem.release_hold(hold, 2);
    env.wait_job(first, 50_000);
    env.wait_job(second, 50_000);
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), hdr(
                 "ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), 50_000,
                 "quiesce after the record's response");
    env.expect_reg("ULN_REG_CPL_PROD", 2);
    env.expect_reg("ULN_REG_IRQ_PENDING", 2);
    env.check(env.axil.vif.irq == 1, "irq low after two records with COAL_COUNT 1");
    env.check(early_irq == 0, $sformatf("irq at cycle %0d, before the record's response at %0d",
                                        early_irq, hold.answered));
    disable fork;

    // a ring of four with CPL_CONS held and the first record failing
    env.reset();
    env.start(vec, 8'h03, 32, 4);
    env.hold_cons = 1;
    hold = env.data_mem.add_hold(1, 7, env.cpl_base, env.cpl_base + 32 * env.cpl_size, 2'b10);
    addresses = record_addresses();
    for (int i = 0; i < 6; i++) begin
      queued.push_back(make_job(vec, i % 2, "records behind a failing one"));
      env.post(queued[$]);
    end
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 200_000) env.wait_cycles(4);
    env.check(hold.waiting, "the failing record never reached the memory");
    env.wait_cycles(20_000);
    issued = record_addresses() - addresses;
    $display("record hold: %0d records issued into a ring of 4 with the first one held", issued);
    env.check(issued <= env.cpl_size - 1, $sformatf(
              "%0d records issued into a ring of %0d with CPL_CONS at 0", issued, env.cpl_size));
    env.expect_reg("ULN_REG_CPL_PROD", 0);
    env.data_mem.release_hold(hold, 2);
    env.wait_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_CPL_WRITE"), hdr("ULN_GERR_CPL_WRITE"),
                 50_000, "completion write error");
    env.wait_cycles(20_000);
    env.expect_reg("ULN_REG_CPL_PROD", 0);
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.check(record_addresses() - addresses == issued, $sformatf(
              "%0d record addresses after the completion write error",
              record_addresses() - addresses - issued));
    env.reset();
  endtask

  task automatic wait_hold(uln_tb_hold hold, string what);
    longint unsigned start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 50_000) env.wait_cycles(2);
    env.check(hold.waiting, $sformatf("%s: the descriptor read never reached the memory", what));
  endtask

  // A descriptor read open when QUIESCE is set brings its job into a slot, which runs to
  // completion before QUIESCED. A read dropped by a ring disable frees its slot, but STATUS.IDLE
  // waits for its data.
  task automatic test_spec_quiesce_fetch();
    uln_tb_vec vec = small_vector();
    uln_tb_hold hold;
    uln_tb_job fetched;
    uln_tb_job unfetched;
    uln_tb_job dropped;
    uln_tb_job fresh;
    bit [31:0] value;
    int outcome;

    env.reset();
    env.start(vec, 8'h07);

    // fetch open at the quiesce
    hold = env.data_mem.add_hold(0, 0, env.ring_base[0],
                                 env.ring_base[0] + 64 * env.ring_size[0], 2'b00);
    fetched = make_job(vec, 0, "descriptor read open when QUIESCE was set");
    env.post(fetched);
    wait_hold(hold, "fetch open at the quiesce");
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    unfetched = make_job(vec, 1, "posted under QUIESCE");
    env.post(unfetched);
    env.wait_cycles(2000);
    env.read_reg("ULN_REG_STATUS", value);
    env.check((value & (hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"))) == 0, $sformatf(
              "STATUS 0x%08h under QUIESCE with a descriptor read open", value));
    env.data_mem.release_hold(hold, 2);
    env.wait_job(fetched, 100_000);
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), hdr(
                 "ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), 100_000,
                 "quiesce after the open fetch");
    env.expect_ring(0, "ULN_RING_CONS", 1);
    env.expect_ring(0, "ULN_RING_SEQ", 1);
    env.wait_cycles(3000);
    env.service();
    env.check(!unfetched.done && env.ring_region[1].reads == 0,
              "a job posted under QUIESCE was fetched");
    env.expect_ring(1, "ULN_RING_CONS", 0);
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.drain(200_000, "resumed after the open fetch");

    // fetch dropped under quiesce
    hold = env.data_mem.add_hold(0, 0, env.ring_base[2],
                                 env.ring_base[2] + 64 * env.ring_size[2], 2'b00);
    dropped = make_job(vec, 2, "fetch dropped by a ring disable under QUIESCE");
    dropped.no_data = 1;
    env.post(dropped);
    wait_hold(hold, "fetch dropped under quiesce");
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.write_ring(2, "ULN_RING_CTRL", 0);
    env.wait_cycles(2000);
    env.expect_reg("ULN_REG_STATUS", 0, hdr("ULN_STATUS_IDLE"));
    env.data_mem.release_hold(hold, 2);
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), hdr(
                 "ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), 50_000,
                 "quiesce after the dropped fetch");
    env.wait_cycles(2000);
    env.service();
    env.check(!dropped.done, "a job whose fetch was dropped completed");
    env.abort(2, dropped.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of a dropped fetch on a disabled ring: outcome %0d, refused expected",
              outcome));
    env.drop_job(dropped);
    env.expect_ring(2, "ULN_RING_CONS", 0);

    // the ring starts again from sequence number 0
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.write_ring(2, "ULN_RING_PROD", 0);
    env.write_ring(2, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.restart_ring(2);
    fresh = make_job(vec, 2, "after the dropped fetch");
    env.post(fresh);
    env.drain(200_000, "after the dropped fetch");
    env.check(fresh.seq == 0 && fresh.ring_index == 0, $sformatf(
              "%s: sequence number %0d at index %0d, 0 and 0 expected", fresh.name(), fresh.seq,
              fresh.ring_index));
    wait_idle("after the quiesce cases");
  endtask

  // rst_n low for some cycles, then a read and a write presented in the first cycle with rst_n
  // high, both of which must be taken in that cycle
  task automatic reset_with_access(int unsigned cycles, string read_name,
                                   output bit [31:0] read_value, input string write_name,
                                   input bit [31:0] write_value, input string what);
    virtual uln_tb_axil_if vif = env.axil.vif;
    bit ar_taken;
    bit aw_taken;
    bit w_taken;

    env.axil.lock();
    env.axil.idle_bus();
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    env.forget_jobs();
    env.check(!vif.bvalid && !vif.rvalid && !vif.awready && !vif.wready && !vif.arready &&
              !vif.irq, $sformatf("%s: AXI-Lite ready, response or irq high in reset", what));

    vif.rst_n   <= 1'b1;
    vif.arvalid <= 1'b1;
    vif.araddr  <= 16'(hdr(read_name));
    vif.awvalid <= 1'b1;
    vif.awaddr  <= 16'(hdr(write_name));
    vif.wvalid  <= 1'b1;
    vif.wdata   <= write_value;
    vif.wstrb   <= 4'hF;
    @(posedge vif.clk);
    ar_taken = vif.arready;
    aw_taken = vif.awready;
    w_taken  = vif.wready;
    env.check(ar_taken && aw_taken && w_taken, $sformatf(
              "%s: first cycle after reset, arready %0d awready %0d wready %0d", what, ar_taken,
              aw_taken, w_taken));

    fork
      begin
        while (!ar_taken) begin
          @(posedge vif.clk);
          ar_taken = vif.arready;
        end
        vif.arvalid <= 1'b0;
        vif.rready  <= 1'b1;
        do @(posedge vif.clk); while (!vif.rvalid);
        vif.rready <= 1'b0;
        read_value = vif.rdata;
      end
      begin
        while (!(aw_taken && w_taken)) begin
          if (aw_taken) vif.awvalid <= 1'b0;
          if (w_taken) vif.wvalid <= 1'b0;
          @(posedge vif.clk);
          aw_taken |= vif.awvalid && vif.awready;
          w_taken |= vif.wvalid && vif.wready;
        end
        vif.awvalid <= 1'b0;
        vif.wvalid  <= 1'b0;
        vif.bready  <= 1'b1;
        do @(posedge vif.clk); while (!vif.bvalid);
        vif.bready <= 1'b0;
        env.check(vif.bresp == 2'b00, $sformatf("%s: write response %0d after reset", what,
                                                vif.bresp));
      end
    join
    env.axil.accesses += 2;
    env.axil.busy = 0;
  endtask

  // No job state survives a reset. The reset comes with an entry in the invalid-process table,
  // a HARQ job holding its process with a write open and a second one waiting for it, two pending
  // aborts, a fetch error and an unacknowledged record under a long coalescing timer. Afterwards
  // the same sequence numbers, processes and ring must behave as after power-on.
  task automatic test_spec_reset_state();
    uln_tb_vec pair[$];
    uln_tb_vec vec = small_vector();
    uln_tb_job job;
    uln_tb_job holder;
    uln_tb_job waiting;
    uln_tb_job after[$];
    bit [31:0] value;
    longint unsigned start;
    int outcome;
    int entries = 0;
    int bursts;
    int killed_pid = 110;
    int held_pid = 111;
    int fetch_ring = 5;
    int pending_ring = 3;

    harq_vectors("harq.vec", 10, pair);
    harq_start(pair[0]);

    // an entry in the invalid-process table
    harq_read_kill(pair[0], killed_pid, "killed before the reset", job);
    env.wait_job(job, 200_000);
    harq_table('{killed_pid}, "before the reset");

    // a ring stopped by a fetch error
    void'(env.data_mem.add_error(0, 0, env.ring_base[fetch_ring], env.ring_base[fetch_ring] + 64,
                                 0, 1, 2'b10));
    env.post(make_job(vec, fetch_ring, "behind a fetch error at the reset"));
    env.wait_reg("ULN_REG_GLOBAL_ERROR", 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + fetch_ring),
                 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + fetch_ring), 50_000, "fetch error");

    // an unacknowledged record with the timer running
    env.write_reg("ULN_REG_COAL_COUNT", 0);
    env.write_reg("ULN_REG_COAL_TIMER", 1_000_000);
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    job = make_job(vec, 4, "record left unacknowledged at the reset");
    env.post(job);
    env.wait_job(job, 100_000);
    env.expect_reg("ULN_REG_IRQ_PENDING", 1);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_COMPLETION"));

    // a holder with its HARQ writes open and a job waiting for its process
    env.harq_mem.write_latency_min = 3000;
    env.harq_mem.write_latency_max = 3500;
    holder = harq_job(pair[0], 1, held_pid, "holding its process at the reset");
    waiting = harq_job(pair[1], 2, held_pid, "waiting for its process at the reset");
    env.post(holder);
    start = env.cycle();
    while (harq_first_burst(holder, 1, holder.post_cycle) == 0 && env.cycle() - start < 200_000)
      env.wait_cycles(4);
    env.check(harq_first_burst(holder, 1, holder.post_cycle) != 0,
              "no HARQ write of the holder seen before the reset");
    env.post(waiting);
    wait_consumed(8'h04, 1, 50_000, "waiting job copied into a slot");

    // pending aborts under QUIESCE, which does not wait for the jobs in slots
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    for (int i = 0; i < 2; i++) begin
      job = make_job(vec, pending_ring, "aborted while pending before the reset");
      env.post(job);
      env.abort(pending_ring, job.seq, outcome);
      env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
                "abort before the reset: outcome %0d, pending expected", outcome));
    end
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.axil.read(16'(uln_tb_pending_abort_reg(i)), value);
      if (value & hdr("ULN_PENDING_VALID")) entries++;
    end
    env.check(entries == 2, $sformatf("%0d pending-abort entries before the reset, 2 expected",
                                      entries));
    env.check(!holder.done && !waiting.done && env.harq_mem.open_writes() != 0, $sformatf(
              "the HARQ jobs were not in flight at the reset (%0d HARQ writes open)",
              env.harq_mem.open_writes()));
    $display("[%0d] reset state: reset with %0d HARQ writes and %0d data bursts open", env.cycle(),
             env.harq_mem.open_writes(), env.data_mem.open_reads() + env.data_mem.open_writes());

    reset_with_access(3, "ULN_REG_HARQ_INV_STATUS", value, "ULN_REG_IRQ_ENABLE",
                      hdr("ULN_IRQ_COMPLETION"), "reset with job state");
    env.check(value == 0, $sformatf(
              "HARQ_INV_STATUS read in the first cycle after reset returned 0x%08h", value));
    env.harq_mem.set_quiet();
    env.check(ports_quiet(), "memory model ports kept bursts through reset");
    env.check_reset_values("after a reset with job state", 1);
    env.expect_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    bursts = env.data_mem.bursts.size() + env.harq_mem.bursts.size();

    // the coalescing timer starts with no record outstanding
    env.write_reg("ULN_REG_COAL_COUNT", 0);
    env.write_reg("ULN_REG_COAL_TIMER", 400);
    env.wait_cycles(3000);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.check(env.axil.vif.irq == 0, "irq after reset with no completion since");
    env.check(env.data_mem.bursts.size() + env.harq_mem.bursts.size() == bursts,
              "bursts after reset before the block was enabled");

    // the same sequence numbers, processes and ring as before the reset
    env.start(pair[0], 8'hFF);
    for (int i = 0; i < 2; i++) begin
      after.push_back(make_job(vec, pending_ring, "sequence number aborted before the reset"));
      env.post(after[$]);
    end
    env.harq_mem.write_bytes(env.harq_base + longint'(killed_pid) * env.harq_stride, pair[0].harq);
    env.harq_mem.write_bytes(env.harq_base + longint'(held_pid) * env.harq_stride, pair[0].harq);
    after.push_back(harq_job(pair[1], 0, killed_pid,
                             "combining on a process invalid before the reset"));
    env.post(after[$]);
    after.push_back(harq_job(pair[1], 2, held_pid, "combining on a process held at the reset"));
    env.post(after[$]);
    after.push_back(make_job(vec, fetch_ring, "ring stopped by a fetch error before the reset"));
    env.post(after[$]);
    env.drain(200_000, "after the reset with job state");
    foreach (after[i]) env.check(after[i].done, $sformatf("%s not completed", after[i].name()));
    env.check(after[0].seq == 0 && after[1].seq == 1, $sformatf(
              "sequence numbers %0d and %0d after the reset, 0 and 1 expected", after[0].seq,
              after[1].seq));
    harq_table('{}, "after the jobs following the reset");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // CAPABILITY built from the field positions of the register table
  function bit [31:0] capability_fields();
    return 32'(env.lanes) | 32'(env.encoder_en) << 12 | 32'(env.harq_en) << 13 |
        32'(env.retry_en) << 14 | 32'(env.harq_en) << 15 | 32'(env.slots) << 16 |
        32'(env.cores) << 20;
  endfunction

  function void expect_unsupported(uln_tb_job job);
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = int'(hdr("ULN_ST_UNSUPPORTED"));
    job.exp_harq_invalid = 0;
    job.no_data = 1;
  endfunction

  // A build that leaves a feature out says so in CAPABILITY and refuses every descriptor that asks
  // for the feature as unsupported, after the OPCODE check and before the field checks. Fetch stops
  // at JOB_SLOTS, and the case vectors the build can decode match the model.
  task automatic test_spec_build();
    uln_tb_vec vec = small_vector();
    uln_tb_vec list[$];
    uln_tb_vec pair[$];
    uln_tb_job job;
    bit [31:0] value;
    int desc = int'(hdr("ULN_ST_DESC_ERROR"));
    int unsupported = int'(hdr("ULN_ST_UNSUPPORTED"));
    int pid = 130;

    if (env.encoder_en && env.harq_en && env.retry_en)
      $fatal(1, "FAIL: spec_build needs a build that leaves a feature out");
    env.reset();
    env.read_reg("ULN_REG_CAPABILITY", value);
    $display("CAPABILITY 0x%08h, 0x%08h expected", value, capability_fields());
    env.check(value == capability_fields(), $sformatf(
              "CAPABILITY 0x%08h, 0x%08h expected from the build parameters", value,
              capability_fields()));
    env.check_reset_values("in this build");
    env.start(vec, 8'hFF);

    // fetch stops at JOB_SLOTS
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    for (int i = 0; i < env.slots + 2; i++)
      env.post(make_job(vec, i % 2, "slot limit of this build"));
    expect_slots_full(8'h03, "slot limit of this build");
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(400_000, "slot limit of this build");

    // unsupported comes after the OPCODE check and before the field checks
    if (!env.encoder_en) begin
      bad_descriptor(vec, "encode", "op", 2, "", 0, unsupported);
      bad_descriptor(vec, "encode, QM 3", "op", 2, "qm", 3, unsupported);
      bad_descriptor(vec, "encode, TBS 0", "op", 2, "tbs", 0, unsupported);
      bad_descriptor(vec, "encode, MAX_ITER 0", "op", 2, "max_iter", 0, unsupported);
    end
    if (!env.harq_en) begin
      bad_descriptor(vec, "HARQ first transmission", "harq", 1, "harq_first", 1, unsupported);
      bad_descriptor(vec, "HARQ combining, QM 3", "harq", 1, "qm", 3, unsupported);
      bad_descriptor(vec, "HARQ combining, TBS 28", "harq", 1, "tbs", 28, unsupported);
      bad_descriptor(vec, "HARQ, OPCODE 0", "harq", 1, "op", 0, desc);
    end
    if (!env.retry_en) begin
      bad_descriptor(vec, "RETRY", "retry", 1, "", 0, unsupported);
      bad_descriptor(vec, "RETRY, QM 3", "retry", 1, "qm", 3, unsupported);
      bad_descriptor(vec, "RETRY, TBS 28", "retry", 1, "tbs", 28, unsupported);
      bad_descriptor(vec, "RETRY, MAX_ITER 0", "retry", 1, "max_iter", 0, unsupported);
      if (env.beyond_lanes(8424, vec.get("bg2")))
        bad_descriptor(vec, "RETRY, Zc above LANES", "retry", 1, "tbs", 8424, unsupported);
      bad_descriptor(vec, "RETRY, OPCODE 0", "retry", 1, "op", 0, desc);
      bad_descriptor(vec, "RETRY, OPCODE 3", "retry", 1, "op", 3, desc);
    end
    env.drain(400_000, "descriptors asking for a missing feature");

    // the unsupported check comes before the invalid-process check
    if (env.harq_en && !env.retry_en) begin
      harq_vectors("harq.vec", 10, pair);
      harq_read_kill(pair[0], pid, "entering its process", job);
      env.wait_job(job, 200_000);
      job = harq_job(pair[1], 1, pid, "combining with RETRY on an invalid process");
      job.overrides["retry"] = 1;
      expect_unsupported(job);
      env.post(job);
      job = harq_job(pair[0], 2, pid, "first transmission with RETRY on an invalid process");
      job.overrides["retry"] = 1;
      expect_unsupported(job);
      env.post(job);
      job = harq_job(pair[1], 3, pid + 1, "combining with RETRY on a valid process");
      job.overrides["retry"] = 1;
      expect_unsupported(job);
      env.post(job);
      env.drain(200_000, "HARQ jobs with RETRY");
      harq_table('{pid}, "after HARQ jobs with RETRY");
      env.write_reg("ULN_REG_HARQ_INV_CLEAR", pid);
    end

    // every case vector, those asking for a missing feature refused
    cases("lanes32.vec", list);
    foreach (list[i]) begin
      env.post(make_job(list[i], int'(list[i].get("queue")), "case vector in this build"));
      if (i % 4 == 3) env.service();
    end
    if (!env.encoder_en) begin
      cases("encode.vec", list);
      foreach (list[i]) env.post(make_job(list[i], i % NUM_QUEUES, "encode in this build"));
    end
    env.drain(1_000_000, "case vectors in this build");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // Only an ENABLE edge from 0 to 1 restarts a ring. Writing ENABLE again to an enabled ring, to
  // CONTROL or to the completion ring, or PROD with its own value, moves no index, sequence number
  // or pending abort.
  task automatic test_spec_enable_rewrite();
    uln_tb_vec vec = small_vector();
    uln_tb_job job;
    uln_tb_job held;
    bit [31:0] value;
    int outcome;
    int reads;
    int entries = 0;

    env.reset();
    env.start(vec, 8'h03);
    for (int i = 0; i < 3; i++) env.post(make_job(vec, 0, "before the rewrites"));
    env.drain(200_000, "before the rewrites");
    reads = env.ring_region[0].reads;

    env.write_ring(0, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.write_ring(0, "ULN_RING_PROD", env.ring_prod[0]);
    set_enable(0);
    set_enable(1);
    env.wait_cycles(3000);
    env.service();
    env.expect_ring(0, "ULN_RING_CONS", 3);
    env.expect_ring(0, "ULN_RING_SEQ", 3);
    env.expect_ring(0, "ULN_RING_PROD", 3);
    env.expect_reg("ULN_REG_CPL_PROD", 3);
    env.check(env.ring_region[0].reads == reads, $sformatf(
              "%0d descriptor reads of ring 0 after the rewrites, none posted",
              env.ring_region[0].reads - reads));

    job = make_job(vec, 0, "first job after the rewrites");
    env.post(job);
    env.drain(200_000, "after the rewrites");
    env.check(job.seq == 3 && job.ring_index == 3, $sformatf(
              "%s: sequence number %0d at index %0d, 3 and 3 expected", job.name(), job.seq,
              job.ring_index));

    // a pending abort survives rewrites of its ring and of CONTROL
    quiesce(1, "before the pending abort");
    held = make_job(vec, 1, "aborted while pending, its ring written again");
    expect_aborted(held);
    held.no_data = 1;
    env.post(held);
    env.abort(1, held.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort of an unfetched job: outcome %0d, pending expected", outcome));
    env.write_ring(1, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.axil.read(16'(uln_tb_pending_abort_reg(i)), value);
      if ((value & hdr("ULN_PENDING_VALID")) != 0 && (value & 7) == 1 &&
          int'(value >> hdr("ULN_PENDING_SEQ_SHIFT")) == held.seq)
        entries++;
    end
    env.check(entries == 1, $sformatf(
              "%0d pending-abort entries for the job after its ring was written again, 1 expected",
              entries));
    quiesce(0, "");
    env.drain(200_000, "pending abort after the rewrites");
    env.check(held.done && held.in_region.reads == 0, "the pending-aborted job read its input");
  endtask
