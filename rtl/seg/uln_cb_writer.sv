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
  /* verilator lint_off UNUSEDSIGNAL */
  // write counts that only the bound checker reads
  logic [MARK_W-1:0] out_issued;
  logic [MARK_W-1:0] out_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_mark_push;
  logic finish;
  logic rep_mark_valid;
  logic [MARK_W-1:0] rep_mark_head;
  logic [MARK_W-1:0] rep_done;

  assign crc_pop = job_mark_push && head_summary.crc_sent;

  uln_group_writer #(
      .MARK_W(MARK_W)
  ) u_payload (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(beat_valid),
      .head_job_end(beat_head.job_end),
      .head_first(beat_head.group_first),
      .head_last(beat_head.group_last),
      .head_slot(beat_head.slot),
      .head_data(beat_head.data),
      .head_bytes(beat_head.bytes),
      .head_pop(beat_pop),
      .group_queued(groups_ready != '0),
      .group_offset(AXI_ADDR_W'(beat_head.group_offset)),
      .group_len(DMA_LEN_W'(beat_head.group_len)),
      .end_ready(!head_summary.crc_sent || crc_valid),
      .end_result(result),
      .group_start(),
      .beat_drop(),
      .end_take(job_mark_push),
      .slot_job(slot_job),
      .drop(kill),
      .finish_ready(rep_mark_valid && mark_reached(rep_done, rep_mark_head)),
      .finish(finish),
      .issued(out_issued),
      .retired(out_done),
      .out_wr(out_wr),
      .done(done)
  );

  // report writer
  typedef enum logic [1:0] {
    REP_IDLE,
    REP_REQ,
    REP_DATA
  } rep_state_e;

  rep_state_e rep_state;
  logic [MARK_W-1:0] rep_issued;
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

  // job results also wait for the done pulse of every report write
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

  // error responses reach the front end through the data mover, not through this unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_errors;
  assign unused_errors = report_wr.done_error;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
