module uln_completion
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8
) (
    input logic clk,
    input logic rst_n,

    // completion ring
    input logic [AXI_ADDR_W-1:5] cpl_base,
    input logic [RING_IDX_W-1:0] cpl_size,
    input logic [RING_IDX_W-1:0] cpl_cons,
    input logic cpl_enable,
    input logic cpl_error_clear,
    output logic [RING_IDX_W-1:0] cpl_prod,
    output logic cpl_write_error,
    output logic record_written,

    // slots
    input logic hold,
    input logic [MAX_JOB_SLOTS-1:0] cpl_candidate,
    input logic [MAX_JOB_SLOTS-1:0] slot_busy,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] slot_killed,
    input logic [MAX_JOB_SLOTS-1:0] slot_bus_killed,
    input logic [MAX_JOB_SLOTS-1:0] slot_has_result,
    input uln_job_result_t slot_result[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] slot_harq = '0,
    input logic [MAX_JOB_SLOTS-1:0] slot_rejected = '0,
    input logic [MAX_JOB_SLOTS-1:0] commit_hold = '0,
    input logic fetch_start,
    input logic [SLOT_W-1:0] fetch_start_slot,
    output logic commit_valid,
    output logic [SLOT_W-1:0] commit_slot,
    output logic free_valid,
    output logic [SLOT_W-1:0] free_slot,

    uln_dma_wr_if.client cpl_wr
);

  localparam logic [MAX_JOB_SLOTS-1:0] SLOT_MASK = MAX_JOB_SLOTS'((1 << JOB_SLOTS) - 1);
  localparam int unsigned CPL_LSB = 5;
  localparam int unsigned BASE_W = AXI_ADDR_W - CPL_LSB;

  typedef enum logic [1:0] {
    CP_PICK,
    CP_BUILD,
    CP_ISSUE
  } cpl_state_e;

  cpl_state_e cpl_state;
  logic [MAX_JOB_SLOTS-1:0] eligible;
  logic [MAX_JOB_SLOTS-1:0] rotated;
  logic [SLOT_W-1:0] pick;
  logic [SLOT_W-1:0] pick_slot;
  logic [SLOT_W-1:0] last_slot;
  logic [RING_IDX_W-1:0] issue_ptr;
  logic [RING_IDX_W-1:0] issue_next;
  logic [AXI_ADDR_W-1:0] record_addr;
  logic ring_full;
  logic halted;
  logic halt_now;
  logic can_issue;
  logic build;
  logic outstanding_ready;
  logic outstanding_valid;
  logic [SLOT_W-1:0] outstanding_head;
  logic record_ok;

  // cycle stamps
  logic [31:0] now;
  logic [31:0] stamp[MAX_JOB_SLOTS];
  logic [31:0] stamp_sel;

  uln_job_t job;
  uln_job_result_t result;
  uln_cpl_t record;
  logic killed;

  // round robin from the last slot written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible <= '0;
    end else begin
      eligible <= cpl_candidate & ~slot_busy & ~commit_hold & SLOT_MASK;
    end
  end

  always_comb begin
    for (int i = 0; i < MAX_JOB_SLOTS; i++) begin
      rotated[i] = eligible[SLOT_W'(last_slot+SLOT_W'(1)+SLOT_W'(i))];
    end
    pick = '0;
    for (int i = MAX_JOB_SLOTS - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        pick = SLOT_W'(last_slot + SLOT_W'(1) + SLOT_W'(i));
      end
    end
  end

  // ring position and room
  assign issue_next = (issue_ptr == cpl_size - 1'b1) ? '0 : issue_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_full <= 1'b1;
    end else begin
      ring_full <= (issue_next == cpl_cons);
    end
  end

  always_ff @(posedge clk) begin
    record_addr <= {cpl_base + BASE_W'(issue_ptr), 5'b0};
  end

  assign halt_now = halted || (cpl_wr.done_valid && cpl_wr.done_error);
  assign can_issue = cpl_enable && !ring_full && !halt_now && outstanding_ready;
  assign build = (cpl_state == CP_BUILD) && can_issue && !hold && !commit_hold[pick_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_state <= CP_PICK;
      last_slot <= SLOT_W'(MAX_JOB_SLOTS - 1);
      issue_ptr <= '0;
      cpl_wr.req_valid <= 1'b0;
      cpl_wr.dat_valid <= 1'b0;
    end else begin
      case (cpl_state)
        CP_PICK: begin
          if (can_issue && |eligible) begin
            cpl_state <= CP_BUILD;
          end
        end
        CP_BUILD: begin
          if (build) begin
            cpl_state <= CP_ISSUE;
            cpl_wr.req_valid <= 1'b1;
            cpl_wr.dat_valid <= 1'b1;
            last_slot <= pick_slot;
            issue_ptr <= issue_next;
          end else if (!can_issue || commit_hold[pick_slot]) begin
            cpl_state <= CP_PICK;
          end
        end
        CP_ISSUE: begin
          if (cpl_wr.req_ready) begin
            cpl_wr.req_valid <= 1'b0;
          end
          if (cpl_wr.dat_ready) begin
            cpl_wr.dat_valid <= 1'b0;
          end
          if ((!cpl_wr.req_valid || cpl_wr.req_ready) && (!cpl_wr.dat_valid || cpl_wr.dat_ready))
          begin
            cpl_state <= CP_PICK;
          end
        end
        default: cpl_state <= CP_PICK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_state == CP_PICK) begin
      pick_slot <= pick;
      stamp_sel <= stamp[pick];
    end
  end

  // record
  assign job = slot_job[pick_slot];
  assign result = slot_result[pick_slot];
  assign killed = slot_killed[pick_slot];

  always_comb begin
    record = '0;
    record.tag = job.desc.tag;
    record.queue_id = job.queue_id;
    record.ring_index = job.ring_index;
    record.seq = job.seq;
    record.cycles = now - stamp_sel;
    if (slot_has_result[pick_slot]) begin
      record.blocks = result.blocks;
    end
    if (killed) begin
      record.status = slot_bus_killed[pick_slot] ? ST_BUS_ERROR : ST_ABORTED;
      record.harq_invalid = slot_harq[pick_slot];
    end else if (slot_rejected[pick_slot]) begin
      record.status = ST_HARQ_INVALID;
      record.harq_invalid = 1'b1;
    end else begin
      record.status = result.status;
      record.blocks_failed = result.blocks_failed;
      record.tb_crc_ok = result.tb_crc_ok;
      record.retry_used = result.retry_used;
      record.iter_max = result.iter_max;
      record.iter_total = result.iter_total;
    end
  end

  always_ff @(posedge clk) begin
    if (build) begin
      cpl_wr.req_addr <= record_addr;
      cpl_wr.req_slot <= pick_slot;
      cpl_wr.dat_data <= AXI_DATA_W'(record);
    end
  end

  assign cpl_wr.req_len = DMA_LEN_W'(CPL_BYTES);
  assign cpl_wr.dat_count = BEAT_COUNT_W'(CPL_BYTES);
  assign cpl_wr.dat_last = 1'b1;

  // the commit point is the cycle the record is handed to the write engine
  assign commit_valid = build;
  assign commit_slot = pick_slot;

  // records whose write response is still due
  uln_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(MAX_JOB_SLOTS)
  ) u_outstanding (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(build),
      .push_ready(outstanding_ready),
      .push_data(pick_slot),
      .pop_valid(outstanding_valid),
      .pop_ready(cpl_wr.done_valid),
      .pop_data(outstanding_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the level is unused because push_ready bounds the records in flight
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // write responses
  assign record_ok = cpl_wr.done_valid && outstanding_valid && !cpl_wr.done_error && !halted;
  assign record_written = record_ok;
  assign free_valid = record_ok;
  assign free_slot = outstanding_head;

  // after a failed record nothing more is written or counted until reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_prod <= '0;
      halted <= 1'b0;
      cpl_write_error <= 1'b0;
    end else begin
      if (record_ok) begin
        cpl_prod <= (cpl_prod == cpl_size - 1'b1) ? '0 : cpl_prod + 1'b1;
      end
      if (cpl_wr.done_valid && cpl_wr.done_error) begin
        halted <= 1'b1;
        cpl_write_error <= 1'b1;
      end else if (cpl_error_clear) begin
        cpl_write_error <= 1'b0;
      end
    end
  end

  // cycle counter and fetch stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      stamp[fetch_start_slot] <= now;
    end
  end

endmodule
