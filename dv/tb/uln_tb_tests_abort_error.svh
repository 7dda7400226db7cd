  task automatic run_abort_error(string name, output bit found);
    found = 1'b1;
    case (name)
      "abort_error_llr": abort_error_sweep("llr");
      "abort_error_llr_beats": abort_error_sweep("llr_beats");
      "abort_error_payload": abort_error_sweep("payload");
      "abort_error_harq_read": abort_error_sweep("harq_read");
      "abort_error_harq_write": abort_error_sweep("harq_write");
      default: found = 1'b0;
    endcase
  endtask

  // d is the ABORT write's arrival cycle minus the cycle of the error response's handshake
  localparam int ABORT_ERROR_FIRST = -7;
  localparam int ABORT_ERROR_LAST = 6;
  localparam int ABORT_ERROR_RING = 1;
  localparam int ABORT_ERROR_AFTER_RING = 2;
  localparam int ABORT_ERROR_PROCESS = 60;
  localparam int ABORT_ERROR_LEAD = 24;

  // one row of the printed table
  typedef struct {
    int d;
    int beats;
    int status;
    int outcome;
    longint unsigned error_cycle;
    longint unsigned arrival;
  } abort_error_row_t;

  // the usable case vector with the most LLR bytes, so that its first LLR burst has several beats
  function uln_tb_vec abort_error_long_vector();
    uln_tb_vec list [$];
    uln_tb_vec found[$];
    uln_tb_vec best;
    cases("lanes32.vec", list);
    usable(list, "all", found);
    foreach (found[i]) begin
      if (found[i].get("op") != 1 || found[i].get("harq") != 0) continue;
      if (best == null || found[i].llr.size() > best.llr.size()) best = found[i];
    end
    if (best == null) $fatal(1, "FAIL: lanes32.vec has no usable decode job");
    return best;
  endfunction

  function bit abort_error_harq(string source);
    return source == "harq_read" || source == "harq_write";
  endfunction

  // the job of one step, not yet posted
  function uln_tb_job abort_error_victim(string source, int d);
    uln_tb_vec pair[$];
    uln_tb_job job;
    string label = $sformatf("abort against %s error, d %0d", source, d);
    case (source)
      "llr": begin
        uln_tb_vec vec = small_vector(0);
        job = make_job(vec, ABORT_ERROR_RING, label);
        job.overrides["tbs"] = 64;
        job.overrides["qm"] = 2;
        job.overrides["layers"] = 1;
        job.overrides["g"] = 40;
        job.in_data = new[40];
        foreach (job.in_data[i]) job.in_data[i] = vec.llr[i];
        job.in_align = 0;
      end
      "llr_beats": begin
        job = make_job(abort_error_long_vector(), ABORT_ERROR_RING, label);
        job.in_align = 0;
      end
      "payload": job = make_job(small_vector(0), ABORT_ERROR_RING, label);
      "harq_read": begin
        harq_vectors("harq.vec", 10, pair);
        job = harq_job(pair[1], ABORT_ERROR_RING, ABORT_ERROR_PROCESS, label);
      end
      "harq_write": begin
        harq_vectors("harq.vec", 10, pair);
        job = harq_job(pair[0], ABORT_ERROR_RING, ABORT_ERROR_PROCESS, label);
      end
      default:   $fatal(1, "FAIL: no abort and error source %s", source);
    endcase
    job.expect_kind = EXPECT_STATUS;
    job.exp_harq_invalid = abort_error_harq(source);
    return job;
  endfunction

  // the hold that carries the step's error response, on the burst the source names
  function uln_tb_hold abort_error_hold(string source, uln_tb_job job);
    longint unsigned soft_end = job.harq_addr + longint'(job.vec.c) * job.soft_stride();
    uln_tb_hold hold;
    case (source)
      "llr": hold = env.data_mem.add_hold(0, 1, job.in_addr, job.in_addr + job.in_bytes, 2'b10);
      "llr_beats": begin
        hold = env.data_mem.add_hold(0, 1, job.in_addr, job.in_addr + job.in_bytes, 2'b10);
        hold.error_beat = 0;
      end
      "payload": begin
        hold = env.data_mem.add_hold(1, 4, job.out_addr, job.out_addr + job.out_bytes, 2'b10);
      end
      "harq_read": hold = env.harq_mem.add_hold(0, 0, job.harq_addr, soft_end, 2'b10);
      default: hold = env.harq_mem.add_hold(1, 1, job.harq_addr, soft_end, 2'b11);
    endcase
    return hold;
  endfunction

  // cycles from the call of meet_write to the arrival of its write, on an idle register port
  task automatic abort_error_write_lag(output int lag);
    longint unsigned launch;
    longint unsigned arrival;
    bit [31:0] value;
    int unposted = env.ring_seq[ABORT_ERROR_RING] + 100;
    env.wait_cycles(20);
    launch = env.cycle();
    meet_write(16'(hdr("ULN_REG_ABORT")), abort_word(ABORT_ERROR_RING, unposted), arrival);
    lag = int'(arrival - launch);
    env.read_reg("ULN_REG_ABORT_STATUS", value);
    env.check((value & hdr("ULN_ABORT_OUTCOME_MASK")) == hdr("ULN_ABORT_REFUSED"), $sformatf(
              "abort of a sequence number not posted: ABORT_STATUS 0x%08h, refused expected", value
              ));
    $display("abort and error: a write presented at cycle %0d arrives at cycle %0d", launch,
             arrival);
    env.check(lag > 0 && lag < 10, $sformatf(
              "ABORT write arrived %0d cycles after it was presented", lag));
  endtask

  // One step. The completion ring is disabled until the abort has its outcome, so the record cannot
  // be issued and the abort always finds the job in its slot, whichever cause came first.
  task automatic abort_error_step(string source, int d, int lag, output abort_error_row_t row);
    uln_tb_job job = abort_error_victim(source, d);
    uln_tb_mem port = abort_error_harq(source) ? env.harq_mem : env.data_mem;
    uln_tb_hold hold;
    longint unsigned answer;
    longint unsigned launch;
    longint unsigned start;
    bit [31:0] value;
    string who;

    env.write_reg("ULN_REG_CPL_CTRL", 0);
    env.post(job, 0);
    who  = job.name();
    hold = abort_error_hold(source, job);
    env.advance(ABORT_ERROR_RING);
    wait_held(hold, who);
    if (source == "llr") begin
      env.check(hold.beats == 1, $sformatf(
                "%s: LLR read of %0d beats, one expected", who, hold.beats));
    end
    if (source == "llr_beats") begin
      env.check(hold.beats > hold.error_beat + 1, $sformatf(
                "%s: first LLR read of %0d beats, the error beat %0d is its last",
                who,
                hold.beats,
                hold.error_beat
                ));
    end

    // a released response is placed on the bus at due and taken in the next cycle
    port.release_hold(hold, hold.beats + ABORT_ERROR_LEAD);
    answer = hold.due + 1;
    launch = longint'(answer) + longint'(d) - longint'(lag);
    env.check(env.cycle() < launch, $sformatf(
              "%s: abort launch at cycle %0d already passed", who, launch));
    while (env.cycle() < launch) env.wait_cycles(1);
    meet_write(16'(hdr("ULN_REG_ABORT")), abort_word(ABORT_ERROR_RING, job.seq), row.arrival);
    env.read_reg("ULN_REG_ABORT_STATUS", value);
    row.outcome = int'(value & hdr("ULN_ABORT_OUTCOME_MASK"));
    start = env.cycle();
    while (hold.answered == 0 && env.cycle() - start < 10_000) env.wait_cycles(1);
    row.error_cycle = hold.answered;
    row.beats = hold.beats;
    row.d = int'(longint'(row.arrival) - longint'(hold.answered));
    env.check(hold.answered != 0, $sformatf("%s: the held error response was never taken", who));
    env.check(row.d == d, $sformatf(
              "%s: abort arrived at cycle %0d and the error response was taken at %0d, d %0d",
              who,
              row.arrival,
              hold.answered,
              row.d
              ));
    env.check(row.outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "%s: ABORT_STATUS outcome %0d, killed expected", who, row.outcome));

    job.exp_status   = int'(hdr(row.d <= 0 ? "ULN_ST_ABORTED" : "ULN_ST_BUS_ERROR"));
    job.blocks_exact = row.d > 0;
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.wait_job(job, 200_000);
    row.status = job.done ? job.status : -1;
    env.data_mem.holds.delete();
    env.harq_mem.holds.delete();

    if (abort_error_harq(source)) begin
      harq_table('{ABORT_ERROR_PROCESS}, {who, ", after its record"});
      env.write_reg("ULN_REG_HARQ_INV_CLEAR", ABORT_ERROR_PROCESS);
      harq_table('{}, {who, ", after HARQ_INV_CLEAR"});
    end

    // a later job on another ring decodes as the model
    begin
      string label = $sformatf("after the %s error step %0d", source, d);
      uln_tb_job after = make_job(small_vector(d & 1), ABORT_ERROR_AFTER_RING, label);
      env.post(after);
      env.wait_job(after, 200_000);
    end
  endtask

  function string abort_error_status_name(int status);
    if (status == int'(hdr("ULN_ST_ABORTED"))) return "aborted";
    if (status == int'(hdr("ULN_ST_BUS_ERROR"))) return "bus error";
    if (status < 0) return "no record";
    return "other";
  endfunction

  task automatic abort_error_sweep(string source);
    abort_error_row_t rows[$];
    uln_tb_vec pair[$];
    int lag;
    int jobs = 0;
    int last_aborted = ABORT_ERROR_FIRST - 1;
    int first_bus_error = ABORT_ERROR_LAST + 1;
    int records;

    if (abort_error_harq(source) && !env.harq_en)
      $fatal(1, "FAIL: this test needs a build with the HARQ combiner");
    env.data_mem.set_quiet();
    env.harq_mem.set_quiet();
    env.reset();
    env.start(small_vector(0), 8'(1 << ABORT_ERROR_RING | 1 << ABORT_ERROR_AFTER_RING));
    records = int'(env.records);
    abort_error_write_lag(lag);

    for (int d = ABORT_ERROR_FIRST; d <= ABORT_ERROR_LAST; d++) begin
      abort_error_row_t row;
      abort_error_step(source, d, lag, row);
      rows.push_back(row);
      jobs += 2;
    end

    // a HARQ pair on a fresh process decodes as the model, soft buffer included
    if (abort_error_harq(source)) begin
      int process = ABORT_ERROR_PROCESS + 1;
      harq_vectors("harq.vec", 10, pair);
      env.post(harq_job(pair[0], ABORT_ERROR_AFTER_RING, process, "first after the sweep"));
      env.drain(200_000, "first transmission after the sweep");
      env.post(harq_job(pair[1], ABORT_ERROR_AFTER_RING, process, "combining after the sweep"));
      env.drain(200_000, "combining after the sweep");
      harq_table('{}, "after the HARQ pair behind the sweep");
      jobs += 2;
    end

    // no record beyond one per job
    env.wait_cycles(3000);
    env.service();
    env.check(int'(env.records) - records == jobs, $sformatf(
              "%0d completion records for %0d jobs", int'(env.records) - records, jobs));
    wait_idle({"after the ", source, " sweep"});

    $display(
        "abort and error, %s: d, abort arrival, error response, its burst, status, ABORT_STATUS",
        source);
    foreach (rows[i]) begin
      string outcome = "killed";
      if (rows[i].outcome != int'(hdr("ULN_ABORT_KILLED")))
        outcome = $sformatf("outcome %0d", rows[i].outcome);
      $display("abort and error, %s: d %2d  cycle %6d  cycle %6d  %2d beats  0x%02h %-9s  %s",
               source, rows[i].d, rows[i].arrival, rows[i].error_cycle, rows[i].beats,
               rows[i].status & 'hFF, abort_error_status_name(rows[i].status), outcome);
      if (rows[i].status == int'(hdr("ULN_ST_ABORTED")) && rows[i].d > last_aborted)
        last_aborted = rows[i].d;
      if (rows[i].status == int'(hdr("ULN_ST_BUS_ERROR")) && rows[i].d < first_bus_error)
        first_bus_error = rows[i].d;
    end
    $display(
        "abort and error, %s: aborted up to d %0d, bus error from d %0d (aborted for d <= 0 expected)",
        source, last_aborted, first_bus_error);
  endtask
