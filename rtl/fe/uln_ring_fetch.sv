module uln_ring_fetch
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ring configuration
    input logic ctrl_enable,
    input logic ctrl_quiesce,
    input logic [AXI_ADDR_W-1:0] ring_base[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    input logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] ring_enable,
    input logic [NUM_QUEUES-1:0] ring_enable_rise,
    input logic [NUM_QUEUES-1:0] fetch_error_clear,
    input logic [NUM_QUEUES-1:0] queue_hold = '0,

    // ring state
    output logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    output logic [SEQ_W-1:0] ring_seq[NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] fetch_error,

    // arbitration
    output logic [NUM_QUEUES-1:0] arb_request,
    input logic grant_valid,
    input logic [QUEUE_W-1:0] grant_queue,
    output logic grant_take,

    // job slots
    input logic slot_available,
    input logic [SLOT_W-1:0] free_slot,
    output logic reserve_valid,
    output logic [SLOT_W-1:0] reserve_slot,
    output logic fetch_start,
    output logic [SLOT_W-1:0] fetch_start_slot,
    input logic copy_hold,
    output logic copy_valid,
    output logic [SLOT_W-1:0] copy_slot,
    output uln_job_t copy_job,
    output logic release_valid,
    output logic [SLOT_W-1:0] release_slot,

    uln_dma_rd_if.client fetch_rd
);

  localparam int unsigned BASE_LSB = 6;
  localparam int unsigned BASE_W = AXI_ADDR_W - BASE_LSB;
  localparam int unsigned INFLIGHT_W = SLOT_W + 1;
  localparam int unsigned TICKET_W = QUEUE_W + SLOT_W;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [SLOT_W-1:0]  slot;
  } ticket_t;

  // per ring
  logic [RING_IDX_W-1:0] issue_index[NUM_QUEUES];
  logic [INFLIGHT_W-1:0] inflight[NUM_QUEUES];
  logic [INFLIGHT_W-1:0] inflight_next[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] drop;
  logic [NUM_QUEUES-1:0] not_empty;

  // issue pipeline
  logic issue_idle;
  logic grant_stage_valid;
  logic [QUEUE_W-1:0] grant_stage_queue;
  logic [SLOT_W-1:0] grant_stage_slot;
  logic addr_stage_valid;
  logic [QUEUE_W-1:0] addr_stage_queue;
  logic [SLOT_W-1:0] addr_stage_slot;
  logic [BASE_W-1:0] addr_stage_base;
  logic [RING_IDX_W-1:0] addr_stage_index;
  logic [QUEUE_W-1:0] req_queue;

  // response
  logic rsp_held;
  logic rsp_error;
  uln_desc_t rsp_desc;
  ticket_t ticket_in;
  ticket_t ticket_head;
  logic ticket_valid;
  logic ticket_ready;
  logic rsp_process;
  logic [QUEUE_W-1:0] rsp_queue;
  logic rsp_keep;
  logic [NUM_QUEUES-1:0] issue_step;
  logic [NUM_QUEUES-1:0] rsp_step;
  logic [NUM_QUEUES-1:0] copy_step;
  logic [NUM_QUEUES-1:0] error_step;

  // eligibility
  assign issue_idle = !grant_stage_valid && !addr_stage_valid && !fetch_rd.req_valid;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      not_empty[q] = (issue_index[q] != ring_prod[q]);
      arb_request[q] = not_empty[q] && ring_enable[q] && !fetch_error[q] && !drop[q]
          && !queue_hold[q] && ctrl_enable && !ctrl_quiesce && issue_idle && slot_available
          && ticket_ready;
    end
  end

  assign grant_take = grant_valid;
  assign reserve_valid = grant_take;
  assign reserve_slot = free_slot;

  // issue pipeline: grant, base and index, address add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_stage_valid  <= 1'b0;
      addr_stage_valid   <= 1'b0;
      fetch_rd.req_valid <= 1'b0;
    end else begin
      grant_stage_valid <= grant_take;
      addr_stage_valid  <= grant_stage_valid;
      if (addr_stage_valid) begin
        fetch_rd.req_valid <= 1'b1;
      end else if (fetch_rd.req_ready) begin
        fetch_rd.req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_take) begin
      grant_stage_queue <= grant_queue;
      grant_stage_slot  <= free_slot;
    end
    if (grant_stage_valid) begin
      addr_stage_queue <= grant_stage_queue;
      addr_stage_slot  <= grant_stage_slot;
      addr_stage_base  <= ring_base[grant_stage_queue][AXI_ADDR_W-1:BASE_LSB];
      addr_stage_index <= issue_index[grant_stage_queue];
    end
    if (addr_stage_valid) begin
      fetch_rd.req_addr <= {addr_stage_base + BASE_W'(addr_stage_index), 6'b0};
      fetch_rd.req_slot <= addr_stage_slot;
      req_queue <= addr_stage_queue;
    end
  end

  assign fetch_rd.req_len = DMA_LEN_W'(DESC_BYTES);
  assign fetch_start = fetch_rd.req_valid && fetch_rd.req_ready;
  assign fetch_start_slot = fetch_rd.req_slot;

  // one ticket per fetch in flight, in issue order
  assign ticket_in = '{queue_id: req_queue, slot: fetch_rd.req_slot};

  uln_fifo #(
      .WIDTH(TICKET_W),
      .DEPTH(MAX_JOB_SLOTS)
  ) u_tickets (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fetch_start),
      .push_ready(ticket_ready),
      .push_data(ticket_in),
      .pop_valid(ticket_valid),
      .pop_ready(rsp_process),
      .pop_data(ticket_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the level is unused because push_ready bounds the fetches in flight
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // response register
  assign fetch_rd.rsp_ready = !rsp_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_held <= 1'b0;
    end else if (fetch_rd.rsp_valid && fetch_rd.rsp_ready) begin
      rsp_held <= 1'b1;
    end else if (rsp_process) begin
      rsp_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_rd.rsp_valid && fetch_rd.rsp_ready) begin
      rsp_desc  <= uln_desc_t'(fetch_rd.rsp_data[DESC_BYTES*8-1:0]);
      rsp_error <= fetch_rd.rsp_error;
    end
  end

  // copy into the slot, or give the slot back
  assign rsp_process = rsp_held && ticket_valid && !copy_hold;
  assign rsp_queue = ticket_head.queue_id;
  assign rsp_keep = !rsp_error && !drop[rsp_queue] && ring_enable[rsp_queue];

  assign copy_valid = rsp_process && rsp_keep;
  assign copy_slot = ticket_head.slot;
  assign copy_job = '{
          queue_id: rsp_queue,
          ring_index: ring_cons[rsp_queue],
          seq: ring_seq[rsp_queue],
          desc: rsp_desc
      };
  assign release_valid = rsp_process && !rsp_keep;
  assign release_slot = ticket_head.slot;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      issue_step[q] = grant_stage_valid && (grant_stage_queue == QUEUE_W'(q));
      rsp_step[q] = rsp_process && (rsp_queue == QUEUE_W'(q));
      copy_step[q] = rsp_step[q] && rsp_keep;
      error_step[q] = rsp_step[q] && rsp_error;
      inflight_next[q] = inflight[q] + INFLIGHT_W'(issue_step[q]) - INFLIGHT_W'(rsp_step[q]);
    end
  end

  // ring indices and error state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ring_cons[q] <= '0;
        ring_seq[q] <= '0;
        issue_index[q] <= '0;
        inflight[q] <= '0;
      end
      drop <= '0;
      fetch_error <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        inflight[q] <= inflight_next[q];

        // responses still in flight after an error or a disable are thrown away, and a grant in
        // the same cycle is counted too because it reaches the in-flight count one cycle later
        drop[q] <= (drop[q] || error_step[q] || !ring_enable[q])
            && ((inflight_next[q] != '0) || (grant_take && (grant_queue == QUEUE_W'(q))));

        if (error_step[q]) begin
          fetch_error[q] <= 1'b1;
        end else if (fetch_error_clear[q]) begin
          fetch_error[q] <= 1'b0;
        end

        if (ring_enable_rise[q]) begin
          ring_cons[q] <= '0;
          ring_seq[q]  <= '0;
        end else if (copy_step[q]) begin
          ring_cons[q] <= (ring_cons[q] == ring_size[q] - 1'b1) ? '0 : ring_cons[q] + 1'b1;
          ring_seq[q]  <= ring_seq[q] + 1'b1;
        end

        // the issue index runs ahead of CONS by the fetches in flight and
        // falls back to CONS whenever the ring is stopped
        if (ring_enable_rise[q]) begin
          issue_index[q] <= '0;
        end else if (issue_step[q]) begin
          issue_index[q] <= (issue_index[q] == ring_size[q] - 1'b1) ? '0 : issue_index[q] + 1'b1;
        end else if (!ring_enable[q] || drop[q] || fetch_error[q]) begin
          issue_index[q] <= ring_cons[q];
        end
      end
    end
  end

endmodule
