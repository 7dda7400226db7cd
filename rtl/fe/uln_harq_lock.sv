module uln_harq_lock
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8,
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1,
    parameter int unsigned ENTRIES = HARQ_INVALID_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // jobs in slots
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] slot_has_result,
    input uln_job_result_t slot_result[MAX_JOB_SLOTS],
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input uln_job_t copy_job,
    input logic copy_aborted,
    output logic [MAX_JOB_SLOTS-1:0] slot_harq,

    // dispatch
    input logic take_valid,
    input logic [SLOT_W-1:0] take_slot,
    output logic [MAX_JOB_SLOTS-1:0] dispatch_allow,
    output logic [MAX_JOB_SLOTS-1:0] dispatch_reject,

    // completion
    input logic [MAX_JOB_SLOTS-1:0] slot_killed,
    input logic [MAX_JOB_SLOTS-1:0] slot_ready,
    output logic [MAX_JOB_SLOTS-1:0] commit_hold,
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,

    // registers
    input logic clear_valid,
    input logic [HARQ_PID_W-1:0] clear_pid,
    input logic full_error_clear,
    output logic [ENTRIES-1:0] entry_valid,
    output logic [HARQ_PID_W-1:0] entry_pid[ENTRIES],
    output logic [3:0] entry_count,
    output logic table_full,
    output logic full_event,
    output logic full_error
);

  localparam logic [MAX_JOB_SLOTS-1:0] SLOT_MASK = MAX_JOB_SLOTS'((1 << JOB_SLOTS) - 1);

  // a job that the build refuses as unsupported is no HARQ job, so it never waits for, holds or
  // enters its process
  function automatic logic is_harq_job(logic [3:0] opcode, logic harq_en, logic retry_en);
    return HARQ_EN && (opcode == OP_DECODE) && harq_en && (RETRY_EN || !retry_en);
  endfunction

  logic [MAX_JOB_SLOTS-1:0] slot_first;
  logic [MAX_JOB_SLOTS-1:0] slot_decoded;
  logic [HARQ_PID_W-1:0] slot_pid[MAX_JOB_SLOTS];
  logic copy_harq;
  logic [HARQ_PID_W-1:0] copy_pid;

  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      slot_harq[j] = is_harq_job(slot_job[j].desc.opcode, slot_job[j].desc.harq_en,
                                 slot_job[j].desc.retry_en);
      slot_first[j] = slot_job[j].desc.harq_first;
      slot_pid[j] = slot_job[j].desc.harq_pid;
      slot_decoded[j] = slot_has_result[j] && !slot_killed[j]
          && (slot_result[j].status == ST_OK || slot_result[j].status == ST_TB_CRC_FAIL);
    end
  end

  assign copy_harq = is_harq_job(copy_job.desc.opcode, copy_job.desc.harq_en,
                                 copy_job.desc.retry_en);
  assign copy_pid  = copy_job.desc.harq_pid;

  logic [MAX_JOB_SLOTS-1:0] owner;
  logic [MAX_JOB_SLOTS-1:0] abort_owner;

  // same-process pairs among slots, written when a job is copied in
  logic [MAX_JOB_SLOTS-1:0] same_pid[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] copy_same;

  // slots holding a job until its commit, and the earlier jobs of the same process in them
  logic [MAX_JOB_SLOTS-1:0] live;
  logic [MAX_JOB_SLOTS-1:0] earlier[MAX_JOB_SLOTS];

  // slot jobs whose process is in the table
  logic [MAX_JOB_SLOTS-1:0] in_table;
  logic [MAX_JOB_SLOTS-1:0] full_wait;
  logic copy_in_table;
  logic [ENTRIES-1:0] copy_match;

  // commit, second stage
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic release_enter;
  logic release_clear;
  logic [HARQ_PID_W-1:0] release_pid;

  // jobs overtaken by the record of a later killed job of their process
  logic [MAX_JOB_SLOTS-1:0] later_killed;
  logic [MAX_JOB_SLOTS-1:0] release_overtaken;
  logic commit_overtaken;

  // table updates
  logic [ENTRIES-1:0] release_hit;
  logic [ENTRIES-1:0] clear_hit;
  logic [ENTRIES-1:0] free_entry;
  logic insert;
  logic register_clear;
  logic [MAX_JOB_SLOTS-1:0] slot_is_release;
  logic [MAX_JOB_SLOTS-1:0] slot_is_clear;

  always_comb begin
    for (int k = 0; k < MAX_JOB_SLOTS; k++) begin
      copy_same[k] = copy_harq && slot_harq[k] && (slot_pid[k] == copy_pid)
          && (copy_slot != SLOT_W'(k)) && SLOT_MASK[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        same_pid[j] <= '0;
      end
    end else if (copy_valid) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (copy_slot == SLOT_W'(j)) begin
          same_pid[j] <= copy_same;
        end else begin
          same_pid[j][copy_slot] <= copy_same[j];
        end
      end
    end
  end

  // A job waits for every earlier job of its process to commit, dispatched or not, because a job
  // of another ring may otherwise pass an earlier one that waits behind its own ring.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        earlier[j] <= '0;
      end
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (copy_valid && copy_slot == SLOT_W'(j)) begin
          live[j] <= 1'b1;
          earlier[j] <= copy_same & live;
        end else if (release_valid && release_slot == SLOT_W'(j)) begin
          live[j] <= 1'b0;
        end
        if (release_valid) begin
          earlier[j][release_slot] <= 1'b0;
        end
      end
    end
  end

  // ownership from dispatch until the commit has updated the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (release_valid && release_slot == SLOT_W'(j)) begin
          owner[j] <= 1'b0;
        end
        if (take_valid && take_slot == SLOT_W'(j) && slot_harq[j] && SLOT_MASK[j]) begin
          owner[j] <= 1'b1;
        end
      end
    end
  end

  // A job aborted while pending is never taken, so it holds its process from the copy instead.
  // Its record can wait on the completion ring, and no job on the process is checked before then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_owner <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (release_valid && release_slot == SLOT_W'(j)) begin
          abort_owner[j] <= 1'b0;
        end
        if (copy_valid && copy_slot == SLOT_W'(j) && SLOT_MASK[j]) begin
          abort_owner[j] <= copy_aborted && copy_harq;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      dispatch_allow[j]  = (((owner | abort_owner) & same_pid[j]) == '0) && (earlier[j] == '0);
      dispatch_reject[j] = slot_harq[j] && !slot_first[j] && in_table[j];
    end
  end

  // an entry is needed when a killed job's process is not yet in the table, and it waits while
  // the table is full or another entry is still being written
  assign table_full = &entry_valid;

  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      commit_hold[j] = slot_harq[j] && slot_killed[j] && !in_table[j]
          && (table_full || (release_valid && release_enter)) && SLOT_MASK[j];
    end
  end

  // A killed job can commit ahead of the earlier jobs of its process, because it needs no dispatch.
  // Those jobs are marked so that a first transmission among them leaves the entry in the table,
  // and a commit in the cycle of the killed job's release reads the mark through the bypass.
  assign release_overtaken = (release_valid && release_enter) ? (earlier[release_slot] & SLOT_MASK)
      : '0;
  assign commit_overtaken = later_killed[commit_slot] || release_overtaken[commit_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      later_killed <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (copy_valid && copy_slot == SLOT_W'(j)) begin
          later_killed[j] <= 1'b0;
        end else if (release_overtaken[j]) begin
          later_killed[j] <= 1'b1;
        end
      end
    end
  end

  // the one-cycle hold behind an entry being written is not a full table
  assign full_event = (table_full && (commit_hold & slot_ready) != '0) || (full_wait != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_slot  <= '0;
      release_enter <= 1'b0;
      release_clear <= 1'b0;
      release_pid   <= '0;
    end else begin
      release_valid <= commit_valid;
      if (commit_valid) begin
        release_slot <= commit_slot;
        release_enter <= slot_harq[commit_slot] && slot_killed[commit_slot];
        release_clear <= slot_harq[commit_slot] && slot_first[commit_slot]
            && slot_decoded[commit_slot] && !commit_overtaken;
        release_pid <= slot_pid[commit_slot];
      end
    end
  end

  // table
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      release_hit[e] = entry_valid[e] && (entry_pid[e] == release_pid);
      clear_hit[e]   = entry_valid[e] && (entry_pid[e] == clear_pid);
    end
    free_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        free_entry = '0;
        free_entry[e] = 1'b1;
      end
    end
  end

  // a register clear meeting a new entry for the same process leaves the entry in place
  assign insert = release_valid && release_enter && (release_hit == '0);
  assign register_clear = clear_valid && !(release_valid && release_enter
      && (release_pid == clear_pid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        entry_pid[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if ((register_clear && clear_hit[e]) || (release_valid && release_clear && release_hit[e]))
        begin
          entry_valid[e] <= 1'b0;
          entry_pid[e]   <= '0;
        end
        if (insert && free_entry[e]) begin
          entry_valid[e] <= 1'b1;
          entry_pid[e]   <= release_pid;
        end
      end
    end
  end

  assign entry_count = 4'($countones(entry_valid));

  // per-slot view of the table, kept in step with it
  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      slot_is_release[j] = (slot_pid[j] == release_pid);
      slot_is_clear[j]   = (slot_pid[j] == clear_pid);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      copy_match[e] = entry_valid[e] && (entry_pid[e] == copy_pid);
    end
    copy_in_table = ((copy_match != '0) && !(register_clear && clear_pid == copy_pid)
        && !(release_valid && release_clear && release_pid == copy_pid))
        || (insert && release_pid == copy_pid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_table <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (copy_valid && copy_slot == SLOT_W'(j)) begin
          in_table[j] <= copy_in_table;
        end else if (insert && slot_is_release[j]) begin
          in_table[j] <= 1'b1;
        end else if ((register_clear && slot_is_clear[j])
            || (release_valid && release_clear && slot_is_release[j])) begin
          in_table[j] <= 1'b0;
        end
      end
    end
  end

  // A completion that met a full table still waits in the cycles between the freeing of an entry
  // and its own commit, so it keeps the error bits set until the commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_wait <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (commit_valid && commit_slot == SLOT_W'(j)) begin
          full_wait[j] <= 1'b0;
        end else if (table_full && commit_hold[j] && slot_ready[j]) begin
          full_wait[j] <= 1'b1;
        end
      end
    end
  end

  // GLOBAL_ERROR bit 1 is set again in every cycle a completion still waits for an entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_error <= 1'b0;
    end else if (full_event) begin
      full_error <= 1'b1;
    end else if (full_error_clear) begin
      full_error <= 1'b0;
    end
  end

endmodule
