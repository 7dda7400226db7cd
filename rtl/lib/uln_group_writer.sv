module uln_group_writer
  import uln_pkg::*;
#(
    parameter int unsigned MARK_W = 16
) (
    input logic clk,
    input logic rst_n,

    // head of the beat queue
    input logic head_valid,
    input logic head_job_end,
    input logic head_first,
    input logic head_last,
    input logic [SLOT_W-1:0] head_slot,
    input logic [AXI_DATA_W-1:0] head_data,
    input logic [BEAT_COUNT_W-1:0] head_bytes,
    output logic head_pop,

    // group and job end at the head
    input logic group_queued,
    input logic [AXI_ADDR_W-1:0] group_offset,
    input logic [DMA_LEN_W-1:0] group_len,
    input logic end_ready,
    input uln_job_result_t end_result,
    output logic group_start,
    output logic beat_drop,
    output logic end_take,

    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] drop,

    // other writes that a job result waits for
    input logic finish_ready,
    output logic finish,
    output logic [MARK_W-1:0] issued,
    output logic [MARK_W-1:0] retired,

    uln_dma_wr_if.client   out_wr,
    uln_job_done_if.source done
);

  typedef enum logic [1:0] {
    GROUP_IDLE,
    GROUP_REQ,
    GROUP_DATA
  } group_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    uln_job_result_t   result;
    logic [MARK_W-1:0] mark;
  } job_mark_t;

  // a mark is reached once the done count has caught up with it, counters wrap
  function automatic logic mark_reached(input logic [MARK_W-1:0] count,
                                        input logic [MARK_W-1:0] mark);
    logic [MARK_W-1:0] ahead;
    ahead = count - mark;
    return !ahead[MARK_W-1];
  endfunction

  // head decisions
  group_state_e state;
  logic idle_beat;
  logic job_mark_room;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [DMA_LEN_W-1:0] req_len;
  logic [SLOT_W-1:0] req_slot;

  assign idle_beat = (state == GROUP_IDLE) && head_valid && !head_job_end;
  assign beat_drop = idle_beat && drop[head_slot];
  assign group_start = idle_beat && !drop[head_slot] && head_first && group_queued;
  assign end_take = (state == GROUP_IDLE) && head_valid && head_job_end && end_ready &&
      job_mark_room;

  assign out_wr.req_valid = (state == GROUP_REQ);
  assign out_wr.req_addr = req_addr;
  assign out_wr.req_len = req_len;
  assign out_wr.req_slot = req_slot;
  assign out_wr.dat_valid = (state == GROUP_DATA) && head_valid;
  assign out_wr.dat_data = head_data;
  assign out_wr.dat_count = head_bytes;
  assign out_wr.dat_last = head_last;

  assign head_pop = end_take || beat_drop || (out_wr.dat_valid && out_wr.dat_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= GROUP_IDLE;
      issued  <= '0;
      retired <= '0;
    end else begin
      if (out_wr.done_valid) begin
        retired <= retired + 1'b1;
      end
      unique case (state)
        GROUP_IDLE: begin
          if (group_start) begin
            state <= GROUP_REQ;
          end
        end
        GROUP_REQ: begin
          if (out_wr.req_ready) begin
            issued <= issued + 1'b1;
            state  <= GROUP_DATA;
          end
        end
        GROUP_DATA: begin
          if (out_wr.dat_valid && out_wr.dat_ready && head_last) begin
            state <= GROUP_IDLE;
          end
        end
        default: state <= GROUP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      req_addr <= slot_job[head_slot].desc.out_addr[AXI_ADDR_W-1:0] + group_offset;
      req_len  <= group_len;
      req_slot <= head_slot;
    end
  end

  // job results wait for the done pulse of every write the job issued
  logic job_mark_valid;
  logic done_valid;
  job_mark_t job_mark_head;

  uln_fifo #(
      .WIDTH($bits(job_mark_t)),
      .DEPTH(2)
  ) u_job_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(end_take),
      .push_ready(job_mark_room),
      .push_data({head_slot, end_result, issued}),
      .pop_valid(job_mark_valid),
      .pop_ready(finish),
      .pop_data(job_mark_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign finish = job_mark_valid && finish_ready && (!done_valid || done.ready) && mark_reached(
      retired, job_mark_head.mark
  );
  assign done.valid = done_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (finish) begin
      done_valid <= 1'b1;
    end else if (done.ready) begin
      done_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      done.slot   <= job_mark_head.slot;
      done.result <= job_mark_head.result;
    end
  end

  // error responses reach the front end through the data mover
  // verilator lint_off UNUSEDSIGNAL
  logic unused_error;
  assign unused_error = out_wr.done_error;
  // verilator lint_on UNUSEDSIGNAL

endmodule
