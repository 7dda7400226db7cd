`default_nettype none

module uln_fe_chk
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:2] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,

    // descriptor fetch
    input logic fetch_req_valid,
    input logic fetch_req_ready,
    input logic [AXI_ADDR_W-1:0] fetch_req_addr,
    input logic [DMA_LEN_W-1:0] fetch_req_len,
    input logic [SLOT_W-1:0] fetch_req_slot,
    input logic fetch_rsp_valid,
    input logic fetch_rsp_last,
    input logic fetch_ticket_push,
    input logic fetch_ticket_room,
    input logic fetch_rsp_held,
    input logic fetch_ticket_valid,

    // completion writes
    input logic cpl_req_valid,
    input logic cpl_req_ready,
    input logic [AXI_ADDR_W-1:0] cpl_req_addr,
    input logic [DMA_LEN_W-1:0] cpl_req_len,
    input logic [SLOT_W-1:0] cpl_req_slot,
    input logic cpl_dat_valid,
    input logic cpl_dat_ready,
    input logic [AXI_DATA_W-1:0] cpl_dat_data,
    input logic cpl_dat_last,
    input logic cpl_done_valid,
    input logic cpl_done_error,
    input logic [RING_IDX_W-1:0] cpl_prod,
    input logic [RING_IDX_W-1:0] cpl_size,

    // pipeline
    input logic dispatch_valid,
    input logic dispatch_ready,
    input logic [SLOT_W-1:0] dispatch_slot,
    input uln_job_t dispatch_job,
    input logic done_valid,
    input logic done_ready,
    input logic [SLOT_W-1:0] done_slot,
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy,
    input logic abort_busy,
    input logic abort_done,
    input logic [MAX_JOB_SLOTS-1:0] abort_kill,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_killed,
    input logic commit_valid,
    input logic [SLOT_W-1:0] commit_slot,

    // HARQ lock
    input logic [MAX_JOB_SLOTS-1:0] slot_held,
    input logic [MAX_JOB_SLOTS-1:0] slot_dispatched,
    input logic [MAX_JOB_SLOTS-1:0] slot_committed,
    input logic [MAX_JOB_SLOTS-1:0] slot_harq,
    input logic [HARQ_PID_W-1:0] slot_pid[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] slot_first,
    input logic copy_valid,
    input logic [SLOT_W-1:0] copy_slot,
    input logic [QUEUE_W-1:0] copy_queue,
    input logic [SEQ_W-1:0] copy_seq,
    input logic copy_harq,
    input logic [PENDING_ABORTS-1:0] pending_valid,
    input logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS],
    input logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS],
    input logic check_valid,
    input logic [SLOT_W-1:0] check_slot,
    input logic [MAX_JOB_SLOTS-1:0] harq_owner,
    input logic [HARQ_INVALID_ENTRIES-1:0] harq_entry_valid,
    input logic [HARQ_PID_W-1:0] harq_entry_pid[HARQ_INVALID_ENTRIES],
    input logic harq_full_event,

    // soft-buffer format
    input logic [HARQ_FMT_W-1:0] harq_format,
    input logic harq_format_write
);

  localparam logic [AXIL_ADDR_W-1:0] ABORT_OFFSET = 16'h0030;
  localparam int unsigned FIFO_PTR_W = SLOT_W;

  logic settled;
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic abort_write;
  logic [MAX_JOB_SLOTS-1:0] record_open;
  logic [MAX_JOB_SLOTS-1:0] job_open;
  logic [MAX_JOB_SLOTS-1:0] job_done;
  logic [SLOT_W-1:0] issued[MAX_JOB_SLOTS];
  logic [FIFO_PTR_W-1:0] issued_head;
  logic [FIFO_PTR_W-1:0] issued_tail;
  logic [SLOT_W:0] issued_count;
  logic halted;
  logic cpl_issue;
  logic record_ack;
  logic [SLOT_W-1:0] ack_slot;

  assign cpl_issue  = cpl_req_valid && cpl_req_ready;
  assign ack_slot   = issued[issued_head];
  assign record_ack = cpl_done_valid && !cpl_done_error && !halted;

  // access and slot bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
      abort_write <= 1'b0;
      record_open <= '0;
      job_open <= '0;
      job_done <= '0;
      issued_head <= '0;
      issued_tail <= '0;
      issued_count <= '0;
      halted <= 1'b0;
    end else begin
      settled <= 1'b1;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_open <= 1'b1;
        abort_write <= ({s_axil_awaddr, 2'b00} == ABORT_OFFSET);
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_open <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_open <= 1'b0;
      end

      if (dispatch_valid && dispatch_ready) begin
        job_open[dispatch_slot] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        job_done[done_slot] <= 1'b1;
      end
      if (cpl_issue) begin
        record_open[cpl_req_slot] <= 1'b1;
        issued[issued_tail] <= cpl_req_slot;
        issued_tail <= issued_tail + 1'b1;
      end
      if (cpl_done_valid) begin
        issued_head <= issued_head + 1'b1;
        if (cpl_done_error) begin
          halted <= 1'b1;
        end
      end
      issued_count <= issued_count + (SLOT_W + 1)'(cpl_issue) - (SLOT_W + 1)'(cpl_done_valid);
      if (record_ack) begin
        record_open[ack_slot] <= 1'b0;
        job_open[ack_slot] <= 1'b0;
        job_done[ack_slot] <= 1'b0;
      end
    end
  end

  // nothing is accepted or offered during reset
  a_reset_slave :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_reset_clients :
  assert property (@(posedge clk) !rst_n |=>
      !fetch_req_valid && !cpl_req_valid && !cpl_dat_valid && !dispatch_valid);

  // register slave
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_axil_bvalid || s_axil_bresp == 2'b00) && (!s_axil_rvalid || s_axil_rresp == 2'b00));
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!aw_open || !s_axil_awready) && (!w_open || !s_axil_wready));
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !s_axil_arready);
  a_b_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);
  a_r_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);
  a_abort_outcome_first :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && abort_write |-> !abort_busy);

  // HARQ_FORMAT never holds the reserved value and changes only by its own write
  a_harq_format_valid :
  assert property (@(posedge clk) disable iff (!rst_n) harq_format != HARQ_FMT_W'(3));
  a_harq_format_written :
  assert property (@(posedge clk) disable iff (!rst_n) !harq_format_write |=> $stable(harq_format));

  // descriptor fetch
  a_fetch_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req_valid && !fetch_req_ready |=> fetch_req_valid && $stable(
      fetch_req_addr
  ) && $stable(
      fetch_req_len
  ) && $stable(
      fetch_req_slot
  ));
  a_fetch_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req_valid |-> fetch_req_len == DMA_LEN_W'(DESC_BYTES) && fetch_req_addr[5:0] == '0
      && int'(fetch_req_slot) < JOB_SLOTS);
  a_fetch_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_rsp_valid |-> fetch_rsp_last);
  a_ticket_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ticket_push |-> fetch_ticket_room);
  a_ticket_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_rsp_held |-> fetch_ticket_valid);

  // completion writes
  a_cpl_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid && !cpl_req_ready |=> cpl_req_valid && $stable(
      cpl_req_addr
  ) && $stable(
      cpl_req_len
  ) && $stable(
      cpl_req_slot
  ));
  a_cpl_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_dat_valid && !cpl_dat_ready |=> cpl_dat_valid && $stable(
      cpl_dat_data
  ) && $stable(
      cpl_dat_last
  ));
  a_cpl_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_req_valid |-> cpl_req_len == DMA_LEN_W'(CPL_BYTES) && cpl_req_addr[4:0] == '0);
  a_cpl_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done_valid |-> issued_count != '0);
  a_cpl_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) issued_count <= (SLOT_W + 1)'(JOB_SLOTS));
  a_prod_after_response :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) $changed(
      cpl_prod
  ) |-> $past(
      cpl_done_valid && !cpl_done_error
  ));
  a_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) $changed(
      cpl_prod
  ) |-> cpl_prod == (($past(
      cpl_prod
  ) == cpl_size - 1'b1) ? '0 : $past(
      cpl_prod
  ) + 1'b1));

  // dispatch
  a_dispatch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(
      dispatch_slot
  ) && $stable(
      dispatch_job
  ));
  a_dispatch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid |-> int'(dispatch_slot) < JOB_SLOTS && !job_open[dispatch_slot]);
  a_done_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready |-> job_open[done_slot] && !job_done[done_slot]);

  // one record per slot occupancy, after the pipeline has let go of the job
  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_issue |-> !record_open[cpl_req_slot]);
  a_record_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_issue && job_open[cpl_req_slot] |-> job_done[cpl_req_slot]);
  a_record_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_issue |-> !slot_busy[cpl_req_slot]);

  // HARQ process ownership: a dispatched HARQ job owns its process until its commit, a process has
  // one owner at most, and the invalid-process table holds each process once
  logic [MAX_JOB_SLOTS-1:0] harq_active;

  assign harq_active = slot_held & slot_dispatched & ~slot_committed & slot_harq;

  for (genvar s = 0; s < MAX_JOB_SLOTS; s++) begin : g_harq_slot
    a_harq_owner_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        harq_owner[s] |-> slot_held[s] && slot_dispatched[s] && slot_harq[s]);
    a_harq_owner_kept :
    assert property (@(posedge clk) disable iff (!rst_n) harq_active[s] |-> harq_owner[s]);
    for (genvar t = s + 1; t < MAX_JOB_SLOTS; t++) begin : g_pair
      a_harq_one_job :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(harq_active[s] && harq_active[t] && slot_pid[s] == slot_pid[t]));
      a_harq_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(harq_owner[s] && harq_owner[t] && slot_pid[s] == slot_pid[t]));
    end
  end

  // HARQ jobs aborted while pending, from the copy until their record is requested, and for every
  // slot those of them that were copied before it
  logic [PENDING_ABORTS-1:0] copy_pending_hit;
  logic copy_pending_abort;
  logic [MAX_JOB_SLOTS-1:0] abort_open;
  logic [MAX_JOB_SLOTS-1:0] record_request;
  logic [MAX_JOB_SLOTS-1:0] abort_before[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] check_same_pid;
  logic check_combining;

  always_comb begin
    for (int i = 0; i < PENDING_ABORTS; i++) begin
      copy_pending_hit[i] = pending_valid[i] && pending_queue[i] == copy_queue
          && pending_seq[i] == copy_seq;
    end
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      check_same_pid[s] = slot_harq[s] && slot_pid[s] == slot_pid[check_slot];
      record_request[s] = cpl_req_valid && cpl_req_slot == SLOT_W'(s);
    end
  end

  assign copy_pending_abort = copy_valid && copy_harq && copy_pending_hit != '0;
  assign check_combining = slot_harq[check_slot] && !slot_first[check_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_open <= '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        abort_before[s] <= '0;
      end
    end else begin
      abort_open <= abort_open & ~record_request;
      for (int t = 0; t < MAX_JOB_SLOTS; t++) begin
        abort_before[t] <= abort_before[t] & ~record_request;
      end
      if (copy_valid) begin
        abort_open[copy_slot]   <= copy_pending_abort;
        abort_before[copy_slot] <= abort_open & ~record_request;
      end
    end
  end

  a_harq_pending_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid && check_combining |-> (abort_before[check_slot] & check_same_pid) == '0);

  for (genvar e = 0; e < HARQ_INVALID_ENTRIES; e++) begin : g_harq_entry
    for (genvar f = e + 1; f < HARQ_INVALID_ENTRIES; f++) begin : g_pair
      a_harq_entry_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(harq_entry_valid[e] && harq_entry_valid[f] && harq_entry_pid[e] == harq_entry_pid[f]));
    end
  end

  // The full-table error starts only while every entry is taken. It may go on after an entry is
  // freed, until the completion that waited has committed.
  a_harq_full_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      harq_full_event |-> &harq_entry_valid || $past(harq_full_event));

  // A bus kill lands in the cycle before kill rises with bus_killed set. When it lands while an
  // abort is being decided, before the last decision cycle, and that abort kills the slot, the
  // record says aborted. Any other keeps status bus error, and an abort kill in the same cycle
  // wins.
  logic [MAX_JOB_SLOTS-1:0] kill_before;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_rise;
  logic deciding_before;
  logic [MAX_JOB_SLOTS-1:0] abort_kill_before;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_deciding;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_met;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_overruled;
  logic [MAX_JOB_SLOTS-1:0] bus_kill_kept;

  assign bus_kill_rise = kill & ~kill_before & slot_bus_killed;
  assign bus_kill_met  = bus_kill_deciding | (bus_kill_rise & {MAX_JOB_SLOTS{deciding_before}});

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

  for (genvar s = 0; s < MAX_JOB_SLOTS; s++) begin : g_abort_slot
    a_abort_over_bus_kill :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid && commit_slot == SLOT_W'(s) && bus_kill_overruled[s] |-> !slot_bus_killed[s]);
    a_bus_kill_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid && commit_slot == SLOT_W'(s) && bus_kill_kept[s] |-> slot_bus_killed[s]);
    a_abort_same_cycle_wins :
    assert property (@(posedge clk) disable iff (!rst_n) !(bus_kill_rise[s] && abort_kill_before[s]));
  end

  // kill holds until the slot is freed by its record's response
  for (genvar s = 0; s < MAX_JOB_SLOTS; s++) begin : g_slot
    a_kill_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        kill[s] && !(record_ack && ack_slot == SLOT_W'(s)) |=> kill[s]);
    if (s >= JOB_SLOTS) begin : g_absent
      a_kill_absent :
      assert property (@(posedge clk) disable iff (!rst_n) !kill[s]);
    end
  end

endmodule

`default_nettype wire
