  task automatic run_cover(string name, output bit found);
    found = 1'b1;
    case (name)
      "cover_regs": test_cover_regs();
      "cover_encode": test_cover_encode();
      "cover_desc": test_cover_desc();
      "cover_coded_kill": test_cover_coded_kill();
      "cover_coded_reset": test_cover_coded_reset();
      default: found = 1'b0;
    endcase
  endtask

  // a write with the byte 0 strobe low leaves the byte 0 field alone, one with only byte 0 writes it
  task automatic strobe_byte0(bit [15:0] addr, bit [31:0] field, bit [31:0] first, string name);
    bit [31:0] value;
    env.axil.write(addr, first);
    env.expect_addr(addr, first & field, field, {name, " written with every strobe"});
    env.axil.write(addr, ~first, 4'b1110);
    env.expect_addr(addr, first & field, field, {name, " written without the byte 0 strobe"});
    env.axil.write(addr, ~first, 4'b0001);
    env.expect_addr(addr, ~first & field, field, {name, " written with the byte 0 strobe only"});
    env.axil.write(addr, first, 4'b0000);
    env.axil.read(addr, value);
    env.check((value & field) == (~first & field), $sformatf(
              "%s: a write with no strobe changed the field to 0x%08h", name, value & field));
  endtask

  task automatic test_cover_regs();
    env.reset();
    strobe_byte0(16'(hdr("ULN_REG_CONTROL")), 32'h3, 32'h0000_0001, "CONTROL");
    env.write_reg("ULN_REG_CONTROL", 0);
    strobe_byte0(16'(hdr("ULN_REG_ARB_MODE")), 32'hFF, 32'h0000_00A5, "ARB_MODE");
    strobe_byte0(16'(hdr("ULN_REG_IRQ_ENABLE")), 32'h7, 32'h0000_0005, "IRQ_ENABLE");
    env.write_reg("ULN_REG_IRQ_ENABLE", 0);
    strobe_byte0(16'(hdr("ULN_REG_CPL_CTRL")), 32'h1, 32'h0000_0001, "CPL_CTRL");
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      strobe_byte0(16'(uln_tb_ring_reg(q, hdr("ULN_RING_CTRL"))), 32'h1, q % 2, $sformatf(
                   "ring %0d CTRL", q));
      env.write_ring(q, "ULN_RING_CTRL", 0);
    end
  endtask

  // encodes whose TB CRC does not fit the last payload beat
  task automatic test_cover_encode();
    uln_tb_vec list[$];
    encode_vectors({cases_dir, "/cover.vec"}, list);
    encode_start(list[0]);
    foreach (list[i]) begin
      for (int copy = 0; copy < 6; copy++) begin
        env.post(encode_job(list[i], (i + copy) % NUM_QUEUES, copy, "TB CRC spill"));
      end
      env.service();
    end
    env.drain(1_000_000, "TB CRC spill encodes");
  endtask

  // E_r of 2^21 from a symbol count below 2^20: G 2^21, Qm 8, two layers
  task automatic test_cover_desc();
    uln_tb_vec vec = small_vector();
    uln_tb_job job;
    int desc = int'(hdr("ULN_ST_DESC_ERROR"));
    env.reset();
    env.start(vec, 8'hFF);
    job = make_job(vec, 6, "E_r of 2^21");
    job.overrides["g"] = 1 << 21;
    job.overrides["qm"] = 8;
    job.overrides["layers"] = 2;
    job.expect_kind = EXPECT_STATUS;
    job.exp_status = desc;
    job.no_data = 1;
    env.check(env.build_status(job) == desc, $sformatf(
              "E_r of 2^21: testbench rule gives 0x%02h, descriptor error expected", env.build_status(job)));
    env.post(job);
    env.post(make_job(vec, 6, "valid descriptor after the error"));
    env.drain(200_000, "E_r range");
  endtask

  // the long coded output of cover_coded.vec, alone on the port
  task automatic coded_start(output uln_tb_vec vec);
    uln_tb_vec list[$];
    encode_vectors({cases_dir, "/cover_coded.vec"}, list);
    vec = list[0];
    env.data_mem.set_stress(80, 16);
    encode_start(vec);
  endtask

  // jobs behind a kill or a reset, compared with the model
  task automatic coded_followers(int ring, string what);
    uln_tb_vec list[$];
    encode_vectors({cases_dir, "/encode_cases.vec"}, list);
    for (int i = 0; i < 4; i++) env.post(encode_job(list[i], ring, i, {"after ", what}));
    env.post(make_job(small_vector(), (ring + 1) % NUM_QUEUES, {"beside ", what}));
    env.drain(400_000, {"jobs after ", what});
  endtask

  // W is held with a coded burst between its first and last beat; only the job's coded write
  // bursts are open, so the burst in the middle has ID 5
  task automatic hold_coded_burst(uln_tb_job job, string what);
    longint unsigned start = env.cycle();
    bit held = 0;
    while (!held && !job.done && env.cycle() - start < 400_000) begin
      env.wait_cycles(1);
      if (job.out_region.writes != 0 && env.data_mem.write_in_burst) begin
        env.data_mem.w_ready_pct = 0;
        env.wait_cycles(2);
        held = env.data_mem.write_in_burst;
        if (!held) env.data_mem.w_ready_pct = 80;
      end
    end
    env.check(held, $sformatf("%s: no coded burst held between its first and last beat", what));
    env.check(env.data_mem.writes_open[5] != 0 &&
                  env.data_mem.open_writes() == env.data_mem.writes_open[5], $sformatf(
              "%s: %0d write bursts open, %0d of them coded", what, env.data_mem.open_writes(),
              env.data_mem.writes_open[5]));
    $display("[%0d] %s: W held in a coded burst, %0d coded bursts open", env.cycle(), what,
             env.data_mem.writes_open[5]);
  endtask

  // an abort and an error response while the encoder waits on a held coded write
  task automatic test_cover_coded_kill();
    uln_tb_vec vec;
    uln_tb_job victim;
    uln_tb_err_rule rule;
    int outcome;
    int first = -1;
    int base;
    coded_start(vec);

    // abort with W held mid-burst; the wait lets the encoder fill every queue up to the port
    victim = make_job(vec, 2, "abort with the coded write held");
    victim.out_align = 17;
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(victim);
    hold_coded_burst(victim, "abort");
    env.wait_cycles(3000);
    env.check(!victim.done, "abort: the victim completed with W held");
    env.abort(2, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort with the coded write held: outcome %0d, killed expected", outcome));
    env.wait_cycles(200);
    env.data_mem.set_stress(80, 16);
    env.wait_job(victim);
    coded_followers(2, "the abort");

    // error response on the first coded burst, returned late so that W is held by then
    victim = make_job(vec, 4, "write error with the coded write held");
    victim.out_align = 40;
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
    victim.blocks_exact = 1;
    base = env.data_mem.bursts.size();
    env.data_mem.write_latency_min = 3000;
    env.data_mem.write_latency_max = 3000;
    env.post(victim, 0);
    rule = env.data_mem.add_error(1, 5, victim.out_addr, victim.out_addr + 64, 0, 1, 2'b10);
    env.advance(4);
    begin
      longint unsigned start = env.cycle();
      int beats = 0;
      int written = env.data_mem.write_beats;
      while (env.cycle() - start < 200_000) begin
        env.wait_cycles(1);
        if (first < 0) begin
          for (int i = base; i < env.data_mem.bursts.size(); i++) begin
            if (env.data_mem.bursts[i].write && env.data_mem.bursts[i].id == 5) begin
              first = i;
              beats = env.data_mem.bursts[i].beats;
              break;
            end
          end
        end
        if (first >= 0 && env.data_mem.write_beats - written >= beats) break;
      end
      env.check(first >= 0, "write error: no coded burst");
    end
    env.data_mem.w_ready_pct = 0;
    $display("[%0d] write error: W held after the first coded burst of %0d beats", env.cycle(),
             env.data_mem.bursts[first].beats);
    env.wait_cycles(3500);
    env.check(rule.hits == 1, $sformatf("write error injected %0d times", rule.hits));
    env.check(env.data_mem.errors_returned.size() != 0, "write error: no error response returned");
    env.data_mem.set_stress(80, 16);
    env.wait_job(victim);
    coded_followers(4, "the write error");
    wait_idle("after the coded-write kills");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // reset with W held in the middle of a coded burst, then encodes and a decode after it
  task automatic test_cover_coded_reset();
    uln_tb_vec vec;
    uln_tb_job victim;
    int bursts;
    coded_start(vec);
    victim = make_job(vec, 1, "reset with the coded write held");
    victim.out_align = 5;
    env.post(victim);
    hold_coded_burst(victim, "reset");
    env.reset(3);
    env.check(env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == 0,
              "memory model ports kept bursts through reset");
    env.check_reset_values("after reset in a coded burst");
    env.data_mem.set_stress(80, 16);
    bursts = env.data_mem.bursts.size();
    env.wait_cycles(500);
    env.check(env.data_mem.bursts.size() == bursts, "bursts after reset before any job");
    env.start(vec, 8'hFF);
    env.post(encode_job(vec, 1, 1, "long encode after reset"));
    coded_followers(1, "the reset");
  endtask
