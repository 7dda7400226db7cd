class uln_tb_tests;
  uln_tb_env env;
  uln_tb_probe probe;
  string cases_dir = "dv/tests/cases";
  string bulk_dir = "build/model/vectors";
  uln_tb_vec loaded[string][$];

  function new(uln_tb_env env, uln_tb_probe probe);
    this.env = env;
    this.probe = probe;
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("bulk=%s", bulk_dir));
  endfunction

  task automatic run(string name);
    $display("test %s: LANES %0d, JOB_SLOTS %0d, ENCODER_EN %0d, HARQ_EN %0d, RETRY_EN %0d", name,
             env.lanes, env.slots, env.encoder_en, env.harq_en, env.retry_en);
    case (name)
      "regs": test_regs();
      "decode_one": test_decode_one();
      "arbitration": test_arbitration();
      "backpressure": test_backpressure();
      "bus_error_fetch": test_bus_error_fetch();
      "bus_error_job": test_bus_error_job();
      "bus_error_cpl": test_bus_error_cpl();
      "abort": test_abort();
      "abort_race": test_abort_race();
      "desc_error": test_desc_error();
      "cpl_full": test_cpl_full();
      "irq": test_irq();
      "quiesce_reset": test_quiesce_reset();
      "reset_traffic": test_reset_traffic();
      "rand_init": test_rand_init();
      "vectors": test_vectors();
      "throughput": test_throughput();
      "kill_multiblock": test_kill_multiblock();
      default: begin
        bit found;
        found = 1'b0;
        run_harq(name, found);
        if (!found) run_review(name, found);
        if (!found) run_encode(name, found);
        if (!found) run_cores(name, found);
        if (!found) run_directed(name, found);
        if (!found) run_rules(name, found);
        if (!found) run_refused(name, found);
        if (!found) run_cover(name, found);
        if (!found) run_spec(name, found);
        if (!found) run_meet(name, found);
        if (!found) run_numerics(name, found);
        if (!found) run_random(name, found);
        if (!found) run_reset(name, found);
        if (!found) run_addr(name, found);
        if (!found) run_compand(name, found);
        if (!found) run_compand_faults(name, found);
        if (!found) run_kill_order(name, found);
        if (!found) run_abort_error(name, found);
        if (!found) env.fail($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // tests by area
  `include "uln_tb_tests_harq.svh"
  `include "uln_tb_tests_review.svh"
  `include "uln_tb_tests_encode.svh"
  `include "uln_tb_tests_cores.svh"
  `include "uln_tb_tests_directed.svh"
  `include "uln_tb_tests_rules.svh"
  `include "uln_tb_tests_refused.svh"
  `include "uln_tb_tests_cover.svh"
  `include "uln_tb_tests_spec.svh"
  `include "uln_tb_tests_meet.svh"
  `include "uln_tb_tests_numerics.svh"
  `include "uln_tb_tests_random.svh"
  `include "uln_tb_tests_random_reset.svh"
  `include "uln_tb_tests_reset.svh"
  `include "uln_tb_tests_addr.svh"
  `include "uln_tb_tests_compand.svh"
  `include "uln_tb_tests_compand_faults.svh"
  `include "uln_tb_tests_kill_order.svh"
  `include "uln_tb_tests_abort_error.svh"

  // vectors
  function void vectors(string path, ref uln_tb_vec list[$]);
    uln_tb_vec fresh[$];
    if (!loaded.exists(path)) begin
      uln_tb_vec::load(path, fresh);
      loaded[path] = fresh;
    end
    list = loaded[path];
  endfunction

  function void cases(string file, ref uln_tb_vec list[$]);
    vectors({cases_dir, "/", file}, list);
  endfunction

  function void bulk(string file, ref uln_tb_vec list[$]);
    vectors({bulk_dir, "/", file}, list);
  endfunction

  function bit selected(uln_tb_vec vec, string select);
    case (select)
      "all": return 1;
      "decodable": return env.model_decides(vec);
      "zc_min": return vec.zc == uln_tb_lifting_min();
      "filler": return vec.filler() >= 4 * vec.zc;
      "rv_mid": return vec.get("rv") != 0;
      "saturated": return vec.saturated();
      "first_sweep": return vec.get("early_term") != 0 && vec.expected["iter_max"] == 1;
      "lbrm": return vec.get("lbrm") != 0;
      "repetition": return vec.repeats();
      "csi": return vec.get("csi") != 0;
      "retry": return vec.get("retry") != 0;
      "early_term": return vec.get("early_term") != 0 && vec.expected["iter_max"] > 1;
      "multiblock": return vec.c > 1;
      default: $fatal(1, "FAIL: no vector selection %s", select);
    endcase
    return 0;
  endfunction

  // vectors the model decides in this build, matching a selection
  function void usable(ref uln_tb_vec list[$], input string select, ref uln_tb_vec found[$]);
    found.delete();
    foreach (list[i]) begin
      if (env.model_decides(list[i]) && selected(list[i], select)) found.push_back(list[i]);
    end
  endfunction

  function uln_tb_vec small_vector(int index = 0);
    uln_tb_vec list [$];
    uln_tb_vec found[$];
    cases("lanes32.vec", list);
    usable(list, "all", found);
    if (found.size() <= index) $fatal(1, "FAIL: lanes32.vec has no usable decode job %0d", index);
    return found[index];
  endfunction

  // the usable case vector with the longest payload, for multi-beat writes
  function uln_tb_vec largest_vector();
    uln_tb_vec list [$];
    uln_tb_vec found[$];
    uln_tb_vec best;
    cases("lanes32.vec", list);
    usable(list, "all", found);
    foreach (found[i]) if (best == null || found[i].get("tbs") > best.get("tbs")) best = found[i];
    return best;
  endfunction

  function uln_tb_job make_job(uln_tb_vec vec, int ring, string label = "");
    uln_tb_job job = new(vec, label);
    job.queue_id = ring;
    return job;
  endfunction

  task automatic set_enable(bit enable);
    env.write_reg("ULN_REG_CONTROL", enable ? hdr("ULN_CONTROL_ENABLE") : 0);
  endtask

  task automatic wait_idle(string what);
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_IDLE"), hdr("ULN_STATUS_IDLE"), 200_000, what);
  endtask

  // register file
  task automatic rw_field(bit [15:0] addr, bit [31:0] mask, bit [31:0] zero, string name);
    bit [31:0] value;
    bit [31:0] patterns[3] = '{$urandom, 32'h5555_5555, 32'hAAAA_AAAA};
    foreach (patterns[i]) begin
      env.axil.write(addr, patterns[i]);
      env.axil.read(addr, value);
      env.check((value & mask) == (patterns[i] & mask), $sformatf(
                "%s: wrote 0x%08h, read 0x%08h (field mask 0x%08h)", name, patterns[i], value, mask
                ));
      env.check((value & zero) == 0, $sformatf(
                "%s: bits 0x%08h read 0x%08h, zero expected", name, zero, value & zero));
    end
  endtask

  task automatic ro_field(bit [15:0] addr, string name);
    bit [31:0] old_value;
    bit [31:0] new_value;
    env.axil.read(addr, old_value);
    env.axil.write(addr, ~old_value);
    env.axil.read(addr, new_value);
    env.check(new_value == old_value, $sformatf(
              "%s: read-only register changed from 0x%08h to 0x%08h", name, old_value, new_value));
  endtask

  // fields as the register table gives them, bits high down to low
  function automatic bit [31:0] field_bits(int high, int low);
    return 32'((64'(1) << (high + 1)) - (64'(1) << low));
  endfunction

  // the whole word is compared, so a reserved bit that reads as one fails
  task automatic ones_then_zeros(bit [15:0] addr, bit [31:0] after_ones, bit [31:0] after_zeros,
                                 string name);
    env.axil.write(addr, '1);
    env.expect_addr(addr, after_ones, '1, {name, " after writing all ones"});
    env.axil.write(addr, 0);
    env.expect_addr(addr, after_zeros, '1, {name, " after writing all zeros"});
  endtask

  task automatic rw_reserved(bit [15:0] addr, bit [31:0] fields, bit [31:0] reset_value,
                             string name);
    ones_then_zeros(addr, fields, 0, name);
    env.axil.write(addr, reset_value);
  endtask

  task automatic ro_reserved(bit [15:0] addr, bit [31:0] value, string name);
    ones_then_zeros(addr, value, value, name);
  endtask

  task automatic wo_reserved(bit [15:0] addr, string name);
    env.expect_addr(addr, 0, '1, {name, " before any write"});
    ones_then_zeros(addr, 0, 0, name);
  endtask

  function automatic bit [15:0] ring_addr(int q, string field);
    return 16'(uln_tb_ring_reg(q, hdr(field)));
  endfunction

  // CONTROL is cleared and the rings go first, and every register is back at zero or its reset
  // value before the next one is written, so no ring is enabled together with CONTROL.ENABLE and
  // the ABORT writes at the end are refused.
  task automatic reserved_bits();
    env.write_reg("ULN_REG_CONTROL", 0);

    // ring pages
    for (int q = 0; q < NUM_QUEUES; q++) begin
      string ring = $sformatf("ring %0d ", q);
      rw_reserved(ring_addr(q, "ULN_RING_BASE_LO"), field_bits(31, 6), 0, {ring, "BASE_LO"});
      rw_reserved(ring_addr(q, "ULN_RING_BASE_HI"), field_bits(15, 0), 0, {ring, "BASE_HI"});
      rw_reserved(ring_addr(q, "ULN_RING_SIZE"), field_bits(15, 0), 0, {ring, "SIZE"});
      rw_reserved(ring_addr(q, "ULN_RING_PROD"), field_bits(15, 0), 0, {ring, "PROD"});
      ro_reserved(ring_addr(q, "ULN_RING_CONS"), 0, {ring, "CONS"});
      rw_reserved(ring_addr(q, "ULN_RING_CTRL"), field_bits(0, 0), 0, {ring, "CTRL"});
      ro_reserved(ring_addr(q, "ULN_RING_STATUS"), 0, {ring, "STATUS"});
      ro_reserved(ring_addr(q, "ULN_RING_SEQ"), 0, {ring, "SEQ"});
    end

    // completion page
    rw_reserved(16'(hdr("ULN_REG_CPL_BASE_LO")), field_bits(31, 5), 0, "CPL_BASE_LO");
    rw_reserved(16'(hdr("ULN_REG_CPL_BASE_HI")), field_bits(15, 0), 0, "CPL_BASE_HI");
    rw_reserved(16'(hdr("ULN_REG_CPL_SIZE")), field_bits(15, 0), 0, "CPL_SIZE");
    ro_reserved(16'(hdr("ULN_REG_CPL_PROD")), 0, "CPL_PROD");
    rw_reserved(16'(hdr("ULN_REG_CPL_CONS")), field_bits(15, 0), 0, "CPL_CONS");
    rw_reserved(16'(hdr("ULN_REG_CPL_CTRL")), field_bits(0, 0), 0, "CPL_CTRL");

    // global page
    ro_reserved(16'(hdr("ULN_REG_VERSION")), 32'h0001_0000, "VERSION");
    ro_reserved(16'(hdr("ULN_REG_CAPABILITY")), env.capability(), "CAPABILITY");
    rw_reserved(16'(hdr("ULN_REG_CONTROL")), field_bits(1, 0), 0, "CONTROL");
    ro_reserved(16'(hdr("ULN_REG_STATUS")), field_bits(0, 0), "STATUS");
    ro_reserved(16'(hdr("ULN_REG_GLOBAL_ERROR")), 0, "GLOBAL_ERROR");
    rw_reserved(16'(hdr("ULN_REG_ARB_MODE")), field_bits(7, 0), 0, "ARB_MODE");
    rw_reserved(16'(hdr("ULN_REG_ARB_WEIGHT_LO")), field_bits(31, 0), 32'h0101_0101,
                "ARB_WEIGHT_LO");
    rw_reserved(16'(hdr("ULN_REG_ARB_WEIGHT_HI")), field_bits(31, 0), 32'h0101_0101,
                "ARB_WEIGHT_HI");
    rw_reserved(16'(hdr("ULN_REG_OFFSET_BG1")), field_bits(4, 0) | field_bits(12, 8), 32'h0000_0302,
                "OFFSET_BG1");
    rw_reserved(16'(hdr("ULN_REG_OFFSET_BG2")), field_bits(4, 0) | field_bits(12, 8), 32'h0000_0203,
                "OFFSET_BG2");
    ro_reserved(16'(hdr("ULN_REG_ABORT_STATUS")), 0, "ABORT_STATUS");
    ro_reserved(16'(hdr("ULN_REG_IRQ_STATUS")), 0, "IRQ_STATUS");
    rw_reserved(16'(hdr("ULN_REG_IRQ_ENABLE")), field_bits(2, 0), 0, "IRQ_ENABLE");
    rw_reserved(16'(hdr("ULN_REG_COAL_COUNT")), field_bits(15, 0), 1, "COAL_COUNT");
    rw_reserved(16'(hdr("ULN_REG_COAL_TIMER")), field_bits(31, 0), 0, "COAL_TIMER");
    ro_reserved(16'(hdr("ULN_REG_IRQ_PENDING")), 0, "IRQ_PENDING");
    rw_reserved(16'(hdr("ULN_REG_HARQ_BASE_LO")), field_bits(31, 6), 0, "HARQ_BASE_LO");
    rw_reserved(16'(hdr("ULN_REG_HARQ_BASE_HI")), field_bits(15, 0), 0, "HARQ_BASE_HI");
    rw_reserved(16'(hdr("ULN_REG_HARQ_STRIDE")), field_bits(31, 6), 0, "HARQ_STRIDE");
    ones_then_zeros(16'(hdr("ULN_REG_HARQ_FORMAT")), 0, 0, "HARQ_FORMAT (FORMAT 3 ignored)");
    env.axil.write(16'(hdr("ULN_REG_HARQ_FORMAT")), 32'hFFFF_FFFE);
    env.expect_addr(16'(hdr("ULN_REG_HARQ_FORMAT")), 2, '1, "HARQ_FORMAT after writing 0xFFFFFFFE");
    env.axil.write(16'(hdr("ULN_REG_HARQ_FORMAT")), 0);
    ro_reserved(16'(hdr("ULN_REG_HARQ_INV_STATUS")), 0, "HARQ_INV_STATUS");
    wo_reserved(16'(hdr("ULN_REG_HARQ_INV_CLEAR")), "HARQ_INV_CLEAR");
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++)
      ro_reserved(16'(uln_tb_harq_inv_entry_reg(i)), 0, $sformatf("HARQ_INV_ENTRY %0d", i));
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++)
      ro_reserved(16'(uln_tb_pending_abort_reg(i)), 0, $sformatf("PENDING_ABORT %0d", i));
    env.check_reset_values("after all ones and all zeros");

    // aborts of queue 7 and queue 0 on disabled rings
    wo_reserved(16'(hdr("ULN_REG_ABORT")), "ABORT");
    env.expect_reg("ULN_REG_ABORT_STATUS", hdr("ULN_ABORT_REFUSED"));
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++)
      env.expect_addr(16'(uln_tb_pending_abort_reg(i)), 0, '1, $sformatf("PENDING_ABORT %0d", i));
    env.check(env.data_mem.bursts.size() == 0 && env.harq_mem.bursts.size() == 0,
              "all ones and all zeros caused bursts on a master");
  endtask

  task automatic test_regs();
    bit [31:0] value;
    bit [31:0] harq_formats[] = '{1, 2, 3, 0};
    bit [15:0] undefined[] = '{
        16'h0028,
        16'h002C,
        16'h0038,
        16'h003C,
        16'h0054,
        16'h005C,
        16'h007C,
        16'h00B0,
        16'h00C0,
        16'h00FC,
        16'h0218,
        16'h021C,
        16'h0300,
        16'h1000,
        16'hFFFC
    };

    env.reset();
    env.check_reset_values("after reset");

    // read-write fields
    rw_field(16'(hdr("ULN_REG_ARB_MODE")), 32'h0000_00FF, 0, "ARB_MODE");
    rw_field(16'(hdr("ULN_REG_ARB_WEIGHT_LO")), '1, 0, "ARB_WEIGHT_LO");
    rw_field(16'(hdr("ULN_REG_ARB_WEIGHT_HI")), '1, 0, "ARB_WEIGHT_HI");
    rw_field(16'(hdr("ULN_REG_OFFSET_BG1")), 32'h0000_1F1F, 0, "OFFSET_BG1");
    rw_field(16'(hdr("ULN_REG_OFFSET_BG2")), 32'h0000_1F1F, 0, "OFFSET_BG2");
    rw_field(16'(hdr("ULN_REG_IRQ_ENABLE")), 32'h0000_0007, 0, "IRQ_ENABLE");
    rw_field(16'(hdr("ULN_REG_COAL_COUNT")), 32'h0000_FFFF, 0, "COAL_COUNT");
    rw_field(16'(hdr("ULN_REG_COAL_TIMER")), '1, 0, "COAL_TIMER");
    rw_field(16'(hdr("ULN_REG_HARQ_BASE_LO")), 32'hFFFF_FFC0, 32'h3F, "HARQ_BASE_LO");
    rw_field(16'(hdr("ULN_REG_HARQ_BASE_HI")), 32'h0000_FFFF, 0, "HARQ_BASE_HI");
    rw_field(16'(hdr("ULN_REG_HARQ_STRIDE")), 32'hFFFF_FFC0, 32'h3F, "HARQ_STRIDE");
    foreach (harq_formats[i]) begin
      env.axil.write(16'(hdr("ULN_REG_HARQ_FORMAT")), harq_formats[i]);
      env.expect_addr(16'(hdr("ULN_REG_HARQ_FORMAT")), harq_formats[i] == 3 ? 2 : harq_formats[i],
                      '1, $sformatf("HARQ_FORMAT after writing %0d", harq_formats[i]));
    end
    env.axil.write(16'(hdr("ULN_REG_HARQ_FORMAT")), 0);
    rw_field(16'(hdr("ULN_REG_CPL_BASE_LO")), 32'hFFFF_FFE0, 32'h1F, "CPL_BASE_LO");
    rw_field(16'(hdr("ULN_REG_CPL_BASE_HI")), 32'h0000_FFFF, 0, "CPL_BASE_HI");
    rw_field(16'(hdr("ULN_REG_CPL_SIZE")), 32'h0000_FFFF, 0, "CPL_SIZE");
    rw_field(16'(hdr("ULN_REG_CPL_CONS")), 32'h0000_FFFF, 0, "CPL_CONS");
    rw_field(16'(hdr("ULN_REG_CPL_CTRL")), 32'h0000_0001, 0, "CPL_CTRL");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rw_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_BASE_LO"))), 32'hFFFF_FFC0, 32'h3F, $sformatf(
               "ring %0d BASE_LO", q));
      rw_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_BASE_HI"))), 32'h0000_FFFF, 0, $sformatf(
               "ring %0d BASE_HI", q));
      rw_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_SIZE"))), 32'h0000_FFFF, 0, $sformatf(
               "ring %0d SIZE", q));
      rw_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_PROD"))), 32'h0000_FFFF, 0, $sformatf(
               "ring %0d PROD", q));
      rw_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_CTRL"))), 32'h0000_0001, 0, $sformatf(
               "ring %0d CTRL", q));
    end

    // read-only and write-one-to-clear
    ro_field(16'(hdr("ULN_REG_VERSION")), "VERSION");
    ro_field(16'(hdr("ULN_REG_CAPABILITY")), "CAPABILITY");
    ro_field(16'(hdr("ULN_REG_STATUS")), "STATUS");
    ro_field(16'(hdr("ULN_REG_ABORT_STATUS")), "ABORT_STATUS");
    ro_field(16'(hdr("ULN_REG_IRQ_PENDING")), "IRQ_PENDING");
    ro_field(16'(hdr("ULN_REG_HARQ_INV_STATUS")), "HARQ_INV_STATUS");
    ro_field(16'(hdr("ULN_REG_CPL_PROD")), "CPL_PROD");
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++)
      ro_field(16'(uln_tb_harq_inv_entry_reg(i)), $sformatf("HARQ_INV_ENTRY %0d", i));
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++)
      ro_field(16'(uln_tb_pending_abort_reg(i)), $sformatf("PENDING_ABORT %0d", i));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ro_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_CONS"))), $sformatf("ring %0d CONS", q));
      ro_field(16'(uln_tb_ring_reg(q, hdr("ULN_RING_SEQ"))), $sformatf("ring %0d SEQ", q));
      env.axil.write(16'(uln_tb_ring_reg(q, hdr("ULN_RING_STATUS"))), '1);
      env.expect_ring(q, "ULN_RING_STATUS", 0);
    end
    env.write_reg("ULN_REG_GLOBAL_ERROR", '1);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.write_reg("ULN_REG_IRQ_STATUS", '1);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
    env.write_reg("ULN_REG_HARQ_INV_CLEAR", 5);
    env.expect_reg("ULN_REG_HARQ_INV_STATUS", 0);

    // reserved bits and write-only registers
    reserved_bits();

    // byte strobes
    env.write_reg("ULN_REG_ARB_WEIGHT_LO", 32'h0403_0201);
    env.write_reg("ULN_REG_ARB_WEIGHT_LO", 32'hAABB_CCDD, 4'b0100);
    env.expect_reg("ULN_REG_ARB_WEIGHT_LO", 32'h04BB_0201);
    env.write_reg("ULN_REG_ARB_WEIGHT_LO", 32'h1122_3344, 4'b1001);
    env.expect_reg("ULN_REG_ARB_WEIGHT_LO", 32'h11BB_0244);
    env.write_reg("ULN_REG_COAL_TIMER", 32'h0000_0000);
    env.write_reg("ULN_REG_COAL_TIMER", 32'hDEAD_BEEF, 4'b0010);
    env.expect_reg("ULN_REG_COAL_TIMER", 32'h0000_BE00);
    env.write_reg("ULN_REG_COAL_TIMER", 32'hDEAD_BEEF, 4'b0000);
    env.expect_reg("ULN_REG_COAL_TIMER", 32'h0000_BE00);

    // undefined offsets
    foreach (undefined[i]) begin
      env.axil.write(undefined[i], '1);
      env.expect_addr(undefined[i], 0, '1, "undefined offset");
    end
    env.expect_reg("ULN_REG_ARB_WEIGHT_LO", 32'h11BB_0244);

    // a write and a read arriving together are served write first
    env.axil.write_read_together(16'(hdr("ULN_REG_COAL_TIMER")), 32'h1234_5678, value);
    env.check(value == 32'h1234_5678, $sformatf(
              "read beside a write of COAL_TIMER returned 0x%08h", value));
    env.axil.write_read_together(16'(hdr("ULN_REG_ARB_WEIGHT_HI")), 32'h0908_0706, value);
    env.check(value == 32'h0908_0706, $sformatf(
              "read beside a write of ARB_WEIGHT_HI returned 0x%08h", value));

    // quiesce with nothing in flight
    rw_field(16'(hdr("ULN_REG_CONTROL")), 32'h3, 0, "CONTROL");
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", 32'h3, hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"), 100,
                 "quiesce with no job");
    env.write_reg("ULN_REG_CONTROL", 0);
    env.wait_reg("ULN_REG_STATUS", 32'h3, hdr("ULN_STATUS_IDLE"), 100, "quiesce cleared");

    // every written register returns to its reset value
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_QUIESCE"));
    env.write_reg("ULN_REG_IRQ_ENABLE", 7);
    env.write_reg("ULN_REG_OFFSET_BG2", 32'h0000_0A05);
    env.reset();
    env.check_reset_values("after a reset of written registers");
    env.check(env.data_mem.bursts.size() == 0,
              "register accesses caused bursts on the data master");
  endtask

  // one decode job end to end
  task automatic test_decode_one();
    uln_tb_vec vec = small_vector();
    uln_tb_job job = make_job(vec, 0);
    env.reset();
    env.start(vec, 8'h01);
    env.post(job);
    env.drain(200_000, "decode_one");
    wait_idle("after one job");
    env.expect_ring(0, "ULN_RING_CONS", 1);
    env.expect_ring(0, "ULN_RING_SEQ", 1);
    env.expect_reg("ULN_REG_CPL_PROD", 1);
    env.expect_reg("ULN_REG_IRQ_PENDING", 1);
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.check(env.axil.vif.irq == 0, "irq asserted while IRQ_ENABLE is clear");
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 1, "irq low with COMPLETION pending and enabled");
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq still high after COMPLETION was cleared");
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
  endtask

  // fetch order, from the descriptor reads seen at the memory
  function void fetch_order(int since, ref int order[$]);
    order.delete();
    for (int i = since; i < env.data_mem.bursts.size(); i++) begin
      uln_tb_burst_t burst = env.data_mem.bursts[i];
      if (burst.write || burst.id != 0) continue;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (env.ring_size[q] != 0 && burst.addr >= env.ring_base[q] &&
            burst.addr < env.ring_base[q] + 64 * env.ring_size[q])
          order.push_back(q);
      end
    end
  endfunction

  function string order_text(const ref int order[$]);
    string text = "";
    foreach (order[i]) text = {text, $sformatf("%0d", order[i])};
    return text;
  endfunction

  // weighted round robin as specified, started on the first queue served with some of its
  // weight already used
  function void weighted_order(int counts[NUM_QUEUES], int weights[NUM_QUEUES], bit [7:0] strict,
                               int first, int used, ref int order[$]);
    int pointer = first;
    int run = used;
    int left = 0;
    order.delete();
    for (int q = 0; q < NUM_QUEUES; q++) left += counts[q];
    while (left != 0) begin
      int strict_queue = -1;
      for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
        if (strict[q] && counts[q] != 0) strict_queue = q;
      end
      if (strict_queue >= 0) begin
        order.push_back(strict_queue);
        counts[strict_queue]--;
      end else begin
        int limit = weights[pointer] == 0 ? 1 : weights[pointer];
        if (counts[pointer] == 0 || run >= limit) begin
          for (int step = 1; step <= NUM_QUEUES; step++) begin
            int q = (pointer + step) % NUM_QUEUES;
            if (!strict[q] && counts[q] != 0) begin
              pointer = q;
              break;
            end
          end
          run = 0;
        end
        order.push_back(pointer);
        counts[pointer]--;
        run++;
      end
      left--;
    end
  endfunction

  task automatic arbitration_round(string what, bit [7:0] strict, int weights[NUM_QUEUES],
                                   int counts[NUM_QUEUES]);
    uln_tb_vec vec = small_vector();
    int since;
    int seen[$];
    int want[$];
    int first = -1;
    set_enable(0);
    env.write_reg("ULN_REG_ARB_MODE", strict);
    env.write_reg(
        "ULN_REG_ARB_WEIGHT_LO",
        32'(weights[0]) | 32'(weights[1]) << 8 | 32'(weights[2]) << 16 | 32'(weights[3]) << 24);
    env.write_reg(
        "ULN_REG_ARB_WEIGHT_HI",
        32'(weights[4]) | 32'(weights[5]) << 8 | 32'(weights[6]) << 16 | 32'(weights[7]) << 24);
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      for (int n = 0; n < counts[q]; n++) env.post(make_job(vec, q, what));
    end
    since = env.data_mem.bursts.size();
    set_enable(1);
    env.drain(400_000, what);
    fetch_order(since, seen);
    foreach (seen[i]) begin
      if (!strict[seen[i]]) begin
        first = seen[i];
        break;
      end
    end
    // the pointer keeps its position and count from earlier fetches
    if (first < 0) first = 0;
    for (int used = 0; used < (weights[first] == 0 ? 1 : weights[first]); used++) begin
      weighted_order(counts, weights, strict, first, used, want);
      if (seen == want) break;
    end
    env.check(seen == want, $sformatf(
              "%s: fetch order %s, expected %s", what, order_text(seen), order_text(want)));
    $display("%s: fetch order %s", what, order_text(seen));
  endtask

  task automatic test_arbitration();
    int weights[NUM_QUEUES] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int counts [NUM_QUEUES] = '{3, 3, 3, 3, 0, 0, 0, 0};
    env.reset();
    env.start(small_vector(), 8'hFF, 32, 64, 0);

    arbitration_round("strict", 8'hFF, weights, counts);

    weights = '{3, 1, 2, 0, 1, 1, 1, 4};
    counts  = '{7, 4, 5, 3, 0, 0, 0, 6};
    arbitration_round("weighted", 8'h00, weights, counts);

    weights = '{1, 2, 1, 3, 1, 1, 1, 1};
    counts  = '{2, 5, 0, 6, 3, 0, 2, 0};
    arbitration_round("strict 4 and 6 over weighted", 8'b0101_0000, weights, counts);
  endtask

  // every bulk and case vector under random latency, backpressure and interleaving
  task automatic test_backpressure();
    uln_tb_vec all[$];
    uln_tb_vec list[$];
    uln_tb_job job;
    int posted = 0;
    cases("lanes32.vec", list);
    all = list;
    bulk("random_lanes32.vec", list);
    foreach (list[i]) all.push_back(list[i]);
    bulk("random_lanes32_encode.vec", list);
    foreach (list[i]) all.push_back(list[i]);

    // a combining job's expected result depends on the job before it on its process, which a
    // shuffle would reorder, so only first transmissions of HARQ jobs take part here
    list = all;
    all.delete();
    foreach (list[i]) begin
      if (!(env.harq_en && list[i].get("harq") != 0 && list[i].get("harq_first") == 0))
        all.push_back(list[i]);
    end
    all.shuffle();

    env.data_mem.set_stress(60, 48);
    env.reset();
    env.start(all[0], 8'hFF, 8, 16);
    env.write_reg("ULN_REG_ARB_MODE", 8'b1000_0001);
    env.write_reg("ULN_REG_ARB_WEIGHT_LO", 32'h0203_0104);
    env.write_reg("ULN_REG_ARB_WEIGHT_HI", 32'h0100_0302);
    foreach (all[i]) begin
      job = make_job(all[i], int'(all[i].get("queue")), "backpressure");
      job.noise = i % 2;
      job.noise_seed = i;
      env.post(job);
      posted++;
      if (i % 4 == 3) env.service();
    end
    env.drain(2_000_000, "backpressure");
    $display("backpressure: %0d jobs", posted);
    env.check(env.data_mem.interleaved_beats != 0, "no R beats of different IDs interleaved");
  endtask

  // descriptor fetch error halts one ring
  task automatic test_bus_error_fetch();
    uln_tb_vec vec = small_vector();
    uln_tb_job first;
    uln_tb_job blocked[$];
    uln_tb_job other;
    int q = 2;

    env.reset();
    env.start(vec, 8'b0000_0110);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_ERROR"));
    void'(env.data_mem.add_error(0, 0, env.ring_base[q] + 64, env.ring_base[q] + 128, 0, 1, 2'b10));

    first = make_job(vec, q, "before the fetch error");
    env.post(first);
    for (int i = 0; i < 2; i++) begin
      uln_tb_job job = make_job(vec, q, "behind the fetch error");
      env.post(job);
      blocked.push_back(job);
    end
    env.wait_job(first);
    env.wait_reg("ULN_REG_GLOBAL_ERROR", 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + q),
                 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + q), 50_000, "GLOBAL_ERROR queue bit");
    env.expect_ring(q, "ULN_RING_STATUS", hdr("ULN_RING_STATUS_FETCH_ERROR"));
    env.expect_ring(q, "ULN_RING_CONS", 1);
    env.expect_ring(q, "ULN_RING_SEQ", 1);
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_ERROR"), hdr("ULN_IRQ_ERROR"));
    env.check(env.axil.vif.irq == 1, "irq low after a descriptor fetch error");

    // the ring stays halted, others run, and ERROR cannot be cleared in IRQ_STATUS
    other = make_job(vec, 1, "other ring");
    env.post(other);
    env.wait_job(other);
    env.wait_cycles(2000);
    env.service();
    foreach (blocked[i]) env.check(!blocked[i].done, "a job behind a fetch error completed");
    env.expect_ring(q, "ULN_RING_CONS", 1);
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_ERROR"));
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_ERROR"), hdr("ULN_IRQ_ERROR"));

    // clearing FETCH_ERROR resumes the ring at the same descriptor, and GLOBAL_ERROR follows it
    env.write_ring(q, "ULN_RING_STATUS", hdr("ULN_RING_STATUS_FETCH_ERROR"));
    env.expect_ring(q, "ULN_RING_STATUS", 0);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.drain(200_000, "ring resumed after a fetch error");
    env.expect_reg("ULN_REG_IRQ_STATUS", 0, hdr("ULN_IRQ_ERROR"));
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq high after every error was cleared");
    env.expect_ring(q, "ULN_RING_CONS", 3);

    // a DECERR on another ring, cleared through GLOBAL_ERROR this time
    void'(env.data_mem.add_error(0, 0, env.ring_base[1] + 64, env.ring_base[1] + 128, 0, 1, 2'b11));
    other = make_job(vec, 1, "DECERR ring");
    env.post(other);
    env.wait_reg("ULN_REG_GLOBAL_ERROR", 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + 1),
                 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + 1), 50_000, "DECERR fetch");
    env.expect_ring(1, "ULN_RING_STATUS", hdr("ULN_RING_STATUS_FETCH_ERROR"));
    env.wait_cycles(1000);
    env.service();
    env.check(!other.done, "a job behind a DECERR fetch completed");
    env.write_reg("ULN_REG_GLOBAL_ERROR", 32'(1) << (hdr("ULN_GERR_QUEUE_SHIFT") + 1));
    env.expect_ring(1, "ULN_RING_STATUS", 0);
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    env.drain(200_000, "ring resumed after DECERR");
  endtask

  // a job's own burst fails: it ends with bus error, later jobs are untouched
  task automatic bus_error_case(string what, uln_tb_vec victim_vec, bit write, string buffer,
                                logic [1:0] resp);
    uln_tb_vec later = small_vector(1);
    uln_tb_job victim = make_job(victim_vec, 3, what);
    uln_tb_job others[$];
    longint unsigned lo;
    longint unsigned bytes;
    uln_tb_err_rule rule;
    longint unsigned error_cycle;
    longint unsigned done_cycle;

    victim.expect_kind  = EXPECT_STATUS;
    victim.exp_status   = int'(hdr("ULN_ST_BUS_ERROR"));
    victim.blocks_exact = 1;
    env.post(victim, 0);
    for (int i = 0; i < 3; i++) begin
      uln_tb_job job = make_job(later, 3, {"after ", what});
      env.post(job, 0);
      others.push_back(job);
    end
    others.push_back(make_job(small_vector(2), 4, {"beside ", what}));
    env.post(others[$], 0);

    case (buffer)
      "llr": begin
        lo = victim.in_addr;
        bytes = victim.in_bytes;
      end
      "csi": begin
        lo = victim.csi_addr;
        bytes = victim.csi_bytes;
      end
      "payload": begin
        lo = victim.out_addr;
        bytes = victim.out_bytes;
      end
      default: begin
        lo = victim.report_addr;
        bytes = victim.report_bytes;
      end
    endcase
    rule = env.data_mem.add_error(write, -1, lo, lo + bytes, 0, 1, resp);
    env.advance(3);
    env.advance(4);
    env.drain(400_000, what);
    env.check(rule.hits == 1, $sformatf("%s: the error was injected %0d times", what, rule.hits));

    if (env.data_mem.errors_returned.size() != 0) begin
      error_cycle = env.data_mem.errors_returned[$].cycle;
      done_cycle  = env.record_response(cpl_slot(victim), error_cycle);
      $display("%s: %0d cycles from the error response to the completion record", what,
               done_cycle - error_cycle);
      env.check(done_cycle > error_cycle && done_cycle - error_cycle < 50_000, $sformatf(
                "%s: kill took %0d cycles to reach the completion", what, done_cycle - error_cycle
                ));
    end
  endtask

  // completion ring slot a finished job was written to
  function int cpl_slot(uln_tb_job job);
    if (!job.done) env.fail($sformatf("%s has no completion record", job.name()));
    return job.cpl_index;
  endfunction

  // the second LLR burst seen on ID 1, whatever its address
  task automatic error_by_id();
    uln_tb_vec list[$];
    uln_tb_vec found[$];
    uln_tb_vec big;
    uln_tb_job victim;
    uln_tb_err_rule rule;
    cases("lanes32.vec", list);
    usable(list, "all", found);
    foreach (found[i]) if (big == null || found[i].llr.size() > big.llr.size()) big = found[i];
    victim = make_job(big, 5, "LLR error chosen by ID and count");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
    victim.blocks_exact = 1;
    victim.in_align = 63;
    rule = env.data_mem.add_error(0, 1, 0, 0, 1, 1, 2'b11);
    env.post(victim);
    while (rule.hits == 0 && !victim.done) begin
      env.wait_cycles(20);
      env.service();
    end
    for (int i = 0; i < 3; i++) env.post(make_job(small_vector(i), 5, "after an error by ID"));
    env.drain(400_000, "error chosen by ID and count");
    env.check(rule.hits == 1, $sformatf("error by ID injected %0d times", rule.hits));
  endtask

  task automatic test_bus_error_job();
    uln_tb_vec list[$];
    uln_tb_vec csi[$];
    uln_tb_vec plain;
    cases("lanes32.vec", list);
    usable(list, "csi", csi);
    if (csi.size() == 0) $fatal(1, "FAIL: lanes32.vec has no CSI job");
    plain = small_vector(0);

    env.data_mem.set_stress(80, 16);
    env.reset();
    env.start(plain, 8'hFF);
    bus_error_case("LLR read error", plain, 0, "llr", 2'b10);
    bus_error_case("CSI read error", csi[0], 0, "csi", 2'b11);
    bus_error_case("payload write error", plain, 1, "payload", 2'b10);
    bus_error_case("report write error", plain, 1, "report", 2'b11);
    error_by_id();
    wait_idle("after bus errors");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // completion write error stops completions until reset
  task automatic test_bus_error_cpl();
    uln_tb_vec vec = small_vector();
    uln_tb_job jobs[$];
    int records;

    env.reset();
    env.start(vec, 8'h01);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_ERROR"));
    void'(env.data_mem.add_error(1, 7, env.cpl_base + 32, env.cpl_base + 64, 0, 1, 2'b10));
    jobs.push_back(make_job(vec, 0, "first completion"));
    env.post(jobs[0]);
    env.wait_job(jobs[0]);
    for (int i = 0; i < 3; i++) begin
      jobs.push_back(make_job(vec, 0, "after the failed completion"));
      env.post(jobs[$]);
    end

    env.wait_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_CPL_WRITE"), hdr("ULN_GERR_CPL_WRITE"),
                 100_000, "completion write error");
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_ERROR"), hdr("ULN_IRQ_ERROR"));
    env.check(env.axil.vif.irq == 1, "irq low after a completion write error");
    records = 0;
    foreach (env.data_mem.bursts[i])
      if (env.data_mem.bursts[i].write && env.data_mem.bursts[i].id == 7) records++;
    env.wait_cycles(20_000);
    foreach (env.data_mem.bursts[i])
      if (env.data_mem.bursts[i].write && env.data_mem.bursts[i].id == 7) records--;
    env.check(records == 0, "completion records written after a completion write error");
    env.expect_reg("ULN_REG_CPL_PROD", 1);

    // clearing the bit does not restart completions
    env.write_reg("ULN_REG_GLOBAL_ERROR", hdr("ULN_GERR_CPL_WRITE"));
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0, hdr("ULN_GERR_CPL_WRITE"));
    records = 0;
    foreach (env.data_mem.bursts[i])
      if (env.data_mem.bursts[i].write && env.data_mem.bursts[i].id == 7) records++;
    env.wait_cycles(5000);
    foreach (env.data_mem.bursts[i])
      if (env.data_mem.bursts[i].write && env.data_mem.bursts[i].id == 7) records--;
    env.check(records == 0, "completion records written after GLOBAL_ERROR bit 0 was cleared");
    env.expect_reg("ULN_REG_CPL_PROD", 1);

    env.reset();
    env.check_reset_values("after reset from a completion write error");
    env.start(vec, 8'h01);
    env.post(make_job(vec, 0, "after reset"));
    env.drain(200_000, "after reset from a completion write error");
  endtask

  // aborts of a running job, of pending jobs, and refused ones
  task automatic test_abort();
    uln_tb_vec vec = small_vector();
    uln_tb_vec long_vec = small_vector(1);
    uln_tb_job victim;
    uln_tb_job later[$];
    uln_tb_job queued[$];
    uln_tb_job done_job;
    int outcome;
    int base_seq;
    bit [31:0] value;
    int entries;

    env.data_mem.set_stress(70, 24);
    env.reset();
    env.start(vec, 8'hFF);

    // running job, killed while its input is being read
    env.data_mem.read_latency_min = 150;
    env.data_mem.read_latency_max = 300;
    victim = make_job(long_vec, 1, "aborted while reading");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(victim);
    for (int i = 0; i < 3; i++) begin
      later.push_back(make_job(vec, 1, "behind an aborted job"));
      env.post(later[$]);
    end
    while (victim.in_region.reads == 0) env.wait_cycles(4);
    env.abort(1, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a reading job: outcome %0d, killed expected", outcome));
    env.data_mem.read_latency_min = 1;
    env.data_mem.read_latency_max = 24;
    env.drain(400_000, "abort of a running job");

    // running job, killed while decoding a long block
    victim = make_job(long_vec, 2, "aborted while decoding");
    victim.overrides["early_term"] = 0;
    victim.overrides["max_iter"] = 63;
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(victim);
    later.delete();
    for (int i = 0; i < 2; i++) begin
      later.push_back(make_job(vec, 2, "behind a job aborted in decode"));
      env.post(later[$]);
    end
    while (victim.in_region.reads == 0 || env.data_mem.open_reads() != 0) env.wait_cycles(4);
    env.wait_cycles(300);
    env.abort(2, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a decoding job: outcome %0d, killed expected", outcome));
    env.drain(400_000, "abort of a decoding job");

    // refused: completed job, never-posted sequence number
    done_job = later[0];
    env.abort(2, done_job.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of a completed job: outcome %0d, refused expected", outcome));
    env.abort(2, env.ring_seq[2] + 3, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort of a never-posted job: outcome %0d, refused expected", outcome));
    env.abort(5, 0, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort on an empty ring: outcome %0d, refused expected", outcome));

    // pending: posted while fetch is stopped
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_QUIESCED"), hdr("ULN_STATUS_QUIESCED"), 100_000,
                 "quiesce before pending aborts");
    base_seq = env.ring_seq[3];
    for (int i = 0; i < 7; i++) begin
      queued.push_back(make_job(vec, 3, "posted during quiesce"));
      env.post(queued[$]);
    end
    for (int i = 1; i <= 4; i++) begin
      env.abort(3, base_seq + i, outcome);
      env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
                "abort of unfetched seq %0d: outcome %0d, pending expected", base_seq + i, outcome
                ));
      queued[i].expect_kind = EXPECT_STATUS;
      queued[i].exp_status = int'(hdr("ULN_ST_ABORTED"));
      queued[i].no_data = 1;
      queued[i].in_region.forbidden = 1;
      queued[i].out_region.forbidden = 1;
      queued[i].out_region.writable = 0;
      if (queued[i].report_region != null) begin
        queued[i].report_region.forbidden = 1;
        queued[i].report_region.writable  = 0;
      end
    end

    // the table shows all four
    entries = 0;
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.axil.read(16'(uln_tb_pending_abort_reg(i)), value);
      if (value & hdr("ULN_PENDING_VALID")) begin
        int seq = int'(value >> hdr("ULN_PENDING_SEQ_SHIFT")) & 'hFFFF;
        entries++;
        env.check((value & 7) == 3 && seq >= base_seq + 1 && seq <= base_seq + 4, $sformatf(
                  "PENDING_ABORT %0d holds 0x%08h", i, value));
      end
    end
    env.check(entries == 4, $sformatf("%0d valid pending-abort entries, 4 expected", entries));

    // a full table refuses
    env.abort(3, base_seq + 5, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort with a full table: outcome %0d, refused expected", outcome));
    env.abort(3, base_seq + 9, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort beyond the posted jobs: outcome %0d, refused expected", outcome));

    // a second abort of a pending job answers pending without an entry, even with the table full
    env.abort(3, base_seq + 3, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "repeated abort of a pending job: outcome %0d, pending expected", outcome));

    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.drain(400_000, "pending aborts");
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.expect_addr(16'(uln_tb_pending_abort_reg(i)), 0, hdr("ULN_PENDING_VALID"),
                      "pending-abort entry after its job was fetched");
    end
    env.abort(3, base_seq + 2, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "second abort of an aborted job: outcome %0d, refused expected", outcome));

    // a disabled ring refuses, and enabling it empties its pending aborts
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", hdr("ULN_STATUS_QUIESCED"), hdr("ULN_STATUS_QUIESCED"), 100_000,
                 "quiesce before disabling a ring");
    queued.delete();
    for (int i = 0; i < 2; i++) begin
      queued.push_back(make_job(vec, 4, "posted to a ring then disabled"));
      env.post(queued[$]);
    end
    env.abort(4, queued[0].seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_PENDING")), $sformatf(
              "abort before disabling the ring: outcome %0d, pending expected", outcome));
    env.write_ring(4, "ULN_RING_CTRL", 0);
    env.abort(4, queued[1].seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_REFUSED")), $sformatf(
              "abort on a disabled ring: outcome %0d, refused expected", outcome));
    env.write_ring(4, "ULN_RING_PROD", 0);
    env.write_ring(4, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    foreach (queued[i]) env.drop_job(queued[i]);
    env.restart_ring(4);
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      env.expect_addr(16'(uln_tb_pending_abort_reg(i)), 0, hdr("ULN_PENDING_VALID"),
                      "pending-abort entry after its ring was enabled again");
    end
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));

    // the reused sequence number 0 is not aborted
    env.post(make_job(vec, 4, "first job after the ring was enabled again"));
    env.drain(200_000, "ring enabled again");
    env.wait_cycles(2000);
    env.service();
  endtask

  // aborts swept across the completion write, the single commit point
  task automatic test_abort_race();
    uln_tb_vec vec = small_vector(1);
    uln_tb_job probe;
    longint unsigned latency;
    int killed = 0;
    int refused = 0;
    int pending = 0;

    env.reset();
    env.start(vec, 8'h01);
    probe = make_job(vec, 0, "latency probe");
    env.post(probe);
    env.wait_job(probe);
    latency = env.record_response(cpl_slot(probe), probe.post_cycle) - probe.post_cycle;
    $display("abort race: job takes %0d cycles from PROD to completion", latency);

    for (int step = 0; step < 24; step++) begin
      uln_tb_job job = make_job(vec, 0, $sformatf("abort race step %0d", step));
      int delay = int'(latency) - 120 + 8 * step;
      int outcome;
      job.expect_kind = EXPECT_MODEL_OR_ABORT;
      env.post(job);
      if (delay > 0) env.wait_cycles(delay);
      env.abort(0, job.seq, outcome);
      env.wait_job(job);
      env.wait_cycles(200);
      env.service();
      if (outcome == int'(hdr("ULN_ABORT_REFUSED"))) begin
        refused++;
        env.check(job.status != int'(hdr("ULN_ST_ABORTED")), $sformatf(
                  "%s: refused abort, yet the job completed aborted", job.name()));
      end else if (outcome == int'(hdr("ULN_ABORT_KILLED"))) begin
        killed++;
        env.check(job.status == int'(hdr("ULN_ST_ABORTED")), $sformatf(
                  "%s: abort killed the job, yet it completed with 0x%02h", job.name(), job.status
                  ));
      end else if (outcome == int'(hdr("ULN_ABORT_PENDING"))) begin
        pending++;
        env.check(job.status == int'(hdr("ULN_ST_ABORTED")), $sformatf(
                  "%s: pending abort, yet the job completed with 0x%02h", job.name(), job.status));
      end else begin
        env.fail($sformatf("%s: abort outcome %0d", job.name(), outcome));
      end
    end
    $display("abort race: %0d killed, %0d pending, %0d refused", killed, pending, refused);
    env.check(killed != 0 && refused != 0, "the sweep did not straddle the commit point");
  endtask

  // descriptor errors and features left out of the build
  task automatic bad_descriptor(uln_tb_vec vec, string label, string key1, longint value1,
                                string key2 = "", longint value2 = 0, int status = -1);
    uln_tb_job job = make_job(vec, 6, label);
    job.overrides[key1] = value1;
    if (key2 != "") job.overrides[key2] = value2;
    if (status >= 0) begin
      job.expect_kind = EXPECT_STATUS;
      job.exp_status = status;
      job.no_data = 1;
    end
    env.check(
        status < 0 || env.build_status(job) == status, $sformatf(
        "%s: testbench rule gives 0x%02h, case expects 0x%02h", label, env.build_status(job), status
        ));
    env.post(job);
  endtask

  task automatic test_desc_error();
    uln_tb_vec vec = small_vector();
    uln_tb_vec list[$];
    int desc = int'(hdr("ULN_ST_DESC_ERROR"));
    int unsupported = int'(hdr("ULN_ST_UNSUPPORTED"));
    env.reset();
    env.start(vec, 8'hFF);

    bad_descriptor(vec, "opcode 0", "op", 0, "", 0, desc);
    bad_descriptor(vec, "opcode 3", "op", 3, "", 0, desc);
    bad_descriptor(vec, "opcode 15", "op", 15, "", 0, desc);
    bad_descriptor(vec, "opcode 0 with HARQ", "op", 0, "harq", 1, desc);
    bad_descriptor(vec, "TBS 0", "tbs", 0, "", 0, desc);
    bad_descriptor(vec, "TBS 28", "tbs", 28, "", 0, desc);
    bad_descriptor(vec, "TBS over 152 blocks", "tbs", 1_300_000, "", 0, desc);
    bad_descriptor(vec, "QM 0", "qm", 0, "", 0, desc);
    bad_descriptor(vec, "QM 3", "qm", 3, "", 0, desc);
    bad_descriptor(vec, "QM 5", "qm", 5, "", 0, desc);
    bad_descriptor(vec, "QM 7", "qm", 7, "", 0, desc);
    bad_descriptor(vec, "QM 10", "qm", 10, "", 0, desc);
    bad_descriptor(vec, "MAX_ITER 0", "max_iter", 0, "", 0, desc);
    bad_descriptor(vec, "G 0", "g", 0, "", 0, desc);
    bad_descriptor(vec, "G not a multiple of QM", "g", 2 * (vec.get("g") / 2) + 1, "qm", 2, desc);
    bad_descriptor(vec, "G not a multiple of QM times layers", "g", 4 * (vec.get("g") / 4) + 2,
                   "layers", 2, desc);
    bad_descriptor(vec, "E of 2^20", "g", 1 << 20, "qm", 1, desc);
    bad_descriptor(vec, "LBRM with TBS_LBRM 0", "lbrm", 1, "tbs_lbrm", 0, desc);
    if (env.beyond_lanes(8424, vec.get("bg2")))
      bad_descriptor(vec, "Zc above LANES", "tbs", 8424, "", 0, desc);
    if (!env.encoder_en) begin
      bad_descriptor(vec, "encode without encoder", "op", 2, "", 0, unsupported);
      bad_descriptor(vec, "encode without encoder, bad QM", "op", 2, "qm", 3, unsupported);
    end
    if (!env.harq_en) begin
      bad_descriptor(vec, "HARQ without combiner", "harq", 1, "harq_first", 1, unsupported);
      bad_descriptor(vec, "HARQ without combiner, TBS 0", "harq", 1, "tbs", 0, unsupported);
    end
    if (!env.retry_en) bad_descriptor(vec, "retry without retry", "retry", 1, "", 0, unsupported);
    env.post(make_job(vec, 6, "valid descriptor after errors"));
    env.drain(400_000, "descriptor errors");

    // whole vector files that ask for missing features
    cases("lanes32.vec", list);
    foreach (list[i]) begin
      if (!env.model_decides(list[i]))
        env.post(make_job(list[i], i % NUM_QUEUES, "refused feature"));
    end
    cases("encode.vec", list);
    foreach (list[i]) env.post(make_job(list[i], i % NUM_QUEUES, "encode"));
    env.drain(400_000, "unsupported features");
    env.expect_reg("ULN_REG_GLOBAL_ERROR", 0);
  endtask

  // completion ring full, and disabled
  task automatic test_cpl_full();
    uln_tb_vec vec = small_vector();
    uln_tb_job jobs[$];
    int done;

    env.reset();
    env.start(vec, 8'h03, 32, 4);
    env.hold_cons = 1;
    for (int i = 0; i < 8; i++) begin
      jobs.push_back(make_job(vec, i % 2, "completion ring full"));
      env.post(jobs[$]);
    end
    env.wait_reg("ULN_REG_CPL_PROD", 'hFFFF, 3, 200_000, "three records in a ring of four");
    env.wait_cycles(5000);
    env.expect_reg("ULN_REG_CPL_PROD", 3);
    env.service();
    done = 0;
    foreach (jobs[i]) done += jobs[i].done;
    env.check(done == 3, $sformatf("%0d jobs completed into a ring that holds 3", done));

    // release one record at a time
    for (int cons = 1; cons <= 5; cons++) begin
      env.write_reg("ULN_REG_CPL_CONS", cons % 4);
      env.wait_reg("ULN_REG_CPL_PROD", 'hFFFF, (cons + 3) % 4, 100_000, "ring freed by one");
      env.wait_cycles(1000);
      env.expect_reg("ULN_REG_CPL_PROD", (cons + 3) % 4);
      env.service();
    end
    env.hold_cons = 0;
    env.write_reg("ULN_REG_CPL_CONS", env.cpl_cons);
    env.drain(200_000, "completion ring drained");

    // CPL_CTRL.ENABLE clear holds completions back
    env.write_reg("ULN_REG_CPL_CTRL", 0);
    jobs.delete();
    jobs.push_back(make_job(vec, 0, "completion ring disabled"));
    env.post(jobs[0]);
    env.wait_cycles(20_000);
    env.service();
    env.check(!jobs[0].done, "a record was written while CPL_CTRL.ENABLE was clear");
    env.write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
    env.drain(200_000, "completion ring enabled again");
  endtask

  // interrupt coalescing
  task automatic run_until_records(int records);
    env.wait_reg("ULN_REG_CPL_PROD", 'hFFFF, records % env.cpl_size, 200_000, "completion count");
    env.service();
  endtask

  task automatic test_irq();
    uln_tb_vec vec = small_vector();
    longint unsigned rise;
    longint unsigned record;
    bit previous = 0;
    int timer = 400;
    uln_tb_job job;

    env.reset();
    env.start(vec, 8'h01);
    fork
      forever begin
        @(posedge env.axil.vif.clk);
        if (env.axil.vif.irq && !previous) rise = env.cycle();
        previous = env.axil.vif.irq;
      end
    join_none

    // by count
    env.write_reg("ULN_REG_COAL_COUNT", 3);
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    env.post(make_job(vec, 0, "count 1"));
    env.post(make_job(vec, 0, "count 2"));
    run_until_records(2);
    env.wait_cycles(3000);
    env.check(env.axil.vif.irq == 0, "irq raised before COAL_COUNT completions");
    env.expect_reg("ULN_REG_IRQ_PENDING", 2);
    env.expect_reg("ULN_REG_IRQ_STATUS", 0);
    job = make_job(vec, 0, "count 3");
    env.post(job);
    run_until_records(3);
    env.expect_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.check(env.axil.vif.irq == 1, "irq low after COAL_COUNT completions");
    record = env.record_response(cpl_slot(job), job.post_cycle);
    $display("irq: count trigger %0d cycles after the record's response", rise - record);
    env.check(rise >= record && rise - record <= 8, $sformatf(
              "count trigger: irq %0d cycles after the record's response", rise - record));
    env.write_reg("ULN_REG_IRQ_ENABLE", 0);
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq high with IRQ_ENABLE clear");
    env.write_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_COMPLETION"));
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq high after COMPLETION was cleared");
    env.expect_reg("ULN_REG_IRQ_PENDING", 0);

    // the count trigger holds while IRQ_PENDING is at or above COAL_COUNT
    env.write_reg("ULN_REG_COAL_COUNT", 4);
    env.post(make_job(vec, 0, "count lowered 1"));
    env.post(make_job(vec, 0, "count lowered 2"));
    run_until_records(5);
    env.wait_cycles(500);
    env.check(env.axil.vif.irq == 0, "irq raised with 2 completions pending and COAL_COUNT 4");
    env.write_reg("ULN_REG_COAL_COUNT", 2);
    env.wait_cycles(8);
    env.check(env.axil.vif.irq == 1, "irq low after COAL_COUNT was lowered to IRQ_PENDING");
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    env.wait_cycles(2);
    env.check(env.axil.vif.irq == 0, "irq high after COMPLETION was cleared");

    // by timer alone
    env.write_reg("ULN_REG_COAL_COUNT", 0);
    env.write_reg("ULN_REG_COAL_TIMER", timer);
    for (int round = 0; round < 2; round++) begin
      job  = make_job(vec, 0, "timer");
      rise = 0;
      env.post(job);
      env.wait_job(job);
      if (round == 1) env.post(make_job(vec, 0, "second completion inside the timer"));
      env.wait_cycles(timer + 200);
      record = env.record_response(cpl_slot(job), job.post_cycle);
      $display("irq: timer trigger %0d cycles after the record's response", rise - record);
      env.check(rise >= record + timer && rise <= record + timer + 16, $sformatf(
                "timer trigger %0d: irq %0d cycles after the record's response, COAL_TIMER %0d",
                round,
                rise - record,
                timer
                ));
      env.drain(200_000, "timer");
      env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
      env.wait_cycles(2);
      env.check(env.axil.vif.irq == 0, "irq high after the timer interrupt was cleared");
      env.wait_cycles(timer * 2);
      env.check(env.axil.vif.irq == 0, "timer fired again with nothing unacknowledged");
    end

    // count wins over a long timer
    env.write_reg("ULN_REG_COAL_COUNT", 2);
    env.write_reg("ULN_REG_COAL_TIMER", 100_000);
    env.post(make_job(vec, 0, "count over timer 1"));
    job = make_job(vec, 0, "count over timer 2");
    env.post(job);
    env.drain(200_000, "count over timer");
    env.wait_cycles(50);
    env.check(env.axil.vif.irq == 1, "count trigger did not fire with a long timer set");
    env.write_reg("ULN_REG_IRQ_STATUS", hdr("ULN_IRQ_COMPLETION"));
    disable fork;
  endtask

  // quiesce, resume, quiesce again and reset
  task automatic quiesce_and_check(string what);
    bit [31:0] seq[NUM_QUEUES];
    int bursts;
    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE") | hdr("ULN_CONTROL_QUIESCE"));
    env.wait_reg("ULN_REG_STATUS", 32'h3, hdr("ULN_STATUS_IDLE") | hdr("ULN_STATUS_QUIESCED"),
                 400_000, what);
    env.check(env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == 0, $sformatf(
              "%s: STATUS.IDLE with %0d reads and %0d writes outstanding",
              what,
              env.data_mem.open_reads(),
              env.data_mem.open_writes()
              ));
    for (int q = 0; q < 4; q++) env.read_ring(q, "ULN_RING_SEQ", seq[q]);
    bursts = env.data_mem.bursts.size();
    env.wait_cycles(3000);
    env.service();
    env.check(env.data_mem.bursts.size() == bursts, $sformatf(
              "%s: bursts issued while quiesced", what));
    for (int q = 0; q < 4; q++) env.expect_ring(q, "ULN_RING_SEQ", seq[q]);

    // a fetched job must have completed, an unfetched one must not have
    foreach (env.jobs[i]) begin
      uln_tb_job job = env.jobs[i];
      int since = (env.ring_seq[job.queue_id] - job.seq) & 'hFFFF;
      int unfetched = (env.ring_seq[job.queue_id] - int'(seq[job.queue_id][15:0])) & 'hFFFF;
      if (!job.posted) continue;
      if (since > unfetched) begin
        env.check(job.done, $sformatf(
                  "%s: %s was fetched but not completed while quiesced", what, job.name()));
      end else begin
        env.check(!job.done, $sformatf("%s: %s completed before it was fetched", what, job.name()));
      end
    end
  endtask

  task automatic test_quiesce_reset();
    uln_tb_vec vec = small_vector();
    uln_tb_vec long_vec = small_vector(1);
    env.data_mem.set_stress(70, 32);
    env.reset();
    env.start(vec, 8'h0F);
    for (int i = 0; i < 16; i++) env.post(make_job(i % 3 == 0 ? long_vec : vec, i % 4, "quiesce"));
    env.wait_cycles(1500);
    quiesce_and_check("first quiesce");

    env.write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
    env.drain(400_000, "resumed after quiesce");
    for (int i = 0; i < 12; i++) env.post(make_job(i % 2 == 0 ? long_vec : vec, i % 4, "quiesce"));
    env.wait_cycles(800);
    quiesce_and_check("quiesce before reset");

    env.reset();
    env.check_reset_values("after quiesce and reset");
    env.start(vec, 8'h01);
    env.post(make_job(long_vec, 0, "after reset"));
    env.drain(200_000, "after quiesce and reset");
  endtask

  // reset with bursts in flight on every channel
  task automatic reset_in_traffic(string what, bit in_write_burst);
    uln_tb_vec vec = small_vector();
    uln_tb_vec long_vec = largest_vector();
    longint unsigned start;
    int bursts;
    env.start(vec, 8'h0F);
    for (int i = 0; i < 12; i++) env.post(make_job(i % 2 ? long_vec : vec, i % 4, what));
    start = env.cycle();
    while (env.cycle() - start < 100_000) begin
      if (in_write_burst ? env.data_mem.write_in_burst :
          env.data_mem.open_reads() > 1 ||
          (env.data_mem.open_reads() > 0 && env.data_mem.open_writes() > 0))
        break;
      @(posedge env.axil.vif.clk);
    end
    env.check(env.cycle() - start < 100_000, $sformatf("%s: traffic for the reset never came", what
              ));
    $display("[%0d] %s: reset with %0d reads and %0d writes open, write burst half done %0d",
             env.cycle(), what, env.data_mem.open_reads(), env.data_mem.open_writes(),
             env.data_mem.write_in_burst);
    env.reset(3);
    env.check(env.data_mem.open_reads() == 0 && env.data_mem.open_writes() == 0,
              "memory model ports kept bursts through reset");
    env.check_reset_values({"after reset in ", what});
    bursts = env.data_mem.bursts.size();
    env.wait_cycles(500);
    env.check(env.data_mem.bursts.size() == bursts, $sformatf("%s: bursts after reset", what));
  endtask

  task automatic test_reset_traffic();
    uln_tb_vec vec = small_vector();
    uln_tb_vec long_vec = small_vector(1);
    env.data_mem.set_stress(60, 40);
    env.reset();
    reset_in_traffic("read traffic", 0);
    reset_in_traffic("a write burst", 1);
    env.start(vec, 8'h03);
    env.post(make_job(vec, 0, "after reset"));
    env.post(make_job(long_vec, 1, "after reset"));
    env.drain(200_000, "after reset in traffic");
  endtask

  // random initial state
  task automatic test_rand_init();
    uln_tb_vec vec = small_vector();
    env.reset();
    env.check_reset_values("from random initial state");
    env.start(vec, 8'h01);
    env.post(make_job(vec, 0, "from random initial state"));
    env.post(make_job(small_vector(1), 0, "from random initial state"));
    env.drain(200_000, "random initial state");
  endtask

  // selected jobs of a vector file; a repetition job is placed at several alignments
  task automatic test_vectors();
    string file;
    string select = "all";
    uln_tb_vec list[$];
    uln_tb_vec found[$];
    int copies = 1;
    int aligns[] = '{0, 1, 33, 63};
    if (!$value$plusargs("vectors=%s", file)) $fatal(1, "FAIL: +vectors=<file> missing");
    void'($value$plusargs("select=%s", select));
    void'($value$plusargs("copies=%d", copies));
    vectors(file, list);
    found.delete();
    foreach (list[i])
      if (selected(list[i], select) && (select == "all" || env.model_decides(list[i])))
        found.push_back(list[i]);
    if (found.size() == 0) $fatal(1, "FAIL: %s has no job for selection %s", file, select);
    $display("vectors: %0d jobs of %s selected by %s", found.size(), file, select);

    env.reset();
    env.start(found[0], 8'hFF);
    foreach (found[i]) begin
      for (int n = 0; n < copies; n++) begin
        uln_tb_job job = make_job(found[i], int'(found[i].get("queue")), select);
        if (copies > 1) job.in_align = aligns[n%aligns.size()];
        env.post(job);
      end
      if (i % 4 == 3) env.service();
    end
    env.drain(2_000_000, select);

    // input rate of the job with the most LLRs
    begin
      uln_tb_job largest;
      foreach (env.jobs[i]) begin
        if (env.jobs[i].in_region.reads != 0 &&
            (largest == null || env.jobs[i].in_bytes > largest.in_bytes))
          largest = env.jobs[i];
      end
      if (largest != null) begin
        longint unsigned span = largest.in_region.last_read - largest.in_region.first_read + 1;
        $display("vectors: largest input %0d LLRs (%s) read in %0d cycles, %.1f LLRs per cycle",
                 largest.in_bytes, largest.vec.source, span, real'(largest.in_bytes) / real'(span));
      end
    end
  endtask

  // cycles per block on the largest BG1 block
  task automatic test_throughput();
    uln_tb_vec list[$];
    bulk("throughput.vec", list);
    env.reset();
    env.start(list[0], 8'h01);
    measure_throughput(list[0], 0);
  endtask

  // with harq set, every job is a first transmission on a process of its own
  task automatic measure_throughput(uln_tb_vec vec, bit harq);
    uln_tb_job jobs[$];
    longint unsigned ends[$];
    int blocks = 8;
    longint unsigned span;
    real per_block;
    real bits_per_clock;
    real per_core;
    if (vec.zc != uln_tb_lifting_max() || vec.get(
            "bg2"
        ) != 0 || vec.get(
            "early_term"
        ) != 0 || vec.get(
            "max_iter"
        ) != 8)
      $fatal(1, "FAIL: throughput vector is not a BG1 block at the largest Zc and 8 iterations");

    set_enable(0);
    for (int i = 0; i < blocks; i++) begin
      jobs.push_back(harq ? harq_job(vec, 0, i, "throughput") : make_job(vec, 0, "throughput"));
      env.post(jobs[$], i == blocks - 1);
    end
    watch_cores();
    set_enable(1);
    env.drain(2_000_000, "throughput");
    stop_watch("throughput");
    foreach (jobs[i]) ends.push_back(env.record_response(cpl_slot(jobs[i]), jobs[i].post_cycle));
    ends.sort();

    // from the last core to finish its first block, so every core is busy across the span
    span = ends[blocks-1] - ends[env.cores-1];
    per_block = real'(span) / real'(blocks - env.cores);
    bits_per_clock = real'(vec.get("tbs")) / per_block;
    per_core = bits_per_clock / real'(env.cores);
    $display("throughput: %0d blocks of %0d bits, %0d cycles, %.1f cycles per block at the top",
             blocks - env.cores, vec.get("tbs"), span, per_block);
    $display(
        "throughput: %.1f cycles per block per core, %.3f information bits per clock per core (target 2.5)",
        per_block * env.cores, per_core);
    begin
      // layers the block activates, from the highest column its LLRs reach (RV 0, one block)
      longint reached = vec.get("g");
      longint top;
      int info = uln_tb_graph(0, "info");
      if (reached > vec.k_prime - 2 * vec.zc) reached += vec.filler();
      if (reached > vec.n_cb()) reached = vec.n_cb();
      top = (2 * vec.zc + reached - 1) / vec.zc;
      $display("throughput: the block reaches column %0d, so %0d of %0d layers are active", top,
               (top - info > 3 ? top - info : 3) + 1, uln_tb_graph(0, "rows"));
    end

    // each core from its own block starts, skipping its first block
    for (int k = 0; k < env.cores; k++) begin
      int  count = core_starts[k].size();
      real core_block;
      real core_bits;
      if (count < 3) begin
        env.fail($sformatf("throughput: core %0d started %0d blocks, too few to measure", k, count
                 ));
        continue;
      end
      core_block = real'(core_starts[k][count-1] - core_starts[k][0]) / real'(count - 1);
      core_bits  = real'(vec.get("tbs")) / core_block;
      $display(
          "throughput: core %0d, %0d blocks, %.1f cycles per block, %.3f information bits per clock",
          k, count, core_block, core_bits);
      env.check(
          core_bits >= 2.5, $sformatf(
          "throughput: core %0d reaches %.3f information bits per clock, target 2.5", k, core_bits
          ));
    end
    env.check(
        per_core >= 2.5, $sformatf(
        "throughput: %.3f information bits per clock per core at the top, target 2.5", per_core));
  endtask

  // kills of multi-block jobs with later jobs queued
  task automatic test_kill_multiblock();
    uln_tb_vec list[$];
    uln_tb_vec multi[$];
    uln_tb_vec victim_vec;
    uln_tb_job victim;
    uln_tb_err_rule rule;
    longint unsigned unit;
    longint unsigned e0;
    int outcome;
    bulk("multiblock.vec", list);
    usable(list, "multiblock", multi);
    if (multi.size() < 2) $fatal(1, "FAIL: multiblock.vec has fewer than two usable jobs");
    victim_vec = multi[0];
    foreach (multi[i]) if (multi[i].c >= 3) victim_vec = multi[i];

    env.data_mem.set_stress(80, 16);
    env.reset();
    env.start(victim_vec, 8'hFF);

    // read error inside block 1
    victim = make_job(victim_vec, 0, "LLR error in block 1");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
    victim.blocks_exact = 1;
    env.post(victim, 0);
    foreach (multi[i]) env.post(make_job(multi[i], 0, "behind a killed job"), 0);
    unit = victim_vec.get("qm") * victim_vec.get("layers");
    e0 = unit * ((victim_vec.get("g") / unit) / victim_vec.c);
    rule = env.data_mem.add_error(0, -1, victim.in_addr + e0 + 64, victim.in_addr + e0 + 65, 0, 1,
                                  2'b10);
    env.advance(0);
    env.drain(2_000_000, "read error in block 1");
    env.check(rule.hits == 1, "block 1 read error not injected");

    // payload write error while later blocks are in flight
    victim = make_job(victim_vec, 1, "payload write error");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_BUS_ERROR"));
    victim.blocks_exact = 1;
    env.post(victim, 0);
    foreach (multi[i]) env.post(make_job(multi[i], 1, "behind a write error"), 0);
    rule = env.data_mem.add_error(1, -1, victim.out_addr, victim.out_addr + 1, 0, 1, 2'b11);
    env.advance(1);
    env.drain(2_000_000, "payload write error");
    env.check(rule.hits == 1, "payload write error not injected");

    // abort in the middle of decoding
    victim = make_job(victim_vec, 2, "aborted in decode");
    victim.expect_kind = EXPECT_STATUS;
    victim.exp_status = int'(hdr("ULN_ST_ABORTED"));
    env.post(victim, 0);
    foreach (multi[i]) env.post(make_job(multi[i], 2, "behind an abort"), 0);
    env.advance(2);

    // block 0 is in hand and decoding, later blocks are still to come
    while (!env.byte_delivered(victim.in_addr + e0 - 1)) env.wait_cycles(2);
    env.wait_cycles(50);
    env.abort(2, victim.seq, outcome);
    env.check(outcome == int'(hdr("ULN_ABORT_KILLED")), $sformatf(
              "abort of a multi-block job: outcome %0d, killed expected", outcome));
    env.drain(2_000_000, "abort of a multi-block job");
  endtask
endclass
