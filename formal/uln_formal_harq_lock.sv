module uln_formal_harq_lock
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 2,
    parameter int unsigned ENTRIES   = 2,
    parameter int unsigned PID_BITS  = 2,
    parameter int unsigned CHECKS    = 1,
    parameter bit          RETRY_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // fetch side
    input logic reserve_request,
    input logic fetch_done,
    input logic fetch_keep,
    input logic [SLOT_W-1:0] fetch_slot,
    input logic [QUEUE_W-1:0] new_queue,
    input logic new_seq,
    input logic new_decode,
    input logic new_harq,
    input logic new_first,
    input logic new_retry,
    input logic [PID_BITS-1:0] new_pid,

    // software
    input logic abort_valid,
    input logic [QUEUE_W-1:0] abort_queue,
    input logic abort_seq,
    input logic clear_valid,
    input logic [PID_BITS-1:0] clear_pid,
    input logic full_error_clear,

    // completion writer, whose own rules are proved with uln_formal_fe_records
    input logic commit_request,
    input logic [SLOT_W-1:0] commit_pick,
    input logic free_request,
    input logic [SLOT_W-1:0] free_pick,

    // decode pipeline
    input logic dispatch_ready,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic [1:0] done_outcome,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_error
);

  localparam logic [MAX_JOB_SLOTS-1:0] SLOT_MASK = MAX_JOB_SLOTS'((1 << JOB_SLOTS) - 1);

  logic slot_available;
  logic [SLOT_W-1:0] free_slot;
  logic reserve_valid;
  logic copy_valid;
  logic release_valid;
  logic slots_empty;
  uln_job_t copy_job;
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
  logic free_valid;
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

  assign dispatch.ready = dispatch_ready;
  assign done.valid = done_valid;
  assign done.slot = done_slot;

  // pipeline outcomes that matter to the table
  always_comb begin
    done.result = '0;
    case (done_outcome)
      2'd0: done.result.status = ST_OK;
      2'd1: done.result.status = ST_TB_CRC_FAIL;
      2'd2: done.result.status = ST_DESC_ERROR;
      default: done.result.status = ST_UNSUPPORTED;
    endcase
  end

  // every ring holds two posted jobs at the start of a four-entry ring, so an abort of either
  // sequence number finds it posted
  logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES];
  logic [SEQ_W-1:0] ring_seq[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ring_cons[q] = '0;
      ring_seq[q]  = '0;
      ring_prod[q] = RING_IDX_W'(2);
      ring_size[q] = RING_IDX_W'(4);
    end
  end

  // a fetch reserves the lowest free slot, then copies into it or gives it back
  assign reserve_valid = reserve_request;
  assign copy_valid = fetch_done && fetch_keep;
  assign release_valid = fetch_done && !fetch_keep;

  // new jobs use two sequence numbers and small process numbers, other fields are zero
  always_comb begin
    copy_job = '0;
    copy_job.queue_id = new_queue;
    copy_job.seq = SEQ_W'(new_seq);
    copy_job.desc.opcode = new_decode ? OP_DECODE : OP_ENCODE;
    copy_job.desc.retry_en = new_retry;
    copy_job.desc.harq_en = new_harq;
    copy_job.desc.harq_first = new_first;
    copy_job.desc.harq_pid = HARQ_PID_W'(new_pid);
  end

  // A HARQ decode job with RETRY set in a build without retry is refused as unsupported and never
  // combines. The harness decides this from the descriptor, not from the lock.
  function automatic logic harq_job(uln_job_t job);
    return (job.desc.opcode == OP_DECODE) && job.desc.harq_en && (RETRY_EN || !job.desc.retry_en);
  endfunction

  function automatic logic refused_job(uln_job_t job);
    return (job.desc.opcode == OP_DECODE) && job.desc.harq_en && !RETRY_EN && job.desc.retry_en;
  endfunction

  // the completion writer commits a finished slot that the lock does not hold back, and frees
  // a committed slot later
  logic [MAX_JOB_SLOTS-1:0] recorded;

  assign commit_valid = commit_request && cpl_candidate[commit_pick] && !commit_hold[commit_pick]
      && !abort_busy;
  assign free_valid = free_request && recorded[free_pick];

  uln_job_table #(
      .JOB_SLOTS(JOB_SLOTS)
  ) u_job_table (
      .clk(clk),
      .rst_n(rst_n),
      .slot_available(slot_available),
      .free_slot(free_slot),
      .reserve_valid(reserve_valid),
      .reserve_slot(free_slot),
      .copy_valid(copy_valid),
      .copy_slot(fetch_slot),
      .copy_job(copy_job),
      .copy_aborted(copy_aborted),
      .release_valid(release_valid),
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
      .abort_seq(SEQ_W'(abort_seq)),
      .abort_busy(abort_busy),
      .abort_done(abort_done),
      .abort_status(abort_status),
      .pending_valid(pending_valid),
      .pending_queue(pending_queue),
      .pending_seq(pending_seq),
      .dispatch(dispatch),
      .done(done),
      .slot_bus_error(slot_bus_error),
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
      .RETRY_EN (RETRY_EN),
      .ENTRIES  (ENTRIES)
  ) u_harq_lock (
      .clk(clk),
      .rst_n(rst_n),
      .slot_job(slot_job),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .copy_valid(copy_valid),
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
      .clear_pid(HARQ_PID_W'(clear_pid)),
      .full_error_clear(full_error_clear),
      .entry_valid(entry_valid),
      .entry_pid(entry_pid),
      .entry_count(entry_count),
      .table_full(table_full),
      .full_event(full_event),
      .full_error(full_error)
  );

  // reset for one cycle
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  // harness bookkeeping
  logic [MAX_JOB_SLOTS-1:0] fetching;
  logic [1:0] recent_reserve;
  logic [MAX_JOB_SLOTS-1:0] in_pipeline;
  logic [MAX_JOB_SLOTS-1:0] combining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetching <= '0;
      recent_reserve <= '0;
      in_pipeline <= '0;
      recorded <= '0;
    end else begin
      recent_reserve <= {recent_reserve[0], reserve_valid};
      if (fetch_done) begin
        fetching[fetch_slot] <= 1'b0;
      end
      if (reserve_valid) begin
        fetching[free_slot] <= 1'b1;
      end
      if (done_valid) begin
        in_pipeline[done_slot] <= 1'b0;
      end
      if (dispatch.valid && dispatch_ready) begin
        in_pipeline[dispatch.slot] <= 1'b1;
      end
      if (commit_valid) begin
        recorded[commit_pick] <= 1'b1;
      end
      if (free_valid) begin
        recorded[free_pick] <= 1'b0;
      end
    end
  end

  // a HARQ decode job may combine from the pipeline's acceptance until its commit
  logic dispatch_harq;

  assign dispatch_harq = harq_job(dispatch.job);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combining <= '0;
    end else begin
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (commit_valid && commit_pick == SLOT_W'(s)) begin
          combining[s] <= 1'b0;
        end
        if (dispatch.valid && dispatch_ready && dispatch.slot == SLOT_W'(s)) begin
          combining[s] <= dispatch_harq;
        end
      end
    end
  end

  // HARQ jobs aborted while pending, from the copy until their commit, and for every slot those of
  // them that were copied before it
  logic [PENDING_ABORTS-1:0] copy_pending_hit;
  logic copy_pending_abort;
  logic [MAX_JOB_SLOTS-1:0] commit_now;
  logic [MAX_JOB_SLOTS-1:0] abort_open;
  logic [MAX_JOB_SLOTS-1:0] abort_before[MAX_JOB_SLOTS];

  always_comb begin
    for (int i = 0; i < PENDING_ABORTS; i++) begin
      copy_pending_hit[i] = pending_valid[i] && pending_queue[i] == copy_job.queue_id
          && pending_seq[i] == copy_job.seq;
    end
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      commit_now[s] = commit_valid && commit_pick == SLOT_W'(s);
    end
  end

  assign copy_pending_abort = copy_valid && harq_job(copy_job) && copy_pending_hit != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_open <= '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        abort_before[s] <= '0;
      end
    end else begin
      abort_open <= abort_open & ~commit_now;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        abort_before[s] <= abort_before[s] & ~commit_now;
      end
      if (copy_valid) begin
        abort_open[fetch_slot]   <= copy_pending_abort;
        abort_before[fetch_slot] <= abort_open & ~commit_now;
      end
    end
  end

  // environment
  always_comb begin
    assume (rst_n == reset_seen);
    // the free slot is registered, so reserves are two cycles apart as in the ring fetch
    if (reserve_request) begin
      assume (slot_available && recent_reserve == '0);
    end
    if (fetch_done) begin
      assume (fetching[fetch_slot] && !abort_busy);
    end
    if (abort_valid) begin
      assume (!abort_busy);
    end
    if (done_valid) begin
      assume (in_pipeline[done_slot]);
    end
    if (commit_request) begin
      assume (int'(commit_pick) < JOB_SLOTS);
    end
    if (free_request) begin
      assume (int'(free_pick) < JOB_SLOTS);
    end
  end

  // a HARQ process is never combined by two jobs at once, a combining job is never dispatched on a
  // process in the table nor checked while an earlier job on it aborted while pending has not
  // committed, and the table holds each process once
  logic take_harq;
  logic check_valid;
  logic check_combining;

  assign take_harq = harq_job(slot_job[take_slot]);
  assign check_valid = u_job_table.dispatch_load || u_job_table.reject_load;
  assign check_combining = slot_harq[take_slot] && !slot_job[take_slot].desc.harq_first;

  always_comb begin
    if (rst_n && CHECKS[0]) begin
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        for (int t = s + 1; t < MAX_JOB_SLOTS; t++) begin
          assert (!(combining[s] && combining[t] && slot_job[s].desc.harq_pid
                    == slot_job[t].desc.harq_pid));
        end
      end
      if (take_valid && take_harq && !slot_job[take_slot].desc.harq_first) begin
        for (int e = 0; e < ENTRIES; e++) begin
          assert (!(entry_valid[e] && entry_pid[e] == slot_job[take_slot].desc.harq_pid));
        end
      end
      if (check_valid && check_combining) begin
        for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
          assert (!(abort_before[take_slot][s] && slot_harq[s]
                    && slot_job[s].desc.harq_pid == slot_job[take_slot].desc.harq_pid));
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        for (int f = e + 1; f < ENTRIES; f++) begin
          assert (!(entry_valid[e] && entry_valid[f] && entry_pid[e] == entry_pid[f]));
        end
      end
    end
  end

  // Every HARQ job that a later job of its process, killed, has committed ahead of is marked. The
  // commit of a marked job leaves the process in the table unless a register clear names it.
  logic [MAX_JOB_SLOTS-1:0] job_open;
  logic [MAX_JOB_SLOTS-1:0] copied_before[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] overtaken;
  logic [MAX_JOB_SLOTS-1:0] slot_is_harq;
  logic commit_killed;
  logic keep_release;
  logic [HARQ_PID_W-1:0] keep_pid;
  logic keep_present;
  logic keep_expected;
  logic [HARQ_PID_W-1:0] keep_expected_pid;
  logic kept;

  function automatic logic pid_in_table(logic [HARQ_PID_W-1:0] wanted);
    logic found;
    found = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      found |= entry_valid[e] && entry_pid[e] == wanted;
    end
    return found;
  endfunction

  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      slot_is_harq[s] = harq_job(slot_job[s]);
    end
  end

  assign commit_killed = commit_valid && slot_is_harq[commit_pick] && slot_killed[commit_pick];
  assign keep_present = pid_in_table(keep_pid);
  assign kept = pid_in_table(keep_expected_pid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= '0;
      overtaken <= '0;
      keep_release <= 1'b0;
      keep_pid <= '0;
      keep_expected <= 1'b0;
      keep_expected_pid <= '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        copied_before[s] <= '0;
      end
    end else begin
      job_open <= job_open & ~commit_now;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        copied_before[s] <= copied_before[s] & ~commit_now;
        if (commit_killed && copied_before[commit_pick][s] && slot_is_harq[s]
            && slot_job[s].desc.harq_pid == slot_job[commit_pick].desc.harq_pid) begin
          overtaken[s] <= 1'b1;
        end
      end
      if (copy_valid) begin
        job_open[fetch_slot] <= 1'b1;
        copied_before[fetch_slot] <= job_open & ~commit_now;
        overtaken[fetch_slot] <= 1'b0;
      end
      keep_release <= commit_valid && slot_is_harq[commit_pick] && overtaken[commit_pick];
      keep_pid <= slot_job[commit_pick].desc.harq_pid;
      keep_expected <= keep_release && keep_present
          && !(clear_valid && HARQ_PID_W'(clear_pid) == keep_pid);
      keep_expected_pid <= keep_pid;
    end
  end

  always_comb begin
    if (rst_n && CHECKS[0] && keep_expected) begin
      assert (kept);
    end
  end

  // A refused job holds no process and sits in no same-process or earlier-job set, so the lock
  // treats every other job as if it had never been posted. It is never turned away as HARQ invalid,
  // and its commit enters nothing in the table.
  logic [MAX_JOB_SLOTS-1:0] refused;
  logic release_refused;

  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      refused[s] = refused_job(slot_job[s]) && SLOT_MASK[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_refused <= 1'b0;
    end else begin
      release_refused <= commit_valid && refused[commit_pick];
    end
  end

  always_comb begin
    if (rst_n && CHECKS[3]) begin
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (refused[s]) begin
          assert (!u_harq_lock.owner[s] && !u_harq_lock.abort_owner[s]);
          assert (!dispatch_reject[s]);
          assert (u_harq_lock.earlier[s] == '0 && u_harq_lock.same_pid[s] == '0);
        end
        for (int t = 0; t < MAX_JOB_SLOTS; t++) begin
          if (refused[t]) begin
            assert (!u_harq_lock.earlier[s][t] && !u_harq_lock.same_pid[s][t]);
          end
        end
      end
      if (release_refused) begin
        assert (!u_harq_lock.insert);
      end
    end
  end

  // The owner hold of a waiting job is proved to imply its copy-order hold. The hold by a job
  // aborted while pending does not, because that job may have been copied after the waiting one.
  // The cover reaches such a state, which needs three slots.
  logic [MAX_JOB_SLOTS-1:0] owner_hold;
  logic [MAX_JOB_SLOTS-1:0] abort_hold;
  logic [MAX_JOB_SLOTS-1:0] order_hold;

  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      owner_hold[s] = (u_harq_lock.owner & u_harq_lock.same_pid[s]) != '0;
      abort_hold[s] = (u_harq_lock.abort_owner & u_harq_lock.same_pid[s]) != '0;
      order_hold[s] = u_harq_lock.earlier[s] != '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (CHECKS[1] && u_job_table.waiting[s] && owner_hold[s]) begin
          assert (order_hold[s]);
        end
        if (CHECKS[2]) begin
          cover (u_job_table.waiting[s] && abort_hold[s] && !order_hold[s]);
        end
      end
    end
  end

endmodule
