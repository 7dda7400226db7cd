module uln_formal_fe_fetch
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 2,
    parameter int unsigned QUEUES_USED = 2,
    parameter int unsigned RING_MAX = 3,
    parameter logic [4:0] CHECKS = 5'b11111
) (
    input logic clk,
    input logic rst_n,

    // software
    input logic ctrl_enable,
    input logic ctrl_quiesce,
    input logic [NUM_QUEUES-1:0] arb_strict,
    input logic [7:0] arb_weight[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] enable_next,
    input logic [NUM_QUEUES-1:0] post,
    input logic [NUM_QUEUES-1:0] fetch_error_clear,
    input logic abort_valid,
    input logic [QUEUE_W-1:0] abort_queue,
    input logic [SEQ_W-1:0] abort_seq,

    // descriptor read engine
    input logic fetch_req_ready,
    input logic fetch_rsp_valid,
    input logic fetch_rsp_error,

    // completion writer, whose own behaviour is proved with uln_formal_fe_records
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot_done,

    // decode pipeline
    input logic dispatch_ready,
    input logic done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input uln_job_result_t done_result,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_error
);

  localparam int unsigned RING_BASE_LSB = 16;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned COUNT_W = 3;

  // ring sizes take an arbitrary initial value and keep it
  logic [RING_IDX_W-1:0] ring_size_const[NUM_QUEUES];

  always_ff @(posedge clk) begin
    ring_size_const <= ring_size_const;
  end

  logic [AXI_ADDR_W-1:0] ring_base[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] ring_enable;
  logic [NUM_QUEUES-1:0] ring_enable_rise;
  logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES];
  logic [SEQ_W-1:0] ring_seq[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] fetch_error;
  logic [NUM_QUEUES-1:0] arb_request;
  logic grant_valid;
  logic [QUEUE_W-1:0] grant_queue;
  logic grant_take;

  logic slot_available;
  logic [SLOT_W-1:0] free_slot;
  logic reserve_valid;
  logic [SLOT_W-1:0] reserve_slot;
  logic fetch_start;
  logic [SLOT_W-1:0] fetch_start_slot;
  logic copy_valid;
  logic [SLOT_W-1:0] copy_slot;
  uln_job_t copy_job;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic slots_empty;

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

  uln_dma_rd_if fetch_rd ();
  uln_job_if dispatch ();
  uln_job_done_if done ();

  // engine and pipeline are free inputs
  assign fetch_rd.req_ready = fetch_req_ready;
  assign fetch_rd.rsp_valid = fetch_rsp_valid;
  assign fetch_rd.rsp_count = BEAT_COUNT_W'(DESC_BYTES);
  assign fetch_rd.rsp_last = 1'b1;
  assign fetch_rd.rsp_error = fetch_rsp_error;
  assign dispatch.ready = dispatch_ready;
  assign done.valid = done_valid;
  assign done.slot = done_slot;
  assign done.result = done_result;

  uln_queue_arb u_queue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(arb_request),
      .strict(arb_strict),
      .weight(arb_weight),
      .grant_valid(grant_valid),
      .grant_queue(grant_queue),
      .grant_take(grant_take)
  );

  uln_ring_fetch u_ring_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_enable(ctrl_enable),
      .ctrl_quiesce(ctrl_quiesce),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_prod(ring_prod),
      .ring_enable(ring_enable),
      .ring_enable_rise(ring_enable_rise),
      .fetch_error_clear(fetch_error_clear),
      .ring_cons(ring_cons),
      .ring_seq(ring_seq),
      .fetch_error(fetch_error),
      .arb_request(arb_request),
      .grant_valid(grant_valid),
      .grant_queue(grant_queue),
      .grant_take(grant_take),
      .slot_available(slot_available),
      .free_slot(free_slot),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .fetch_start(fetch_start),
      .fetch_start_slot(fetch_start_slot),
      .copy_hold(abort_busy),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_job(copy_job),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .fetch_rd(fetch_rd)
  );

  uln_job_table #(
      .JOB_SLOTS(JOB_SLOTS)
  ) u_job_table (
      .clk(clk),
      .rst_n(rst_n),
      .slot_available(slot_available),
      .free_slot(free_slot),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_job(copy_job),
      .release_valid(release_valid),
      .release_slot(release_slot),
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

  function automatic logic [RING_IDX_W-1:0] ring_step(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_IDX_W-1:0] size);
    return (index == size - 1'b1) ? '0 : index + 1'b1;
  endfunction

  // reset for one cycle
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  // register file as software leaves it
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ring_base[q] = AXI_ADDR_W'(q) << RING_BASE_LSB;
      ring_size[q] = ring_size_const[q];
      ring_enable_rise[q] = enable_next[q] && !ring_enable[q];
    end
  end

  // software posts one descriptor at a time into a ring that is not full, and
  // holds PROD at zero while the ring is disabled
  logic [RING_IDX_W-1:0] fill[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] copy_to;
  logic [NUM_QUEUES-1:0] post_taken;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      copy_to[q] = copy_valid && (copy_job.queue_id == QUEUE_W'(q));
      post_taken[q] = post[q] && ring_enable[q] && (fill[q] < ring_size[q] - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_enable <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ring_prod[q] <= '0;
        fill[q] <= '0;
      end
    end else begin
      ring_enable <= enable_next;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!ring_enable[q]) begin
          ring_prod[q] <= '0;
          fill[q] <= '0;
        end else begin
          if (post_taken[q]) begin
            ring_prod[q] <= ring_step(ring_prod[q], ring_size[q]);
          end
          fill[q] <= fill[q] + RING_IDX_W'(post_taken[q]) - RING_IDX_W'(copy_to[q]);
        end
      end
    end
  end

  // descriptor fetches in flight, oldest first
  logic [AXI_ADDR_W-1:0] fetch_addr[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fetch_head;
  logic [FIFO_PTR_W-1:0] fetch_tail;
  logic [COUNT_W-1:0] fetch_count;
  logic fetch_issue;
  logic fetch_return;

  assign fetch_issue  = fetch_rd.req_valid && fetch_req_ready;
  assign fetch_return = fetch_rsp_valid && fetch_rd.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_head  <= '0;
      fetch_tail  <= '0;
      fetch_count <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_addr[fetch_tail] <= fetch_rd.req_addr;
        fetch_tail <= fetch_tail + 1'b1;
      end
      if (fetch_return) begin
        fetch_head <= fetch_head + 1'b1;
      end
      fetch_count <= fetch_count + COUNT_W'(fetch_issue) - COUNT_W'(fetch_return);
    end
  end

  // each descriptor carries its read address in TAG and zero elsewhere, which lets the
  // entry check follow the data. No control path reads the other fields.
  uln_desc_t fetch_desc;

  always_comb begin
    fetch_desc = '0;
    fetch_desc.tag = fetch_addr[fetch_head][37:6];
  end

  assign fetch_rd.rsp_data = AXI_DATA_W'(fetch_desc);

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

  // slots holding a job and slots whose record is out
  logic [MAX_JOB_SLOTS-1:0] occupied;
  logic [MAX_JOB_SLOTS-1:0] recorded;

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

  // environment
  always_comb begin
    assume (rst_n == reset_seen);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      assume (ring_size_const[q] >= RING_IDX_W'(2) && ring_size_const[q] <= RING_IDX_W'(RING_MAX));
      if (q >= QUEUES_USED) begin
        assume (!enable_next[q]);
      end
    end
    if (abort_valid) begin
      assume (!abort_busy);
    end
    if (fetch_rsp_valid) begin
      assume (fetch_count != '0);
    end
    if (done_valid) begin
      assume (in_pipeline[done_slot]);
    end
    if (commit_valid) begin
      assume (occupied[commit_slot] && !recorded[commit_slot] && !abort_busy);
    end
    if (free_valid) begin
      assume (recorded[free_slot_done]);
    end
  end

  // consumer index and sequence per ring, counted from the copies
  logic [RING_IDX_W-1:0] cons_model[NUM_QUEUES];
  logic [SEQ_W-1:0] seq_model[NUM_QUEUES];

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
  logic [MAX_JOB_SLOTS-1:0] fetching;
  logic [1:0] recent_reserve;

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

  always_comb begin
    if (rst_n) begin
      if (CHECKS[0]) begin
        for (int q = 0; q < QUEUES_USED; q++) begin
          assert (ring_cons[q] == cons_model[q]);
          assert (ring_seq[q] == seq_model[q]);
        end
      end
      if (CHECKS[1] && copy_valid) begin
        assert (!occupied[copy_slot]);
      end
      if (CHECKS[2] && copy_valid) begin
        assert (ring_prod[copy_job.queue_id] != ring_cons[copy_job.queue_id]);
      end
      if (CHECKS[3] && copy_valid) begin
        assert (copy_job.desc.tag == 32'((ring_base[copy_job.queue_id] >> 6) + copy_job.ring_index));
      end
      if (CHECKS[4]) begin
        if (reserve_valid) begin
          assert (slot_available && reserve_slot == free_slot && int'(free_slot) < JOB_SLOTS);
          assert (recent_reserve == '0);
        end
        if (copy_valid || release_valid) begin
          assert (!(copy_valid && release_valid) && !abort_busy);
          assert (copy_valid ? fetching[copy_slot] : fetching[release_slot]);
          assert (copy_slot == release_slot);
        end
      end
    end
  end

endmodule
