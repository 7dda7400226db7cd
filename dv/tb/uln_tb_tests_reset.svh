  task automatic run_reset(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_first_post": test_reset_first_post();
      "reset_error_meet": test_reset_error_meet();
      "reset_records_open": test_reset_records_open();
      "reset_abort_decision": test_reset_abort_decision();
      default: found = 1'b0;
    endcase
  endtask

  // register file after a reset, by offset
  function void reset_register_values(ref bit [31:0] expected[int]);
    expected[int'(hdr("ULN_REG_VERSION"))] = hdr("ULN_VERSION_VALUE");
    expected[int'(hdr("ULN_REG_CAPABILITY"))] = env.capability();
    expected[int'(hdr("ULN_REG_CONTROL"))] = 0;
    expected[int'(hdr("ULN_REG_STATUS"))] = hdr("ULN_STATUS_IDLE");
    expected[int'(hdr("ULN_REG_GLOBAL_ERROR"))] = 0;
    expected[int'(hdr("ULN_REG_ARB_MODE"))] = 0;
    expected[int'(hdr("ULN_REG_ARB_WEIGHT_LO"))] = 32'h0101_0101;
    expected[int'(hdr("ULN_REG_ARB_WEIGHT_HI"))] = 32'h0101_0101;
    expected[int'(hdr("ULN_REG_OFFSET_BG1"))] = 32'h0000_0302;
    expected[int'(hdr("ULN_REG_OFFSET_BG2"))] = 32'h0000_0203;
    expected[int'(hdr("ULN_REG_ABORT"))] = 0;
    expected[int'(hdr("ULN_REG_ABORT_STATUS"))] = 0;
    expected[int'(hdr("ULN_REG_IRQ_STATUS"))] = 0;
    expected[int'(hdr("ULN_REG_IRQ_ENABLE"))] = 0;
    expected[int'(hdr("ULN_REG_COAL_COUNT"))] = 1;
    expected[int'(hdr("ULN_REG_COAL_TIMER"))] = 0;
    expected[int'(hdr("ULN_REG_IRQ_PENDING"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_BASE_LO"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_BASE_HI"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_STRIDE"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_INV_STATUS"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_INV_CLEAR"))] = 0;
    expected[int'(hdr("ULN_REG_HARQ_FORMAT"))] = 0;
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      expected[uln_tb_harq_inv_entry_reg(i)] = 0;
    end
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      expected[uln_tb_pending_abort_reg(i)] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      foreach (ring_fields[i]) expected[uln_tb_ring_reg(q, hdr(ring_fields[i]))] = 0;
    end
    expected[int'(hdr("ULN_REG_CPL_BASE_LO"))] = 0;
    expected[int'(hdr("ULN_REG_CPL_BASE_HI"))] = 0;
    expected[int'(hdr("ULN_REG_CPL_SIZE"))] = 0;
    expected[int'(hdr("ULN_REG_CPL_PROD"))] = 0;
    expected[int'(hdr("ULN_REG_CPL_CONS"))] = 0;
    expected[int'(hdr("ULN_REG_CPL_CTRL"))] = 0;
  endfunction

  // every register at its reset value, apart from those the accesses after the reset changed
  task automatic expect_reset_values(string what, bit [31:0] changed[int]);
    bit [31:0] expected[int];
    reset_register_values(expected);
    foreach (changed[addr]) expected[addr] = changed[addr];
    foreach (expected[addr]) begin
      env.expect_addr(16'(addr), expected[addr], '1, $sformatf("%s: register", what));
    end
    env.check(env.axil.vif.irq == 0, $sformatf("%s: irq high after the reset", what));
  endtask

  // A job handed in here is posted while rst_n is low, with PROD left for the first access.
  uln_tb_job posted_in_reset;

  // rst_n low for length edges, then a read and a write presented in the first cycle with rst_n
  // high. Jobs in flight are forgotten at the first edge that samples the reset, because a burst
  // handed over at the edge before it is still legal.
  task automatic reset_pulse(int unsigned length, bit [15:0] read_addr, output bit [31:0] read_data,
                             input bit [15:0] write_addr, input bit [31:0] write_data);
    bit [31:0] value;
    fork
      env.axil.reset(length, read_addr, value, write_addr, write_data);
      begin
        @(posedge env.axil.vif.clk);
        env.forget_jobs();
        if (posted_in_reset != null) begin
          env.restart_ring(posted_in_reset.queue_id);
          env.post(posted_in_reset, 0);
          posted_in_reset = null;
        end
      end
    join
    read_data = value;
  endtask

  task automatic irq_low(int unsigned cycles, string what);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge env.axil.vif.clk);
      if (env.axil.vif.irq) begin
        env.fail($sformatf("%s: irq high %0d cycles after the reset", what, i));
        return;
      end
    end
  endtask

  // no burst on either master while the block is not enabled
  task automatic quiet_after_reset(string what);
    int data_bursts = env.data_mem.requests.size() + env.data_mem.bursts.size();
    int harq_bursts = env.harq_mem.requests.size() + env.harq_mem.bursts.size();
    env.check(ports_quiet(), $sformatf("%s: memory model ports kept bursts through the reset", what
              ));
    irq_low(500, what);
    env.check(
        env.data_mem.requests.size() + env.data_mem.bursts.size() == data_bursts &&
              env.harq_mem.requests.size() + env.harq_mem.bursts.size() == harq_bursts,
        $sformatf("%s: burst presented after the reset before the block was enabled", what));
  endtask

  // a ring programmed at its old base and size, leaving PROD as it is
  task automatic reprogram_ring(int ring);
    env.write_ring(ring, "ULN_RING_BASE_LO", env.ring_base[ring][31:0]);
    env.write_ring(ring, "ULN_RING_BASE_HI", 32'(env.ring_base[ring][47:32]));
    env.write_ring(ring, "ULN_RING_SIZE", env.ring_size[ring]);
    env.write_ring(ring, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
  endtask

  task automatic reprogram_cpl();
    env.cpl_cons = 0;
    env.write_reg("ULN_REG_CPL_BASE_LO", env.cpl_base[31:0]);
    env.write_reg("ULN_REG_CPL_BASE_HI", 32'(env.cpl_base[47:32]));
    env.write_reg("ULN_REG_CPL_SIZE", env.cpl_size);
    env.write_reg("ULN_REG_CPL_CONS", 0);
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
  endtask

  // drain with irq expected low throughout
  task automatic drain_irq_low(string what);
    bit finished = 0;
    longint unsigned high = 0;
    fork
      begin
        env.drain(400_000, what);
        finished = 1;
      end
      while (!finished) begin
        @(posedge env.axil.vif.clk);
        if (env.axil.vif.irq && high == 0) high = env.cycle();
      end
    join
    env.check(high == 0, $sformatf(
              "%s: irq high at cycle %0d with no error after the reset", what, high));
  endtask

  // the held response lands delay + 1 edges after its release, so a reset set offset cycles
  // later finds it offset edges old, or on the bus at its first edge when offset is 0
  function void check_meeting(uln_tb_hold hold, longint unsigned reset_edge, int offset,
                              string what);
    if (offset <= 0) begin
      env.check(hold.answered == 0, $sformatf(
                "%s: the held response was taken at cycle %0d, before the reset at %0d",
                what,
                hold.answered,
                reset_edge
                ));
    end else begin
      env.check(hold.answered != 0 && reset_edge - hold.answered == longint'(offset), $sformatf(
                "%s: held response taken at cycle %0d, first reset edge at %0d",
                what,
                hold.answered,
                reset_edge
                ));
    end
  endfunction

  task automatic release_for_reset(uln_tb_mem port, uln_tb_hold hold, int offset,
                                   output longint unsigned reset_edge);
    int unsigned delay = hold.write ? 4 : hold.beats + 4;
    port.release_hold(hold, delay);
    repeat (delay + offset) @(posedge env.axil.vif.clk);
    reset_edge = port.cycle + 1;
  endtask

  // A descriptor posted in the first cycle after a reset, at the ring entry whose old descriptor
  // was being read or was in a slot when the reset came. The job must be the new one.
  task automatic first_post_round(bit fetch_open, int unsigned length, int round);
    uln_tb_vec old_vec = largest_vector();
    uln_tb_vec vec = small_vector(1);
    uln_tb_vec next_vec = small_vector();
    uln_tb_job old_job;
    uln_tb_job fresh;
    uln_tb_hold hold;
    bit [31:0] prod;
    bit [31:0] changed[int];
    longint unsigned start;
    int prod_reg = uln_tb_ring_reg(0, hdr("ULN_RING_PROD"));
    string what = $sformatf(
        "descriptor posted after a %0d-cycle reset with the old one %s",
        length,
        fetch_open ? string'("being read") : string'("in a slot")
    );

    env.reset();
    env.start(old_vec, 8'h0F, 8, 16);
    if (fetch_open)
      hold = env.data_mem.add_hold(
          0, 0, env.ring_base[0], env.ring_base[0] + 64 * env.ring_size[0], 2'b00
      );
    old_job = make_job(old_vec, 0, {"old descriptor, ", what});
    env.post(old_job);
    for (int q = 1; q < 4; q++) begin
      env.post(make_job(old_vec, q, {"beside the old descriptor, ", what}));
    end
    start = env.cycle();
    if (fetch_open) begin
      while (!hold.waiting && env.cycle() - start < 100_000) env.wait_cycles(2);
      env.check(hold.waiting, $sformatf("%s: the old descriptor read never came", what));
    end else begin
      while (old_job.in_region.reads == 0 && !old_job.done && env.cycle() - start < 100_000) begin
        env.wait_cycles(2);
      end
      env.check(old_job.in_region.reads != 0 && !old_job.done, $sformatf(
                "%s: the old job was not in its slot at the reset", what));
    end
    $display("[%0d] %s: reset with %0d data reads and %0d data writes open", env.cycle(), what,
             env.data_mem.open_reads(), env.data_mem.open_writes());

    fresh = make_job(vec, 0, what);
    fresh.overrides["tag"] = 32'h5EED_0000 + round;
    posted_in_reset = fresh;
    reset_pulse(length, 16'(prod_reg), prod, 16'(prod_reg), 1);
    env.check(fresh.posted && fresh.desc_addr == old_job.desc_addr, $sformatf(
              "%s: not posted at the old descriptor's entry", what));
    env.check(prod == 1, $sformatf(
              "%s: ring 0 PROD read with its write in the first cycle returned %0d, 1 expected",
              what,
              prod
              ));
    changed[prod_reg] = 1;
    expect_reset_values(what, changed);
    quiet_after_reset(what);

    // ring 0 at its old base around the PROD written first
    env.set_offsets(vec);
    env.setup_cpl(16);
    reprogram_ring(0);
    env.expect_ring(0, "ULN_RING_PROD", 1);
    env.expect_ring(0, "ULN_RING_CONS", 0);
    env.expect_ring(0, "ULN_RING_SEQ", 0);
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.wait_job(fresh, 200_000);
    env.expect_ring(0, "ULN_RING_CONS", 1);
    env.expect_ring(0, "ULN_RING_SEQ", 1);
    env.post(make_job(next_vec, 0, {"behind the ", what}));
    env.drain(200_000, what);
    env.check(fresh.done, $sformatf("%s: the job was never completed", what));
  endtask

  task automatic test_reset_first_post();
    env.data_mem.set_stress(70, 24);
    first_post_round(1, 1, 0);
    first_post_round(0, 1, 1);
    first_post_round(1, 1000, 2);
    first_post_round(0, 1000, 3);
  endtask

  // An error response that meets a reset: on the bus at the first reset edge, or taken some
  // cycles before it while the kill or the error state is on its way. Nothing of it may outlive
  // the reset, so the ring, every slot and the process of the failed job then run as after
  // power-on, with the interrupt enabled and low.
  task automatic error_meet_round(string kind, int offset, int unsigned length);
    uln_tb_vec vec = small_vector();
    uln_tb_vec other = small_vector(1);
    uln_tb_vec pair[$];
    uln_tb_job victim;
    uln_tb_hold hold;
    uln_tb_mem port = kind == "HARQ write" ? env.harq_mem : env.data_mem;
    longint unsigned start;
    longint unsigned reset_edge;
    bit [31:0] global_error;
    bit [31:0] changed[int];
    bit [31:0] irq_all = hdr(
        "ULN_IRQ_COMPLETION"
    ) | hdr(
        "ULN_IRQ_ERROR"
    ) | hdr(
        "ULN_IRQ_HARQ_INV_FULL"
    );
    int ring = 1;
    int pid = 90;
    string what = $sformatf(
        "%s error %0d cycles before the first edge of a %0d-cycle reset", kind, offset, length
    );

    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_quiet();
    env.harq_mem.set_quiet();
    env.reset();
    env.start(pair[0], 8'h0F, 16, 32);
    env.post(make_job(largest_vector(), 0, {"beside the ", what}));
    case (kind)
      "LLR read": begin
        victim = make_job(vec, ring, what);
        env.post(victim, 0);
        hold = env.data_mem.add_hold(0, 1, victim.in_addr, victim.in_addr + victim.in_bytes, 2'b10);
        env.advance(ring);
      end
      "HARQ write": begin
        victim = harq_job(pair[0], ring, pid, what);
        env.post(victim, 0);
        hold = env.harq_mem.add_hold(
            1,
            1,
            victim.harq_addr,
            victim.harq_addr + longint'(victim.vec.c) * victim.vec.soft_stride(),
            2'b10
        );
        env.advance(ring);
      end
      "descriptor fetch": begin
        hold = env.data_mem.add_hold(0, 0, env.ring_base[ring],
                                     env.ring_base[ring] + 64 * env.ring_size[ring], 2'b11);
        victim = make_job(vec, ring, what);
        env.post(victim);
      end
      default: begin
        hold   = env.data_mem.add_hold(1, 7, env.cpl_base, env.cpl_base + 32 * env.cpl_size, 2'b10);
        victim = make_job(vec, ring, what);
        env.post(victim);
      end
    endcase
    start = env.cycle();
    while (!hold.waiting && env.cycle() - start < 200_000) env.wait_cycles(2);
    env.check(hold.waiting, $sformatf("%s: the burst to fail never reached the memory", what));

    release_for_reset(port, hold, offset, reset_edge);
    reset_pulse(length, 16'(hdr("ULN_REG_GLOBAL_ERROR")), global_error, 16'(hdr("ULN_REG_IRQ_ENABLE"
                )), irq_all);
    check_meeting(hold, reset_edge, offset, what);
    $display("[%0d] %s: response at cycle %0d, first reset edge at %0d", env.cycle(), what,
             hold.answered, reset_edge);
    env.check(global_error == 0, $sformatf(
              "%s: GLOBAL_ERROR read in the first cycle after the reset returned 0x%08h",
              what,
              global_error
              ));
    changed[int'(hdr("ULN_REG_IRQ_ENABLE"))] = irq_all;
    expect_reset_values(what, changed);
    quiet_after_reset(what);

    // more jobs than slots on the failed job's ring, and a HARQ pair on its process
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_ERROR") | hdr("ULN_IRQ_HARQ_INV_FULL"));
    env.start(pair[0], 8'h0F, 16, 32);
    for (int i = 0; i <= env.slots; i++)
      env.post(make_job(i % 2 ? other : vec, i % 3 == 2 ? 0 : ring, {"after the ", what}));
    env.post(harq_job(pair[0], 2, pid, {"first transmission after the ", what}));
    env.post(harq_job(pair[1], 2, pid, {"combining after the ", what}));
    drain_irq_low(what);
    harq_table('{}, what);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.write_reg("ULN_REG_IRQ_ENABLE", 0);
  endtask

  task automatic test_reset_error_meet();
    string kinds[4] = '{"LLR read", "HARQ write", "descriptor fetch", "completion write"};
    int offsets[4] = '{0, 1, 2, 5};
    int unsigned lengths[4] = '{1, 4, 1, 300};
    if (!env.harq_en) $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    foreach (kinds[k]) begin
      foreach (offsets[o]) error_meet_round(kinds[k], offsets[o], lengths[(k+o)%4]);
    end
  endtask

  // Completion records in flight at a reset, the first one's response held and the records
  // behind it written. The completion ring is then programmed at its old base over those
  // records, which name the same queues and sequence numbers as the new jobs, so only the tags
  // tell a stale record from a new one. The first new record must be written at index 0, and
  // CPL_PROD, IRQ_PENDING and irq move only with its response.
  task automatic records_open_round(int offset, int unsigned length, int round);
    uln_tb_vec vec = small_vector();
    uln_tb_hold hold;
    uln_tb_job jobs[$];
    uln_tb_job first;
    bit [31:0] prod;
    bit [31:0] changed[int];
    longint unsigned start;
    longint unsigned reset_edge;
    longint unsigned reset_end;
    longint unsigned response;
    longint unsigned high = 0;
    int addresses;
    int issued;
    bit landed;
    bit finished = 0;
    string what = offset < 0 ? $sformatf(
        "%0d-cycle reset with the first record's response held", length
    ) : $sformatf(
        "record response %0d cycles before the first edge of a %0d-cycle reset", offset, length
    );

    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'h03, 16, 8);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    hold = env.data_mem.add_hold(1, 7, env.cpl_base, env.cpl_base + 32, 2'b00);
    addresses = record_addresses();
    for (int i = 0; i < 4; i++) begin
      jobs.push_back(make_job(vec, i % 2, {"record open at the ", what}));
      env.post(jobs[$]);
    end
    start  = env.cycle();
    landed = 0;
    while (!landed && env.cycle() - start < 200_000) begin
      env.wait_cycles(16);
      landed = hold.waiting && env.data_mem.open_reads() == 0;
      foreach (jobs[i]) landed &= outputs_landed(jobs[i]);
    end
    env.check(landed, $sformatf("%s: the jobs did not finish behind the held record", what));
    env.wait_cycles(2000);
    issued = record_addresses() - addresses;
    $display("[%0d] %s: %0d records issued, the first without its response", env.cycle(), what,
             issued);
    env.expect_reg("ULN_REG_CPL_PROD", 0);
    env.check(env.axil.vif.irq == 0, $sformatf("%s: irq before any record response", what));

    reset_edge = env.data_mem.cycle + 1;
    if (offset >= 0) release_for_reset(env.data_mem, hold, offset, reset_edge);
    reset_pulse(length, 16'(hdr("ULN_REG_CPL_PROD")), prod, 16'(hdr("ULN_REG_IRQ_ENABLE")), hdr(
                "ULN_IRQ_COMPLETION"));
    reset_end = env.cycle();
    check_meeting(hold, reset_edge, offset, what);
    env.check(prod == 0, $sformatf(
              "%s: CPL_PROD read in the first cycle after the reset returned %0d", what, prod));
    changed[int'(hdr("ULN_REG_IRQ_ENABLE"))] = hdr("ULN_IRQ_COMPLETION");
    expect_reset_values(what, changed);
    quiet_after_reset(what);

    // both rings and the completion ring at their old bases
    for (int q = 0; q < 2; q++) begin
      env.restart_ring(q);
      reprogram_ring(q);
    end
    reprogram_cpl();
    first = make_job(vec, 0, {"first after the ", what});
    first.overrides["tag"] = 32'hC0DE_0000 + 32'(round << 8);
    for (int i = 0; i < 4; i++) begin
      byte unsigned record[32];
      env.read_record(i, record);
      env.check(uln_tb_cpl_field(record, "queue") < 2 && uln_tb_cpl_field(record, "seq") < 2 &&
                uln_tb_cpl_field(record, "tag") == (vec.get("tag") & 'hFFFF_FFFF), $sformatf(
                "%s: index %0d does not hold a record from before the reset", what, i));
    end
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.post(first);
    fork
      begin
        env.wait_job(first, 200_000);
        finished = 1;
      end
      while (!finished) begin
        @(posedge env.axil.vif.clk);
        if (env.axil.vif.irq && high == 0) high = env.cycle();
      end
    join
    response = env.record_response(0, reset_end);
    env.check(first.cpl_index == 0, $sformatf("%s: first record at index %0d", what, first.cpl_index
              ));
    env.check(
        high == 0 || high > response, $sformatf(
        "%s: irq at cycle %0d, before the first record's response at %0d", what, high, response));
    env.expect_reg("ULN_REG_CPL_PROD", 1);
    env.expect_reg("ULN_REG_IRQ_PENDING", 1);
    env.check(env.axil.vif.irq == 1, $sformatf("%s: irq low after the first record", what));

    for (int i = 1; i < 7; i++) begin
      uln_tb_job job = make_job(vec, i % 2, {"after the ", what});
      job.overrides["tag"] = 32'hC0DE_0000 + 32'(round << 8) + 32'(i);
      env.post(job);
    end
    env.drain(200_000, what);
    env.expect_reg("ULN_REG_CPL_PROD", 7);
    env.expect_reg("ULN_REG_IRQ_PENDING", 7);
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.write_reg("ULN_REG_IRQ_ENABLE", 0);
  endtask

  task automatic test_reset_records_open();
    int offsets[4] = '{-1, 0, 1, 2};
    int unsigned lengths[4] = '{1, 50, 1, 3};
    foreach (offsets[i]) records_open_round(offsets[i], lengths[i], i);
  endtask

  // An ABORT write whose three decision cycles are cut by a reset, for a job in a slot and for
  // one posted but not fetched. An ABORT in the first cycle after the reset must be taken and
  // refused, because no ring is enabled, and the same sequence number then decodes.
  task automatic abort_decision_round(bit pending, int unsigned after, int unsigned length,
                                      output bit answered);
    virtual uln_tb_axil_if vif = env.axil.vif;
    uln_tb_vec vec = pending ? small_vector() : largest_vector();
    uln_tb_job victim;
    bit [31:0] entry;
    bit [31:0] value;
    bit [31:0] changed[int];
    bit aw_taken;
    bit w_taken;
    longint unsigned start;
    int ring = pending ? 1 : 0;
    string what = $sformatf(
        "abort of a job %s, reset %0d cycles after the ABORT write was taken, %0d cycles long",
        pending ? string'("not yet fetched") : string'("in a slot"),
        after,
        length
    );

    env.data_mem.set_quiet();
    env.reset();
    env.start(vec, 8'h03, 16, 32);
    if (pending) begin
      env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
      env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_QUIESCED"), hdr("ULN_STATUS_QUIESCED"), 50_000,
                   what);
    end else begin
      env.data_mem.read_latency_min = 300;
      env.data_mem.read_latency_max = 400;
    end
    victim = make_job(vec, ring, what);
    env.post(victim);
    if (!pending) begin
      start = env.cycle();
      while (victim.in_region.reads == 0 && !victim.done && env.cycle() - start < 100_000) begin
        env.wait_cycles(2);
      end
      env.check(victim.in_region.reads != 0 && !victim.done, $sformatf(
                "%s: the job was not in its slot at the abort", what));
    end

    // the ABORT write, its response left waiting
    env.axil.lock();
    vif.awvalid <= 1'b1;
    vif.awaddr <= 16'(hdr("ULN_REG_ABORT"));
    vif.wvalid <= 1'b1;
    vif.wdata <= 32'(ring) << hdr(
        "ULN_ABORT_QUEUE_SHIFT"
    ) | 32'(victim.seq) << hdr(
        "ULN_ABORT_SEQ_SHIFT"
    );
    vif.wstrb <= 4'hF;
    vif.bready <= 1'b0;
    aw_taken = 0;
    w_taken  = 0;
    while (!(aw_taken && w_taken)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_taken = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_taken = 1;
        vif.wvalid <= 1'b0;
      end
    end
    env.axil.accesses++;
    answered = 0;
    repeat (after) begin
      @(posedge vif.clk);
      answered |= vif.bvalid;
    end
    $display("[%0d] %s: write response %s before the reset", env.cycle(), what,
             answered ? string'("presented") : string'("not presented"));

    reset_pulse(length, 16'(uln_tb_pending_abort_reg(0)), entry, 16'(hdr("ULN_REG_ABORT")),
                32'(ring) << hdr("ULN_ABORT_QUEUE_SHIFT") | 32'(victim.seq) << hdr(
                "ULN_ABORT_SEQ_SHIFT"));
    env.check(
        (entry & hdr("ULN_PENDING_VALID")) == 0, $sformatf(
        "%s: PENDING_ABORT 0 read in the first cycle after the reset returned 0x%08h", what, entry
        ));
    env.read_reg("ULN_REG_ABORT_STATUS", value);
    env.check((value & hdr("ULN_ABORT_OUTCOME_MASK")) == hdr("ULN_ABORT_REFUSED"), $sformatf(
              "%s: ABORT in the first cycle after the reset gave outcome %0d, refused expected",
              what,
              value & hdr(
                  "ULN_ABORT_OUTCOME_MASK"
              )
              ));
    changed[int'(hdr("ULN_REG_ABORT_STATUS"))] = hdr("ULN_ABORT_REFUSED");
    expect_reset_values(what, changed);
    quiet_after_reset(what);

    // the same sequence number and every slot after the reset
    env.data_mem.set_quiet();
    env.start(vec, 8'h03, 16, 32);
    for (int i = 0; i < env.slots; i++) begin
      env.post(make_job(
               i == 0 ? vec : small_vector(i % 2), i < 4 ? ring : 1 - ring, {"after the ", what}));
    end
    env.drain(400_000, what);
    expect_no_pending_abort(what);
  endtask

  // the sweep runs until the write response comes before the reset, so it covers every cycle of
  // the decision and the start of the kill
  task automatic test_reset_abort_decision();
    for (int series = 0; series < 2; series++) begin
      int unsigned cut = 0;
      int unsigned decided = 0;
      for (int unsigned after = 0; after <= 10 && decided < 2; after++) begin
        bit answered;
        abort_decision_round(series != 0, after, after % 2 ? 3 : 1, answered);
        if (answered) decided++;
        else cut++;
      end
      env.check(cut != 0 && decided == 2, $sformatf(
                "abort decision series %0d: %0d resets before the write response and %0d after it",
                series, cut, decided));
    end
  endtask
