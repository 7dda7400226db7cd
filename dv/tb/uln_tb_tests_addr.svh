  task automatic run_addr(string name, output bit found);
    found = 1'b1;
    case (name)
      "high_addr": test_high_addr();
      default: found = 1'b0;
    endcase
  endtask

  // Placements of tb_high_addr fall in three groups by address bits 47 to 34 (all ones, 0x2AAA
  // and 0x1555), so that each of those bits is seen both 1 and 0.
  localparam longint unsigned HIGH_TOP = 64'h1_0000_0000_0000;
  localparam longint unsigned HIGH_FLOOR = 64'h4_0000_0000;
  localparam longint unsigned HIGH_LINE = 64'h1_0000_0000;
  localparam longint unsigned HIGH_STRIDE = 64'hFFFF_F040;
  localparam int HIGH_ALL = 0;
  localparam int HIGH_2AAA = 1;
  localparam int HIGH_1555 = 2;

  typedef struct {
    string what;
    bit harq;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned line;
  } high_span_t;

  longint unsigned high_cursor[3];
  high_span_t high_spans[$];
  high_span_t high_crossings[$];

  // a span that holds a 4 GB line is also kept as a crossing
  function void high_note(string what, bit harq, longint unsigned lo, longint unsigned bytes);
    longint unsigned line = (lo + bytes - 1) & ~(HIGH_LINE - 1);
    high_span_t span = '{what: what, harq: harq, lo: lo, hi: lo + bytes, line: line};
    high_spans.push_back(span);
    if (line > lo) high_crossings.push_back(span);
  endfunction

  function longint unsigned high_bytes(uln_tb_job job, string kind);
    case (kind)
      "in": return job.vec.llr.size();
      "csi": return job.vec.csi.size();
      "report": return 4 * job.vec.c;
      default: return job.value("op") == 2 ? (job.value("g") + 7) / 8 : job.value("tbs") / 8;
    endcase
  endfunction

  // a buffer from the group's cursor, at an odd offset into its line
  function void high_at(uln_tb_job job, string kind, int group);
    longint unsigned bytes = high_bytes(job, kind);
    longint unsigned addr = high_cursor[group] + 64'(1 + 2 * ($urandom % 31));
    high_cursor[group] = (addr + bytes + 127) & ~64'd63;
    job.placed[kind]   = addr;
  endfunction

  // a buffer across a 4 GB line, starting inside a 64-byte word
  function void high_across(uln_tb_job job, string kind, longint unsigned line);
    longint unsigned bytes = high_bytes(job, kind);
    longint unsigned below = bytes / 2 + (bytes > 16 ? 5 : 0);
    if (below % 64 == 0) below++;
    job.placed[kind] = line - below;
  endfunction

  // a buffer that ends at or one byte short of an address, starting inside a 64-byte word
  function void high_below(uln_tb_job job, string kind, longint unsigned limit);
    longint unsigned addr = limit - high_bytes(job, kind);
    job.placed[kind] = addr % 64 == 0 ? addr - 1 : addr;
  endfunction

  // every buffer of a job that the design may reach, for the checks after the run
  function void high_note_job(uln_tb_job job);
    high_note({job.name(), " input"}, 0, job.in_addr, job.in_bytes);
    high_note({job.name(), " output"}, 0, job.out_addr, job.out_bytes);
    if (job.csi_region != null) high_note({job.name(), " csi"}, 0, job.csi_addr, job.csi_bytes);
    if (job.report_region != null)
      high_note({job.name(), " reports"}, 0, job.report_addr, job.report_bytes);
    if (job.value("harq") != 0) begin
      for (int r = 0; r < job.vec.c; r++) begin
        high_note($sformatf("%s soft block %0d", job.name(), r), 1,
                  job.harq_addr + longint'(r) * job.vec.soft_stride(), job.vec.n_cb());
      end
    end
  endfunction

  // every burst above the 16 GB line and inside a placed buffer, and each of bits 47 to 34
  // seen 1 and 0 in each direction
  function void high_check_bursts(uln_tb_mem mem, bit harq);
    for (int write = 0; write < 2; write++) begin
      string who = $sformatf("%s %s", mem.name, write ? "writes" : "reads");
      bit [13:0] ones = '0;
      bit [13:0] zeros = '0;
      int count = 0;
      foreach (mem.bursts[i]) begin
        uln_tb_burst_t   burst = mem.bursts[i];
        longint unsigned first = burst.addr >> 6;
        longint unsigned last = first + burst.beats - 1;
        if (burst.write != write) continue;
        count++;
        ones |= burst.addr[47:34];
        zeros |= ~burst.addr[47:34];
        env.check(burst.addr >= HIGH_FLOOR, $sformatf(
                  "%s: burst id %0d at 0x%0h, below the 16 GB line", who, burst.id, burst.addr));
        for (longint unsigned line = first; line <= last; line++) begin
          bit placed = 0;
          foreach (high_spans[s]) begin
            if (high_spans[s].harq == harq && high_spans[s].lo >> 6 <= line &&
                (high_spans[s].hi - 1) >> 6 >= line) begin
              placed = 1;
              break;
            end
          end
          if (!placed) begin
            env.fail($sformatf(
                     "%s: burst id %0d at 0x%0h reaches line 0x%0h outside every placed buffer",
                     who,
                     burst.id,
                     burst.addr,
                     line << 6
                     ));
            break;
          end
        end
      end
      $display("%s: %0d bursts, bits 47 to 34 seen 1 in 0x%04h and 0 in 0x%04h", who, count, ones,
               zeros);
      env.check(count != 0, $sformatf("%s: no burst", who));
      env.check(
          &ones && &zeros, $sformatf(
          "%s: bits 47 to 34 not each seen 1 and 0 (1 in 0x%04h, 0 in 0x%04h)", who, ones, zeros));
    end
  endfunction

  // a buffer across a 4 GB line is reached on both sides of it
  function void high_check_crossings();
    int reached = 0;
    foreach (high_crossings[c]) begin
      high_span_t span = high_crossings[c];
      uln_tb_mem mem = span.harq ? env.harq_mem : env.data_mem;
      bit below = 0;
      bit above = 0;
      foreach (mem.bursts[i]) begin
        longint unsigned first = mem.bursts[i].addr;
        longint unsigned last = first + 64 * mem.bursts[i].beats - 1;
        if (last < span.lo || first >= span.hi) continue;
        if (first < span.line) below = 1;
        if (last >= span.line) above = 1;
      end
      if (below && above) reached++;
      env.check(below && above, $sformatf(
                "%s across 0x%0h: bursts below %0d, above %0d", span.what, span.line, below, above
                ));
    end
    $display("%0d of %0d buffers across a 4 GB line reached on both sides", reached,
             high_crossings.size());
  endfunction

  task automatic high_expect_base(string lo_name, string hi_name, longint unsigned base);
    env.expect_reg(lo_name, base[31:0]);
    env.expect_reg(hi_name, 32'(base[47:32]));
  endtask

  // a CSI decode, HARQ first transmissions and combinations on three processes, and two encodes,
  // with rings, buffers and soft blocks spread over the three groups, several across a 4 GB line
  task automatic test_high_addr();
    uln_tb_vec list[$];
    uln_tb_vec csi[$];
    uln_tb_vec same[$];
    uln_tb_vec mixed[$];
    uln_tb_vec encodes[$];
    uln_tb_vec coder_small;
    uln_tb_vec coder_large;
    uln_tb_job jobs[$];
    uln_tb_job job;
    longint unsigned harq_line;
    longint unsigned harq_base;
    longint unsigned half;
    longint unsigned harq_all;
    longint unsigned harq_2aaa;
    longint unsigned harq_1555;
    int pid_all;
    int pid_2aaa;
    int pid_1555 = 1;

    if (!env.harq_en || !env.encoder_en)
      $fatal(1, "FAIL: this test needs a build with the HARQ combiner and the encoder");
    cases("lanes32.vec", list);
    usable(list, "csi", csi);
    if (csi.size() < 2) $fatal(1, "FAIL: lanes32.vec has fewer than two usable CSI jobs");
    harq_vectors("harq.vec", 1, same);
    harq_vectors("harq.vec", 2, mixed);
    encode_vectors({cases_dir, "/encode_cases.vec"}, encodes);
    foreach (encodes[i]) begin
      if (!env.model_decides(encodes[i])) continue;
      if (coder_small == null && encodes[i].get("g") > 1000) coder_small = encodes[i];
      if (coder_large == null || encodes[i].get("g") > coder_large.get("g"))
        coder_large = encodes[i];
    end
    if (coder_small == null || coder_small == coder_large)
      $fatal(1, "FAIL: encode_cases.vec has no two usable encode jobs");

    high_cursor[HIGH_ALL] = 64'hFFFF_FFFE_0000;
    high_cursor[HIGH_2AAA] = 64'hAAAA_5555_0000;
    high_cursor[HIGH_1555] = 64'h5555_AAAA_0000;

    // The soft block of process 1 lies across a 4 GB line. The other two processes are reached
    // by the stride times a process number in the tens of thousands.
    half = 64'(mixed[0].n_cb() / 2) & ~64'd63;
    harq_line = 64'h5557_0000_0000;
    harq_base = harq_line - half - longint'(pid_1555) * HIGH_STRIDE;
    pid_2aaa = int'((64'hAAAA_0000_0000 - harq_base) / HIGH_STRIDE);
    pid_all = int'((HIGH_TOP - 64'(same[0].soft_stride()) - harq_base) / HIGH_STRIDE);
    harq_all = harq_base + longint'(pid_all) * HIGH_STRIDE;
    harq_2aaa = harq_base + longint'(pid_2aaa) * HIGH_STRIDE;
    harq_1555 = harq_base + longint'(pid_1555) * HIGH_STRIDE;
    if (pid_all > 65_535 || harq_all[47:34] != '1 || harq_2aaa[47:34] != 14'h2AAA ||
        harq_1555[47:34] != 14'h1555)
      $fatal(1, "FAIL: processes %0d, %0d and %0d miss their groups", pid_all, pid_2aaa, pid_1555);

    env.data_mem.set_stress(70, 24);
    env.harq_mem.set_stress(60, 40);
    env.reset();
    env.set_offsets(csi[0]);

    // completion ring up to the top of the space, two descriptor rings across 4 GB lines
    env.setup_cpl(16, HIGH_TOP - 32 * 16);
    env.setup_ring(0, 8, 64'hAAAB_0000_0000 - 2 * 64);
    env.setup_ring(1, 8, 64'h5556_0000_0000 - 64);
    env.setup_ring(2, 8, HIGH_TOP - 64'h1000);
    env.setup_harq(harq_base, HIGH_STRIDE);
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    high_note("completion ring", 0, env.cpl_base, 32 * 16);
    for (int q = 0; q < 3; q++) high_note($sformatf("ring %0d", q), 0, env.ring_base[q], 64 * 8);
    $display("HARQ base 0x%0h, stride 0x%0h, process %0d at 0x%0h, %0d at 0x%0h, %0d at 0x%0h",
             harq_base, HIGH_STRIDE, pid_all, harq_all, pid_2aaa, harq_2aaa, pid_1555, harq_1555);

    // base registers read back whole
    high_expect_base("ULN_REG_CPL_BASE_LO", "ULN_REG_CPL_BASE_HI", env.cpl_base);
    high_expect_base("ULN_REG_HARQ_BASE_LO", "ULN_REG_HARQ_BASE_HI", harq_base);
    env.expect_reg("ULN_REG_HARQ_STRIDE", HIGH_STRIDE[31:0]);
    for (int q = 0; q < 3; q++) begin
      env.expect_ring(q, "ULN_RING_BASE_LO", env.ring_base[q][31:0]);
      env.expect_ring(q, "ULN_RING_BASE_HI", 32'(env.ring_base[q][47:32]));
    end

    // decodes with CSI
    job = make_job(csi[0], 2, "CSI, high");
    high_across(job, "in", 64'hFFFC_0000_0000);
    high_across(job, "csi", 64'hAAA8_0000_0000);
    high_at(job, "out", HIGH_1555);
    high_at(job, "report", HIGH_ALL);
    jobs.push_back(job);

    job = make_job(csi[1], 0, "CSI, high");
    high_across(job, "in", 64'h5554_0000_0000);
    high_at(job, "csi", HIGH_ALL);
    high_across(job, "out", 64'hAAA9_0000_0000);
    high_at(job, "report", HIGH_1555);
    jobs.push_back(job);

    // first transmissions
    job = harq_job(same[0], 0, pid_2aaa, "first, high");
    high_at(job, "in", HIGH_2AAA);
    high_across(job, "out", 64'hFFFD_0000_0000);
    high_at(job, "report", HIGH_1555);
    jobs.push_back(job);

    job = harq_job(mixed[0], 1, pid_1555, "first, high");
    high_across(job, "in", 64'hAAAA_0000_0000);
    high_at(job, "out", HIGH_1555);
    high_at(job, "report", HIGH_ALL);
    jobs.push_back(job);

    job = harq_job(same[0], 2, pid_all, "first, high");
    high_across(job, "in", 64'h5555_0000_0000);
    high_at(job, "out", HIGH_2AAA);
    high_at(job, "report", HIGH_ALL);
    jobs.push_back(job);

    // encode with its coded bits across the carry into bit 35
    job = make_job(coder_small, 1, "encode, high");
    high_at(job, "in", HIGH_ALL);
    high_across(job, "out", 64'h5558_0000_0000);
    jobs.push_back(job);

    // combinations
    job = harq_job(same[1], 0, pid_2aaa, "combined, high");
    high_at(job, "in", HIGH_ALL);
    high_at(job, "out", HIGH_1555);
    high_across(job, "report", 64'hAAAC_0000_0000);
    jobs.push_back(job);

    job = harq_job(mixed[1], 1, pid_1555, "combined, high");
    high_at(job, "in", HIGH_1555);
    high_at(job, "out", HIGH_2AAA);
    high_across(job, "report", 64'hFFFE_0000_0000);
    jobs.push_back(job);

    job = harq_job(same[1], 2, pid_all, "combined, high");
    high_at(job, "in", HIGH_2AAA);
    high_at(job, "out", HIGH_ALL);
    high_at(job, "report", HIGH_1555);
    jobs.push_back(job);

    // encode with its coded bits ending below the completion ring
    job = make_job(coder_large, 2, "encode, high");
    high_across(job, "in", 64'hFFFF_0000_0000);
    high_below(job, "out", env.cpl_base);
    jobs.push_back(job);

    foreach (jobs[i]) begin
      jobs[i].noise = i % 2 == 1;
      jobs[i].noise_seed = 101 + i;
      env.post(jobs[i]);
    end
    env.drain(800_000, "jobs above the 16 GB line");
    harq_table('{}, "after the jobs above the 16 GB line");

    foreach (jobs[i]) high_note_job(jobs[i]);
    high_check_bursts(env.data_mem, 0);
    high_check_bursts(env.harq_mem, 1);
    high_check_crossings();
  endtask
