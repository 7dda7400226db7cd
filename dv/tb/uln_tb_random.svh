typedef class uln_tb_random_item;

// a job of the random run and what was done to it
class uln_tb_random_item;
  uln_tb_job job;
  int chain = -1;
  uln_tb_random_item earlier;
  uln_tb_random_item later;
  bit overlap;

  // planned fate
  string abort_when = "";
  int abort_delay;
  string error_on = "";
  uln_tb_err_rule rule;

  // abort as it happened
  bit abort_requested;
  bit done_before_abort;
  int outcome = -1;
  bit abort_cut;

  // resolved when the record lands in the completion ring
  bit landed;
  int status = -1;
  bit error_hit;
  string allowed;
  bit kept_entry;

  function new(uln_tb_job job);
    this.job = job;
  endfunction

  function bit harq();
    return job.value("harq") != 0;
  endfunction

  function bit first();
    return job.value("harq_first") != 0;
  endfunction

  // the model refuses the job as unsupported in this build
  function bit refused();
    return job.vec.expected["status"] == int'(hdr("ULN_ST_UNSUPPORTED"));
  endfunction

  // latest record address of the transmissions before this one, back to the last that the build
  // does not refuse, because a refused job does not wait for the one before it
  function longint unsigned earlier_end();
    longint unsigned latest = 0;
    for (uln_tb_random_item prior = earlier; prior != null; prior = prior.earlier) begin
      if (prior.job.record_request > latest) latest = prior.job.record_request;
      if (!prior.refused()) break;
    end
    return latest;
  endfunction

  function longint unsigned harq_hi();
    return job.harq_addr + longint'(job.vec.c) * job.vec.soft_stride();
  endfunction
endclass

typedef class uln_tb_random_board;

// sees each completion record as it is written, before the environment checks it
class uln_tb_random_watch extends uln_tb_env_watch;
  uln_tb_random_board board;

  function new(uln_tb_env env, uln_tb_random_board board);
    super.new(env);
    this.board = board;
  endfunction

  virtual function void line_written(uln_tb_mem mem, longint unsigned line,
                                     bit [AXI_BYTES-1:0] strb);
    if (mem == env.data_mem) board.record_landed(line, strb);
    super.line_written(mem, line, strb);
  endfunction
endclass

// expected status of every job, decided from its fate and the invalid-process table
class uln_tb_random_board;
  uln_tb_env env;
  uln_tb_random_item items[int];
  bit invalid_table[int];
  int unsigned status_count[int];
  bit trace;

  function new(uln_tb_env env);
    uln_tb_random_watch watch;
    this.env = env;
    watch = new(env, this);
    env.data_mem.watch = watch;
    env.harq_mem.watch = watch;
  endfunction

  function void add(uln_tb_random_item item);
    items[env.key(item.job.queue_id, item.job.seq)] = item;
  endfunction

  function void forget();
    items.delete();
    invalid_table.delete();
  endfunction

  function void record_landed(longint unsigned line, bit [AXI_BYTES-1:0] strb);
    if (env.cpl_size == 0) return;
    for (int half = 0; half < 2; half++) begin
      longint unsigned addr = (line << 6) + 32 * half;
      byte unsigned record[32];
      int id;
      if (addr < env.cpl_base || addr >= env.cpl_base + 32 * env.cpl_size || strb[32*half+:32] == 0)
        continue;
      foreach (record[i]) record[i] = env.data_mem.read_byte(addr + i);
      id = env.key(int'(uln_tb_cpl_field(record, "queue")), int'(uln_tb_cpl_field(record, "seq")));
      if (!items.exists(id) || !env.pending.exists(id) || items[id].landed) continue;
      resolve(items[id], int'(uln_tb_cpl_field(record, "status")));
    end
  endfunction

  function string status_name(int status);
    string names[int];
    names[hdr("ULN_ST_OK")] = "OK";
    names[hdr("ULN_ST_TB_CRC_FAIL")] = "CRC failed";
    names[hdr("ULN_ST_BUS_ERROR")] = "bus error";
    names[hdr("ULN_ST_ABORTED")] = "aborted";
    names[hdr("ULN_ST_HARQ_INVALID")] = "HARQ invalid";
    if (names.exists(status)) return names[status];
    return $sformatf("0x%02h", status);
  endfunction

  // a decode job with HARQ set that the build does not refuse, in a build with the combiner
  function bit harq_job(uln_tb_random_item item);
    return item.harq() && env.harq_en && !item.refused();
  endfunction

  // 1 when the transmissions before this one on its process leave the process invalid, 0 when
  // they leave the buffer the model describes, 2 when one of them has no record yet
  function int chain_invalid(uln_tb_random_item item);
    int aborted = int'(hdr("ULN_ST_ABORTED"));
    int bus_error = int'(hdr("ULN_ST_BUS_ERROR"));
    int invalid = int'(hdr("ULN_ST_HARQ_INVALID"));
    for (uln_tb_random_item earlier = item.earlier; earlier != null; earlier = earlier.earlier) begin
      // a refused job leaves its process as it found it, whatever became of it
      if (earlier.refused()) continue;
      if (!earlier.landed) return 2;
      if (earlier.status == aborted || earlier.status == bus_error || earlier.status == invalid)
        return 1;
      if (earlier.first()) return earlier.kept_entry;
    end
    return 0;
  endfunction

  // A transmission of the chain after this one that already has a record as aborted or bus error.
  // The chain order is the copy order, because each transmission is posted only once the one
  // before it is in a slot or has completed, so such a job was copied after this one.
  function bit killed_behind(uln_tb_random_item item);
    int aborted = int'(hdr("ULN_ST_ABORTED"));
    int bus_error = int'(hdr("ULN_ST_BUS_ERROR"));
    for (uln_tb_random_item later = item.later; later != null; later = later.later) begin
      if (harq_job(later) && later.landed && (later.status == aborted || later.status == bus_error))
        return 1;
    end
    return 0;
  endfunction

  // The transmissions before a combining job decide whether its process is invalid when it is
  // dispatched. A later transmission killed while this job runs or waits may enter the process
  // first, and the dispatch, which the ports do not show, then decides between the two. A first
  // transmission whose record came after such a kill has left the process in the table, so the
  // combining jobs behind it complete HARQ invalid.
  function void resolve(uln_tb_random_item item, int status);
    uln_tb_job job = item.job;
    int model = int'(job.vec.expected["status"]);
    int aborted = int'(hdr("ULN_ST_ABORTED"));
    int bus_error = int'(hdr("ULN_ST_BUS_ERROR"));
    int invalid = int'(hdr("ULN_ST_HARQ_INVALID"));
    bit decodes = model != int'(hdr("ULN_ST_UNSUPPORTED"));
    bit combining = harq_job(item) && !item.first();
    int pid = job.harq_process;
    int allowed[$];
    int chain = 0;
    bit known = 0;

    item.landed = 1;
    item.status = status;
    item.error_hit = item.rule != null && item.rule.hits != 0;
    if (item.rule != null) item.rule.count = 0;
    if (combining) chain = chain_invalid(item);

    // a refused job is no HARQ job and never meets the invalid-process check
    if (chain != 1) allowed.push_back(item.error_hit ? bus_error : model);
    if (chain != 0 || (combining && invalid_table.exists(pid))) allowed.push_back(invalid);
    if (item.abort_requested) allowed.push_back(aborted);
    item.allowed = "";
    foreach (allowed[i]) begin
      item.allowed = {item.allowed, i == 0 ? "" : " or ", status_name(allowed[i])};
      known |= status == allowed[i];
    end
    status_count[status]++;
    if (trace) $display("[%0d] record of %s: %s, expected %s", env.cycle(), job.name(),
                        status_name(status), item.allowed);

    // the environment checks the record against the status found here
    job.exp_harq_invalid = harq_job(item) && (status == aborted || status == bus_error ||
                                              status == invalid);
    job.blocks_exact = 0;
    if (!known) begin
      env.fail($sformatf("%s: status %s, expected %s", job.name(), status_name(status), item.allowed
           ));
      job.expect_kind = EXPECT_STATUS;
      job.exp_status  = allowed[0];
    end else if (status == model && !item.error_hit && decodes) begin
      job.expect_kind = EXPECT_MODEL;
    end else begin
      job.expect_kind  = EXPECT_STATUS;
      job.exp_status   = status;
      job.blocks_exact = status == bus_error;
    end

    // Invalid-process table in the order the records are issued. A first transmission does not
    // remove its process while a job copied after it has a record as aborted or bus error.
    if (harq_job(item)) begin
      if (status == aborted || status == bus_error) invalid_table[pid] = 1;
      else if (item.first() && status == model && decodes && !item.error_hit) begin
        item.kept_entry = killed_behind(item);
        if (!item.kept_entry) invalid_table.delete(pid);
        else if (trace)
          $display("[%0d] record of %s leaves process %0d in the table", env.cycle(), job.name(),
                   pid);
      end
    end
  endfunction
endclass
