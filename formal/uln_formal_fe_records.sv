module uln_formal_fe_records
  import uln_pkg::*;
  import uln_formal_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 2,
    parameter int unsigned RING_MAX = 3,
    parameter logic [4:0] CHECKS = 5'b11111,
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
  localparam int unsigned COUNT_W = 3;

  // the completion ring size takes an arbitrary initial value and keeps it
  logic [RING_IDX_W-1:0] cpl_size;

  always_ff @(posedge clk) begin
    cpl_size <= cpl_size;
  end

  logic reserve_valid;
  logic [SLOT_W-1:0] reserve_slot;
  logic copy_valid;
  logic [SLOT_W-1:0] copy_slot;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic [AXI_ADDR_W-1:5] cpl_base;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic [MAX_JOB_SLOTS-1:0] dispatch_allow;
  logic [MAX_JOB_SLOTS-1:0] dispatch_reject;
  logic [MAX_JOB_SLOTS-1:0] slot_harq;
  logic [MAX_JOB_SLOTS-1:0] commit_hold;

  // a fetch reserves the lowest free slot, then copies into it or gives it back
  assign reserve_valid = reserve_request;
  assign reserve_slot = u_fe.free_slot;
  assign copy_valid = fetch_done && fetch_keep;
  assign copy_slot = fetch_slot;
  assign release_valid = fetch_done && !fetch_keep;
  assign release_slot = fetch_slot;
  assign cpl_base = '0;

  // HARQ lock holding no job
  assign dispatch_allow = '1;
  assign dispatch_reject = '0;
  assign slot_harq = '0;
  assign commit_hold = '0;

  // front end with its register interface idle. The proof script cuts the ring fetch, the
  // register file and the HARQ lock out of it and drives their output nets from the harness nets
  // of the same names.
  `include "uln_formal_fe_inst.svh"

  // engine and pipeline are free inputs
  assign cpl_wr.req_ready = cpl_req_ready;
  assign cpl_wr.dat_ready = cpl_dat_ready;
  assign cpl_wr.done_valid = cpl_done_valid;
  assign cpl_wr.done_error = cpl_done_error;
  assign dispatch.ready = dispatch_ready;
  assign done.valid = done_valid;
  assign done.slot = done_slot;
  assign done.result = done_result;
  assign fetch_rd.req_ready = 1'b0;
  assign fetch_rd.rsp_valid = 1'b0;
  assign fetch_rd.rsp_data = '0;
  assign fetch_rd.rsp_count = '0;
  assign fetch_rd.rsp_last = 1'b0;
  assign fetch_rd.rsp_error = 1'b0;

  // front-end nets under check
  logic slot_available;
  logic abort_busy;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic commit_valid;
  logic [SLOT_W-1:0] commit_slot;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot_done;

  assign slot_available = u_fe.slot_available;
  assign abort_busy = u_fe.abort_busy;
  assign cpl_prod = u_fe.cpl_prod;
  assign commit_valid = u_fe.commit_valid;
  assign commit_slot = u_fe.commit_slot;
  assign free_valid = u_fe.free_valid;
  assign free_slot_done = u_fe.free_slot_done;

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

  // completion writes accepted and answered
  logic [COUNT_W-1:0] cpl_req_count;
  logic [COUNT_W-1:0] cpl_dat_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_count <= '0;
      cpl_dat_count <= '0;
    end else begin
      cpl_req_count <= cpl_req_count + COUNT_W'(cpl_wr.req_valid && cpl_req_ready)
          - COUNT_W'(cpl_done_valid);
      cpl_dat_count <= cpl_dat_count + COUNT_W'(cpl_wr.dat_valid && cpl_dat_ready)
          - COUNT_W'(cpl_done_valid);
    end
  end

  // bookkeeping
  logic [MAX_JOB_SLOTS-1:0] fetching;
  logic [1:0] recent_reserve;
  logic [MAX_JOB_SLOTS-1:0] in_pipeline;
  logic [MAX_JOB_SLOTS-1:0] occupied;
  logic [MAX_JOB_SLOTS-1:0] recorded;
  logic [QUEUE_W-1:0] slot_queue[MAX_JOB_SLOTS];
  logic [RING_IDX_W-1:0] slot_index[MAX_JOB_SLOTS];
  logic [SEQ_W-1:0] slot_seq[MAX_JOB_SLOTS];
  logic [SLOT_W-1:0] record_first;
  logic [RING_IDX_W-1:0] cpl_prod_model;
  logic [RING_IDX_W-1:0] cpl_issue_next;
  logic [RING_IDX_W-1:0] cpl_last_issue;
  logic [3:0] record_wait;

  uln_formal_fe_model #(
      .DEPTH(FIFO_DEPTH)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .ring_size(ring_size),
      .ring_enable_rise(ring_enable_rise),
      .fetch_issue(1'b0),
      .fetch_issue_addr('0),
      .fetch_return(1'b0),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_job(copy_job),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .dispatch_valid(dispatch.valid),
      .dispatch_ready(dispatch_ready),
      .dispatch_slot(dispatch.slot),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .kill(kill),
      .slot_busy(slot_busy),
      .abort_busy(abort_busy),
      .cpl_size(cpl_size),
      .cpl_cons(cpl_cons),
      .cpl_enable(cpl_enable),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .free_valid(free_valid),
      .free_slot_done(free_slot_done),
      .cpl_req_ready(cpl_req_ready),
      .cpl_dat_ready(cpl_dat_ready),
      .cpl_done_valid(cpl_done_valid),
      .cpl_done_error(cpl_done_error),
      .fetch_head_addr(),
      .fetch_count(),
      .cons_model(),
      .seq_model(),
      .fetching(fetching),
      .recent_reserve(recent_reserve),
      .in_pipeline(in_pipeline),
      .occupied(occupied),
      .recorded(recorded),
      .slot_queue(slot_queue),
      .slot_index(slot_index),
      .slot_seq(slot_seq),
      .record_first(record_first),
      .cpl_prod_model(cpl_prod_model),
      .cpl_issue_next(cpl_issue_next),
      .cpl_last_issue(cpl_last_issue),
      .record_wait(record_wait)
  );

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

  uln_cpl_t record;
  assign record = uln_cpl_t'(cpl_wr.dat_data[CPL_BYTES*8-1:0]);

  // bus kills sorted against the abort decisions, as in uln_fe_chk
  logic abort_done;
  logic [MAX_JOB_SLOTS-1:0] abort_kill;
  logic [MAX_JOB_SLOTS-1:0] slot_bus_killed;
  logic [MAX_JOB_SLOTS-1:0] kill_before;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_rise;
  logic deciding_before;
  logic [MAX_JOB_SLOTS-1:0] abort_kill_before;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_deciding;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_met;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_overruled;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_kept;

  assign abort_done = u_fe.abort_done;
  assign abort_kill = u_fe.u_job_table.kill_by_abort;
  assign slot_bus_killed = u_fe.slot_bus_killed;
  assign bus_kill_rise = kill & ~kill_before & slot_bus_killed;
  assign bus_kill_met = bus_kill_deciding | (bus_kill_rise & {MAX_JOB_SLOTS{deciding_before}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_before <= '0;
      deciding_before <= 1'b0;
      abort_kill_before <= '0;
      bus_kill_deciding <= '0;
      bus_kill_overruled <= '0;
      bus_kill_kept <= '0;
    end else begin
      kill_before <= kill;
      deciding_before <= abort_busy && !abort_done;
      abort_kill_before <= abort_done ? abort_kill : '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (copy_valid && copy_slot == SLOT_W'(s)) begin
          bus_kill_deciding[s] <= 1'b0;
          bus_kill_overruled[s] <= 1'b0;
          bus_kill_kept[s] <= 1'b0;
        end else begin
          if (abort_done) begin
            bus_kill_deciding[s] <= 1'b0;
            if (bus_kill_met[s] && abort_kill[s]) bus_kill_overruled[s] <= 1'b1;
            if (bus_kill_met[s] && !abort_kill[s]) bus_kill_kept[s] <= 1'b1;
          end else if (bus_kill_met[s]) begin
            bus_kill_deciding[s] <= 1'b1;
          end
          if (bus_kill_rise[s] && !deciding_before) bus_kill_kept[s] <= 1'b1;
        end
      end
    end
  end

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
          assert (free_slot_done == record_first);
        end
      end
      if (CHECKS[1]) begin
        if (commit_valid) begin
          assert (cpl_issue_next != cpl_cons);
        end
        if (cpl_wr.req_valid) begin
          assert (cpl_wr.req_addr == AXI_ADDR_W'(cpl_last_issue) << 5);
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
      if (CHECKS[4]) begin
        if (commit_valid && bus_kill_overruled[commit_slot]) begin
          assert (!slot_bus_killed[commit_slot]);
        end
        if (commit_valid && bus_kill_kept[commit_slot]) begin
          assert (slot_bus_killed[commit_slot]);
        end
        assert ((bus_kill_rise & abort_kill_before) == '0);
      end
    end
  end

endmodule
