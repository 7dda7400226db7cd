module uln_formal_fe_jobs_chk
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8,
    parameter int unsigned RECORD_BOUND = 4
) (
    input logic clk,
    input logic rst_n,

    // rings
    input logic [AXI_ADDR_W-1:0] ring_base[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] ring_enable_rise,
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [SEQ_W-1:0] ring_seq[NUM_QUEUES],

    // descriptor fetch, slot reservation and copy
    input logic slot_available,
    input logic [SLOT_W-1:0] free_slot,
    input logic reserve_valid,
    input logic [SLOT_W-1:0] reserve_slot,
    input logic fetch_req_valid,
    input logic fetch_req_ready,
    input logic [AXI_ADDR_W-1:0] fetch_req_addr,
    input logic fetch_rsp_valid,
    input logic fetch_rsp_ready,
    input logic [AXI_DATA_W-1:0] fetch_rsp_data,
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input uln_job_t copy_job,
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

    // completion ring
    input logic [AXI_ADDR_W-1:5] cpl_base,
    input logic [RING_IDX_W-1:0] cpl_size,
    input logic [RING_IDX_W-1:0] cpl_cons,
    input logic cpl_enable,
    input logic [RING_IDX_W-1:0] cpl_prod,
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot_done,
    input logic cpl_req_valid,
    input logic cpl_req_ready,
    input logic [AXI_ADDR_W-1:0] cpl_req_addr,
    input logic [SLOT_W-1:0] cpl_req_slot,
    input logic cpl_dat_valid,
    input logic cpl_dat_ready,
    // verilator lint_off UNUSEDSIGNAL
    // only the fields that name the job are checked
    input uln_cpl_t cpl_record,
    // verilator lint_on UNUSEDSIGNAL
    input logic cpl_done_valid,
    input logic cpl_done_error
);

  localparam int unsigned FIFO_DEPTH = 2 * MAX_JOB_SLOTS;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  function automatic logic [RING_IDX_W-1:0] ring_step(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_IDX_W-1:0] size);
    return (index == size - 1'b1) ? '0 : index + 1'b1;
  endfunction

  // fetch addresses in flight
  logic [AXI_ADDR_W-1:0] fetch_addr[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fetch_head;
  logic [FIFO_PTR_W-1:0] fetch_tail;
  logic [AXI_ADDR_W-1:6] held_addr;
  uln_desc_t held_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_head <= '0;
      fetch_tail <= '0;
    end else begin
      if (fetch_req_valid && fetch_req_ready) begin
        fetch_addr[fetch_tail] <= fetch_req_addr;
        fetch_tail <= fetch_tail + 1'b1;
      end
      if (fetch_rsp_valid && fetch_rsp_ready) begin
        fetch_head <= fetch_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_rsp_valid && fetch_rsp_ready) begin
      held_addr <= fetch_addr[fetch_head][AXI_ADDR_W-1:6];
      held_desc <= uln_desc_t'(fetch_rsp_data[DESC_BYTES*8-1:0]);
    end
  end

  // consumer index and sequence per ring, counted from the copies
  logic [RING_IDX_W-1:0] cons_model[NUM_QUEUES];
  logic [SEQ_W-1:0] seq_model[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] copy_to;
  logic [NUM_QUEUES-1:0] cons_match;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      copy_to[q] = copy_valid && (copy_job.queue_id == QUEUE_W'(q));
      cons_match[q] = (ring_cons[q] == cons_model[q]) && (ring_seq[q] == seq_model[q]);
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
        occupied[copy_slot] <= 1'b1;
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
      slot_queue[copy_slot] <= copy_job.queue_id;
      slot_index[copy_slot] <= copy_job.ring_index;
      slot_seq[copy_slot]   <= copy_job.seq;
    end
  end

  // completion ring positions, counted from the records and their responses
  logic [RING_IDX_W-1:0] cpl_prod_model;
  logic [RING_IDX_W-1:0] cpl_issue_model;
  logic [RING_IDX_W-1:0] cpl_issue_next;
  logic [RING_IDX_W-1:0] cpl_last_issue;
  logic cpl_error_seen;

  assign cpl_last_issue = (cpl_issue_model == '0) ? cpl_size - 1'b1 : cpl_issue_model - 1'b1;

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

  assign record_room = cpl_enable && !cpl_error_seen && !abort_busy && cpl_req_ready
      && cpl_dat_ready && (cpl_issue_next != cpl_cons);

  always_ff @(posedge clk) begin
    if (!rst_n || !record_room || record_due == '0 || commit_valid) begin
      record_wait <= '0;
    end else if (record_wait != '1) begin
      record_wait <= record_wait + 1'b1;
    end
  end

  // descriptors
  a_cons_per_copy :
  assert property (@(posedge clk) disable iff (!rst_n) &cons_match);

  a_copy_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> !occupied[copy_slot]);

  a_copy_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> ring_prod[copy_job.queue_id] != ring_cons[copy_job.queue_id]);

  a_copy_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> copy_job.desc == held_desc
      && held_addr == ring_base[copy_job.queue_id][AXI_ADDR_W-1:6]
      + (AXI_ADDR_W - 6)'(copy_job.ring_index));

  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> slot_available && reserve_slot == free_slot && int'(free_slot) < JOB_SLOTS
      && recent_reserve == '0);

  a_fetch_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid || release_valid |-> !(copy_valid && release_valid) && !abort_busy
      && copy_slot == release_slot && fetching[copy_slot]);

  // completion records
  a_record_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> occupied[commit_slot] && !recorded[commit_slot] && !abort_busy);

  a_free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> recorded[free_slot_done] && free_slot_done == record_order[record_head]);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> cpl_issue_next != cpl_cons);

  a_record_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |-> cpl_req_addr == {cpl_base + (AXI_ADDR_W - 5)'(cpl_last_issue), 5'b0});

  a_prod_per_response :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_prod == cpl_prod_model);

  a_record_names_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_dat_valid && cpl_dat_ready |-> cpl_record.queue_id == slot_queue[cpl_req_slot]
      && cpl_record.ring_index == slot_index[cpl_req_slot]
      && cpl_record.seq == slot_seq[cpl_req_slot]);

  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_wait < 4'(RECORD_BOUND));

endmodule
