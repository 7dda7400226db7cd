module uln_job_fe
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8,
    parameter int unsigned LANES = 384,
    parameter bit ENCODER_EN = 1'b1,
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1,
    parameter int unsigned NUM_CORES = 1
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    // memory clients
    uln_dma_rd_if.client fetch_rd,
    uln_dma_wr_if.client cpl_wr,

    // pipeline
    uln_job_if.source dispatch,
    uln_job_done_if.sink done,
    output uln_job_t slot_job[MAX_JOB_SLOTS],
    output logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_error,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy,
    input logic axi_idle,

    // register fields used elsewhere
    output logic [OFFSET_W-1:0] offset_bg1,
    output logic [OFFSET_W-1:0] retry_offset_bg1,
    output logic [OFFSET_W-1:0] offset_bg2,
    output logic [OFFSET_W-1:0] retry_offset_bg2,
    output logic [AXI_ADDR_W-1:0] harq_base,
    output logic [31:0] harq_stride,
    output logic [HARQ_FMT_W-1:0] harq_format,

    output logic irq
);

  // global control
  logic ctrl_enable;
  logic ctrl_quiesce;
  logic [NUM_QUEUES-1:0] arb_strict;
  logic [7:0] arb_weight[NUM_QUEUES];

  // descriptor rings
  logic [AXI_ADDR_W-1:0] ring_base[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES];
  logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] ring_enable;
  logic [NUM_QUEUES-1:0] ring_enable_rise;
  logic [NUM_QUEUES-1:0] fetch_error_clear;
  logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES];
  logic [SEQ_W-1:0] ring_seq[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] fetch_error;
  logic [NUM_QUEUES-1:0] arb_request;
  logic grant_valid;
  logic [QUEUE_W-1:0] grant_queue;
  logic grant_take;

  // slot traffic
  logic slot_available;
  logic [SLOT_W-1:0] free_slot;
  logic reserve_valid;
  logic [SLOT_W-1:0] reserve_slot;
  logic fetch_start;
  logic [SLOT_W-1:0] fetch_start_slot;
  logic copy_valid;
  logic [SLOT_W-1:0] copy_slot;
  uln_job_t copy_job;
  logic copy_aborted;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic slots_empty;

  // abort
  logic abort_valid;
  logic [QUEUE_W-1:0] abort_queue;
  logic [SEQ_W-1:0] abort_seq;
  logic abort_busy;
  logic abort_done;
  logic [1:0] abort_status;
  logic [PENDING_ABORTS-1:0] pending_valid;
  logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS];
  logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS];

  // completion
  logic [AXI_ADDR_W-1:5] cpl_base;
  logic [RING_IDX_W-1:0] cpl_size;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic cpl_enable;
  logic cpl_error_clear;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic cpl_write_error;
  logic record_written;
  logic [MAX_JOB_SLOTS-1:0] cpl_candidate;
  logic [MAX_JOB_SLOTS-1:0] slot_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_bus_killed;
  logic [MAX_JOB_SLOTS-1:0] slot_has_result;
  uln_job_result_t slot_result[MAX_JOB_SLOTS];
  logic commit_valid;
  logic [SLOT_W-1:0] commit_slot;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot_done;

  // HARQ lock and invalid-process table
  logic [MAX_JOB_SLOTS-1:0] slot_harq;
  logic [MAX_JOB_SLOTS-1:0] slot_rejected;
  logic [MAX_JOB_SLOTS-1:0] slot_ready;
  logic take_valid;
  logic [SLOT_W-1:0] take_slot;
  logic [MAX_JOB_SLOTS-1:0] dispatch_allow;
  logic [MAX_JOB_SLOTS-1:0] dispatch_reject;
  logic [MAX_JOB_SLOTS-1:0] commit_hold;
  logic [NUM_QUEUES-1:0] queue_blocked;
  logic harq_clear_valid;
  logic [HARQ_PID_W-1:0] harq_clear_pid;
  logic harq_full_error_clear;
  logic irq_harq_full_clear;
  logic [HARQ_INVALID_ENTRIES-1:0] harq_entry_valid;
  logic [HARQ_PID_W-1:0] harq_entry_pid[HARQ_INVALID_ENTRIES];
  logic [3:0] harq_entry_count;
  logic harq_table_full;
  logic harq_full_event;
  logic harq_full_error;

  // interrupt
  logic [2:0] irq_enable;
  logic [15:0] coal_count;
  logic [31:0] coal_timer;
  logic irq_completion_clear;
  logic [2:0] irq_status;
  logic [15:0] irq_pending;

  if (JOB_SLOTS < 1 || JOB_SLOTS > MAX_JOB_SLOTS) begin : g_slots_check
    $error("JOB_SLOTS must be 1 to %0d", MAX_JOB_SLOTS);
  end

  // prot and the byte address within a word are ignored
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  uln_regs #(
      .JOB_SLOTS(JOB_SLOTS),
      .LANES(LANES),
      .ENCODER_EN(ENCODER_EN),
      .HARQ_EN(HARQ_EN),
      .RETRY_EN(RETRY_EN),
      .NUM_CORES(NUM_CORES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr[AXIL_ADDR_W-1:2]),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr[AXIL_ADDR_W-1:2]),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .ctrl_enable(ctrl_enable),
      .ctrl_quiesce(ctrl_quiesce),
      .arb_strict(arb_strict),
      .arb_weight(arb_weight),
      .offset_bg1(offset_bg1),
      .retry_offset_bg1(retry_offset_bg1),
      .offset_bg2(offset_bg2),
      .retry_offset_bg2(retry_offset_bg2),
      .harq_base(harq_base),
      .harq_stride(harq_stride),
      .harq_format(harq_format),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_prod(ring_prod),
      .ring_enable(ring_enable),
      .ring_enable_rise(ring_enable_rise),
      .fetch_error_clear(fetch_error_clear),
      .ring_cons(ring_cons),
      .ring_seq(ring_seq),
      .fetch_error(fetch_error),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_cons(cpl_cons),
      .cpl_enable(cpl_enable),
      .cpl_error_clear(cpl_error_clear),
      .cpl_prod(cpl_prod),
      .cpl_write_error(cpl_write_error),
      .irq_enable(irq_enable),
      .coal_count(coal_count),
      .coal_timer(coal_timer),
      .irq_completion_clear(irq_completion_clear),
      .irq_status(irq_status),
      .irq_pending(irq_pending),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .abort_seq(abort_seq),
      .abort_done(abort_done),
      .abort_status(abort_status),
      .pending_valid(pending_valid),
      .pending_queue(pending_queue),
      .pending_seq(pending_seq),
      .harq_clear_valid(harq_clear_valid),
      .harq_clear_pid(harq_clear_pid),
      .harq_full_error_clear(harq_full_error_clear),
      .irq_harq_full_clear(irq_harq_full_clear),
      .harq_entry_valid(harq_entry_valid),
      .harq_entry_pid(harq_entry_pid),
      .harq_entry_count(harq_entry_count),
      .harq_table_full(harq_table_full),
      .harq_full_error(harq_full_error),
      .slots_empty(slots_empty),
      .axi_idle(axi_idle)
  );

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
      .queue_hold(queue_blocked),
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
      .copy_aborted(copy_aborted),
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
      .dispatch_allow(dispatch_allow),
      .dispatch_reject(dispatch_reject),
      .take_valid(take_valid),
      .take_slot(take_slot),
      .slot_rejected(slot_rejected),
      .queue_blocked(queue_blocked),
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
      .slot_harq(slot_harq),
      .slot_rejected(slot_rejected),
      .commit_hold(commit_hold),
      .fetch_start(fetch_start),
      .fetch_start_slot(fetch_start_slot),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .free_valid(free_valid),
      .free_slot(free_slot_done),
      .cpl_wr(cpl_wr)
  );

  assign slot_ready = cpl_candidate & ~slot_busy;

  uln_harq_lock #(
      .JOB_SLOTS(JOB_SLOTS),
      .HARQ_EN  (HARQ_EN),
      .RETRY_EN (RETRY_EN),
      .ENTRIES  (HARQ_INVALID_ENTRIES)
  ) u_harq_lock (
      .clk(clk),
      .rst_n(rst_n),
      .slot_job(slot_job),
      .slot_has_result(slot_has_result),
      .slot_result(slot_result),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_job(copy_job),
      .copy_aborted(copy_aborted),
      .slot_harq(slot_harq),
      .take_valid(take_valid),
      .take_slot(take_slot),
      .dispatch_allow(dispatch_allow),
      .dispatch_reject(dispatch_reject),
      .slot_killed(slot_killed),
      .slot_ready(slot_ready),
      .commit_hold(commit_hold),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .clear_valid(harq_clear_valid),
      .clear_pid(harq_clear_pid),
      .full_error_clear(harq_full_error_clear),
      .entry_valid(harq_entry_valid),
      .entry_pid(harq_entry_pid),
      .entry_count(harq_entry_count),
      .table_full(harq_table_full),
      .full_event(harq_full_event),
      .full_error(harq_full_error)
  );

  uln_irq_coalesce u_irq_coalesce (
      .clk(clk),
      .rst_n(rst_n),
      .record_written(record_written),
      .error_level(cpl_write_error || harq_full_error || |fetch_error),
      .completion_clear(irq_completion_clear),
      .harq_full_event(harq_full_event),
      .harq_full_clear(irq_harq_full_clear),
      .coal_count(coal_count),
      .coal_timer(coal_timer),
      .irq_enable(irq_enable),
      .irq_status(irq_status),
      .irq_pending(irq_pending),
      .irq(irq)
  );

endmodule
