`default_nettype none

module uln_harq_hold_chk
  import uln_pkg::*;
#(
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // copy into a slot, at the lock
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input logic [3:0] copy_opcode,
    input logic copy_harq_en,
    input logic copy_retry_en,
    input logic [HARQ_PID_W-1:0] copy_pid,
    input logic copy_aborted,

    // dispatch
    input logic dispatch_valid,
    input logic dispatch_ready,
    input logic [SLOT_W-1:0] dispatch_slot,
    input logic [3:0] dispatch_opcode,
    input logic dispatch_harq_en,
    input logic dispatch_retry_en,
    input logic [HARQ_PID_W-1:0] dispatch_pid,
    input logic [MAX_JOB_SLOTS-1:0] dispatch_allow,
    input logic [MAX_JOB_SLOTS-1:0] dispatch_reject,

    // holders as the lock keeps them, and the invalid-process table
    input logic [MAX_JOB_SLOTS-1:0] lock_holders,
    input logic [HARQ_INVALID_ENTRIES-1:0] entry_valid,

    // record issue and the commit seen by the lock
    input logic record_valid,
    input logic [SLOT_W-1:0] record_slot,
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,
    input logic [MAX_JOB_SLOTS-1:0] slot_killed,

    // table contents and register clears
    input logic [HARQ_PID_W-1:0] entry_pid[HARQ_INVALID_ENTRIES],
    input logic clear_valid,
    input logic [HARQ_PID_W-1:0] clear_pid
);

  logic [MAX_JOB_SLOTS-1:0] harq_job;
  logic [MAX_JOB_SLOTS-1:0] refused;
  logic [HARQ_PID_W-1:0] pid[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] holding;
  logic [MAX_JOB_SLOTS-1:0] aborted_holder;
  logic [MAX_JOB_SLOTS-1:0] waiting;
  logic [MAX_JOB_SLOTS-1:0] open_slot;
  logic [MAX_JOB_SLOTS-1:0] copied_before[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] release_now;
  logic dispatch_fire;
  logic dispatch_harq;
  logic copy_harq;
  logic copy_refused;

  // a decode job with HARQ set that the build refuses as unsupported is no HARQ job
  function automatic logic is_refused(logic harq_en, logic retry_en);
    return harq_en && (!HARQ_EN || (retry_en && !RETRY_EN));
  endfunction

  function automatic logic is_harq_job(logic [3:0] opcode, logic harq_en, logic retry_en);
    return opcode == OP_DECODE && harq_en && !is_refused(harq_en, retry_en);
  endfunction

  assign dispatch_fire = dispatch_valid && dispatch_ready;
  assign dispatch_harq = is_harq_job(dispatch_opcode, dispatch_harq_en, dispatch_retry_en);
  assign copy_harq = is_harq_job(copy_opcode, copy_harq_en, copy_retry_en);
  assign copy_refused = copy_opcode == OP_DECODE && is_refused(copy_harq_en, copy_retry_en);

  // The completion unit commits a record one cycle before the registered request reaches the
  // data mover, so a hold ends at the commit or at the request, whichever comes first. The
  // commit itself is tied to the request below.
  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      release_now[s] = (record_valid && record_slot == SLOT_W'(s))
          || (commit_valid && commit_slot == SLOT_W'(s));
    end
  end

  // holders of each slot, from dispatch (or from the copy of a job aborted while pending) to the
  // issue of its record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      harq_job <= '0;
      refused <= '0;
      holding <= '0;
      aborted_holder <= '0;
      waiting <= '0;
      open_slot <= '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        pid[s] <= '0;
        copied_before[s] <= '0;
      end
    end else begin
      holding <= holding & ~release_now;
      aborted_holder <= aborted_holder & ~release_now;
      waiting <= waiting & ~release_now;
      open_slot <= open_slot & ~release_now;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        copied_before[s] <= copied_before[s] & ~release_now;
      end

      if (copy_valid) begin
        harq_job[copy_slot] <= copy_harq;
        refused[copy_slot] <= copy_refused;
        pid[copy_slot] <= copy_pid;
        open_slot[copy_slot] <= 1'b1;
        copied_before[copy_slot] <= open_slot & ~release_now;
        waiting[copy_slot] <= !copy_aborted;
        holding[copy_slot] <= copy_aborted && copy_harq;
        aborted_holder[copy_slot] <= copy_aborted && copy_harq;
      end

      if (dispatch_fire) begin
        waiting[dispatch_slot] <= 1'b0;
        holding[dispatch_slot] <= dispatch_harq;
      end
    end
  end

  // slots other than s that hold process p
  function automatic logic [MAX_JOB_SLOTS-1:0] holders_of(logic [HARQ_PID_W-1:0] wanted,
                                                          int unsigned s);
    logic [MAX_JOB_SLOTS-1:0] found;
    for (int t = 0; t < MAX_JOB_SLOTS; t++) begin
      found[t] = holding[t] && harq_job[t] && pid[t] == wanted && t != s;
    end
    return found;
  endfunction

  logic [MAX_JOB_SLOTS-1:0] dispatch_blockers;

  assign dispatch_blockers = holders_of(dispatch_pid, int'(dispatch_slot));

  // a HARQ job is dispatched only while no other job holds its process
  a_harq_dispatch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_fire && dispatch_harq |-> dispatch_blockers == '0);

  // the lock lets a waiting job go only when every other dispatched holder has issued its record
  for (genvar s = 0; s < MAX_JOB_SLOTS; s++) begin : g_slot
    logic [MAX_JOB_SLOTS-1:0] blockers;

    assign blockers = holders_of(pid[s], s) & ~aborted_holder;

    a_harq_allow_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[s] && harq_job[s] && dispatch_allow[s] |-> blockers == '0);
  end

  // jobs of one process are dispatched in copy order, each after the records of those before it
  function automatic logic [MAX_JOB_SLOTS-1:0] earlier_of(logic [HARQ_PID_W-1:0] wanted,
                                                          logic [SLOT_W-1:0] s);
    logic [MAX_JOB_SLOTS-1:0] found;
    for (int t = 0; t < MAX_JOB_SLOTS; t++) begin
      found[t] = open_slot[t] && harq_job[t] && pid[t] == wanted && copied_before[s][t];
    end
    return found;
  endfunction

  a_harq_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_fire && dispatch_harq |-> earlier_of(dispatch_pid, dispatch_slot) == '0);

  // A refused job neither waits for its process nor holds it, is never turned away as HARQ
  // invalid, and its commit enters nothing in the table. A table entry appears two cycles after
  // the commit that makes it.
  logic [1:0] refused_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_commit <= '0;
    end else begin
      refused_commit <= {refused_commit[0], commit_valid && refused[commit_slot]};
    end
  end

  for (genvar s = 0; s < MAX_JOB_SLOTS; s++) begin : g_refused
    a_refused_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_slot[s] && refused[s] |-> dispatch_allow[s] && !dispatch_reject[s]);
    a_refused_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_slot[s] && refused[s] |-> !lock_holders[s]);
  end

  a_refused_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused_commit[1] |-> (entry_valid & ~$past(entry_valid)) == '0);

  // A commit of a HARQ job that a later job of its process, killed, has committed ahead of leaves
  // the process in the table. The check runs in the cycle after its table update and skips a
  // register clear of the process in the update cycle.
  logic [MAX_JOB_SLOTS-1:0] overtaking;
  logic [MAX_JOB_SLOTS-1:0] overtaken;
  logic keep_release;
  logic [HARQ_PID_W-1:0] keep_pid;
  logic keep_present;
  logic keep_cleared;
  logic keep_expected;
  logic [HARQ_PID_W-1:0] keep_expected_pid;
  logic kept;
  logic commit_killed;

  function automatic logic in_table(logic [HARQ_PID_W-1:0] wanted);
    logic found;
    found = 1'b0;
    for (int e = 0; e < HARQ_INVALID_ENTRIES; e++) begin
      found |= entry_valid[e] && entry_pid[e] == wanted;
    end
    return found;
  endfunction

  assign commit_killed = commit_valid && harq_job[commit_slot] && slot_killed[commit_slot];
  assign overtaking = commit_killed ? earlier_of(pid[commit_slot], commit_slot) : '0;
  assign keep_present = in_table(keep_pid);
  assign keep_cleared = clear_valid && clear_pid == keep_pid;
  assign kept = in_table(keep_expected_pid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overtaken <= '0;
      keep_release <= 1'b0;
      keep_pid <= '0;
      keep_expected <= 1'b0;
      keep_expected_pid <= '0;
    end else begin
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (copy_valid && copy_slot == SLOT_W'(s)) begin
          overtaken[s] <= 1'b0;
        end else if (overtaking[s]) begin
          overtaken[s] <= 1'b1;
        end
      end
      keep_release <= commit_valid && harq_job[commit_slot] && overtaken[commit_slot];
      keep_pid <= pid[commit_slot];
      keep_expected <= keep_release && keep_present && !keep_cleared;
      keep_expected_pid <= keep_pid;
    end
  end

  a_harq_overtaken_keeps_entry :
  assert property (@(posedge clk) disable iff (!rst_n) keep_expected |-> kept);

  // every commit the lock sees is followed by its record's request in the next cycle
  a_harq_commit_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |=> record_valid && record_slot == $past(
      commit_slot
  ));

endmodule

`default_nettype wire
