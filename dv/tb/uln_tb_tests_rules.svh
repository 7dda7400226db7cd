  task automatic run_rules(string name, output bit found);
    found = 1'b1;
    case (name)
      "harq_pending_abort": test_harq_pending_abort();
      "reset_first_cycle": test_reset_first_cycle();
      "harq_pending_abort_behind": test_harq_pending_abort_behind();
      "harq_pending_abort_held": test_harq_pending_abort_held();
      "harq_pending_abort_sequence": test_harq_pending_abort_sequence();
      default: found = 1'b0;
    endcase
  endtask

  // pending abort of a HARQ job, its process in the table, and a combining job on that process
  task automatic pending_harq_abort(uln_tb_job victim, string what);
    int outcome;
    bit [31:0] value;
    harq_expect_kill(victim, int'(hdr("ULN_ST_ABORTED")));
    victim.no_data = 1;
    env.post(victim);
    env.abort(victim.queue_id, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "%s: abort outcome %0d, pending expected", what, outcome));
    env.read_ring(victim.queue_id, "ULN_RING_SEQ", value);
    env.check(int'(value[15:0]) == victim.seq, $sformatf(
              "%s: ring SEQ %0d, the job was fetched while quiesced", what, value[15:0]));
  endtask

  task automatic test_harq_pending_abort();
    uln_tb_vec pair[$];
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(80, 16);
    harq_start(pair[0]);
    pending_abort_then_combining(pair);
  endtask

  // aborted before its fetch, the combining job posted after the record
  task automatic pending_abort_then_combining(uln_tb_vec pair[$]);
    uln_tb_job victim;
    uln_tb_job job;
    quiesce(1, "before the first pending abort");
    victim = harq_job(pair[0], 0, 22, "first transmission aborted while pending");
    pending_harq_abort(victim, "first pending abort");
    quiesce(0, "");
    env.drain(200_000, "first pending abort");
    expect_no_pending_abort("after the first pending abort");
    harq_table('{22}, "after a first transmission aborted while pending");

    job = harq_job(pair[1], 1, 22, "combining after a pending abort");
    harq_expect_invalid(job);
    env.post(job);
    env.drain(200_000, "combining after a pending abort");
    harq_table('{22}, "after a combining job on the process");

    // a first transmission clears the entry, then the pair combines as the model says
    env.post(harq_job(pair[0], 2, 22, "first transmission after a pending abort"));
    env.drain(200_000, "first transmission after a pending abort");
    harq_table('{}, "after the first transmission");
    env.post(harq_job(pair[1], 2, 22, "combining after the entry was cleared"));
    env.drain(200_000, "combining after the entry was cleared");
  endtask

  // a combining job right behind a pending abort in the same ring, records flowing, with their
  // write responses 1,500 cycles late
  task automatic test_harq_pending_abort_behind();
    uln_tb_vec pair[$];
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(80, 16);
    harq_start(pair[0]);
    combining_behind(pair, 1);
  endtask

  // the same at the usual write latency, after the cases of tb_harq_pending_abort
  task automatic test_harq_pending_abort_sequence();
    uln_tb_vec pair[$];
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(80, 16);
    harq_start(pair[0]);
    pending_abort_then_combining(pair);
    combining_behind(pair, 0);
  endtask

  task automatic combining_behind(uln_tb_vec pair[$], bit slow_records);
    uln_tb_job victim;
    uln_tb_job job;
    env.post(harq_job(pair[0], 4, 24, "first transmission before a pending abort"));
    env.drain(200_000, "first transmission on process 24");
    quiesce(1, "before the pending abort");
    victim = harq_job(pair[0], 4, 24, "new first transmission aborted while pending");
    pending_harq_abort(victim, "pending abort");
    job = harq_job(pair[1], 4, 24, "combining right behind a pending abort, records flowing");
    harq_expect_invalid(job);
    env.post(job);
    if (slow_records) begin
      env.data_mem.write_latency_min = 1500;
      env.data_mem.write_latency_max = 1500;
    end
    quiesce(0, "");
    env.drain(200_000, "combining right behind a pending abort, records flowing");
    env.data_mem.set_stress(80, 16);
    harq_table('{24}, "after a combining job right behind a pending abort, records flowing");
  endtask

  // the aborted job holds its process until its record is issued, so a combining job behind it
  // waits for the entry even while that record is held back
  task automatic test_harq_pending_abort_held();
    uln_tb_vec pair[$];
    uln_tb_job victim;
    uln_tb_job job;
    harq_vectors("harq.vec", 10, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(80, 16);
    harq_start(pair[0]);

    // aborted while pending with a combining job right behind it in the same ring, and records
    // held back so that the aborted job's completion waits while the combining job is fetched
    env.post(harq_job(pair[0], 3, 23, "first transmission before a pending abort"));
    env.drain(200_000, "first transmission on process 23");
    quiesce(1, "before the pending abort");
    victim = harq_job(pair[0], 3, 23, "new first transmission aborted while pending");
    pending_harq_abort(victim, "pending abort");
    job = harq_job(pair[1], 3, 23, "combining right behind a pending abort");
    harq_expect_invalid(job);
    env.post(job);
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    quiesce(0, "");
    env.wait_cycles(20_000);
    env.service();
    env.check(!victim.done && !job.done, "a record was written while CPL_CTRL.ENABLE was clear");
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "combining right behind a pending abort");
    harq_table('{23}, "after a combining job right behind a pending abort");
  endtask

  // a reset with traffic open on every port, and a read and a write presented in the first cycle
  // with rst_n high, which all three AXI-Lite request channels must take in that cycle
  task automatic reset_first_cycle(uln_tb_vec pair[$], uln_tb_vec vec, bit harq_port, string what,
                                   int unsigned cycles);
    virtual uln_tb_axil_if vif = env.axil.vif;
    uln_tb_mem port = harq_port ? env.harq_mem : env.data_mem;
    bit [31:0] weight_lo = hdr("ULN_REG_ARB_WEIGHT_LO");
    bit [31:0] weight_hi = hdr("ULN_REG_ARB_WEIGHT_HI");
    bit [31:0] value;
    longint unsigned start;
    int bursts;
    int harq_bursts;
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    int wait_cycles;

    // HARQ first transmissions and decode jobs on both masters
    env.start(pair[0], 8'h0F);
    env.write_reg("ULN_REG_ARB_WEIGHT_LO", 32'h0505_0505);
    for (int i = 0; i < 8; i++) begin
      env.post(harq_job(pair[0], i % 2, 50 + i, what));
      env.post(make_job(vec, 2 + i % 2, what));
    end

    // a register write and read taken and left waiting for their responses
    env.axil.lock();
    vif.awvalid <= 1'b1;
    vif.awaddr  <= 16'(weight_hi);
    vif.wvalid  <= 1'b1;
    vif.wdata   <= 32'h0909_0909;
    vif.wstrb   <= 4'hF;
    vif.arvalid <= 1'b1;
    vif.araddr  <= 16'(hdr("ULN_REG_VERSION"));
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    ar_taken = 0;
    aw_taken = 0;
    w_taken = 0;
    wait_cycles = 0;
    while (!(ar_taken && aw_taken && w_taken) && wait_cycles < 100) begin
      @(posedge vif.clk);
      wait_cycles++;
      if (vif.arvalid && vif.arready) begin
        ar_taken = 1;
        vif.arvalid <= 1'b0;
      end
      if (vif.awvalid && vif.awready) begin
        aw_taken = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_taken = 1;
        vif.wvalid <= 1'b0;
      end
    end
    env.check(ar_taken && aw_taken && w_taken, $sformatf(
              "%s: register accesses before the reset were not taken", what));

    // reset in the cycle the write burst is found half done with data reads open
    start = env.cycle();
    while (!(port.write_in_burst && env.data_mem.open_reads() > 0) &&
           env.cycle() - start < 200_000)
      @(posedge vif.clk);
    env.check(port.write_in_burst && env.data_mem.open_reads() > 0 && vif.bvalid && vif.rvalid,
              $sformatf("%s: the traffic for the reset never came", what));
    $display("[%0d] %s: reset with %0d data reads, %0d data writes, %0d HARQ writes open, data write burst half done %0d, HARQ write burst half done %0d, AXI-Lite bvalid %0d rvalid %0d",
             env.cycle(), what, env.data_mem.open_reads(), env.data_mem.open_writes(),
             env.harq_mem.open_writes(), env.data_mem.write_in_burst,
             env.harq_mem.write_in_burst, vif.bvalid, vif.rvalid);

    // rst_n alone, for a few cycles
    env.axil.idle_bus();
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    env.forget_jobs();
    env.check(!vif.bvalid && !vif.rvalid && !vif.awready && !vif.wready && !vif.arready,
              $sformatf("%s: AXI-Lite ready or response valid in reset", what));

    // first cycle with rst_n high
    vif.rst_n   <= 1'b1;
    vif.arvalid <= 1'b1;
    vif.araddr  <= 16'(weight_lo);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= 16'(weight_hi);
    vif.wvalid  <= 1'b1;
    vif.wdata   <= 32'h0707_0707;
    vif.wstrb   <= 4'hF;
    @(posedge vif.clk);
    ar_taken = vif.arready;
    aw_taken = vif.awready;
    w_taken = vif.wready;
    env.check(ar_taken && aw_taken && w_taken, $sformatf(
              "%s: first cycle after reset, arready %0d awready %0d wready %0d", what, ar_taken,
              aw_taken, w_taken));

    // finish both accesses whatever the first cycle gave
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
        value = vif.rdata;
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
    env.check(value == 32'h0101_0101, $sformatf(
              "%s: ARB_WEIGHT_LO read in the first cycle after reset returned 0x%08h", what, value));
    env.expect_reg("ULN_REG_ARB_WEIGHT_HI", 32'h0707_0707);
    env.write_reg("ULN_REG_ARB_WEIGHT_HI", 32'h0101_0101);
    env.check(env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == 0 &&
              env.harq_mem.open_reads() == 0 && env.harq_mem.open_writes() == 0, $sformatf(
              "%s: memory model ports kept bursts through reset", what));
    env.check_reset_values({"after reset in ", what});

    // the block stays quiet until it is enabled again
    bursts = env.data_mem.bursts.size();
    harq_bursts = env.harq_mem.bursts.size();
    env.wait_cycles(500);
    env.check(env.data_mem.bursts.size() == bursts && env.harq_mem.bursts.size() == harq_bursts,
              $sformatf("%s: bursts after reset", what));
  endtask

  task automatic test_reset_first_cycle();
    uln_tb_vec pair[$];
    uln_tb_vec vec = small_vector();
    harq_vectors("harq.vec", 10, pair);
    if (!env.harq_en) $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    env.data_mem.set_stress(60, 40);
    env.harq_mem.set_stress(60, 40);
    env.reset();

    reset_first_cycle(pair, vec, 0, "a data write burst", 3);
    reset_first_cycle(pair, vec, 1, "a HARQ write burst", 1);

    env.start(pair[0], 8'h0F);
    env.post(harq_job(pair[0], 0, 60, "after reset"));
    env.post(make_job(vec, 1, "after reset"));
    env.drain(200_000, "after the resets");
  endtask
