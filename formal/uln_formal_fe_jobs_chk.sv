module uln_formal_fe_jobs_chk
  import uln_pkg::*;
  import uln_formal_pkg::*;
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

  // bookkeeping, of which the checker reads only what its properties need
  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ADDR_W-1:0] fetch_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_IDX_W-1:0] cons_model[NUM_QUEUES];
  logic [SEQ_W-1:0] seq_model[NUM_QUEUES];
  logic [MAX_JOB_SLOTS-1:0] fetching;
  logic [1:0] recent_reserve;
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
      .DEPTH(2 * MAX_JOB_SLOTS)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .ring_size(ring_size),
      .ring_enable_rise(ring_enable_rise),
      .fetch_issue(fetch_req_valid && fetch_req_ready),
      .fetch_issue_addr(fetch_req_addr),
      .fetch_return(fetch_rsp_valid && fetch_rsp_ready),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_job(copy_job),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch_slot(dispatch_slot),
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
      .fetch_head_addr(fetch_head_addr),
      .fetch_count(),
      .cons_model(cons_model),
      .seq_model(seq_model),
      .fetching(fetching),
      .recent_reserve(recent_reserve),
      .in_pipeline(),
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
  /* verilator lint_on PINCONNECTEMPTY */

  // descriptor and address of the latest read response
  logic [AXI_ADDR_W-1:6] held_addr;
  uln_desc_t held_desc;

  always_ff @(posedge clk) begin
    if (fetch_rsp_valid && fetch_rsp_ready) begin
      held_addr <= fetch_head_addr[AXI_ADDR_W-1:6];
      held_desc <= uln_desc_t'(fetch_rsp_data[DESC_BYTES*8-1:0]);
    end
  end

  logic [NUM_QUEUES-1:0] cons_match;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cons_match[q] = (ring_cons[q] == cons_model[q]) && (ring_seq[q] == seq_model[q]);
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
      free_valid |-> recorded[free_slot_done] && free_slot_done == record_first);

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
