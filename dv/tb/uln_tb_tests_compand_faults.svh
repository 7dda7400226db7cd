  task automatic run_compand_faults(string name, output bit found);
    found = 1'b1;
    case (name)
      "compand_abort": test_compand_abort();
      "compand_read_error": test_compand_read_error();
      "compand_random": test_compand_random();
      "compand_beats": test_compand_beats();
      default: found = 1'b0;
    endcase
  endtask

  // process numbers of the cases in the generated files
  localparam string COMPAND_FAULT_SMALL = "compand_faults.vec";
  localparam string COMPAND_FAULT_LARGE = "compand_faults_large.vec";
  localparam int COMPAND_FAULT_PAIR_PID = 80;
  localparam int COMPAND_FAULT_OTHER_PID = 90;
  localparam int COMPAND_FAULT_BEATS_PID = 100;
  localparam int COMPAND_FAULT_BEATS_SMALL_ZC_PID = 110;
  localparam int COMPAND_FAULT_RANDOM_PID_LO = 300;
  localparam int COMPAND_FAULT_RANDOM_PID_HI = 309;

  task automatic compand_fault_start(uln_tb_vec defaults, bit [7:0] queues = 8'hFF);
    bit [31:0] value;
    harq_start(defaults, queues);
    env.read_reg("ULN_REG_CAPABILITY", value);
    env.check((value & hdr("ULN_CAP_COMPAND")) != 0, $sformatf(
              "CAPABILITY 0x%08h without COMPAND in a build with HARQ_EN 1", value));
    env.expect_reg("ULN_REG_HARQ_FORMAT", 0);
  endtask

  // HARQ_FORMAT is written under QUIESCE with every slot empty and no job outstanding
  task automatic compand_fault_format(int format);
    bit [31:0] value;
    bit [31:0] quiet = hdr("ULN_STATUS_QUIESCED") | hdr("ULN_STATUS_IDLE");
    env.check(env.pending.size() == 0, $sformatf(
              "HARQ_FORMAT %0d written with %0d jobs outstanding", format, env.pending.size()));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", quiet, quiet, 100_000, "quiesce for a HARQ_FORMAT write");
    env.write_harq_format(32'(format));
    env.read_reg("ULN_REG_HARQ_FORMAT", value);
    env.check(value == 32'(format), $sformatf(
              "HARQ_FORMAT reads 0x%08h after a write of %0d", value, format));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
  endtask

  // the first transmission and the rv 2 combination of the directed pair, in one format
  function void compand_fault_pair(int format, ref uln_tb_vec pair[$]);
    harq_vectors(COMPAND_FAULT_SMALL, COMPAND_FAULT_PAIR_PID + format, pair);
    if (pair.size() != 2 || pair[0].get("harq_first") == 0 || pair[1].get("harq_first") != 0 ||
        pair[0].get("harq_format") != format || pair[1].get("harq_format") != format)
      $fatal(1, "FAIL: %s process %0d is not a first and a combining job in format %0d",
             COMPAND_FAULT_SMALL, COMPAND_FAULT_PAIR_PID + format, format);
  endfunction

  function int compand_fault_width(int format);
    return format == 1 ? 6 : format == 2 ? 4 : 8;
  endfunction

  function int compand_fault_column_bytes(int format, int positions);
    return (compand_fault_width(format) * positions + 7) / 8;
  endfunction

  // bytes of one block (D), and the beats its columns can take at most and must take at least
  function void compand_fault_bounds(uln_tb_vec vec, int format, output int bytes,
                                     output int least, output int most);
    int zc = vec.zc;
    int ncb = vec.n_cb();
    int columns = (ncb + zc - 1) / zc;
    int full = compand_fault_column_bytes(format, zc);
    most = 0;
    for (int j = 0; j < columns; j++) begin
      int positions = j < columns - 1 ? zc : ncb - (columns - 1) * zc;
      int offset = (j * full) % 64;
      most += (offset + compand_fault_column_bytes(format, positions) + 63) / 64;
    end
    bytes = (columns - 1) * full + compand_fault_column_bytes(format, ncb - (columns - 1) * zc);
    least = (bytes + 63) / 64;
  endfunction

  task automatic compand_fault_wait_write(uln_tb_job job);
    longint unsigned start = env.cycle();
    while (harq_first_burst(job, 1, job.post_cycle) == 0 && !job.done &&
           env.cycle() - start < 200_000)
      env.wait_cycles(2);
    env.check(!job.done && harq_first_burst(job, 1, job.post_cycle) != 0, $sformatf(
              "%s: no HARQ write-back seen before the abort", job.name()));
  endtask

  // a job killed while its write-back is held open by slow W and B, with a combining job behind
  task automatic compand_fault_abort_write_back(uln_tb_job victim, uln_tb_vec combining,
                                                int pid, string what);
    uln_tb_job waiting;
    int outcome;
    env.harq_mem.w_ready_pct = 10;
    env.harq_mem.write_latency_min = 2000;
    env.harq_mem.write_latency_max = 2500;
    harq_expect_kill(victim, int'(hdr("ULN_ST_ABORTED")));
    waiting = harq_job(combining, victim.queue_id, pid, {what, ", combining behind"});
    harq_expect_invalid(waiting);
    env.post(victim);
    env.post(waiting);
    compand_fault_wait_write(victim);
    $display("[%0d] %s: abort with %0d HARQ writes open", env.cycle(), what,
             env.harq_mem.open_writes());
    env.check(env.harq_mem.open_writes() != 0, $sformatf(
              "%s: no HARQ write open at the abort", what));
    env.abort(victim.queue_id, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "%s: abort outcome %0d, killed expected", what, outcome));
    env.drain(400_000, what);
    env.harq_mem.set_stress(70, 32);
    harq_table('{pid}, what);
  endtask

  // the process is refused until a first transmission completes, then combines as the model says
  task automatic compand_fault_after_kill(uln_tb_vec pair[$], int pid, int ring, string what);
    uln_tb_job job;
    job = harq_job(pair[1], ring, pid, {what, ", combining on the invalid process"});
    harq_expect_invalid(job);
    env.post(job);
    env.drain(200_000, what);
    harq_table('{pid}, {what, ", after a refused combining job"});
    env.post(harq_job(pair[0], ring, pid, {what, ", first transmission again"}));
    env.drain(200_000, what);
    harq_table('{}, {what, ", after the first transmission"});
    env.post(harq_job(pair[1], ring, pid, {what, ", combining after the first transmission"}));
    env.drain(200_000, what);
  endtask

  // aborts of a first transmission and of a combining job during companded write-back
  task automatic test_compand_abort();
    int formats[] = '{1, 2};
    uln_tb_vec pair[$];
    compand_fault_pair(1, pair);
    env.data_mem.set_stress(90, 8);
    compand_fault_start(pair[0]);
    foreach (formats[i]) begin
      int format = formats[i];
      int pid = 20 + 2 * format;
      string what;
      compand_fault_pair(format, pair);
      compand_fault_format(format);

      what = $sformatf("format %0d, first transmission aborted during write-back", format);
      compand_fault_abort_write_back(harq_job(pair[0], 0, pid, what), pair[1], pid, what);
      compand_fault_after_kill(pair, pid, 1, what);

      what = $sformatf("format %0d, combining job aborted during write-back", format);
      env.post(harq_job(pair[0], 2, pid + 1, {what, ", first transmission ahead"}));
      env.drain(200_000, what);
      compand_fault_abort_write_back(harq_job(pair[1], 2, pid + 1, what), pair[1], pid + 1, what);
      compand_fault_after_kill(pair, pid + 1, 3, what);
      harq_table('{}, $sformatf("format %0d, at the end", format));
    end
  endtask

  // an error response on the first or the sixth companded read burst fails that job alone
  task automatic test_compand_read_error();
    int formats[] = '{1, 2};
    logic [1:0] responses[] = '{2'b10, 2'b11};
    int skips[] = '{0, 5};
    uln_tb_vec pair[$];
    uln_tb_vec others[$];
    uln_tb_job victim;
    uln_tb_err_rule rule;
    longint unsigned lo;
    compand_fault_pair(1, pair);
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(70, 24);
    compand_fault_start(pair[0]);
    foreach (formats[i]) begin
      int format = formats[i];
      int pid = 50 + 2 * format;
      string what = $sformatf("format %0d read error", format);
      compand_fault_pair(format, pair);
      harq_vectors(COMPAND_FAULT_SMALL, COMPAND_FAULT_OTHER_PID + format, others);
      compand_fault_format(format);

      env.post(harq_job(pair[0], 3, pid, {what, ", first transmission ahead"}));
      env.drain(200_000, what);
      victim = harq_job(pair[1], 3, pid, what);
      harq_expect_kill(victim, int'(hdr("ULN_ST_BUS_ERROR")));
      lo   = env.harq_base + longint'(pid) * env.harq_stride;
      rule = env.harq_mem.add_error(0, -1, lo, lo + env.harq_stride, skips[i], 1, responses[i]);
      env.post(victim);
      env.post(harq_job(pair[0], 4, pid + 1, {what, ", first transmission beside"}));
      env.post(harq_job(others[0], 5, pid + 2, {what, ", other first transmission beside"}));
      env.post(make_job(small_vector(1), 3, {what, ", behind"}));
      env.drain(400_000, what);
      env.check(rule.hits == 1, $sformatf("%s: injected %0d times", what, rule.hits));
      harq_table('{pid}, what);

      // the next jobs on both processes
      env.post(harq_job(pair[1], 5, pid + 1, {what, ", combining after the error"}));
      env.post(harq_job(pair[0], 6, pid, {what, ", first transmission after the error"}));
      env.drain(400_000, what);
      harq_table('{}, {what, ", after the first transmission"});
      env.post(harq_job(pair[1], 6, pid, {what, ", combining after the first transmission"}));
      env.drain(200_000, what);
      wait_idle(what);
    end
  endtask

  // one epoch: every process runs its transmissions in file order, and processes run side by side
  task automatic compand_fault_epoch(int epoch, int format, uln_tb_vec jobs[$]);
    uln_tb_vec queues[int][$];
    uln_tb_job current[int];
    int keys[$];
    int plain = 0;
    int posted = 0;
    longint unsigned start = env.cycle();
    string what = $sformatf("epoch %0d, format %0d", epoch, format);

    foreach (jobs[i]) begin
      if (jobs[i].get("harq") != 0) begin
        queues[int'(jobs[i].get("harq_pid"))].push_back(jobs[i]);
      end else begin
        plain++;
        queues[-plain].push_back(jobs[i]);
      end
    end
    foreach (queues[key]) keys.push_back(key);

    compand_fault_format(format);
    env.data_mem.set_stress(55 + $urandom % 36, 8 + $urandom % 57);
    env.harq_mem.set_stress(55 + $urandom % 36, 8 + $urandom % 57);
    $display("[%0d] %s: %0d jobs on %0d streams, data ready %0d%% latency %0d, harq ready %0d%% latency %0d",
             env.cycle(), what, jobs.size(), keys.size(), env.data_mem.ar_ready_pct,
             env.data_mem.read_latency_max, env.harq_mem.ar_ready_pct,
             env.harq_mem.read_latency_max);

    while (posted < jobs.size() || env.pending.size() != 0) begin
      keys.shuffle();
      foreach (keys[i]) begin
        int key = keys[i];
        uln_tb_job job;
        if (queues[key].size() == 0) continue;
        if (current.exists(key) && !current[key].done) continue;
        job = make_job(queues[key].pop_front(), $urandom % NUM_QUEUES, what);
        env.post(job);
        current[key] = job;
        posted++;
      end
      env.service();
      env.wait_cycles(10 + $urandom % 50);
      if (env.cycle() - start > 3_000_000) begin
        env.fail($sformatf("%s: %0d of %0d jobs posted after %0d cycles", what, posted,
                           jobs.size(), env.cycle() - start));
        break;
      end
    end
    env.drain(1_000_000, what);
    wait_idle(what);
    harq_table('{}, what);
  endtask

  // random jobs in epochs of one HARQ_FORMAT each, split where the format changes
  task automatic test_compand_random();
    uln_tb_vec list[$];
    uln_tb_vec epoch[$];
    int formats[$];
    int counts[3];
    int epochs = 0;
    int jobs = 0;
    cases(COMPAND_FAULT_SMALL, list);
    env.data_mem.set_stress(80, 16);
    compand_fault_start(list[0]);
    foreach (list[i]) begin
      int pid = int'(list[i].get("harq_pid"));
      int format = int'(list[i].get("harq_format"));
      if (pid < COMPAND_FAULT_RANDOM_PID_LO || pid > COMPAND_FAULT_RANDOM_PID_HI) continue;
      if (epoch.size() != 0 && format != formats[$]) begin
        compand_fault_epoch(epochs++, formats[$], epoch);
        epoch.delete();
      end
      if (epoch.size() == 0) formats.push_back(format);
      epoch.push_back(list[i]);
      if (list[i].get("harq") != 0) counts[format]++;
      jobs++;
    end
    if (epoch.size() != 0) compand_fault_epoch(epochs++, formats[$], epoch);
    begin
      string order = "";
      foreach (formats[i]) begin
        if (i != 0) order = {order, " "};
        order = {order, $sformatf("%0d", formats[i])};
      end
      $display("compand random: %0d jobs in %0d epochs of formats %s, HARQ jobs in formats 0, 1 and 2: %0d, %0d and %0d",
               jobs, epochs, order, counts[0], counts[1], counts[2]);
    end
    env.check(epochs >= 4 && counts[0] != 0 && counts[1] != 0 && counts[2] != 0, $sformatf(
              "%s holds %0d epochs and HARQ jobs per format %p", COMPAND_FAULT_SMALL, epochs, counts));
  endtask

  // beats of one job alone on quiet ports, all inside its one block
  task automatic compand_fault_beats_case(uln_tb_vec vec, int format, output int reads,
                                          output int writes);
    int bytes;
    int least;
    int most;
    int pid = int'(vec.get("harq_pid"));
    bit first = vec.get("harq_first") != 0;
    string kind = first ? string'("first transmission") : string'("combining");
    string what = $sformatf("Zc %0d format %0d, Ncb %0d, %s", vec.zc, format, vec.n_cb(), kind);
    int read_start = int'(env.harq_mem.read_beats);
    int write_start = int'(env.harq_mem.write_beats);
    int burst_start = env.harq_mem.bursts.size();
    uln_tb_job job;
    longint unsigned lo;
    longint unsigned hi;

    if (vec.c != 1 || vec.get("harq_format") != format)
      $fatal(1, "FAIL: %s process %0d is not one block in format %0d", COMPAND_FAULT_LARGE, pid,
             format);
    compand_fault_bounds(vec, format, bytes, least, most);
    env.check(bytes == vec.block_bytes(format), $sformatf(
              "%s: D %0d here, %0d in the environment", what, bytes, vec.block_bytes(format)));
    job = harq_job(vec, 0, pid, what);
    env.post(job);
    env.drain(2_000_000, what);
    reads  = int'(env.harq_mem.read_beats) - read_start;
    writes = int'(env.harq_mem.write_beats) - write_start;

    lo = job.harq_addr;
    hi = lo + longint'((bytes + 63) / 64 * 64);
    for (int i = burst_start; i < env.harq_mem.bursts.size(); i++) begin
      uln_tb_burst_t burst = env.harq_mem.bursts[i];
      if (burst.addr < lo || burst.addr + 64 * burst.beats > hi) begin
        env.fail($sformatf("%s: %s burst of %0d beats at 0x%0h outside the block at 0x%0h to 0x%0h",
                           what, burst.write ? "write" : "read", burst.beats, burst.addr, lo, hi));
        break;
      end
    end

    $display("beats: %s: %0d read beats, %0d write beats per block (D %0d bytes, %0d to %0d beats)",
             what, reads, writes, bytes, least, most);
    env.check(writes >= least && writes <= most, $sformatf(
              "%s: %0d write beats, outside %0d to %0d", what, writes, least, most));
    if (first)
      env.check(reads == 0, $sformatf("%s: %0d read beats on a first transmission", what, reads));
    else
      env.check(reads >= least && reads <= most, $sformatf(
                "%s: %0d read beats, outside %0d to %0d", what, reads, least, most));
  endtask

  // HARQ pass in bus beats per block, at Zc 384 in every format and at Zc 64
  task automatic test_compand_beats();
    uln_tb_vec pair[$];
    int reads[3];
    int writes[3];
    int first_writes[3];
    int first_reads;
    int small_reads;
    int small_writes;
    harq_vectors(COMPAND_FAULT_LARGE, COMPAND_FAULT_BEATS_PID, pair);
    compand_fault_start(pair[0], 8'h01);
    env.data_mem.set_quiet();
    env.harq_mem.set_quiet();

    for (int format = 0; format < 3; format++) begin
      harq_vectors(COMPAND_FAULT_LARGE, COMPAND_FAULT_BEATS_PID + format, pair);
      env.check(pair.size() == 2 && pair[0].zc == 384, $sformatf(
                "%s process %0d is not a pair at Zc 384", COMPAND_FAULT_LARGE,
                COMPAND_FAULT_BEATS_PID + format));
      compand_fault_format(format);
      compand_fault_beats_case(pair[0], format, first_reads, first_writes[format]);
      compand_fault_beats_case(pair[1], format, reads[format], writes[format]);
    end
    for (int format = 1; format < 3; format++) begin
      env.check(reads[format] < reads[0] && writes[format] < writes[0] &&
                first_writes[format] < first_writes[0], $sformatf(
                "Zc 384: format %0d takes %0d read and %0d write beats, format 0 %0d and %0d",
                format, reads[format], writes[format], reads[0], writes[0]));
    end

    for (int i = 0; i < 3; i++) begin
      int format;
      harq_vectors(COMPAND_FAULT_LARGE, COMPAND_FAULT_BEATS_SMALL_ZC_PID + i, pair);
      format = int'(pair[0].get("harq_format"));
      env.check(pair.size() == 2 && pair[0].zc == 64, $sformatf(
                "%s process %0d is not a pair at Zc 64", COMPAND_FAULT_LARGE,
                COMPAND_FAULT_BEATS_SMALL_ZC_PID + i));
      compand_fault_format(format);
      compand_fault_beats_case(pair[0], format, first_reads, small_writes);
      compand_fault_beats_case(pair[1], format, small_reads, small_writes);
    end
  endtask
