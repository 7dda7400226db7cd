typedef class uln_tb_env;

class uln_tb_env_watch extends uln_tb_watch;
  uln_tb_env env;

  function new(uln_tb_env env);
    this.env = env;
  endfunction

  virtual function void response_done(uln_tb_mem mem, uln_tb_burst_t burst);
    env.response_done(mem, burst);
  endfunction

  virtual function void line_written(uln_tb_mem mem, longint unsigned line,
                                     bit [AXI_BYTES-1:0] strb);
    env.line_written(mem, line, strb);
  endfunction

  virtual function void queued_access(uln_tb_mem mem, uln_tb_region region, uln_tb_burst_t burst,
                                      bit shared);
    env.queued_access(mem, region, burst, shared);
  endfunction
endclass

class uln_tb_env;
  uln_tb_axil axil;
  uln_tb_mem data_mem;
  uln_tb_mem harq_mem;

  // build
  int lanes;
  int slots;
  bit encoder_en;
  bit harq_en;
  bit retry_en;
  int cores = DEC_CORES;

  int unsigned failures;
  string first_failure;

  // address space, placed across the 8 GB line to carry into the high address word
  longint unsigned heap = 64'h0001_FFFF_C000;
  localparam longint unsigned ADDR_SPACE = 64'd1 << AXI_ADDR_W;
  localparam longint unsigned ANYWHERE = '1;
  uln_tb_region unused_region;

  // rings as software sees them
  longint unsigned ring_base[NUM_QUEUES];
  int ring_size[NUM_QUEUES];
  int ring_prod[NUM_QUEUES];
  int ring_cons[NUM_QUEUES];
  int ring_seq[NUM_QUEUES];
  longint unsigned cpl_base;
  int cpl_size;
  int cpl_cons;
  bit hold_cons;
  longint unsigned harq_stride;
  longint unsigned harq_base;
  int harq_format;
  uln_tb_vec offsets_from;
  uln_tb_region cpl_region;
  uln_tb_region ring_region[NUM_QUEUES];

  uln_tb_job jobs[$];
  uln_tb_job pending[int];

  // HARQ jobs with soft blocks, before their descriptor fetch and then per process in fetch order
  uln_tb_job harq_unfetched[$];
  uln_tb_job harq_holders[int][$];
  int unsigned records;
  int unsigned poll_gap = 40;

  function new(uln_tb_axil axil, int lanes, int slots, bit encoder_en, bit harq_en, bit retry_en);
    code_sizes_load();

    this.axil = axil;
    this.lanes = lanes;
    this.slots = slots;
    this.encoder_en = encoder_en;
    this.harq_en = harq_en;
    this.retry_en = retry_en;
    void'($value$plusargs("cores=%d", cores));
    data_mem = memory("data");
    harq_mem = memory("harq");
    begin
      uln_tb_env_watch watch = new(this);
      data_mem.watch = watch;
      harq_mem.watch = watch;
    end
    unused_region = data_mem.add_region("unused address", alloc(256, 0), 256, 0, 1);
    check_layouts();
  endfunction

  // the register header and the shared package must describe the same descriptor and record
  function void check_layouts();
    byte unsigned bytes[64];
    byte unsigned record[32];
    bit [DESC_BYTES*8-1:0] flat;
    bit [CPL_BYTES*8-1:0] flat_record;
    uln_desc_t desc;
    uln_cpl_t cpl;

    uln_tb_desc_clear();
    set_field("opcode", 2);
    set_field("bg2", 1);
    set_field("rv", 3);
    set_field("qm", 6);
    set_field("layers", 3);
    set_field("early_term", 1);
    set_field("csi", 1);
    set_field("harq_first", 1);
    set_field("offset_override", 1);
    set_field("lbrm", 1);
    set_field("tag", 32'hA1B2_C3D4);
    set_field("tbs", 123_456);
    set_field("g", 654_321);
    set_field("max_iter", 45);
    set_field("offset", 19);
    set_field("retry_offset", 11);
    set_field("scale", 12'hABC);
    set_field("harq_pid", 16'hBEEF);
    set_field("tbs_lbrm", 777_777);
    set_field("in_addr", 64'h0000_1234_5678_9ABC);
    set_field("out_addr", 64'h0000_0FED_CBA9_8765);
    set_field("csi_addr", 64'h0000_0102_0304_0506);
    set_field("report_addr", 64'h0000_A0B0_C0D0_E0F0);
    uln_tb_desc_bytes(bytes);
    foreach (bytes[i]) flat[8*i+:8] = bytes[i];
    desc = uln_desc_t'(flat);
    if (desc.opcode != 2 || !desc.bg2 || desc.rv != 3 || desc.qm != 6 || desc.layers_minus1 != 2 ||
        !desc.early_term_en || desc.retry_en || !desc.csi_en || desc.harq_en || !desc.harq_first ||
        desc.report_en || !desc.offset_override || desc.retry_offset_override || !desc.lbrm_en ||
        desc.tag != 32'hA1B2_C3D4 || desc.tbs != 123_456 || desc.g != 654_321 ||
        desc.max_iter != 45 || desc.offset != 19 || desc.retry_offset != 11 ||
        desc.scale != 12'hABC || desc.harq_pid != 16'hBEEF || desc.tbs_lbrm != 777_777 ||
        desc.in_addr != 64'h0000_1234_5678_9ABC || desc.out_addr != 64'h0000_0FED_CBA9_8765 ||
        desc.csi_addr != 64'h0000_0102_0304_0506 || desc.report_addr != 64'h0000_A0B0_C0D0_E0F0)
      fail("descriptor packed through the register header differs from uln_desc_t");

    cpl = '0;
    cpl.tag = 32'h1357_9BDF;
    cpl.queue_id = 5;
    cpl.status = 8'h21;
    cpl.ring_index = 16'h0ABC;
    cpl.seq = 16'hFEDC;
    cpl.blocks = 8'd77;
    cpl.blocks_failed = 8'd33;
    cpl.tb_crc_ok = 1;
    cpl.retry_used = 1;
    cpl.iter_max = 8'd61;
    cpl.iter_total = 32'd98_765;
    cpl.cycles = 32'd4321;
    flat_record = cpl;
    foreach (record[i]) record[i] = flat_record[8*i+:8];
    if (uln_tb_cpl_field(
            record, "tag"
        ) != 32'h1357_9BDF || uln_tb_cpl_field(
            record, "queue"
        ) != 5 || uln_tb_cpl_field(
            record, "status"
        ) != 8'h21 || uln_tb_cpl_field(
            record, "ring_index"
        ) != 16'h0ABC || uln_tb_cpl_field(
            record, "seq"
        ) != 16'hFEDC || uln_tb_cpl_field(
            record, "blocks"
        ) != 77 || uln_tb_cpl_field(
            record, "blocks_failed"
        ) != 33 || uln_tb_cpl_field(
            record, "tb_crc_ok"
        ) != 1 || uln_tb_cpl_field(
            record, "harq_invalid"
        ) != 0 || uln_tb_cpl_field(
            record, "retry_used"
        ) != 1 || uln_tb_cpl_field(
            record, "iter_max"
        ) != 61 || uln_tb_cpl_field(
            record, "iter_total"
        ) != 98_765 || uln_tb_cpl_field(
            record, "cycles"
        ) != 4321)
      fail("completion record unpacked through the register header differs from uln_cpl_t");
  endfunction

  // results
  function void fail(string text);
    if (failures == 0) first_failure = text;
    failures++;
    if (failures <= 30) $display("[%0d] ERROR: %s", cycle(), text);
  endfunction

  function void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  function longint unsigned cycle();
    return data_mem.cycle;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge axil.vif.clk);
  endtask

  // registers
  // a write of HARQ_FORMAT by name also updates the value the environment keeps
  task automatic write_reg(string name, bit [31:0] value, bit [3:0] strb = 4'hF);
    axil.write(16'(hdr(name)), value, strb);
    if (name == "ULN_REG_HARQ_FORMAT" && strb[0] && (value & hdr("ULN_HARQ_FORMAT_MASK")) != 3)
      harq_format = int'(value & hdr("ULN_HARQ_FORMAT_MASK"));
  endtask

  task automatic read_reg(string name, output bit [31:0] value);
    axil.read(16'(hdr(name)), value);
  endtask

  task automatic write_ring(int ring, string field, bit [31:0] value);
    axil.write(16'(uln_tb_ring_reg(ring, hdr(field))), value);
  endtask

  task automatic read_ring(int ring, string field, output bit [31:0] value);
    axil.read(16'(uln_tb_ring_reg(ring, hdr(field))), value);
  endtask

  task automatic expect_addr(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    axil.read(addr, value);
    if ((value & mask) != (expected & mask)) begin
      fail($sformatf(
           "%s at 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
           what,
           addr,
           value,
           expected,
           mask
           ));
    end
  endtask

  task automatic expect_reg(string name, bit [31:0] expected, bit [31:0] mask = '1);
    expect_addr(16'(hdr(name)), expected, mask, name);
  endtask

  task automatic expect_ring(int ring, string field, bit [31:0] expected, bit [31:0] mask = '1);
    expect_addr(16'(uln_tb_ring_reg(ring, hdr(field))), expected, mask, $sformatf(
                "ring %0d %s", ring, field));
  endtask

  task automatic wait_reg(string name, bit [31:0] mask, bit [31:0] value, int unsigned timeout,
                          string what);
    bit [31:0] current;
    longint unsigned start = cycle();
    forever begin
      read_reg(name, current);
      if ((current & mask) == value) return;
      if (cycle() - start > timeout) begin
        fail($sformatf("%s: %s stayed 0x%08h for %0d cycles", what, name, current, timeout));
        return;
      end
      wait_cycles(poll_gap);
    end
  endtask

  function bit [31:0] capability();
    return 32'(lanes) & hdr("ULN_CAP_LANES_MASK") | (encoder_en ? hdr("ULN_CAP_ENCODER") : 0) |
        (harq_en ? hdr("ULN_CAP_HARQ") | hdr("ULN_CAP_COMPAND") : 0) |
        (retry_en ? hdr("ULN_CAP_RETRY") : 0) | (32'(slots) << hdr("ULN_CAP_SLOTS_SHIFT")) |
        (32'(cores) << hdr("ULN_CAP_CORES_SHIFT"));
  endfunction

  // every register against its reset value
  task automatic check_reset_values(string when, bit skip_irq_enable = 0);
    $display("[%0d] reset values %s", cycle(), when);
    expect_reg("ULN_REG_VERSION", hdr("ULN_VERSION_VALUE"));
    expect_reg("ULN_REG_CAPABILITY", capability());
    expect_reg("ULN_REG_CONTROL", 0);
    expect_reg("ULN_REG_STATUS", hdr("ULN_STATUS_RESET"));
    expect_reg("ULN_REG_GLOBAL_ERROR", 0);
    expect_reg("ULN_REG_ARB_MODE", 0);
    expect_reg("ULN_REG_ARB_WEIGHT_LO", hdr("ULN_ARB_WEIGHT_RESET"));
    expect_reg("ULN_REG_ARB_WEIGHT_HI", hdr("ULN_ARB_WEIGHT_RESET"));
    expect_reg("ULN_REG_OFFSET_BG1", hdr("ULN_OFFSET_BG1_RESET"));
    expect_reg("ULN_REG_OFFSET_BG2", hdr("ULN_OFFSET_BG2_RESET"));
    expect_reg("ULN_REG_ABORT_STATUS", 0);
    expect_reg("ULN_REG_IRQ_STATUS", 0);
    if (!skip_irq_enable) expect_reg("ULN_REG_IRQ_ENABLE", 0);
    expect_reg("ULN_REG_COAL_COUNT", hdr("ULN_COAL_COUNT_RESET"));
    expect_reg("ULN_REG_COAL_TIMER", 0);
    expect_reg("ULN_REG_IRQ_PENDING", 0);
    expect_reg("ULN_REG_HARQ_BASE_LO", 0);
    expect_reg("ULN_REG_HARQ_BASE_HI", 0);
    expect_reg("ULN_REG_HARQ_STRIDE", 0);
    expect_reg("ULN_REG_HARQ_INV_STATUS", 0);
    expect_reg("ULN_REG_HARQ_FORMAT", 0);
    for (int i = 0; i < int'(hdr("ULN_HARQ_INV_ENTRIES")); i++) begin
      expect_addr(16'(uln_tb_harq_inv_entry_reg(i)), 0, '1, $sformatf("HARQ_INV_ENTRY %0d", i));
    end
    for (int i = 0; i < int'(hdr("ULN_PENDING_ABORTS")); i++) begin
      expect_addr(16'(uln_tb_pending_abort_reg(i)), 0, '1, $sformatf("PENDING_ABORT %0d", i));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      foreach (ring_fields[i]) expect_ring(q, ring_fields[i], 0);
    end
    expect_reg("ULN_REG_CPL_BASE_LO", 0);
    expect_reg("ULN_REG_CPL_BASE_HI", 0);
    expect_reg("ULN_REG_CPL_SIZE", 0);
    expect_reg("ULN_REG_CPL_PROD", 0);
    expect_reg("ULN_REG_CPL_CONS", 0);
    expect_reg("ULN_REG_CPL_CTRL", 0);
    check(axil.vif.irq == 0, "irq asserted after reset");
  endtask

  // reset with a read of VERSION and a write of IRQ_ENABLE in the first cycle after it
  // jobs in flight are forgotten once the memory model has taken the reset, because bursts
  // handed over at the edge before it are still legal
  task automatic reset(int unsigned cycles = 8);
    bit [31:0] version;
    fork
      axil.reset(cycles, 16'(hdr("ULN_REG_VERSION")), version, 16'(hdr("ULN_REG_IRQ_ENABLE")), hdr(
                 "ULN_IRQ_ERROR"));
      begin
        repeat (2) @(posedge axil.vif.clk);
        forget_jobs();
      end
    join
    harq_format = 0;
    check(version == hdr("ULN_VERSION_VALUE"), $sformatf(
          "read in the first cycle after reset returned 0x%08h", version));
    expect_reg("ULN_REG_IRQ_ENABLE", hdr("ULN_IRQ_ERROR"));
    write_reg("ULN_REG_IRQ_ENABLE", 0);
  endtask

  // jobs still in the scoreboard are lost with a reset, and their buffers must stay untouched
  function void forget_jobs();
    foreach (pending[key]) seal(pending[key]);
    pending.delete();
    harq_unfetched.delete();
    harq_holders.delete();
    hold_cons = 0;
  endfunction

  // a job software gives up on, for example by disabling its ring
  function void drop_job(uln_tb_job job);
    pending.delete(key(job.queue_id, job.seq));
    seal(job);
  endfunction

  // software's view after CTRL.ENABLE went from 0 to 1 with PROD at zero
  function void restart_ring(int ring);
    ring_prod[ring] = 0;
    ring_cons[ring] = 0;
    ring_seq[ring]  = 0;
  endfunction

  // memory
  function longint unsigned alloc(longint unsigned bytes, int offset = -1);
    longint unsigned start = ((heap + 63) & ~64'd63) + 128;
    if (offset < 0) offset = $urandom % 64;
    heap = start + longint'(offset) + bytes;
    return start + longint'(offset);
  endfunction

  function longint unsigned alloc_aligned(longint unsigned bytes, longint unsigned align);
    longint unsigned start = ((heap + align - 1) / align) * align + align;
    heap = start + bytes;
    return start;
  endfunction

  // A placement past the 48-bit space stops the test, because the design's address would wrap
  // where the testbench's does not.
  function void check_space(longint unsigned base, longint unsigned bytes, string what,
                            longint unsigned align = 1);
    if (base >= ADDR_SPACE || bytes > ADDR_SPACE - base)
      $fatal(1, "FAIL: %s at 0x%0h, %0d bytes, leaves the 48-bit address space", what, base, bytes);
    if (base % align != 0) $fatal(1, "FAIL: %s base 0x%0h is not aligned", what, base);
  endfunction

  // a buffer of a job at the address the test placed it, or from the heap
  function longint unsigned job_buffer(uln_tb_job job, string kind, longint unsigned bytes,
                                       int align = -1);
    longint unsigned addr = job.placed.exists(kind) ? job.placed[kind] : alloc(bytes, align);
    check_space(addr, bytes, {job.name(), " ", kind});
    return addr;
  endfunction

  // rings
  task automatic setup_cpl(int size, longint unsigned base = ANYWHERE);
    cpl_size = size;
    cpl_base = base == ANYWHERE ? alloc_aligned(32 * size, 32) : base;
    check_space(cpl_base, 32 * size, "completion ring", 32);
    cpl_cons = 0;
    if (cpl_region != null) seal_region(cpl_region);
    cpl_region = data_mem.add_region("completion ring", cpl_base, 32 * size, 1);
    write_reg("ULN_REG_CPL_BASE_LO", cpl_base[31:0]);
    write_reg("ULN_REG_CPL_BASE_HI", 32'(cpl_base[47:32]));
    write_reg("ULN_REG_CPL_SIZE", size);
    write_reg("ULN_REG_CPL_CONS", 0);
    write_reg("ULN_REG_CPL_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
  endtask

  task automatic setup_ring(int ring, int size, longint unsigned base = ANYWHERE);
    ring_size[ring] = size;
    ring_base[ring] = base == ANYWHERE ? alloc_aligned(64 * size, 64) : base;
    check_space(ring_base[ring], 64 * size, $sformatf("ring %0d", ring), 64);
    ring_prod[ring] = 0;
    ring_cons[ring] = 0;
    ring_seq[ring]  = 0;
    if (ring_region[ring] != null) seal_region(ring_region[ring]);
    ring_region[ring] =
        data_mem.add_region($sformatf("ring %0d", ring), ring_base[ring], 64 * size, 0);
    write_ring(ring, "ULN_RING_CTRL", 0);
    write_ring(ring, "ULN_RING_PROD", 0);
    write_ring(ring, "ULN_RING_BASE_LO", ring_base[ring][31:0]);
    write_ring(ring, "ULN_RING_BASE_HI", 32'(ring_base[ring][47:32]));
    write_ring(ring, "ULN_RING_SIZE", size);
    write_ring(ring, "ULN_RING_CTRL", hdr("ULN_RING_CTRL_ENABLE"));
  endtask

  task automatic set_offsets(uln_tb_vec vec);
    offsets_from = vec;
    write_reg("ULN_REG_OFFSET_BG1",
              32'(vec.defaults["offset_bg1"]) | 32'(vec.defaults["retry_offset_bg1"]) << hdr(
              "ULN_OFFSET_RETRY_SHIFT"));
    write_reg("ULN_REG_OFFSET_BG2",
              32'(vec.defaults["offset_bg2"]) | 32'(vec.defaults["retry_offset_bg2"]) << hdr(
              "ULN_OFFSET_RETRY_SHIFT"));
  endtask

  task automatic start(uln_tb_vec defaults, bit [7:0] queues = 8'hFF, int ring_entries = 32,
                       int cpl_entries = 64, bit enable = 1);
    set_offsets(defaults);
    setup_cpl(cpl_entries);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queues[q]) setup_ring(q, ring_entries);
    end
    if (harq_en) setup_harq();
    if (enable) write_reg("ULN_REG_CONTROL", hdr("ULN_CONTROL_ENABLE"));
  endtask

  // the base sits below the 4 GB line and the stride is no power of two, so process addresses
  // carry into the high word
  task automatic setup_harq(longint unsigned base = 64'h0000_0000_FFF8_0000,
                            longint unsigned stride = 64'h0000_0000_0001_A9C0);
    check_space(base, 64, "HARQ base");
    if (base % 64 != 0 || stride % 64 != 0 || stride >> 32 != 0)
      $fatal(1, "FAIL: HARQ base 0x%0h or stride 0x%0h does not fit its registers", base, stride);
    harq_base = base;
    harq_stride = stride;
    harq_mem.confined = 1;
    write_reg("ULN_REG_HARQ_BASE_LO", base[31:0]);
    write_reg("ULN_REG_HARQ_BASE_HI", 32'(base[47:32]));
    write_reg("ULN_REG_HARQ_STRIDE", stride[31:0]);
  endtask

  // a forced write goes out as it is, whatever is in flight
  task automatic write_harq_format(bit [31:0] value, bit [3:0] strb = 4'hF);
    write_reg("ULN_REG_HARQ_FORMAT", value, strb);
  endtask

  function bit harq_pending();
    foreach (pending[k]) if (pending[k].value("harq") != 0) return 1;
    return 0;
  endfunction

  // software may change the format only while no HARQ job is pending or in a slot
  task automatic set_harq_format(int format, longint unsigned timeout = 2_000_000);
    longint unsigned start = cycle();
    if (format == harq_format) return;
    while (harq_pending()) begin
      service();
      if (!harq_pending()) break;
      if (cycle() - start > timeout) begin
        fail($sformatf(
             "HARQ jobs still pending after %0d cycles, HARQ_FORMAT stays %0d", timeout, harq_format
             ));
        return;
      end
      wait_cycles(poll_gap);
    end
    $display("[%0d] HARQ_FORMAT %0d -> %0d", cycle(), harq_format, format);
    write_harq_format(32'(format));
  endtask

  function longint unsigned process_addr(int pid);
    return harq_base + longint'(pid) * harq_stride;
  endfunction

  // The model reads a byte that no job has written as 0, so the rest of the process is cleared.
  function void preload_harq(int pid, const ref byte unsigned image[]);
    longint unsigned base = process_addr(pid);
    if (image.size() > harq_stride)
      $fatal(
          1,
          "FAIL: a preload of %0d bytes for process %0d exceeds HARQ_STRIDE %0d",
          image.size(),
          pid,
          harq_stride
      );
    for (longint unsigned i = 0; i < harq_stride; i++) begin
      harq_mem.write_byte(base + i, i < image.size() ? image[i] : 8'h00);
    end
  endfunction

  task automatic wait_process_free(int pid, longint unsigned timeout = 2_000_000);
    longint unsigned start = cycle();
    forever begin
      bit busy = 0;
      foreach (pending[k]) begin
        if (pending[k].value("harq") != 0 && pending[k].value("harq_pid") == pid) busy = 1;
      end
      if (!busy) return;
      if (cycle() - start > timeout) begin
        fail($sformatf("process %0d still held after %0d cycles", pid, timeout));
        return;
      end
      service();
      wait_cycles(poll_gap);
    end
  endtask

  // soft-buffer blocks of a HARQ job, the only lines the HARQ master may reach while it runs
  function void add_harq_regions(uln_tb_job job);
    job.harq_addr = process_addr(int'(job.value("harq_pid")));
    job.harq_process = int'(job.value("harq_pid"));
    if (job.no_data || !harq_en) return;
    check_space(job.harq_addr, longint'(job.vec.c) * job.soft_stride(), $sformatf(
                "%s soft buffer", job.name()));
    for (int r = 0; r < job.vec.c; r++) begin
      job.harq_regions.push_back(harq_mem.add_region(
                                 $sformatf(
                                     "%s soft block %0d", job.name(), r
                                 ),
                                 job.harq_addr + longint'(r) * job.soft_stride(),
                                 job.block_bytes(),
                                 1
                                 ));
    end
  endfunction

  // status a job must end with in this build, or -1 when the model decides
  function int build_status(uln_tb_job job);
    longint op = job.value("op");
    longint tbs = job.value("tbs");
    longint qm = job.value("qm");
    longint layers = job.value("layers");
    longint g = job.value("g");
    int bg2 = int'(job.value("bg2"));
    longint c;
    longint unit;
    longint e_max;
    if (op != 1 && op != 2) return int'(hdr("ULN_ST_DESC_ERROR"));
    if ((op == 2 && !encoder_en) || (job.value(
            "harq"
        ) != 0 && !harq_en) || (job.value(
            "retry"
        ) != 0 && !retry_en))
      return int'(hdr("ULN_ST_UNSUPPORTED"));
    if (tbs == 0 || tbs % 8 != 0) return int'(hdr("ULN_ST_DESC_ERROR"));
    c = uln_tb_segment(tbs, bg2, "c");
    if (c > MAX_BLOCKS) return int'(hdr("ULN_ST_DESC_ERROR"));
    if (!(qm inside {1, 2, 4, 6, 8})) return int'(hdr("ULN_ST_DESC_ERROR"));
    if (job.value("max_iter") == 0) return int'(hdr("ULN_ST_DESC_ERROR"));
    unit = qm * layers;
    if (g == 0 || g % unit != 0) return int'(hdr("ULN_ST_DESC_ERROR"));
    e_max = unit * ((g / unit + c - 1) / c);
    if (e_max >= (64'd1 << 20)) return int'(hdr("ULN_ST_DESC_ERROR"));
    if (uln_tb_segment(tbs, bg2, "zc") > lanes) return int'(hdr("ULN_ST_DESC_ERROR"));
    if (job.value("lbrm") != 0 && job.value("tbs_lbrm") == 0) return int'(hdr("ULN_ST_DESC_ERROR"));
    if (g / unit < c) return int'(hdr("ULN_ST_DESC_ERROR"));
    begin
      longint zc = uln_tb_segment(tbs, bg2, "zc");
      longint ncb = uln_tb_segment(tbs, bg2, "n");
      if (job.value("lbrm") != 0 && 3 * job.value("tbs_lbrm") / (2 * c) < ncb)
        ncb = 3 * job.value("tbs_lbrm") / (2 * c);
      if (ncb <= uln_tb_segment(tbs, bg2, "k") - 2 * zc) return int'(hdr("ULN_ST_DESC_ERROR"));
    end
    if (job.value("harq") != 0 && c * job.soft_stride() > harq_stride)
      return int'(hdr("ULN_ST_DESC_ERROR"));
    return -1;
  endfunction

  // whether a payload of tbs bits needs a lifting size above the lanes of this build
  function bit beyond_lanes(longint tbs, longint bg2);
    return uln_tb_segment(tbs, int'(bg2), "zc") > lanes;
  endfunction

  function bit model_decides(uln_tb_vec vec);
    uln_tb_job job = new(vec);
    return build_status(job) < 0;
  endfunction

  function int key(int ring, int seq);
    return ring << 16 | (seq & 'hFFFF);
  endfunction

  // place buffers, write the descriptor and optionally advance PROD
  task automatic post(uln_tb_job job, bit advance = 1);
    int q = job.queue_id;
    byte unsigned desc[64];
    int status;

    if (job.expect_kind == EXPECT_MODEL) begin
      status = build_status(job);
      if (status >= 0) begin
        job.expect_kind = EXPECT_STATUS;
        job.exp_status = status;
        job.no_data = 1;
      end
    end
    foreach (job.vec.defaults[name]) begin
      if (offsets_from == null || job.vec.defaults[name] != offsets_from.defaults[name])
        $fatal(
            1,
            "FAIL: %s was made with %s %0d, the registers hold another value",
            job.name(),
            name,
            job.vec.defaults[name]
        );
    end
    if (harq_en && job.harq_job()) begin
      set_harq_format(job.harq_format());
      if (job.vec.harq_preload.size() != 0 && !job.no_data) begin
        wait_process_free(int'(job.value("harq_pid")));
        preload_harq(int'(job.value("harq_pid")), job.vec.harq_preload);
      end
    end
    wait_ring_room(q);

    // buffers
    if (job.in_data.size() == 0) job.in_data = job.vec.llr;
    job.in_bytes = job.in_data.size();
    job.in_addr  = job_buffer(job, "in", job.in_bytes, job.in_align);
    data_mem.write_bytes(job.in_addr, job.in_data);
    job.in_region =
        data_mem.add_region({job.name(), " input"}, job.in_addr, job.in_bytes, 0, job.no_data);
    if (job.value("op") == 2) job.out_bytes = int'((job.value("g") + 7) / 8);
    else job.out_bytes = int'(job.vec.get("tbs") / 8);
    job.out_addr = job_buffer(job, "out", job.out_bytes, job.out_align);
    job.out_region = data_mem.add_region({job.name(), " output"}, job.out_addr, job.out_bytes,
                                         !job.no_data, job.no_data);
    if (job.value("csi") != 0) begin
      job.csi_bytes = job.vec.csi.size();
      job.csi_addr  = job_buffer(job, "csi", job.csi_bytes);
      data_mem.write_bytes(job.csi_addr, job.vec.csi);
      job.csi_region =
          data_mem.add_region({job.name(), " csi"}, job.csi_addr, job.csi_bytes, 0, job.no_data);
    end else begin
      job.csi_addr = unused_region.lo;
    end
    // an encode job writes no reports, so its REPORT bit leaves the address on the guarded region
    if (job.value("report") != 0 && job.value("op") != 2) begin
      job.report_bytes = 4 * job.vec.c;
      job.report_addr = job_buffer(job, "report", job.report_bytes);
      job.report_region = data_mem.add_region({job.name(), " reports"}, job.report_addr,
                                              job.report_bytes, !job.no_data, job.no_data);
    end else begin
      job.report_addr = unused_region.lo + 64;
    end
    if (job.value("harq") != 0) add_harq_regions(job);

    // descriptor
    uln_tb_desc_clear();
    set_field("opcode", job.value("op"));
    foreach (desc_keys[i]) set_field(desc_keys[i], job.value(desc_keys[i]));
    set_field("in_addr", longint'(job.in_addr));
    set_field("out_addr", longint'(job.out_addr));
    set_field("csi_addr", longint'(job.csi_addr));
    set_field("report_addr", longint'(job.report_addr));
    if (job.noise) uln_tb_desc_noise(job.noise_seed, int'(AXI_ADDR_W));
    uln_tb_desc_bytes(desc);
    foreach (desc[i]) data_mem.write_byte(ring_base[q] + 64 * ring_prod[q] + i, desc[i]);

    job.ring_index = ring_prod[q];
    job.desc_addr  = ring_base[q] + 64 * ring_prod[q];
    if (job.harq_regions.size() != 0) begin
      foreach (job.harq_regions[i]) job.harq_regions[i].dormant = 1;
      harq_unfetched.push_back(job);
    end
    job.seq = ring_seq[q];
    ring_seq[q] = (ring_seq[q] + 1) & 'hFFFF;
    ring_prod[q] = (ring_prod[q] + 1) % ring_size[q];
    job.posted = 1;
    job.post_cycle = cycle();
    jobs.push_back(job);
    pending[key(q, job.seq)] = job;
    if (advance) write_ring(q, "ULN_RING_PROD", ring_prod[q]);
  endtask

  task automatic advance(int ring);
    write_ring(ring, "ULN_RING_PROD", ring_prod[ring]);
  endtask

  function void set_field(string name, longint value);
    int result = uln_tb_desc_set(name, value);
    if (result != 0)
      $fatal(1, "FAIL: descriptor field %s cannot hold %0d (%0d)", name, value, result);
  endfunction

  task automatic wait_ring_room(int ring);
    bit [31:0] value;
    while ((ring_prod[ring] + 1) % ring_size[ring] == ring_cons[ring]) begin
      read_ring(ring, "ULN_RING_CONS", value);
      ring_cons[ring] = int'(value[15:0]);
      if ((ring_prod[ring] + 1) % ring_size[ring] == ring_cons[ring]) begin
        service();
        wait_cycles(poll_gap);
      end
    end
  endtask

  // completions
  task automatic service();
    bit [31:0] value;
    int prod;
    int taken = 0;
    read_reg("ULN_REG_CPL_PROD", value);
    prod = int'(value[15:0]);
    if (prod >= cpl_size) begin
      fail($sformatf("CPL_PROD %0d is outside a ring of %0d", prod, cpl_size));
      return;
    end
    while (cpl_cons != prod) begin
      byte unsigned record[32];
      read_record(cpl_cons, record);
      take_record(record, cpl_cons);
      cpl_cons = (cpl_cons + 1) % cpl_size;
      taken++;
    end
    if (taken != 0 && !hold_cons) write_reg("ULN_REG_CPL_CONS", cpl_cons);
  endtask

  function void read_record(int index, output byte unsigned record[32]);
    foreach (record[i]) record[i] = data_mem.read_byte(cpl_base + 32 * index + i);
  endfunction

  function void take_record(byte unsigned record[32], int index);
    int q = int'(uln_tb_cpl_field(record, "queue"));
    int seq = int'(uln_tb_cpl_field(record, "seq"));
    uln_tb_job job;
    records++;
    if (!pending.exists(key(q, seq))) begin
      fail($sformatf(
           "completion %0d names queue %0d seq %0d, which is not outstanding (status 0x%02h)",
           index,
           q,
           seq,
           uln_tb_cpl_field(
               record, "status"
           )
           ));
      return;
    end
    job = pending[key(q, seq)];
    pending.delete(key(q, seq));
    close_job(job, record, index);
  endfunction

  // a job ends with its record: checked against the model, then sealed
  function void close_job(uln_tb_job job, byte unsigned record[32], int index);
    job.record = record;
    job.cpl_index = index;
    job.done = 1;
    job.done_cycle = cycle();
    job.status = int'(uln_tb_cpl_field(record, "status"));
    check_job(job);
    seal(job);
  endfunction

  // HARQ ownership at the ports. A job holds its process from dispatch to the issue of its
  // record, and neither point is visible. Dispatch comes after the descriptor's read response.
  // The issue comes after the last response of any burst of the job and before the record's
  // address is first presented on the data master. A job waiting behind a holder therefore
  // has its accesses judged when the holder's record arrives: one no later than the holder's
  // last response is a violation unless the holder's blocks cover the same lines, and one
  // between that response and the record's address is counted as inside the window the ports
  // cannot resolve.
  int unsigned harq_window_touches;

  function void response_done(uln_tb_mem mem, uln_tb_burst_t burst);
    longint unsigned first = burst.addr >> 6;
    longint unsigned last = first + burst.beats - 1;
    uln_tb_job fetched[$];
    note_job_response(mem, burst, first, last);
    if (mem != data_mem || burst.write || burst.id != 0 || burst.resp != 2'b00) return;
    foreach (harq_unfetched[i]) begin
      longint unsigned line = harq_unfetched[i].desc_addr >> 6;
      if (line >= first && line <= last) fetched.push_back(harq_unfetched[i]);
    end
    foreach (fetched[i]) begin
      uln_tb_job job = fetched[i];
      int process = job.harq_process;
      foreach (harq_unfetched[k]) begin
        if (harq_unfetched[k] == job) begin
          harq_unfetched.delete(k);
          break;
        end
      end
      job.last_response = burst.cycle;
      harq_holders[process].push_back(job);
      if (harq_holders[process].size() == 1) wake_process(job);
      else foreach (job.harq_regions[r]) job.harq_regions[r].queued = 1;
    end
  endfunction

  // latest response of a burst on a fetched HARQ job's buffers. Soft-buffer responses are
  // credited to the holder only while no job waits behind it, because the jobs of one process
  // share those lines.
  function void note_job_response(uln_tb_mem mem, uln_tb_burst_t burst, longint unsigned first,
                                  longint unsigned last);
    foreach (harq_holders[pid]) begin
      bit shared = harq_holders[pid].size() > 1;
      foreach (harq_holders[pid][i]) begin
        uln_tb_job job = harq_holders[pid][i];
        uln_tb_region regions[$];
        if (mem == data_mem) begin
          regions = '{job.in_region, job.out_region, job.csi_region, job.report_region};
        end else begin
          if (i != 0 || shared) continue;
          regions = job.harq_regions;
        end
        foreach (regions[r]) begin
          if (regions[r] != null && regions[r].overlaps_lines(first, last)) begin
            job.last_response = burst.cycle;
            break;
          end
        end
      end
    end
  endfunction

  function bit owns_region(uln_tb_job job, uln_tb_region region);
    foreach (job.harq_regions[r]) if (job.harq_regions[r] == region) return 1;
    return 0;
  endfunction

  function void queued_access(uln_tb_mem mem, uln_tb_region region, uln_tb_burst_t burst,
                              bit shared);
    foreach (harq_holders[pid]) begin
      foreach (harq_holders[pid][i]) begin
        uln_tb_job job = harq_holders[pid][i];
        if (!owns_region(job, region)) continue;
        if (shared) begin
          if (job.shared_touches.size() == 0 || job.shared_touches[$] != burst.cycle)
            job.shared_touches.push_back(burst.cycle);
        end else if (job.queued_touches.size() == 0 || job.queued_touches[$] != burst.cycle) begin
          job.queued_touches.push_back(burst.cycle);
        end
        return;
      end
    end
    mem.violation($sformatf(
                  "%s burst id %0d at 0x%0h reaches %s, whose job is not waiting",
                  burst.write ? "write" : "read",
                  burst.id,
                  burst.addr,
                  region.name
                  ));
  endfunction

  function void line_written(uln_tb_mem mem, longint unsigned line, bit [AXI_BYTES-1:0] strb);
    if (mem != data_mem || cpl_size == 0) return;
    for (int half = 0; half < 2; half++) begin
      longint unsigned addr = (line << 6) + 32 * half;
      byte unsigned record[32];
      int id;
      if (addr < cpl_base || addr >= cpl_base + 32 * cpl_size || strb[32*half+:32] == 0) continue;
      foreach (record[i]) record[i] = data_mem.read_byte(addr + i);
      id = key(int'(uln_tb_cpl_field(record, "queue")), int'(uln_tb_cpl_field(record, "seq")));
      if (!pending.exists(id)) continue;
      pending[id].record_request = record_request(line);
      release_process(pending[id]);
    end
  endfunction

  // first cycle the address of the completion write to this line was presented
  function longint unsigned record_request(longint unsigned line);
    for (int i = data_mem.requests.size() - 1; i >= 0; i--) begin
      uln_tb_burst_t request = data_mem.requests[i];
      if (request.write && request.id == 7 && request.addr >> 6 == line) return request.cycle;
    end
    fail($sformatf("no address request seen for the completion write to 0x%0h", line << 6));
    return cycle();
  endfunction

  function void wake_process(uln_tb_job job);
    foreach (job.harq_regions[i]) begin
      job.harq_regions[i].dormant = 0;
      job.harq_regions[i].queued  = 0;
    end
  endfunction

  // accesses of jobs still behind the released holder
  function void judge_touches(uln_tb_job holder, uln_tb_job job, bit head);
    longint unsigned handover = holder.record_request != 0 ? holder.record_request : cycle();
    longint unsigned kept[$];
    longint unsigned kept_shared[$];
    longint unsigned window[$];
    foreach (job.queued_touches[i]) begin
      longint unsigned touch = job.queued_touches[i];
      if (touch <= holder.last_response) begin
        fail($sformatf(
             "%s reached process %0d at cycle %0d, while %s held it (response at cycle %0d)",
             job.name(),
             job.harq_process,
             touch,
             holder.name(),
             holder.last_response
             ));
      end else if (!head) begin
        kept.push_back(touch);
      end else if (touch < handover) begin
        window.push_back(touch);
      end
    end

    // on shared lines a burst before the holder's last response may be the holder's own
    foreach (job.shared_touches[i]) begin
      longint unsigned touch = job.shared_touches[i];
      if (touch <= holder.last_response) continue;
      if (!head) kept_shared.push_back(touch);
      else if (touch < handover) window.push_back(touch);
    end
    if (window.size() != 0 && harq_window_touches == 0) begin
      $display(
          "[%0d] %s reached process %0d at cycle %0d, after the last response of %s at cycle %0d and before its record address at cycle %0d",
          cycle(), job.name(), job.harq_process, window[0], holder.name(), holder.last_response,
          handover);
    end
    harq_window_touches += window.size();
    job.queued_touches = kept;
    job.shared_touches = kept_shared;
  endfunction

  function void release_process(uln_tb_job job);
    int process = job.harq_process;
    foreach (harq_unfetched[i]) begin
      if (harq_unfetched[i] == job) begin
        harq_unfetched.delete(i);
        break;
      end
    end
    if (!harq_holders.exists(process)) return;
    foreach (harq_holders[process][i]) begin
      if (harq_holders[process][i] == job) begin
        harq_holders[process].delete(i);
        if (i == 0) begin
          if (harq_holders[process].size() == 0) check_own_bursts(job);
          foreach (harq_holders[process][k]) judge_touches(job, harq_holders[process][k], k == 0);
          if (harq_holders[process].size() != 0) wake_process(harq_holders[process][0]);
        end else if (job.queued_touches.size() != 0) begin
          fail($sformatf(
               "%s reached process %0d at cycle %0d and left without holding it",
               job.name(),
               process,
               job.queued_touches[0]
               ));
        end
        break;
      end
    end
    job.queued_touches.delete();
    job.shared_touches.delete();
    foreach (job.harq_regions[i]) begin
      job.harq_regions[i].dormant = 1;
      job.harq_regions[i].queued  = 0;
    end
  endfunction

  // with no job behind it on the process, every later burst on its blocks would be its own, and
  // the holder issues none once its record address is out
  function void check_own_bursts(uln_tb_job job);
    if (job.record_request == 0) return;
    for (int i = harq_mem.bursts.size() - 1; i >= 0; i--) begin
      uln_tb_burst_t burst = harq_mem.bursts[i];
      if (burst.cycle < job.record_request) break;
      foreach (job.harq_regions[r]) begin
        if (job.harq_regions[r].overlaps_lines(
                burst.addr >> 6, (burst.addr >> 6) + burst.beats - 1
            )) begin
          fail($sformatf(
               "%s: HARQ %s at 0x%0h at cycle %0d, after its record address at cycle %0d",
               job.name(),
               burst.write ? "write" : "read",
               burst.addr,
               burst.cycle,
               job.record_request
               ));
          break;
        end
      end
    end
  endfunction

  // a finished job's buffers must see no further access
  function void seal(uln_tb_job job);
    uln_tb_region regions[$] = '{job.in_region, job.out_region, job.csi_region, job.report_region};
    release_process(job);
    foreach (regions[i]) if (regions[i] != null) seal_region(regions[i]);
    foreach (job.harq_regions[i]) harq_mem.drop_region(job.harq_regions[i]);
    job.harq_regions.delete();
  endfunction

  function void seal_region(uln_tb_region region);
    region.writable  = 0;
    region.forbidden = 1;
  endfunction

  function longint field(uln_tb_job job, string name);
    return uln_tb_cpl_field(job.record, name);
  endfunction

  function void check_job(uln_tb_job job);
    string who = job.name();
    check(field(job, "ring_index") == job.ring_index, $sformatf(
          "%s: ring index %0d, posted at %0d", who, field(job, "ring_index"), job.ring_index));
    check(field(job, "tag") == (job.value("tag") & 'hFFFF_FFFF), $sformatf(
          "%s: tag 0x%0h, expected 0x%0h", who, field(job, "tag"), job.value("tag")));
    check(field(job, "word6") == 0 && field(job, "word7") == 0, $sformatf(
          "%s: completion words 6 and 7 are not zero", who));
    case (job.expect_kind)
      EXPECT_MODEL:  check_model(job);
      EXPECT_STATUS: check_not_decoded(job, job.exp_status);
      default: begin
        if (job.status == int'(hdr("ULN_ST_ABORTED"))) check_not_decoded(job, job.status);
        else check_model(job);
      end
    endcase
  endfunction

  function void check_not_decoded(uln_tb_job job, int status);
    string  who = job.name();
    longint c = uln_tb_segment(job.value("tbs"), int'(job.value("bg2")), "c") & 'hFF;
    longint blocks = field(job, "blocks");
    check(job.status == status, $sformatf(
          "%s: status 0x%02h, expected 0x%02h", who, job.status, status));
    if (job.blocks_exact)
      check(blocks == c, $sformatf("%s: BLOCKS %0d, expected C = %0d", who, blocks, c));
    else
      check(blocks == c || blocks == 0, $sformatf(
            "%s: BLOCKS %0d, expected 0 or C = %0d", who, blocks, c));
    check(field(job, "blocks_failed") == 0 && field(job, "tb_crc_ok") == 0 && field(job, "iter_max"
          ) == 0 && field(job, "iter_total") == 0, $sformatf(
          "%s: a job that did not decode reports failed blocks, CRC or iterations", who));
    if (job.exp_harq_invalid >= 0) begin
      check(field(job, "harq_invalid") == job.exp_harq_invalid, $sformatf(
            "%s: HARQ_INVALID %0d, expected %0d",
            who,
            field(
                job, "harq_invalid"
            ),
            job.exp_harq_invalid
            ));
    end
  endfunction

  function void check_model(uln_tb_job job);
    string who = job.name();
    int mismatches = 0;
    foreach (uln_tb_vec::cpl_keys[i]) begin
      string name = uln_tb_vec::cpl_keys[i];
      if (field(job, name) != job.vec.expected[name]) begin
        fail($sformatf(
             "%s: completion %s = %0d, model %0d",
             who,
             name,
             field(
                 job, name
             ),
             job.vec.expected[name]
             ));
      end
    end
    if (job.vec.payload.size() != job.out_bytes) begin
      fail($sformatf(
           "%s: vector holds %0d payload bytes for a %0d-byte buffer",
           who,
           job.vec.payload.size(),
           job.out_bytes
           ));
    end
    foreach (job.vec.payload[i]) begin
      byte unsigned got = data_mem.read_byte(job.out_addr + i);
      if (got != job.vec.payload[i]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "%s: payload byte %0d is 0x%02h, model 0x%02h", who, i, got, job.vec.payload[i]));
        end
        mismatches++;
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d payload bytes differ", who, mismatches));
    if (job.vec.harq.size() != 0 && harq_en) check_soft_buffer(job);
    if (job.value("report") != 0 && job.value("op") != 2) begin
      if (job.vec.report.size() != job.report_bytes) begin
        fail($sformatf(
             "%s: vector holds %0d report bytes for %0d blocks",
             who,
             job.vec.report.size(),
             job.vec.c
             ));
      end
      for (int r = 0; r < job.vec.report.size() / 4; r++) begin
        bit [31:0] got = data_mem.read_word(job.report_addr + 4 * r);
        bit [31:0] want = {
          job.vec.report[4*r+3], job.vec.report[4*r+2], job.vec.report[4*r+1], job.vec.report[4*r]
        };
        if (got != want) begin
          fail($sformatf(
               "%s: report %0d is 0x%08h (iter %0d syn %0d crc %0d retry %0d), model 0x%08h",
               who,
               r,
               got,
               uln_tb_report_field(
                   got, "iterations"
               ),
               uln_tb_report_field(
                   got, "syndrome_ok"
               ),
               uln_tb_report_field(
                   got, "crc_ok"
               ),
               uln_tb_report_field(
                   got, "retried"
               ),
               want
               ));
        end
      end
    end
  endfunction

  // The soft buffer holds the model's packed bytes once the record is written, D bytes per block.
  // In format 0 a byte is a position.
  function void check_soft_buffer(uln_tb_job job);
    string who = job.name();
    int bytes = job.block_bytes();
    int format = job.harq_format();
    int column = uln_tb_vec::column_bytes(format, job.vec.zc);
    int mismatches = 0;
    if (job.vec.harq.size() != job.vec.c * bytes) begin
      fail($sformatf(
           "%s: vector holds %0d soft bytes for %0d blocks of %0d in format %0d",
           who,
           job.vec.harq.size(),
           job.vec.c,
           bytes,
           format
           ));
      return;
    end
    for (int r = 0; r < job.vec.c; r++) begin
      for (int i = 0; i < bytes; i++) begin
        longint unsigned addr = job.harq_addr + longint'(r) * job.soft_stride() + i;
        byte unsigned got = harq_mem.read_byte(addr);
        byte unsigned want = job.vec.harq[r*bytes+i];
        if (got != want) begin
          if (mismatches < 4) begin
            if (format == 0) begin
              fail($sformatf(
                   "%s: soft buffer block %0d position %0d is %0d, model %0d",
                   who,
                   r,
                   i,
                   $signed(
                       got
                   ),
                   $signed(
                       want
                   )
                   ));
            end else begin
              fail($sformatf(
                   "%s: soft buffer block %0d byte %0d (format %0d, column %0d byte %0d) is 0x%02h, model 0x%02h",
                   who,
                   r,
                   i,
                   format,
                   i / column,
                   i % column,
                   got,
                   want
                   ));
            end
          end
          mismatches++;
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d soft-buffer bytes differ", who, mismatches));
  endfunction

  // wait for every outstanding job, servicing completions
  task automatic drain(longint unsigned timeout = 400_000, string what = "jobs");
    longint unsigned start = cycle();
    while (pending.size() != 0) begin
      service();
      if (pending.size() == 0) break;
      if (cycle() - start > timeout) begin
        foreach (pending[k]) begin
          fail($sformatf("%s: %s not completed after %0d cycles", what, pending[k].name(), timeout
               ));
        end
        forget_jobs();
        return;
      end
      wait_cycles(poll_gap);
    end
  endtask

  task automatic wait_job(uln_tb_job job, longint unsigned timeout = 400_000);
    longint unsigned start = cycle();
    while (!job.done) begin
      service();
      if (job.done) break;
      if (cycle() - start > timeout) begin
        fail($sformatf("%s not completed after %0d cycles", job.name(), timeout));
        return;
      end
      wait_cycles(poll_gap);
    end
  endtask

  // cycle of the write response of the completion record in slot index
  function longint unsigned record_response(int index, longint unsigned after);
    longint unsigned slot = cpl_base + 32 * index;
    foreach (data_mem.responses[i]) begin
      uln_tb_burst_t burst = data_mem.responses[i];
      if (burst.write && burst.id == 7 && burst.cycle >= after && burst.first_strobe == slot)
        return burst.cycle;
    end
    fail($sformatf("no write response found for completion slot %0d", index));
    return 0;
  endfunction

  // the read burst holding this byte has returned all its data
  function bit byte_delivered(longint unsigned addr);
    foreach (data_mem.responses[i]) begin
      uln_tb_burst_t burst = data_mem.responses[i];
      if (!burst.write && addr >= burst.addr && addr < burst.addr + 64 * burst.beats) return 1;
    end
    return 0;
  endfunction

  task automatic abort(int ring, int seq, output int outcome);
    bit [31:0] value;
    write_reg("ULN_REG_ABORT", 32'(ring) << hdr("ULN_ABORT_QUEUE_SHIFT") | 32'(seq & 'hFFFF) << hdr(
              "ULN_ABORT_SEQ_SHIFT"));
    read_reg("ULN_REG_ABORT_STATUS", value);
    outcome = int'(value & hdr("ULN_ABORT_OUTCOME_MASK"));
  endtask

  // end of test
  task automatic finish();
    $display(
        "data port: %0d bursts, %0d read beats, %0d write beats, %0d interleaved R beats, %0d bursts returned out of order, %0d error responses",
        data_mem.bursts.size(), data_mem.read_beats, data_mem.write_beats,
        data_mem.interleaved_beats, data_mem.reordered_bursts, data_mem.errors_returned.size());
    $display("harq port: %0d bursts; %0d completion records checked; %0d register accesses",
             harq_mem.bursts.size(), records, axil.accesses);
    if (pending.size() != 0) begin
      foreach (pending[k]) fail($sformatf("%s never completed", pending[k].name()));
    end
    if (data_mem.violations != 0) fail(data_mem.first_violation);
    if (harq_mem.violations != 0) fail(harq_mem.first_violation);
    if (!harq_en && harq_mem.bursts.size() != 0)
      fail($sformatf("%0d bursts on the HARQ master of a build without HARQ", harq_mem.bursts.size()
           ));
    if (axil.errors != 0) fail(axil.first_error);
    if (failures == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("%0d errors", failures);
      $display("FAIL: %s", first_failure);
      uln_tb_exit(1);
    end
  endtask
endclass
