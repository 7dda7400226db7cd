module uln_formal_fe_model
  import uln_pkg::*;
  import uln_formal_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // rings and descriptor reads
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] ring_enable_rise,
    input logic fetch_issue,
    input logic [AXI_ADDR_W-1:0] fetch_issue_addr,
    input logic fetch_return,

    // slot reservation and copy
    input logic reserve_valid,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    // only the fields that name the job are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input uln_job_t copy_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic release_valid,
    input logic [SLOT_W-1:0] release_slot,

    // pipeline
    input logic dispatch_valid,
    input logic dispatch_ready,
    input logic [SLOT_W-1:0] dispatch_slot,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy,
    input logic abort_busy,

    // completion ring and write engine
    input logic [RING_IDX_W-1:0] cpl_size,
    input logic [RING_IDX_W-1:0] cpl_cons,
    input logic cpl_enable,
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot_done,
    input logic cpl_req_ready,
    input logic cpl_dat_ready,
    input logic cpl_done_valid,
    input logic cpl_done_error,

    // descriptor reads in flight
    output logic [AXI_ADDR_W-1:0] fetch_head_addr,
    output logic [$clog2(DEPTH+1)-1:0] fetch_count,

    // rings and slots
    output logic [RING_IDX_W-1:0] cons_model[NUM_QUEUES],
    output logic [SEQ_W-1:0] seq_model[NUM_QUEUES],
    output logic [MAX_JOB_SLOTS-1:0] fetching,
    output logic [1:0] recent_reserve,
    output logic [MAX_JOB_SLOTS-1:0] in_pipeline,
    output logic [MAX_JOB_SLOTS-1:0] occupied,
    output logic [MAX_JOB_SLOTS-1:0] recorded,
    output logic [QUEUE_W-1:0] slot_queue[MAX_JOB_SLOTS],
    output logic [RING_IDX_W-1:0] slot_index[MAX_JOB_SLOTS],
    output logic [SEQ_W-1:0] slot_seq[MAX_JOB_SLOTS],

    // completion records
    output logic [SLOT_W-1:0] record_first,
    output logic [RING_IDX_W-1:0] cpl_prod_model,
    output logic [RING_IDX_W-1:0] cpl_issue_next,
    output logic [RING_IDX_W-1:0] cpl_last_issue,
    output logic [3:0] record_wait
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // descriptor reads in flight, oldest first
  logic [AXI_ADDR_W-1:0] fetch_addr[DEPTH];
  logic [PTR_W-1:0] fetch_head;
  logic [PTR_W-1:0] fetch_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_head  <= '0;
      fetch_tail  <= '0;
      fetch_count <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_addr[fetch_tail] <= fetch_issue_addr;
        fetch_tail <= fetch_tail + 1'b1;
      end
      if (fetch_return) begin
        fetch_head <= fetch_head + 1'b1;
      end
      fetch_count <= fetch_count + COUNT_W'(fetch_issue) - COUNT_W'(fetch_return);
    end
  end

  assign fetch_head_addr = fetch_addr[fetch_head];

  // consumer index and sequence per ring, counted from the copies
  logic [NUM_QUEUES-1:0] copy_to;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      copy_to[q] = copy_valid && (copy_job.queue_id == QUEUE_W'(q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cons_model[q] <= '0;
        seq_model[q]  <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ring_enable_rise[q]) begin
          cons_model[q] <= '0;
          seq_model[q]  <= '0;
        end else if (copy_to[q]) begin
          cons_model[q] <= ring_step(cons_model[q], ring_size[q]);
          seq_model[q]  <= seq_model[q] + 1'b1;
        end
      end
    end
  end

  // slots reserved by a fetch that has not yet copied or given them back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetching <= '0;
      recent_reserve <= '0;
    end else begin
      recent_reserve <= {recent_reserve[0], reserve_valid};
      if (copy_valid) begin
        fetching[copy_slot] <= 1'b0;
      end
      if (release_valid) begin
        fetching[release_slot] <= 1'b0;
      end
      if (reserve_valid) begin
        fetching[reserve_slot] <= 1'b1;
      end
    end
  end

  // jobs handed to the pipeline and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pipeline <= '0;
    end else begin
      if (done_valid) begin
        in_pipeline[done_slot] <= 1'b0;
      end
      if (dispatch_valid && dispatch_ready) begin
        in_pipeline[dispatch_slot] <= 1'b1;
      end
    end
  end

  // slots holding a job and slots whose record is out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      recorded <= '0;
    end else begin
      if (copy_valid) begin
        occupied[copy_slot] <= 1'b1;
      end
      if (commit_valid) begin
        recorded[commit_slot] <= 1'b1;
      end
      if (free_valid) begin
        occupied[free_slot_done] <= 1'b0;
        recorded[free_slot_done] <= 1'b0;
      end
    end
  end

  // records in issue order, and the job of each slot
  logic [SLOT_W-1:0] record_order[DEPTH];
  logic [PTR_W-1:0] record_head;
  logic [PTR_W-1:0] record_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_head <= '0;
      record_tail <= '0;
    end else begin
      if (commit_valid) begin
        record_order[record_tail] <= commit_slot;
        record_tail <= record_tail + 1'b1;
      end
      if (cpl_done_valid) begin
        record_head <= record_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      slot_queue[copy_slot] <= copy_job.queue_id;
      slot_index[copy_slot] <= copy_job.ring_index;
      slot_seq[copy_slot]   <= copy_job.seq;
    end
  end

  assign record_first = record_order[record_head];

  // completion ring positions, counted from the records and their responses
  logic [RING_IDX_W-1:0] cpl_issue_model;
  logic cpl_error_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_prod_model  <= '0;
      cpl_issue_model <= '0;
      cpl_error_seen  <= 1'b0;
    end else begin
      if (cpl_done_valid && !cpl_done_error && !cpl_error_seen) begin
        cpl_prod_model <= ring_step(cpl_prod_model, cpl_size);
      end
      if (cpl_done_valid && cpl_done_error) begin
        cpl_error_seen <= 1'b1;
      end
      if (commit_valid) begin
        cpl_issue_model <= cpl_issue_next;
      end
    end
  end

  assign cpl_issue_next = ring_step(cpl_issue_model, cpl_size);
  assign cpl_last_issue = (cpl_issue_model == '0) ? cpl_size - 1'b1 : cpl_issue_model - 1'b1;

  // jobs back from the pipeline, or killed before it took them
  logic [MAX_JOB_SLOTS-1:0] handed;
  logic [MAX_JOB_SLOTS-1:0] returned;
  logic [MAX_JOB_SLOTS-1:0] record_due;
  logic record_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed   <= '0;
      returned <= '0;
    end else begin
      if (dispatch_valid && dispatch_ready) begin
        handed[dispatch_slot] <= 1'b1;
      end
      if (done_valid) begin
        returned[done_slot] <= 1'b1;
      end
      if (copy_valid) begin
        handed[copy_slot]   <= 1'b0;
        returned[copy_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      record_due[s] = occupied[s] && !recorded[s] && !slot_busy[s] && (returned[s]
          || (kill[s] && !handed[s] && !(dispatch_valid && dispatch_slot == SLOT_W'(s))));
    end
  end

  // the write engine takes the record at once and the ring has room
  assign record_room = cpl_enable && !cpl_error_seen && !abort_busy && cpl_req_ready
      && cpl_dat_ready && (cpl_issue_next != cpl_cons);

  always_ff @(posedge clk) begin
    if (!rst_n || !record_room || record_due == '0 || commit_valid) begin
      record_wait <= '0;
    end else if (record_wait != '1) begin
      record_wait <= record_wait + 1'b1;
    end
  end

endmodule
