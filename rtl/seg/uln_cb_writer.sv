module uln_cb_writer
  import uln_pkg::*;
  import uln_cb_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 8,
    parameter int unsigned REPORT_DEPTH = 4,
    localparam int unsigned BEAT_COUNT_OUT_W = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned REPORT_COUNT_OUT_W = $clog2(REPORT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic beat_push,
    input cb_beat_t beat_in,
    output logic [BEAT_COUNT_OUT_W-1:0] beat_count,
    input logic report_push,
    input cb_report_t report_in,
    output logic [REPORT_COUNT_OUT_W-1:0] report_count,
    input logic crc_push,
    input logic crc24_zero,
    input logic crc16_zero,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,
    uln_dma_wr_if.client out_wr,
    uln_dma_wr_if.client report_wr,
    uln_job_done_if.source done
);

  // queue levels and ready outputs stay open where credits or bank counts bound the queue
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned MARK_W = 16;
  localparam int unsigned CRC_DEPTH = BEAT_DEPTH + 2;
  localparam int unsigned GROUPS_W = $clog2(BEAT_DEPTH + 1);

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

  // stream and report queues
  logic beat_valid;
  logic beat_pop;
  cb_beat_t beat_head;
  logic report_valid;
  logic report_pop;
  cb_report_t report_head;

  uln_fifo #(
      .WIDTH($bits(cb_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beat_push),
      .push_ready(),
      .push_data(beat_in),
      .pop_valid(beat_valid),
      .pop_ready(beat_pop),
      .pop_data(beat_head),
      .count(beat_count)
  );

  uln_fifo #(
      .WIDTH($bits(cb_report_t)),
      .DEPTH(REPORT_DEPTH)
  ) u_reports (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(report_push),
      .push_ready(),
      .push_data(report_in),
      .pop_valid(report_valid),
      .pop_ready(report_pop),
      .pop_data(report_head),
      .count(report_count)
  );

  // a request goes out only when its whole group is queued, so a kill never leaves an
  // issued request short of data.
  logic [GROUPS_W-1:0] groups_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_ready <= '0;
    end else begin
      groups_ready <= groups_ready + GROUPS_W'(beat_push && !beat_in.job_end && beat_in.group_last)
          - GROUPS_W'(beat_pop && !beat_head.job_end && beat_head.group_last);
    end
  end

  // TB CRC results, one per job that sent its last chunk, in job order
  logic crc_valid;
  logic crc_pop;
  logic [1:0] crc_head;

  uln_fifo #(
      .WIDTH(2),
      .DEPTH(CRC_DEPTH)
  ) u_crc_results (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(crc_push),
      .push_ready(),
      .push_data({crc24_zero, crc16_zero}),
      .pop_valid(crc_valid),
      .pop_ready(crc_pop),
      .pop_data(crc_head),
      .count()
  );

  // job result
  cb_summary_t head_summary;
  uln_job_result_t result;
  logic tb_crc_ok;

  assign head_summary = beat_head.data[$bits(cb_summary_t)-1:0];

  always_comb begin
    if (head_summary.single) begin
      tb_crc_ok = head_summary.single_crc_ok;
    end else begin
      tb_crc_ok = head_summary.crc_sent && (head_summary.crc24 ? crc_head[1] : crc_head[0]);
    end
    result = '0;
    result.blocks = head_summary.blocks;
    if (head_summary.end_status != ST_OK) begin
      result.status = head_summary.end_status;
    end else if (head_summary.killed) begin
      result.status = ST_ABORTED;
    end else begin
      result.status = tb_crc_ok ? ST_OK : ST_TB_CRC_FAIL;
      result.tb_crc_ok = tb_crc_ok;
      result.retry_used = head_summary.retry_used;
      result.blocks_failed = head_summary.blocks_failed;
      result.iter_max = head_summary.iter_max;
      result.iter_total = head_summary.iter_total;
    end
  end

  // payload writer
  typedef enum logic [1:0] {
    PAY_IDLE,
    PAY_REQ,
    PAY_DATA
  } pay_state_e;

  pay_state_e pay_state;
  logic [MARK_W-1:0] out_issued;
  logic [MARK_W-1:0] out_done;
  logic pay_req_valid;
  logic [AXI_ADDR_W-1:0] pay_addr;
  logic [DMA_LEN_W-1:0] pay_len;
  logic [SLOT_W-1:0] pay_slot;
  logic pay_head_end;
  logic pay_head_drop;
  logic pay_head_start;
  logic job_mark_push;
  logic job_mark_room;

  assign pay_head_end = (pay_state == PAY_IDLE) && beat_valid && beat_head.job_end &&
      (!head_summary.crc_sent || crc_valid);
  assign pay_head_drop = (pay_state == PAY_IDLE) && beat_valid && !beat_head.job_end &&
      kill[beat_head.slot];
  assign pay_head_start = (pay_state == PAY_IDLE) && beat_valid && !beat_head.job_end &&
      !kill[beat_head.slot] && beat_head.group_first && (groups_ready != '0);
  assign job_mark_push = pay_head_end && job_mark_room;
  assign crc_pop = job_mark_push && head_summary.crc_sent;

  assign out_wr.req_valid = pay_req_valid;
  assign out_wr.req_addr = pay_addr;
  assign out_wr.req_len = pay_len;
  assign out_wr.req_slot = pay_slot;
  assign out_wr.dat_valid = (pay_state == PAY_DATA) && beat_valid;
  assign out_wr.dat_data = beat_head.data;
  assign out_wr.dat_count = beat_head.bytes;
  assign out_wr.dat_last = beat_head.group_last;

  assign beat_pop = job_mark_push || pay_head_drop || (out_wr.dat_valid && out_wr.dat_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_state <= PAY_IDLE;
      pay_req_valid <= 1'b0;
      out_issued <= '0;
      out_done <= '0;
    end else begin
      if (out_wr.done_valid) begin
        out_done <= out_done + 1'b1;
      end
      unique case (pay_state)
        PAY_IDLE: begin
          if (pay_head_start) begin
            pay_req_valid <= 1'b1;
            pay_state <= PAY_REQ;
          end
        end
        PAY_REQ: begin
          if (out_wr.req_ready) begin
            pay_req_valid <= 1'b0;
            out_issued <= out_issued + 1'b1;
            pay_state <= PAY_DATA;
          end
        end
        PAY_DATA: begin
          if (out_wr.dat_valid && out_wr.dat_ready && beat_head.group_last) begin
            pay_state <= PAY_IDLE;
          end
        end
        default: pay_state <= PAY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pay_head_start) begin
      pay_addr <= slot_job[beat_head.slot].desc.out_addr[AXI_ADDR_W-1:0] +
          AXI_ADDR_W'(beat_head.group_offset);
      pay_len <= DMA_LEN_W'(beat_head.group_len);
      pay_slot <= beat_head.slot;
    end
  end

  // report writer
  typedef enum logic [1:0] {
    REP_IDLE,
    REP_REQ,
    REP_DATA
  } rep_state_e;

  rep_state_e rep_state;
  logic [MARK_W-1:0] rep_issued;
  logic [MARK_W-1:0] rep_done;
  logic [AXI_ADDR_W-1:0] rep_addr;
  logic [SLOT_W-1:0] rep_slot;
  uln_report_t rep_word;
  logic rep_head_end;
  logic rep_head_start;
  logic rep_mark_push;
  logic rep_mark_room;

  assign rep_head_end = (rep_state == REP_IDLE) && report_valid && report_head.job_end;
  assign rep_head_start = (rep_state == REP_IDLE) && report_valid && !report_head.job_end &&
      !kill[report_head.slot];
  assign rep_mark_push = rep_head_end && rep_mark_room;
  assign report_pop = rep_mark_push || ((rep_state == REP_IDLE) && report_valid &&
      !report_head.job_end);

  assign report_wr.req_valid = (rep_state == REP_REQ);
  assign report_wr.req_addr = rep_addr;
  assign report_wr.req_len = DMA_LEN_W'(REPORT_BYTES);
  assign report_wr.req_slot = rep_slot;
  assign report_wr.dat_valid = (rep_state == REP_DATA);
  assign report_wr.dat_data = AXI_DATA_W'(rep_word);
  assign report_wr.dat_count = BEAT_COUNT_W'(REPORT_BYTES);
  assign report_wr.dat_last = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep_state  <= REP_IDLE;
      rep_issued <= '0;
      rep_done   <= '0;
    end else begin
      if (report_wr.done_valid) begin
        rep_done <= rep_done + 1'b1;
      end
      unique case (rep_state)
        REP_IDLE: if (rep_head_start) rep_state <= REP_REQ;
        REP_REQ: begin
          if (report_wr.req_ready) begin
            rep_issued <= rep_issued + 1'b1;
            rep_state  <= REP_DATA;
          end
        end
        REP_DATA: if (report_wr.dat_ready) rep_state <= REP_IDLE;
        default:  rep_state <= REP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rep_head_start) begin
      rep_addr <= slot_job[report_head.slot].desc.report_addr[AXI_ADDR_W-1:0] +
          AXI_ADDR_W'({report_head.block, 2'b00});
      rep_slot <= report_head.slot;
      rep_word <= report_head.word;
    end
  end

  // job results wait for the done pulse of every write the job issued
  logic job_mark_valid;
  logic rep_mark_valid;
  job_mark_t job_mark_head;
  logic [MARK_W-1:0] rep_mark_head;
  logic finish;
  logic done_valid;

  uln_fifo #(
      .WIDTH($bits(job_mark_t)),
      .DEPTH(2)
  ) u_job_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_mark_push),
      .push_ready(job_mark_room),
      .push_data({beat_head.slot, result, out_issued}),
      .pop_valid(job_mark_valid),
      .pop_ready(finish),
      .pop_data(job_mark_head),
      .count()
  );

  uln_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(2)
  ) u_rep_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rep_mark_push),
      .push_ready(rep_mark_room),
      .push_data(rep_issued),
      .pop_valid(rep_mark_valid),
      .pop_ready(finish),
      .pop_data(rep_mark_head),
      .count()
  );

  assign finish = job_mark_valid && rep_mark_valid && (!done_valid || done.ready) && mark_reached(
      out_done, job_mark_head.mark
  ) && mark_reached(
      rep_done, rep_mark_head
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

  // error responses reach the front end through the data mover, not through this unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_errors;
  assign unused_errors = out_wr.done_error ^ report_wr.done_error;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
