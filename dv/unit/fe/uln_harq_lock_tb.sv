// the monitor updates its records in place, and the bench leaves several outputs of the two units
// unread
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module uln_harq_lock_tb;
  import uln_pkg::*;

  localparam int unsigned JOB_SLOTS = 4;
  localparam int unsigned ENTRIES = HARQ_INVALID_ENTRIES;
  localparam int unsigned PID = 77;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;
  logic rst_n = 1'b0;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
  end

  // inputs driven by the tasks below
  logic reserve_valid = 1'b0;
  logic fetch_done = 1'b0;
  logic [SLOT_W-1:0] fetch_slot = '0;
  uln_job_t copy_job = '0;
  logic abort_valid = 1'b0;
  logic [QUEUE_W-1:0] abort_queue = '0;
  logic [SEQ_W-1:0] abort_seq = '0;
  logic clear_valid = 1'b0;
  logic [HARQ_PID_W-1:0] clear_pid = '0;
  logic commit_request = 1'b0;
  logic [SLOT_W-1:0] commit_pick = '0;
  logic free_valid = 1'b0;
  logic [SLOT_W-1:0] free_pick = '0;
  logic done_valid = 1'b0;
  logic [SLOT_W-1:0] done_slot = '0;

  logic slot_available;
  logic [SLOT_W-1:0] free_slot;
  logic slots_empty;
  logic copy_aborted;
  logic abort_busy;
  logic abort_done;
  logic [1:0] abort_status;
  logic [PENDING_ABORTS-1:0] pending_valid;
  logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS];
  logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS];
  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;
  logic [MAX_JOB_SLOTS-1:0] cpl_candidate;
  logic [MAX_JOB_SLOTS-1:0] slot_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_bus_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_has_result;
  uln_job_result_t slot_result[MAX_JOB_SLOTS];
  logic commit_valid;
  logic [MAX_JOB_SLOTS-1:0] dispatch_allow;
  logic [MAX_JOB_SLOTS-1:0] dispatch_reject;
  logic take_valid;
  logic [SLOT_W-1:0] take_slot;
  logic [MAX_JOB_SLOTS-1:0] slot_rejected;
  logic [NUM_QUEUES-1:0] queue_blocked;
  logic [MAX_JOB_SLOTS-1:0] slot_harq;
  logic [MAX_JOB_SLOTS-1:0] commit_hold;
  logic [ENTRIES-1:0] entry_valid;
  logic [HARQ_PID_W-1:0] entry_pid[ENTRIES];
  logic [3:0] entry_count;
  logic table_full;
  logic full_event;
  logic full_error;

  uln_job_if dispatch ();
  uln_job_done_if done ();

  assign dispatch.ready = 1'b1;
  assign done.valid = done_valid;
  assign done.slot = done_slot;
  assign done.result = '0;

  // four jobs posted on every ring
  logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES];
  logic [SEQ_W-1:0] ring_seq[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ring_cons[q] = '0;
      ring_seq[q]  = '0;
      ring_prod[q] = RING_IDX_W'(4);
      ring_size[q] = RING_IDX_W'(8);
    end
  end

  // a commit is taken only when the lock does not hold it back
  assign commit_valid = commit_request && cpl_candidate[commit_pick] && !commit_hold[commit_pick]
      && !abort_busy;

  uln_job_table #(
      .JOB_SLOTS(JOB_SLOTS)
  ) u_job_table (
      .clk(clk),
      .rst_n(rst_n),
      .slot_available(slot_available),
      .free_slot(free_slot),
      .reserve_valid(reserve_valid),
      .reserve_slot(free_slot),
      .copy_valid(fetch_done),
      .copy_slot(fetch_slot),
      .copy_job(copy_job),
      .copy_aborted(copy_aborted),
      .release_valid(1'b0),
      .release_slot(fetch_slot),
      .slots_empty(slots_empty),
      .ring_cons(ring_cons),
      .ring_seq(ring_seq),
      .ring_prod(ring_prod),
      .ring_size(ring_size),
      .ring_enable('1),
      .ring_enable_rise('0),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_seq(abort_seq),
      .abort_busy(abort_busy),
      .abort_done(abort_done),
      .abort_status(abort_status),
      .pending_valid(pending_valid),
      .pending_queue(pending_queue),
      .pending_seq(pending_seq),
      .dispatch(dispatch),
      .done(done),
      .slot_bus_error('0),
      .slot_job(slot_job),
      .kill(kill),
      .dispatch_allow(dispatch_allow),
      .dispatch_reject(dispatch_reject),
      .take_valid(take_valid),
      .take_slot(take_slot),
      .slot_rejected(slot_rejected),
      .queue_blocked(queue_blocked),
      .cpl_candidate(cpl_candidate),
      .slot_killed(slot_killed),
      .slot_bus_killed(slot_bus_killed),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .commit_valid(commit_valid),
      .commit_slot(commit_pick),
      .free_valid(free_valid),
      .free_slot_done(free_pick)
  );

  uln_harq_lock #(
      .JOB_SLOTS(JOB_SLOTS),
      .HARQ_EN  (1'b1),
      .ENTRIES  (ENTRIES)
  ) u_harq_lock (
      .clk(clk),
      .rst_n(rst_n),
      .slot_job(slot_job),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .copy_valid(fetch_done),
      .copy_slot(fetch_slot),
      .copy_job(copy_job),
      .copy_aborted(copy_aborted),
      .slot_harq(slot_harq),
      .take_valid(take_valid),
      .take_slot(take_slot),
      .dispatch_allow(dispatch_allow),
      .dispatch_reject(dispatch_reject),
      .slot_killed(slot_killed),
      .slot_ready(cpl_candidate),
      .commit_hold(commit_hold),
      .commit_valid(commit_valid),
      .commit_slot(commit_pick),
      .clear_valid(clear_valid),
      .clear_pid(clear_pid),
      .full_error_clear(1'b0),
      .entry_valid(entry_valid),
      .entry_pid(entry_pid),
      .entry_count(entry_count),
      .table_full(table_full),
      .full_event(full_event),
      .full_error(full_error)
  );

  int errors = 0;
  bit first_fail = $test$plusargs("first_fail");

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // cycles of the commit, the clear, and the process entering or leaving the table
  int commit_at;
  int clear_at;
  int appear_at;
  int vanish_at;
  bit present;
  bit [MAX_JOB_SLOTS-1:0] dispatched;
  int committed_at[MAX_JOB_SLOTS];

  function automatic bit in_table();
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && entry_pid[e] == HARQ_PID_W'(PID)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (commit_valid) begin
        commit_at = cycle;
        committed_at[commit_pick] = cycle;
      end
      if (clear_valid && clear_pid == HARQ_PID_W'(PID)) clear_at = cycle;
      if (in_table() && !present) appear_at = cycle;
      if (!in_table() && present) vanish_at = cycle;
      present = in_table();
      if (fetch_done) begin
        dispatched[fetch_slot]   = 1'b0;
        committed_at[fetch_slot] = -1;
      end
      if (dispatch.valid && dispatch.ready) begin
        dispatched[dispatch.slot] = 1'b1;
        if (dispatch.job != slot_job[dispatch.slot]) fail("dispatched job differs from its slot");
      end
    end
  end

  // inputs change just after the rising edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic reset_lock();
    step();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    present = 1'b0;
    dispatched = '0;
    for (int s = 0; s < MAX_JOB_SLOTS; s++) committed_at[s] = -1;
    step();
  endtask

  // reserve the free slot and copy a decode job with HARQ set into it
  task automatic copy_harq_job(input int queue, input int seq, input bit first, output int slot);
    while (!slot_available) step();
    slot = int'(free_slot);
    reserve_valid = 1'b1;
    step();
    reserve_valid = 1'b0;
    repeat (2) step();
    copy_job = '0;
    copy_job.queue_id = QUEUE_W'(queue);
    copy_job.seq = SEQ_W'(seq);
    copy_job.desc.opcode = OP_DECODE;
    copy_job.desc.harq_en = 1'b1;
    copy_job.desc.harq_first = first;
    copy_job.desc.harq_pid = HARQ_PID_W'(PID);
    fetch_slot = SLOT_W'(slot);
    fetch_done = 1'b1;
    step();
    fetch_done = 1'b0;
    repeat (2) step();
  endtask

  task automatic abort_job(input int queue, input int seq);
    while (abort_busy) step();
    abort_queue = QUEUE_W'(queue);
    abort_seq   = SEQ_W'(seq);
    abort_valid = 1'b1;
    step();
    abort_valid = 1'b0;
    while (!abort_done) step();
    step();
    if (abort_status != ABORT_KILLED)
      fail($sformatf("abort answered %0d, killed expected", abort_status));
    step();
  endtask

  task automatic end_job(input int slot);
    done_slot  = SLOT_W'(slot);
    done_valid = 1'b1;
    @(negedge clk);
    if (!done.ready) fail("job end not taken");
    step();
    done_valid = 1'b0;
    step();
  endtask

  task automatic commit_and_free(input int slot);
    int limit;
    commit_pick = SLOT_W'(slot);
    commit_request = 1'b1;
    limit = 0;
    do begin
      @(negedge clk);
      step();
      limit++;
    end while (commit_at < 0 && limit < 100);
    commit_request = 1'b0;
    if (limit >= 100) fail($sformatf("slot %0d never committed", slot));
    repeat (2) step();
    free_pick  = SLOT_W'(slot);
    free_valid = 1'b1;
    step();
    free_valid = 1'b0;
  endtask

  // a dispatched first transmission on the process, killed and ended, its commit not yet requested
  task automatic killed_holder(input int queue, input int seq, output int slot);
    copy_harq_job(queue, seq, 1'b1, slot);
    repeat (4) step();
    if (!dispatched[slot]) fail("first transmission not dispatched");
    abort_job(queue, seq);
    end_job(slot);
    repeat (4) step();
    if (!cpl_candidate[slot]) fail("killed holder not ready to commit");
  endtask

  int entry_delay;
  int clear_delay;

  task automatic calibrate();
    int slot;
    reset_lock();
    killed_holder(0, 0, slot);
    commit_at = -1;
    appear_at = -1;
    commit_and_free(slot);
    repeat (4) step();
    entry_delay = appear_at - commit_at;
    clear_pid   = HARQ_PID_W'(PID);
    clear_valid = 1'b1;
    step();
    clear_valid = 1'b0;
    repeat (4) step();
    clear_delay = vanish_at - clear_at;
    if (commit_at < 0 || appear_at < 0 || vanish_at < clear_at)
      fail("kill or clear did not reach the table");
    $display("table entered %0d cycles after the commit, cleared %0d after the clear", entry_delay,
             clear_delay);
  endtask

  // The clear is driven so that it would land placed cycles after the kill's entry, with a
  // combining job waiting on the process. The lock may hold the commit back, so the outcome is
  // checked against the order in which they land: the process stays in the table unless the clear
  // lands after the entry.
  task automatic meet_trial(input bit entered, input int placed);
    int holder;
    int waiter;
    int request_at;
    int landed;
    reset_lock();
    if (entered) begin
      killed_holder(0, 0, holder);
      commit_at = -1;
      commit_and_free(holder);
      repeat (4) step();
      if (!in_table()) fail("process not entered before the meeting");
    end
    killed_holder(1, 0, holder);
    copy_harq_job(2, 0, 1'b0, waiter);
    repeat (4) step();
    if (dispatched[waiter]) fail("combining job dispatched while its process is held");

    // commit requested at request_at, clear driven so that its landing is placed after the entry's
    commit_at = -1;
    clear_at = -1;
    commit_pick = SLOT_W'(holder);
    clear_pid = HARQ_PID_W'(PID);
    request_at = cycle + 4;
    fork
      begin
        while (cycle != request_at + entry_delay + placed - clear_delay) step();
        clear_valid = 1'b1;
        step();
        clear_valid = 1'b0;
      end
      begin
        while (cycle != request_at) step();
        commit_and_free(holder);
      end
    join
    repeat (6) step();
    if (clear_at != request_at + entry_delay + placed - clear_delay) fail("clear not placed");
    landed = (clear_at + clear_delay) - (commit_at + entry_delay);
    $display("process %s the table: clear placed %0d and landed %0d cycles after the entry",
             entered ? "in" : "not in", placed, landed);
    if (landed <= 0 && !in_table())
      fail($sformatf("process left the table, clear placed %0d", placed));
    if (landed > 0 && in_table())
      fail($sformatf("process still in the table, clear placed %0d", placed));

    // the waiting job is checked once the holder has committed
    repeat (10) step();
    if (landed <= 0 && dispatched[waiter])
      fail("combining job dispatched on a process in the table");
    if (!dispatched[waiter] && !slot_rejected[waiter])
      fail("combining job neither dispatched nor rejected");
  endtask

  // A job aborted while pending holds its process from its copy, also against a combining job
  // copied before it, so that job waits for both records and then finds the aborted job's entry.
  task automatic pending_abort_trial();
    int holder;
    int waiter;
    int aborted;
    reset_lock();
    copy_harq_job(0, 0, 1'b1, holder);
    repeat (4) step();
    if (!dispatched[holder]) fail("first transmission not dispatched");
    copy_harq_job(1, 0, 1'b0, waiter);

    abort_queue = QUEUE_W'(2);
    abort_seq   = '0;
    abort_valid = 1'b1;
    step();
    abort_valid = 1'b0;
    while (!abort_done) step();
    step();
    if (abort_status != ABORT_PENDING)
      fail($sformatf("abort answered %0d, pending expected", abort_status));
    step();
    copy_harq_job(2, 0, 1'b0, aborted);
    if (!slot_killed[aborted]) fail("pending abort not met at the copy");

    end_job(holder);
    commit_at = -1;
    commit_and_free(holder);
    repeat (10) step();
    if (dispatched[waiter] || slot_rejected[waiter])
      fail("combining job taken while an aborted job holds its process");

    commit_at = -1;
    commit_and_free(aborted);
    repeat (10) step();
    if (!in_table()) fail("aborted job did not enter its process");
    if (dispatched[waiter]) fail("combining job dispatched on a process in the table");
    if (!slot_rejected[waiter]) fail("combining job not rejected");
    $display("combining job copied before a pending-aborted job %s",
             slot_rejected[waiter] ? "rejected after both records" : "not rejected");
  endtask

  function automatic string pick(input bit choice, input string chosen, input string other);
    return choice ? chosen : other;
  endfunction

  // a HARQ job copied into a slot that waits for its process
  task automatic copy_waiting(input int queue, input int seq, input bit first, output int slot);
    copy_harq_job(queue, seq, first, slot);
    repeat (4) step();
    if (dispatched[slot]) fail("job dispatched while its process is held");
  endtask

  task automatic copy_dispatched(input int queue, input int seq, input bit first, output int slot);
    copy_harq_job(queue, seq, first, slot);
    repeat (4) step();
    if (!dispatched[slot]) fail("job not dispatched on a free process");
  endtask

  task automatic abort_pending(input int queue, input int seq);
    while (abort_busy) step();
    abort_queue = QUEUE_W'(queue);
    abort_seq   = SEQ_W'(seq);
    abort_valid = 1'b1;
    step();
    abort_valid = 1'b0;
    while (!abort_done) step();
    step();
    if (abort_status != ABORT_PENDING)
      fail($sformatf("abort answered %0d, pending expected", abort_status));
    step();
  endtask

  task automatic finish_job(input int slot);
    end_job(slot);
    commit_at = -1;
    commit_and_free(slot);
    repeat (6) step();
  endtask

  // a combining job copied now is checked against the table at once
  task automatic expect_combine(input int queue, input int seq, input bit rejected,
                                input string what);
    int slot;
    copy_harq_job(queue, seq, 1'b0, slot);
    repeat (10) step();
    if (rejected && (dispatched[slot] || !slot_rejected[slot]))
      fail($sformatf("%s: combining job not rejected as HARQ invalid", what));
    if (!rejected && (!dispatched[slot] || slot_rejected[slot]))
      fail($sformatf("%s: combining job not dispatched", what));
    commit_at = -1;
    if (dispatched[slot]) end_job(slot);
    commit_and_free(slot);
    repeat (4) step();
  endtask

  // A job of the process copied after a dispatched first transmission is killed while it waits, or
  // was aborted while pending, and commits ahead of the holder. The holder's completion must leave
  // the process in the table.
  task automatic later_kill_trial(input bit killed_first, input bit pending);
    int holder;
    int killed;
    string how;
    string kind;
    string what;
    how  = pick(pending, "aborted while pending", "killed while waiting");
    kind = pick(killed_first, "first transmission", "combining job");
    what = {how, " ", kind};
    reset_lock();
    copy_dispatched(0, 0, 1'b1, holder);
    if (pending) begin
      abort_pending(1, 0);
      copy_harq_job(1, 0, killed_first, killed);
      if (!slot_killed[killed]) fail("pending abort not met at the copy");
    end else begin
      copy_waiting(1, 0, killed_first, killed);
      abort_job(1, 0);
    end
    commit_at = -1;
    commit_and_free(killed);
    repeat (4) step();
    if (!in_table()) fail($sformatf("%s: process not entered", what));
    if (committed_at[holder] >= 0) fail($sformatf("%s: holder committed first", what));

    finish_job(holder);
    if (!in_table()) fail($sformatf("%s: holder's completion removed the process", what));
    expect_combine(2, 0, 1'b1, what);
    if (!in_table()) fail($sformatf("%s: process left the table", what));
    $display("%s after the holder's copy: process %s the table after the holder's record", what,
             pick(in_table(), "stays in", "leaves"));
  endtask

  // a combining job copied between the holder and the killed job is turned away too
  task automatic between_trial();
    int holder;
    int between;
    int killed;
    reset_lock();
    copy_dispatched(0, 0, 1'b1, holder);
    copy_waiting(1, 0, 1'b0, between);
    copy_waiting(2, 0, 1'b1, killed);
    abort_job(2, 0);
    commit_at = -1;
    commit_and_free(killed);
    finish_job(holder);
    repeat (6) step();
    if (!in_table()) fail("combining job between: holder's completion removed the process");
    if (dispatched[between] || !slot_rejected[between])
      fail("combining job between the holder and the killed job not rejected");
  endtask

  // Two first transmissions come before the killed job, so neither removes the process. A third,
  // copied after the killed job into the slot of the first, removes it.
  task automatic chain_trial();
    int first;
    int second;
    int killed;
    int third;
    reset_lock();
    copy_dispatched(0, 0, 1'b1, first);
    copy_waiting(1, 0, 1'b1, second);
    copy_waiting(2, 0, 1'b1, killed);
    abort_job(2, 0);
    commit_at = -1;
    commit_and_free(killed);
    finish_job(first);
    if (!in_table()) fail("chain: first transmission's completion removed the process");
    if (!dispatched[second]) fail("chain: second first transmission not dispatched");
    finish_job(second);
    if (!in_table()) fail("chain: second first transmission's completion removed the process");
    copy_dispatched(3, 0, 1'b1, third);
    if (third != first) fail("chain: third first transmission not copied into a reused slot");
    finish_job(third);
    if (in_table()) fail("chain: later first transmission's completion kept the process");
    expect_combine(0, 1, 1'b0, "chain");
  endtask

  // the killed job was copied before the first transmission, which therefore removes the process
  task automatic earlier_kill_trial();
    int holder;
    int killed;
    int first;
    reset_lock();
    copy_dispatched(0, 0, 1'b1, holder);
    copy_waiting(1, 0, 1'b0, killed);
    copy_waiting(2, 0, 1'b1, first);
    abort_job(1, 0);
    commit_at = -1;
    commit_and_free(killed);
    finish_job(holder);
    if (!in_table()) fail("earlier kill: holder's completion removed the process");
    if (!dispatched[first]) fail("earlier kill: first transmission not dispatched");
    finish_job(first);
    if (in_table()) fail("earlier kill: first transmission copied after the kill kept the process");
    expect_combine(3, 0, 1'b0, "earlier kill");
  endtask

  // The killed job and the first transmission commit in consecutive cycles, in either order. The
  // process ends in the table both ways.
  task automatic back_to_back_trial(input bit killed_ahead);
    int holder;
    int killed;
    int slots[2];
    string what;
    what = pick(killed_ahead, "killed job one cycle ahead", "killed job one cycle behind");
    reset_lock();
    copy_dispatched(0, 0, 1'b1, holder);
    copy_waiting(1, 0, 1'b1, killed);
    abort_job(1, 0);
    end_job(holder);
    repeat (2) step();
    slots = killed_ahead ? '{killed, holder} : '{holder, killed};
    committed_at[holder] = -1;
    committed_at[killed] = -1;
    for (int i = 0; i < 2; i++) begin
      commit_pick = SLOT_W'(slots[i]);
      commit_request = 1'b1;
      step();
    end
    commit_request = 1'b0;
    if (committed_at[slots[1]] != committed_at[slots[0]] + 1)
      fail($sformatf("%s: commits not in consecutive cycles", what));
    repeat (6) step();
    if (!in_table()) fail($sformatf("%s: process not in the table", what));
    for (int i = 0; i < 2; i++) begin
      free_pick  = SLOT_W'(slots[i]);
      free_valid = 1'b1;
      step();
      free_valid = 1'b0;
    end
    expect_combine(2, 0, 1'b1, what);
  endtask

  initial begin
    calibrate();
    pending_abort_trial();
    for (int pending = 0; pending < 2; pending++) begin
      for (int killed_first = 0; killed_first < 2; killed_first++) begin
        later_kill_trial(killed_first[0], pending[0]);
      end
    end
    between_trial();
    chain_trial();
    earlier_kill_trial();
    back_to_back_trial(1'b1);
    back_to_back_trial(1'b0);
    for (int entered = 0; entered < 2; entered++) begin
      for (int placed = -2; placed <= 2; placed++) meet_trial(entered[0], placed);
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
