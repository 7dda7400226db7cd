module uln_formal_fe_records
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 2,
    parameter int unsigned RING_MAX = 3,
    parameter logic [3:0] CHECKS = 4'b1111,
    parameter int unsigned RECORD_BOUND = 4
) (
    input logic clk,
    input logic rst_n,

    // fetch side, whose own behaviour is proved with uln_formal_fe_fetch
    input logic reserve_request,
    input logic fetch_done,
    input logic fetch_keep,
    input logic [SLOT_W-1:0] fetch_slot,
    input uln_job_t copy_job,
    input logic fetch_start,
    input logic [SLOT_W-1:0] fetch_start_slot,
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [SEQ_W-1:0] ring_seq[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] ring_enable,
    input logic [NUM_QUEUES-1:0] ring_enable_rise,

    // software
    input logic cpl_enable,
    input logic cpl_error_clear,
    input logic cpl_consume,
    input logic abort_valid,
    input logic [QUEUE_W-1:0] abort_queue,
    input logic [SEQ_W-1:0] abort_seq,

    // completion write engine
    input logic cpl_req_ready,
    input logic cpl_dat_ready,
    input logic cpl_done_valid,
    input logic cpl_done_error,

    // decode pipeline
    input logic dispatch_ready,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input uln_job_result_t done_result,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_error,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned COUNT_W = 3;

  // the completion ring size takes an arbitrary initial value and keeps it
  logic [RING_IDX_W-1:0] cpl_size;

  always_ff @(posedge clk) begin
    cpl_size <= cpl_size;
  end

  logic slot_available;
  logic [SLOT_W-1:0] free_slot;
  logic reserve_valid;
  logic copy_valid;
  logic release_valid;
  logic slots_empty;
  logic abort_busy;
  logic abort_done;
  logic [1:0] abort_status;
  logic [PENDING_ABORTS-1:0] pending_valid;
  logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS];
  logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS];

  logic [AXI_ADDR_W-1:5] cpl_base;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic cpl_write_error;
  logic record_written;
  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;
  logic [MAX_JOB_SLOTS-1:0] cpl_candidate;
  logic [MAX_JOB_SLOTS-1:0] slot_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_bus_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_has_result;
  uln_job_result_t slot_result[MAX_JOB_SLOTS];
  logic commit_valid;
  logic [SLOT_W-1:0] commit_slot;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot_done;

  uln_dma_wr_if cpl_wr ();
  uln_job_if dispatch ();
  uln_job_done_if done ();

  assign cpl_wr.req_ready = cpl_req_ready;
  assign cpl_wr.dat_ready = cpl_dat_ready;
  assign cpl_wr.done_valid = cpl_done_valid;
  assign cpl_wr.done_error = cpl_done_error;
  assign dispatch.ready = dispatch_ready;
  assign done.valid = done_valid;
  assign done.slot = done_slot;
  assign done.result = done_result;

  // a fetch reserves the lowest free slot, then copies into it or gives it back
  assign reserve_valid = reserve_request;
  assign copy_valid = fetch_done && fetch_keep;
  assign release_valid = fetch_done && !fetch_keep;
  assign cpl_base = '0;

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
      .release_valid(release_valid),
      .release_slot(fetch_slot),
      .slots_empty(slots_empty),
      .ring_cons(ring_cons),
      .ring_seq(ring_seq),
      .ring_prod(ring_prod),
      .ring_size(ring_size),
      .ring_enable(ring_enable),
      .ring_enable_rise(ring_enable_rise),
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
      .slot_bus_error(slot_bus_error),
      .slot_job(slot_job),
      .kill(kill),
      .cpl_candidate(cpl_candidate),
      .slot_killed(slot_killed),
      .slot_bus_killed(slot_bus_killed),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .free_valid(free_valid),
      .free_slot_done(free_slot_done)
  );

  uln_completion #(
      .JOB_SLOTS(JOB_SLOTS)
  ) u_completion (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_cons(cpl_cons),
      .cpl_enable(cpl_enable),
      .cpl_error_clear(cpl_error_clear),
      .cpl_prod(cpl_prod),
      .cpl_write_error(cpl_write_error),
      .record_written(record_written),
      .hold(abort_busy),
      .cpl_candidate(cpl_candidate),
      .slot_busy(slot_busy),
      .slot_job(slot_job),
      .slot_killed(slot_killed),
      .slot_bus_killed(slot_bus_killed),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .fetch_start(fetch_start),
      .fetch_start_slot(fetch_start_slot),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .free_valid(free_valid),
      .free_slot(free_slot_done),
      .cpl_wr(cpl_wr)
  );

  function automatic logic [RING_IDX_W-1:0] ring_step(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_IDX_W-1:0] size);
    return (index == size - 1'b1) ? '0 : index + 1'b1;
  endfunction

  // reset for one cycle
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  // completion ring consumer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_cons <= '0;
    end else if (cpl_consume && cpl_cons != cpl_prod) begin
      cpl_cons <= ring_step(cpl_cons, cpl_size);
    end
  end

  // slots reserved by a fetch that has not yet copied or given them back
  logic [MAX_JOB_SLOTS-1:0] fetching;
  logic [1:0] recent_reserve;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetching <= '0;
      recent_reserve <= '0;
    end else begin
      recent_reserve <= {recent_reserve[0], reserve_valid};
      if (fetch_done) begin
        fetching[fetch_slot] <= 1'b0;
      end
      if (reserve_valid) begin
        fetching[free_slot] <= 1'b1;
      end
    end
  end

  // completion writes accepted and answered
  logic [COUNT_W-1:0] cpl_req_count;
  logic [COUNT_W-1:0] cpl_dat_count;
  logic cpl_error_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_count  <= '0;
      cpl_dat_count  <= '0;
      cpl_error_seen <= 1'b0;
    end else begin
      cpl_req_count <= cpl_req_count + COUNT_W'(cpl_wr.req_valid && cpl_req_ready)
          - COUNT_W'(cpl_done_valid);
      cpl_dat_count <= cpl_dat_count + COUNT_W'(cpl_wr.dat_valid && cpl_dat_ready)
          - COUNT_W'(cpl_done_valid);
      if (cpl_done_valid && cpl_done_error) begin
        cpl_error_seen <= 1'b1;
      end
    end
  end

  // jobs handed to the pipeline and not yet returned
  logic [MAX_JOB_SLOTS-1:0] in_pipeline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pipeline <= '0;
    end else begin
      if (done_valid) begin
        in_pipeline[done_slot] <= 1'b0;
      end
      if (dispatch.valid && dispatch_ready) begin
        in_pipeline[dispatch.slot] <= 1'b1;
      end
    end
  end

  // environment and fetch side
  always_comb begin
    assume (rst_n == reset_seen);
    assume (cpl_size >= RING_IDX_W'(2) && cpl_size <= RING_IDX_W'(RING_MAX));
    if (reserve_request) begin
      assume (slot_available && recent_reserve == '0);
    end
    if (fetch_done) begin
      assume (fetching[fetch_slot] && !abort_busy);
    end
    if (abort_valid) begin
      assume (!abort_busy);
    end
    if (cpl_done_valid) begin
      assume (cpl_req_count != '0 && cpl_dat_count != '0);
    end
    if (done_valid) begin
      assume (in_pipeline[done_slot]);
    end
  end

  // slot shadow
  logic [MAX_JOB_SLOTS-1:0] occupied;
  logic [MAX_JOB_SLOTS-1:0] recorded;
  logic [QUEUE_W-1:0] slot_queue[MAX_JOB_SLOTS];
  logic [RING_IDX_W-1:0] slot_index[MAX_JOB_SLOTS];
  logic [SEQ_W-1:0] slot_seq[MAX_JOB_SLOTS];
  logic [SLOT_W-1:0] record_order[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] record_head;
  logic [FIFO_PTR_W-1:0] record_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      recorded <= '0;
      record_head <= '0;
      record_tail <= '0;
    end else begin
      if (copy_valid) begin
        occupied[fetch_slot] <= 1'b1;
      end
      if (commit_valid) begin
        recorded[commit_slot] <= 1'b1;
        record_order[record_tail] <= commit_slot;
        record_tail <= record_tail + 1'b1;
      end
      if (cpl_done_valid) begin
        record_head <= record_head + 1'b1;
      end
      if (free_valid) begin
        occupied[free_slot_done] <= 1'b0;
        recorded[free_slot_done] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      slot_queue[fetch_slot] <= copy_job.queue_id;
      slot_index[fetch_slot] <= copy_job.ring_index;
      slot_seq[fetch_slot]   <= copy_job.seq;
    end
  end

  // completion ring positions, counted from the records and their responses
  logic [RING_IDX_W-1:0] cpl_prod_model;
  logic [RING_IDX_W-1:0] cpl_issue_model;
  logic [RING_IDX_W-1:0] cpl_issue_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_prod_model  <= '0;
      cpl_issue_model <= '0;
    end else begin
      if (cpl_done_valid && !cpl_done_error && !cpl_error_seen) begin
        cpl_prod_model <= ring_step(cpl_prod_model, cpl_size);
      end
      if (commit_valid) begin
        cpl_issue_model <= cpl_issue_next;
      end
    end
  end

  assign cpl_issue_next = ring_step(cpl_issue_model, cpl_size);

  // jobs back from the pipeline, or killed before it took them
  logic [MAX_JOB_SLOTS-1:0] handed;
  logic [MAX_JOB_SLOTS-1:0] returned;
  logic [MAX_JOB_SLOTS-1:0] record_due;
  logic record_room;
  logic [3:0] record_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed   <= '0;
      returned <= '0;
    end else begin
      if (dispatch.valid && dispatch_ready) begin
        handed[dispatch.slot] <= 1'b1;
      end
      if (done_valid) begin
        returned[done_slot] <= 1'b1;
      end
      if (copy_valid) begin
        handed[fetch_slot]   <= 1'b0;
        returned[fetch_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      record_due[s] = occupied[s] && !recorded[s] && !slot_busy[s] && (returned[s]
          || (kill[s] && !handed[s] && !(dispatch.valid && dispatch.slot == SLOT_W'(s))));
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

  uln_cpl_t record;
  assign record = uln_cpl_t'(cpl_wr.dat_data[CPL_BYTES*8-1:0]);

  always_comb begin
    if (rst_n) begin
      if (CHECKS[0]) begin
        if (commit_valid) begin
          assert (occupied[commit_slot]);
          assert (!recorded[commit_slot]);
          assert (!abort_busy);
        end
        if (free_valid) begin
          assert (recorded[free_slot_done]);
          assert (free_slot_done == record_order[record_head]);
        end
      end
      if (CHECKS[1]) begin
        if (commit_valid) begin
          assert (cpl_issue_next != cpl_cons);
        end
        if (cpl_wr.req_valid) begin
          assert (cpl_wr.req_addr == AXI_ADDR_W'(cpl_issue_model == '0 ? cpl_size - 1'b1
              : cpl_issue_model - 1'b1) << 5);
        end
        assert (cpl_prod == cpl_prod_model);
      end
      if (CHECKS[2] && cpl_wr.dat_valid && cpl_dat_ready) begin
        assert (record.queue_id == slot_queue[cpl_wr.req_slot]);
        assert (record.ring_index == slot_index[cpl_wr.req_slot]);
        assert (record.seq == slot_seq[cpl_wr.req_slot]);
      end
      if (CHECKS[3]) begin
        assert (record_wait < 4'(RECORD_BOUND));
      end
    end
  end

endmodule
