`default_nettype none

module uln_job_cover
  import uln_pkg::*;
#(
    parameter bit HARQ_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic dispatch_fire,
    input logic [SLOT_W-1:0] dispatch_slot,
    input logic done_fire,
    input logic [SLOT_W-1:0] done_slot,
    input logic [7:0] done_status,
    input logic harq_write_fire,
    input logic [SLOT_W-1:0] harq_write_slot
);

  uln_desc_t done_desc;
  logic harq_done;
  logic [MAX_JOB_SLOTS-1:0] harq_job;
  logic [MAX_JOB_SLOTS-1:0] running;
  logic [MAX_JOB_SLOTS-1:0] harq_written;
  logic fail_then_pass;
  bit first_failed[int unsigned];

  assign done_desc = slot_job[done_slot].desc;
  assign harq_done = done_fire && (done_desc.opcode == OP_DECODE) && done_desc.harq_en;

  always_comb begin
    for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
      harq_job[s] = (slot_job[s].desc.opcode == OP_DECODE) && slot_job[s].desc.harq_en;
    end
  end

  // processes whose last first transmission failed its TB CRC; the table lives in the checker
  // only, so it is kept with blocking updates like the testbench monitors
  always @(posedge clk) begin
    fail_then_pass <= 1'b0;
    if (!rst_n) begin
      first_failed.delete();
    end else if (harq_done && done_desc.harq_first) begin
      if (done_status == ST_TB_CRC_FAIL) begin
        first_failed[int'(done_desc.harq_pid)] = 1'b1;
      end else begin
        first_failed.delete(int'(done_desc.harq_pid));
      end
    end else if (harq_done && done_status == ST_OK) begin
      fail_then_pass <= first_failed.exists(int'(done_desc.harq_pid));
      first_failed.delete(int'(done_desc.harq_pid));
    end
  end

  // dispatched jobs and whether their first HARQ write request has gone out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      harq_written <= '0;
    end else begin
      if (dispatch_fire) begin
        running[dispatch_slot] <= 1'b1;
        harq_written[dispatch_slot] <= 1'b0;
      end
      if (HARQ_EN && harq_write_fire) begin
        harq_written[harq_write_slot] <= 1'b1;
      end
      if (done_fire) begin
        running[done_slot] <= 1'b0;
      end
    end
  end

  // a failed first transmission and a later combination on its process that passes
  c_harq_fail_then_pass :
  cover property (@(posedge clk) disable iff (!rst_n) fail_then_pass);

  // an abort of a dispatched HARQ decode before its first HARQ write request
  // The record is taken as the witness because a killed job issues no HARQ write after its kill,
  // so an aborted record with no write seen since dispatch had its abort ahead of any write.
  c_abort_before_harq_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_fire && (done_status == ST_ABORTED) && running[done_slot] && harq_job[done_slot]
      && !harq_written[done_slot]);

endmodule

`default_nettype wire
