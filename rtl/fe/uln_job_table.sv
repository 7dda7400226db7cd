module uln_job_table
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8
) (
    input logic clk,
    input logic rst_n,

    // slot allocation for the fetch
    output logic slot_available,
    output logic [SLOT_W-1:0] free_slot,
    input logic reserve_valid,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input uln_job_t copy_job,
    output logic copy_aborted,
    input logic release_valid,
    input logic [SLOT_W-1:0] release_slot,
    output logic slots_empty,

    // ring state seen by an abort
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [SEQ_W-1:0] ring_seq[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] ring_enable,
    input logic [NUM_QUEUES-1:0] ring_enable_rise,

    // abort
    input logic abort_valid,
    input logic [QUEUE_W-1:0] abort_queue,
    input logic [SEQ_W-1:0] abort_seq,
    output logic abort_busy,
    output logic abort_done,
    output logic [1:0] abort_status,
    output logic [PENDING_ABORTS-1:0] pending_valid,
    output logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS],
    output logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS],

    // pipeline
    uln_job_if.source dispatch,
    uln_job_done_if.sink done,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_error,
    output uln_job_t slot_job[MAX_JOB_SLOTS],
    output logic [MAX_JOB_SLOTS-1:0] kill,

    // HARQ lock
    input logic [MAX_JOB_SLOTS-1:0] dispatch_allow = '1,
    input logic [MAX_JOB_SLOTS-1:0] dispatch_reject = '0,
    output logic take_valid,
    output logic [SLOT_W-1:0] take_slot,
    output logic [MAX_JOB_SLOTS-1:0] slot_rejected,
    output logic [NUM_QUEUES-1:0] queue_blocked,

    // completion
    output logic [MAX_JOB_SLOTS-1:0] cpl_candidate,
    output logic [MAX_JOB_SLOTS-1:0] slot_killed,
    output logic [MAX_JOB_SLOTS-1:0] slot_bus_killed,
    output logic [MAX_JOB_SLOTS-1:0] slot_has_result,
    output uln_job_result_t slot_result[MAX_JOB_SLOTS],
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot_done
);

  localparam logic [MAX_JOB_SLOTS-1:0] SLOT_MASK = MAX_JOB_SLOTS'((1 << JOB_SLOTS) - 1);
  localparam int unsigned FILL_W = RING_IDX_W + 1;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FETCH,
    SLOT_HELD
  } slot_state_e;

  typedef enum logic [1:0] {
    AB_IDLE,
    AB_MATCH,
    AB_FILL,
    AB_DECIDE
  } abort_state_e;

  slot_state_e state[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] held;
  logic [MAX_JOB_SLOTS-1:0] free_mask;
  logic [MAX_JOB_SLOTS-1:0] dispatched;
  logic [MAX_JOB_SLOTS-1:0] finished;
  logic [MAX_JOB_SLOTS-1:0] committed;
  logic [MAX_JOB_SLOTS-1:0] killed;
  logic [MAX_JOB_SLOTS-1:0] bus_killed;
  logic [MAX_JOB_SLOTS-1:0] has_result;
  logic [MAX_JOB_SLOTS-1:0] rejected;
  uln_job_t job_store[MAX_JOB_SLOTS];
  uln_job_result_t result_store[MAX_JOB_SLOTS];

  // dispatch order
  logic [MAX_JOB_SLOTS-1:0] ahead[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] waiting;
  logic [MAX_JOB_SLOTS-1:0] same_queue[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] startable;
  logic [MAX_JOB_SLOTS-1:0] oldest;
  logic [SLOT_W-1:0] oldest_slot;
  logic dispatch_load;
  logic reject_load;

  // kills
  logic [MAX_JOB_SLOTS-1:0] kill_now;
  logic [MAX_JOB_SLOTS-1:0] kill_by_abort;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_in_abort;
  logic [PENDING_ABORTS-1:0] copy_hit;

  // abort decision
  abort_state_e abort_state;
  logic [QUEUE_W-1:0] ab_queue;
  logic [SEQ_W-1:0] ab_seq;
  logic [MAX_JOB_SLOTS-1:0] ab_match;
  logic [SEQ_W-1:0] ab_offset;
  logic [FILL_W-1:0] ab_fill_diff;
  logic [RING_IDX_W-1:0] ab_size;
  logic [RING_IDX_W-1:0] ab_fill;
  logic ab_enabled;
  logic [PENDING_ABORTS-1:0] ab_duplicate;
  logic [MAX_JOB_SLOTS-1:0] ab_live;
  logic ab_kill;
  logic ab_refuse_slot;
  logic ab_posted;
  logic [PENDING_ABORTS-1:0] ab_free_entry;
  logic [PENDING_ABORTS-1:0] ab_insert;

  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      held[j] = (state[j] == SLOT_HELD);
      free_mask[j] = (state[j] == SLOT_FREE) && SLOT_MASK[j];
    end
  end

  // free slot, lowest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_available <= 1'b0;
      free_slot <= '0;
      slots_empty <= 1'b1;
    end else begin
      slot_available <= |free_mask;
      for (int j = MAX_JOB_SLOTS - 1; j >= 0; j--) begin
        if (free_mask[j]) begin
          free_slot <= SLOT_W'(j);
        end
      end
      slots_empty <= (free_mask == SLOT_MASK);
    end
  end

  // pending abort met at the copy
  always_comb begin
    for (int i = 0; i < PENDING_ABORTS; i++) begin
      copy_hit[i] = pending_valid[i] && (pending_queue[i] == copy_job.queue_id)
          && (pending_seq[i] == copy_job.seq);
    end
  end

  assign copy_aborted = copy_valid && |copy_hit;

  // oldest job that may start. A job waits behind older jobs of its own queue and while its HARQ
  // process is held, and jobs of other queues pass it.
  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      waiting[j] = held[j] && !dispatched[j] && !killed[j] && !rejected[j];
      for (int k = 0; k < MAX_JOB_SLOTS; k++) begin
        same_queue[j][k] = (job_store[j].queue_id == job_store[k].queue_id);
      end
    end
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      startable[j] = waiting[j] && dispatch_allow[j]
          && ((ahead[j] & waiting & same_queue[j]) == '0);
    end
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      oldest[j] = startable[j] && ((ahead[j] & startable) == '0);
    end
    oldest_slot = '0;
    for (int j = MAX_JOB_SLOTS - 1; j >= 0; j--) begin
      if (oldest[j]) begin
        oldest_slot = SLOT_W'(j);
      end
    end
  end

  // a combining job on a process in the invalid-process table completes without dispatch
  assign reject_load = !dispatch.valid && |(oldest & dispatch_reject);
  assign dispatch_load = !dispatch.valid && |(oldest & ~dispatch_reject);
  assign take_valid = dispatch_load;
  assign take_slot = oldest_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_blocked <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_blocked[q] <= 1'b0;
        for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
          if (waiting[j] && !dispatch_allow[j] && job_store[j].queue_id == QUEUE_W'(q)) begin
            queue_blocked[q] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch.valid <= 1'b0;
    end else if (dispatch_load) begin
      dispatch.valid <= 1'b1;
    end else if (dispatch.ready) begin
      dispatch.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_load) begin
      dispatch.slot <= oldest_slot;
    end
  end

  assign dispatch.job = job_store[dispatch.slot];

  // the matrix row of a new job marks every job still waiting as ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        ahead[j] <= '0;
      end
    end else if (copy_valid) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (copy_slot == SLOT_W'(j)) begin
          ahead[j] <= waiting;
        end else begin
          ahead[j][copy_slot] <= 1'b0;
        end
      end
    end
  end

  // kill sources
  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      kill_by_abort[j] = ab_kill && ab_live[j];
      kill_now[j] = kill_by_abort[j] || (slot_bus_error[j] && held[j] && !committed[j]
          && !(commit_valid && commit_slot == SLOT_W'(j)) && SLOT_MASK[j]);
    end
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        state[j] <= SLOT_FREE;
      end
      dispatched <= '0;
      finished <= '0;
      committed <= '0;
      killed <= '0;
      bus_killed <= '0;
      has_result <= '0;
      rejected <= '0;
    end else begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        if (reserve_valid && reserve_slot == SLOT_W'(j)) begin
          state[j] <= SLOT_FETCH;
        end
        if (release_valid && release_slot == SLOT_W'(j)) begin
          state[j] <= SLOT_FREE;
        end

        if (copy_valid && copy_slot == SLOT_W'(j)) begin
          state[j] <= SLOT_HELD;
          dispatched[j] <= 1'b0;
          committed[j] <= 1'b0;
          has_result[j] <= 1'b0;
          rejected[j] <= 1'b0;
          bus_killed[j] <= 1'b0;
          killed[j] <= copy_aborted;
          finished[j] <= copy_aborted;
        end else begin
          if (dispatch_load && oldest_slot == SLOT_W'(j)) begin
            dispatched[j] <= 1'b1;
          end
          if (reject_load && oldest_slot == SLOT_W'(j)) begin
            rejected[j] <= 1'b1;
            finished[j] <= 1'b1;
          end
          if (done.valid && done.slot == SLOT_W'(j)) begin
            finished[j]   <= 1'b1;
            has_result[j] <= 1'b1;
          end

          // a job killed before dispatch is finished here because the pipeline
          // never sees it, and an abort beats a bus error in the same cycle
          if (kill_now[j] && !killed[j]) begin
            killed[j] <= 1'b1;
            bus_killed[j] <= !kill_by_abort[j];
            if (!dispatched[j] && !(dispatch_load && oldest_slot == SLOT_W'(j))) begin
              finished[j] <= 1'b1;
            end
          end

          // a bus kill that landed while this abort was decided came from an error response in
          // or after the ABORT write's cycle, so the abort gives the status
          if (kill_by_abort[j] && bus_kill_in_abort[j]) begin
            bus_killed[j] <= 1'b0;
          end

          if (commit_valid && commit_slot == SLOT_W'(j)) begin
            committed[j] <= 1'b1;
          end
        end

        if (free_valid && free_slot_done == SLOT_W'(j)) begin
          state[j] <= SLOT_FREE;
          dispatched[j] <= 1'b0;
          finished[j] <= 1'b0;
          committed[j] <= 1'b0;
          killed[j] <= 1'b0;
          bus_killed[j] <= 1'b0;
          has_result[j] <= 1'b0;
          rejected[j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      if (copy_valid && copy_slot == SLOT_W'(j)) begin
        job_store[j] <= copy_job;
      end
      if (done.valid && done.slot == SLOT_W'(j)) begin
        result_store[j] <= done.result;
      end
    end
  end

  assign done.ready = 1'b1;

  // slots above JOB_SLOTS read as zero
  always_comb begin
    for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
      slot_job[j] = SLOT_MASK[j] ? job_store[j] : '0;
      slot_result[j] = result_store[j];
    end
  end

  assign kill = killed & SLOT_MASK;
  assign slot_killed = killed;
  assign slot_bus_killed = bus_killed;
  assign slot_has_result = has_result;
  assign slot_rejected = rejected;
  assign cpl_candidate = held & finished & ~committed;

  // copies and completion issues wait while an abort is decided, which keeps
  // the slot table and the ring indices still
  assign abort_busy = (abort_state != AB_IDLE);
  assign abort_done = (abort_state == AB_DECIDE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_state <= AB_IDLE;
    end else begin
      case (abort_state)
        AB_IDLE: begin
          if (abort_valid) begin
            abort_state <= AB_MATCH;
          end
        end
        AB_MATCH:  abort_state <= AB_FILL;
        AB_FILL:   abort_state <= AB_DECIDE;
        AB_DECIDE: abort_state <= AB_IDLE;
        default:   abort_state <= AB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (abort_state == AB_IDLE && abort_valid) begin
      ab_queue <= abort_queue;
      ab_seq   <= abort_seq;
    end
    if (abort_state == AB_MATCH) begin
      for (int j = 0; j < MAX_JOB_SLOTS; j++) begin
        ab_match[j] <= held[j] && (job_store[j].queue_id == ab_queue) && (job_store[j].seq == ab_seq);
      end
      ab_offset <= ab_seq - ring_seq[ab_queue];
      ab_fill_diff <= {1'b0, ring_prod[ab_queue]} - {1'b0, ring_cons[ab_queue]};
      ab_size <= ring_size[ab_queue];
      ab_enabled <= ring_enable[ab_queue];
      for (int i = 0; i < PENDING_ABORTS; i++) begin
        ab_duplicate[i] <= pending_valid[i] && (pending_queue[i] == ab_queue)
            && (pending_seq[i] == ab_seq);
      end
    end
    if (abort_state == AB_FILL) begin
      ab_fill <= ab_fill_diff[FILL_W-1] ? ab_fill_diff[RING_IDX_W-1:0] + ab_size
          : ab_fill_diff[RING_IDX_W-1:0];
    end
  end

  // bus kills that land after the decision has started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_kill_in_abort <= '0;
    end else if (abort_state == AB_MATCH || abort_state == AB_FILL) begin
      bus_kill_in_abort <= bus_kill_in_abort | (kill_now & ~killed);
    end else begin
      bus_kill_in_abort <= '0;
    end
  end

  // a slot freed while the decision ran no longer matches
  assign ab_live = ab_match & held;
  assign ab_kill = (abort_state == AB_DECIDE) && |(ab_live & ~committed);
  assign ab_refuse_slot = |(ab_live & committed);
  assign ab_posted = ab_enabled && (ab_offset < ab_fill);

  always_comb begin
    ab_free_entry = '0;
    for (int i = PENDING_ABORTS - 1; i >= 0; i--) begin
      if (!pending_valid[i]) begin
        ab_free_entry = '0;
        ab_free_entry[i] = 1'b1;
      end
    end
    ab_insert = '0;
    if (abort_state == AB_DECIDE && ab_live == '0 && ab_posted && ab_duplicate == '0) begin
      ab_insert = ab_free_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_status <= ABORT_NONE;
    end else if (abort_state == AB_DECIDE) begin
      if (ab_kill) begin
        abort_status <= ABORT_KILLED;
      end else if (ab_refuse_slot) begin
        abort_status <= ABORT_REFUSED;
      end else if (ab_posted && (ab_duplicate != '0 || ab_free_entry != '0)) begin
        abort_status <= ABORT_PENDING;
      end else begin
        abort_status <= ABORT_REFUSED;
      end
    end
  end

  // pending-abort table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      for (int i = 0; i < PENDING_ABORTS; i++) begin
        pending_queue[i] <= '0;
        pending_seq[i]   <= '0;
      end
    end else begin
      for (int i = 0; i < PENDING_ABORTS; i++) begin
        if (ab_insert[i]) begin
          pending_valid[i] <= 1'b1;
          pending_queue[i] <= ab_queue;
          pending_seq[i]   <= ab_seq;
        end else if ((copy_valid && copy_hit[i]) || ring_enable_rise[pending_queue[i]]) begin
          pending_valid[i] <= 1'b0;
          pending_queue[i] <= '0;
          pending_seq[i]   <= '0;
        end
      end
    end
  end

endmodule
