  task automatic run_compand(string name, output bit found);
    found = 1'b1;
    case (name)
      "compand_combine": test_compand_combine();
      "compand_third": test_compand_third();
      "compand_midbuffer": test_compand_midbuffer();
      "compand_filler": test_compand_filler();
      "compand_saturated": test_compand_saturated();
      "compand_unused": test_compand_unused();
      "compand_format_change": test_compand_format_change();
      "compand_regs": test_compand_regs();
      default: found = 1'b0;
    endcase
  endtask

  // jobs of compand.vec on processes first to last, in file order
  function void compand_vectors(int first, int last, ref uln_tb_vec found[$]);
    uln_tb_vec list[$];
    cases("compand.vec", list);
    found.delete();
    foreach (list[i]) begin
      if (list[i].get("harq") != 0 && list[i].get("harq_pid") inside {[first : last]})
        found.push_back(list[i]);
    end
    if (found.size() == 0)
      $fatal(1, "FAIL: compand.vec has no HARQ job on processes %0d to %0d", first, last);
  endfunction

  function string compand_label(uln_tb_vec vec);
    string kind = "combining";
    if (vec.get("harq_first") != 0) kind = "first";
    return $sformatf(
        "process %0d, format %0d, %s rv %0d, Zc %0d, Ncb %0d",
        vec.get(
            "harq_pid"
        ),
        vec.harq_format(),
        kind,
        vec.get(
            "rv"
        ),
        vec.zc,
        vec.n_cb()
    );
  endfunction

  task automatic compand_start(uln_tb_vec first);
    bit [31:0] value;
    env.data_mem.set_stress(80, 16);
    env.harq_mem.set_stress(60, 40);
    harq_start(first);
    env.read_reg("ULN_REG_CAPABILITY", value);
    env.check((value & hdr("ULN_CAP_COMPAND")) != 0, $sformatf(
              "CAPABILITY 0x%08h without COMPAND in a build with HARQ_EN 1", value));
  endtask

  // A job is posted once the job before it on its process has completed, so the soft buffer is
  // compared with the model before the next transmission reads it. With whole set every byte of
  // the process up to HARQ_STRIDE is compared after each job, so the test clears it first.
  task automatic compand_post(string what, uln_tb_vec list[$], bit whole = 0);
    uln_tb_job posted[$];
    foreach (list[i]) begin
      uln_tb_job job = make_job(list[i], int'(list[i].get("queue")), compand_label(list[i]));
      env.wait_process_free(int'(list[i].get("harq_pid")));
      env.post(job);
      posted.push_back(job);
      if (whole) begin
        env.wait_job(job, 1_000_000);
        harq_check_image(job);
      end
    end
    env.drain(1_000_000, what);
    foreach (posted[i]) begin
      env.check(posted[i].done, $sformatf("%s did not complete", posted[i].name()));
    end
    harq_table('{}, what);
  endtask

  task automatic compand_run(string what, uln_tb_vec list[$]);
    compand_start(list[0]);
    compand_post(what, list);
  endtask

  // HARQ_FORMAT written under QUIESCE once every job has completed
  task automatic compand_quiesced_format(int format);
    bit [31:0] quiet = hdr("ULN_STATUS_QUIESCED") | hdr("ULN_STATUS_IDLE");
    env.drain(1_000_000, $sformatf("jobs before HARQ_FORMAT %0d", format));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", quiet, quiet, 100_000, "quiesce for a HARQ_FORMAT write");
    env.set_harq_format(format);
    env.expect_reg("ULN_REG_HARQ_FORMAT", 32'(format));
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
  endtask

  // the case file must hold what a test claims to cover
  function void compand_expect(bit condition, string what);
    if (!condition) $fatal(1, "FAIL: compand.vec: %s", what);
  endfunction

  function bit odd_zc(uln_tb_vec list[$], int format);
    foreach (list[i]) begin
      if (list[i].harq_format() == format && list[i].zc % 2 == 1) return 1;
    end
    return 0;
  endfunction

  function bit partial_column(uln_tb_vec list[$], int format);
    foreach (list[i]) begin
      if (list[i].harq_format() == format && list[i].last_column() != list[i].zc) return 1;
    end
    return 0;
  endfunction

  function bit has_job(uln_tb_vec list[$], int format, bit first);
    foreach (list[i]) begin
      if (list[i].harq_format() == format && (list[i].get("harq_first") != 0) == first) return 1;
    end
    return 0;
  endfunction

  // first and combining transmissions in formats 1 and 2, with format 0 as the control
  task automatic test_compand_combine();
    uln_tb_vec list[$];
    compand_vectors(200, 205, list);
    for (int format = 0; format < 3; format++) begin
      compand_expect(has_job(list, format, 1) && has_job(list, format, 0), $sformatf(
                     "combine: format %0d lacks a first or a combining job", format));
    end
    compand_expect(odd_zc(list, 1) && odd_zc(list, 2), "combine: no odd Zc in formats 1 and 2");
    foreach (list[i]) begin
      if (list[i].get("harq_pid") <= 202)
        compand_expect(
            list[i].expected["tb_crc_ok"] == (list[i].get("harq_first") == 0), $sformatf(
            "combine: %s is not a failing first and a passing combination", compand_label(list[i])
            ));
    end
    compand_run("companded combining", list);
  endtask

  // a third transmission compresses the combined history again
  task automatic test_compand_third();
    uln_tb_vec list[$];
    compand_vectors(210, 213, list);
    for (int format = 1; format < 3; format++) begin
      int jobs = 0;
      foreach (list[i]) jobs += list[i].harq_format() == format;
      compand_expect(jobs >= 6 && partial_column(list, format) && odd_zc(list, format), $sformatf(
                     "third: format %0d has %0d jobs, a partial column %0d, an odd Zc %0d",
                     format,
                     jobs,
                     partial_column(
                         list, format
                     ),
                     odd_zc(
                         list, format
                     )
                     ));
    end
    compand_run("third transmissions", list);
  endtask

  // First transmissions with rv 1, 2 and 3 on empty companded buffers, then on processes that hold
  // another job's codes, none of which may read the soft buffer. Each process then gets its own
  // first transmission again and a combining rv 0.
  task automatic test_compand_midbuffer();
    uln_tb_vec list[$];
    uln_tb_vec firsts[$];
    int reads = 0;
    compand_vectors(220, 231, list);
    foreach (list[i]) begin
      if (list[i].get("harq_first") != 0) firsts.push_back(list[i]);
    end
    compand_expect(firsts.size() == 12 && odd_zc(list, 1) && odd_zc(list, 2),
                   "midbuffer: 12 first transmissions with odd Zc in formats 1 and 2 expected");
    foreach (firsts[i]) begin
      compand_expect(firsts[i].get("rv") == i % 3 + 1 && firsts[i].harq_format() == i / 6 + 1,
                     $sformatf("midbuffer: %s out of order", compand_label(firsts[i])));
    end

    compand_start(list[0]);
    foreach (firsts[i]) begin
      env.post(make_job(
               firsts[i], int'(firsts[i].get("queue")), {compand_label(firsts[i]), ", empty buffer"}
               ));
    end
    env.drain(1_000_000, "mid-buffer first transmissions");

    // each on the next process of its format
    foreach (firsts[i]) begin
      int next = i % 6 == 5 ? i - 5 : i + 1;
      int pid = int'(firsts[next].get("harq_pid"));
      env.post(harq_job(
               firsts[i],
               int'(firsts[i].get(
                   "queue"
               )),
               pid,
               $sformatf(
                   "%s, over process %0d", compand_label(firsts[i]), pid)
               ));
    end
    env.drain(1_000_000, "mid-buffer first transmissions over other codes");
    foreach (env.harq_mem.bursts[i]) begin
      if (!env.harq_mem.bursts[i].write) reads++;
    end
    env.check(
        env.harq_mem.bursts.size() != 0 && reads == 0, $sformatf(
        "first transmissions made %0d HARQ read bursts of %0d", reads, env.harq_mem.bursts.size()));

    compand_post("mid-buffer first and combining transmissions", list);
  endtask

  // maximum filler, which is stored as the top positive code
  task automatic test_compand_filler();
    uln_tb_vec list[$];
    compand_vectors(240, 244, list);
    foreach (list[i]) begin
      compand_expect(list[i].filler() >= 4 * list[i].zc, $sformatf(
                     "filler: %s has %0d filler bits at Zc %0d",
                     compand_label(
                         list[i]
                     ),
                     list[i].filler(),
                     list[i].zc
                     ));
    end
    for (int format = 0; format < 3; format++)
      compand_expect(has_job(list, format, 0), $sformatf("filler: no job in format %0d", format));
    compand_run("maximum filler", list);
  endtask

  task automatic test_compand_saturated();
    uln_tb_vec list[$];
    compand_vectors(245, 247, list);
    foreach (list[i]) begin
      compand_expect(list[i].saturated(), $sformatf(
                     "saturated: %s has LLRs below saturation", compand_label(list[i])));
    end
    for (int format = 0; format < 3; format++)
      compand_expect(has_job(list, format, 0), $sformatf("saturated: no job in format %0d", format
                     ));
    compand_run("saturated input", list);
  endtask

  // combining over the unused pattern, placed by the preload of each job
  task automatic test_compand_unused();
    uln_tb_vec list[$];
    compand_vectors(250, 255, list);
    foreach (list[i]) begin
      compand_expect(list[i].harq_preload.size() == list[i].block_bytes() && list[i].get(
                     "harq_first") == 0 && list[i].harq_format() != 0, $sformatf(
                     "unused: %s has a preload of %0d bytes, D %0d",
                     compand_label(
                         list[i]
                     ),
                     list[i].harq_preload.size(),
                     list[i].block_bytes()
                     ));
    end
    compand_expect(partial_column(list, 1) && partial_column(list, 2),
                   "unused: no partial column in formats 1 and 2");
    compand_run("unused pattern", list);
  endtask

  // Format changes under QUIESCE, both ways, each followed by a first and a combining transmission
  // on the processes used before. The bytes an earlier format left past D must stay as they were.
  // Then one job in format 1 and in format 2 with HARQ_STRIDE between their C S, so the C S check
  // must use the format sampled at dispatch, and the format 2 job again with HARQ_STRIDE below
  // its C S.
  task automatic test_compand_format_change();
    uln_tb_vec list[$];
    uln_tb_vec wide[$];
    uln_tb_job job;
    int rises = 0;
    int falls = 0;
    int bursts;
    compand_vectors(260, 261, list);
    compand_vectors(262, 262, wide);
    for (int i = 1; i < list.size(); i++) begin
      rises += list[i].harq_format() > list[i-1].harq_format();
      falls += list[i].harq_format() < list[i-1].harq_format();
      if (list[i].harq_format() != list[i-1].harq_format())
        compand_expect(list[i].get("harq_first") != 0, $sformatf(
                       "format_change: %s follows a change", compand_label(list[i])));
    end
    compand_expect(rises >= 2 && falls >= 1 && list[0].harq_image.size() != 0, $sformatf(
                   "format_change: %0d rises and %0d falls of the format", rises, falls));
    compand_expect(
        wide.size() == 2 && wide[0].harq_format() == 1 && wide[1].harq_format() == 2 &&
                       wide[0].soft_stride() > 1024 && wide[1].soft_stride() <= 1024,
        "format_change: process 262 is not one job whose S falls to 1,024 in format 2");

    compand_start(list[0]);
    foreach (list[i]) begin
      byte unsigned empty[];
      env.preload_harq(int'(list[i].get("harq_pid")), empty);
    end
    for (int i = 0; i < list.size();) begin
      uln_tb_vec epoch[$];
      int format = list[i].harq_format();
      while (i < list.size() && list[i].harq_format() == format) epoch.push_back(list[i++]);
      compand_quiesced_format(format);
      compand_post($sformatf("format %0d", format), epoch, 1);
    end

    // the C S check with the sampled format
    env.setup_harq(env.harq_base, 1024);
    compand_quiesced_format(1);
    bursts = env.harq_mem.bursts.size();
    job = make_job(wide[0], 3, "format 1, C S above HARQ_STRIDE");
    env.check(env.build_status(job) == int'(hdr("ULN_ST_DESC_ERROR")),
              "testbench rule does not refuse C S above HARQ_STRIDE");
    env.post(job);
    env.drain(200_000, "C S above HARQ_STRIDE in format 1");
    env.check(
        env.harq_mem.bursts.size() == bursts, $sformatf(
        "%0d HARQ bursts for a job refused by the C S check", env.harq_mem.bursts.size() - bursts));
    compand_quiesced_format(2);
    env.post(make_job(wide[1], 3, "format 2, C S within HARQ_STRIDE"));
    env.drain(400_000, "C S within HARQ_STRIDE in format 2");

    // one 64-byte step below C S in format 2
    env.setup_harq(env.harq_base, 960);
    bursts = env.harq_mem.bursts.size();
    job = make_job(wide[1], 3, "format 2, C S above HARQ_STRIDE");
    env.check(env.build_status(job) == int'(hdr("ULN_ST_DESC_ERROR")),
              "testbench rule does not refuse C S above HARQ_STRIDE in format 2");
    env.post(job);
    env.drain(200_000, "C S above HARQ_STRIDE in format 2");
    env.check(
        env.harq_mem.bursts.size() == bursts, $sformatf(
        "%0d HARQ bursts for a job refused by the C S check", env.harq_mem.bursts.size() - bursts));
    harq_table('{}, "after the format changes");
  endtask

  // HARQ_FORMAT and CAPABILITY.COMPAND
  task automatic test_compand_regs();
    bit [15:0] addr = 16'(hdr("ULN_REG_HARQ_FORMAT"));
    bit [31:0] value;
    bit [31:0] formats[] = '{
        hdr("ULN_HARQ_FORMAT_6BIT"),
        hdr("ULN_HARQ_FORMAT_4BIT"),
        hdr("ULN_HARQ_FORMAT_8BIT")
    };

    env.reset();
    env.expect_reg("ULN_REG_HARQ_FORMAT", 0);
    env.read_reg("ULN_REG_CAPABILITY", value);
    $display("CAPABILITY 0x%08h, COMPAND %0d", value, (value & hdr("ULN_CAP_COMPAND")) != 0);
    env.check(((value & hdr("ULN_CAP_COMPAND")) != 0) == env.harq_en, $sformatf(
              "CAPABILITY.COMPAND reads %0d in a build with HARQ_EN %0d",
              (value & hdr(
                  "ULN_CAP_COMPAND"
              )) != 0,
              env.harq_en
              ));
    env.check(value == env.capability(), $sformatf(
              "CAPABILITY 0x%08h, 0x%08h expected", value, env.capability()));
    env.check_reset_values("before any write of HARQ_FORMAT");

    // every value, and FORMAT 3 ignored from each; bits 31:2 written as ones read 0
    foreach (formats[i]) begin
      env.axil.write(addr, 32'hFFFF_FFFC | formats[i]);
      env.expect_addr(addr, formats[i], '1, $sformatf(
                      "HARQ_FORMAT after writing 0x%08h", 32'hFFFF_FFFC | formats[i]));
      env.axil.write(addr, 3);
      env.expect_addr(addr, formats[i], '1, $sformatf("HARQ_FORMAT %0d after writing 3", formats[i]
                      ));
      env.axil.write(addr, '1);
      env.expect_addr(addr, formats[i], '1, $sformatf(
                      "HARQ_FORMAT %0d after writing all ones", formats[i]));
    end

    // byte strobes: only byte 0 holds the field
    env.axil.write(addr, 2);
    env.axil.write(addr, 32'h0000_0001, 4'b1110);
    env.expect_addr(addr, 2, '1, "HARQ_FORMAT after a write without byte 0");
    env.axil.write(addr, 32'hFFFF_FF01, 4'b0001);
    env.expect_addr(addr, 1, '1, "HARQ_FORMAT after a write of byte 0 alone");
    env.axil.write(addr, 32'h0000_0302, 4'b0011);
    env.expect_addr(addr, 2, '1, "HARQ_FORMAT after a write of bytes 0 and 1");

    // the neighbours keep their values
    env.axil.write(addr, 1);
    env.write_reg("ULN_REG_HARQ_STRIDE", 32'h0001_0040);
    env.expect_addr(addr, 1, '1, "HARQ_FORMAT after a write of HARQ_STRIDE");
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 7);
    env.expect_addr(addr, 1, '1, "HARQ_FORMAT after a write of HARQ_INV_CLEAR");
    env.axil.write(addr, 2);
    env.expect_reg("ULN_REG_HARQ_STRIDE", 32'h0001_0040);
    env.expect_reg("ULN_REG_HARQ_INV_STATUS", 0);

    // a reset returns it to 8-bit
    env.axil.write(addr, 2);
    env.reset();
    env.expect_reg("ULN_REG_HARQ_FORMAT", 0);
    env.check(env.harq_format == 0, "testbench copy of HARQ_FORMAT not 0 after reset");
    env.check(env.data_mem.bursts.size() == 0 && env.harq_mem.bursts.size() == 0,
              "register accesses caused bursts on a master");
  endtask
