module uln_harq_combine
  import uln_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANES = 384
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // block commands from the sequencer and their completions
    uln_fill_if.path fill_in,
    uln_fill_if.seq  fill_out,

    // combine port of the cores' channel memories
    uln_chan_fill_if.path bank,

    // harq master clients
    uln_dma_rd_if.client harq_rd,
    uln_dma_wr_if.client harq_wr,

    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,
    input logic [AXI_ADDR_W-1:0] harq_base,
    input logic [31:0] harq_stride
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk, rst_n, kill, harq_base, harq_stride, bank.rd_data, harq_rd.req_ready,
                    harq_rd.rsp_valid, harq_rd.rsp_data, harq_rd.rsp_count, harq_rd.rsp_last,
                    harq_rd.rsp_error, harq_wr.req_ready, harq_wr.dat_ready, harq_wr.done_valid,
                    harq_wr.done_error, slot_job[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // pass-through until the combining pass is built
  assign fill_out.cmd_valid = fill_in.cmd_valid;
  assign fill_out.cmd_slot = fill_in.cmd_slot;
  assign fill_out.cmd_core = fill_in.cmd_core;
  assign fill_out.cmd_bank = fill_in.cmd_bank;
  assign fill_out.cmd_params = fill_in.cmd_params;
  assign fill_out.cmd_llr_addr = fill_in.cmd_llr_addr;
  assign fill_out.cmd_csi_addr = fill_in.cmd_csi_addr;
  assign fill_out.cmd_csi_en = fill_in.cmd_csi_en;
  assign fill_out.cmd_scale = fill_in.cmd_scale;
  assign fill_in.cmd_ready = fill_out.cmd_ready;
  assign fill_in.done_valid = fill_out.done_valid;
  assign fill_in.done_core = fill_out.done_core;
  assign fill_in.done_bank = fill_out.done_bank;
  assign fill_in.done_top_col = fill_out.done_top_col;
  assign fill_in.done_written = fill_out.done_written;

  assign bank.core = 1'b0;
  assign bank.rd_en = 1'b0;
  assign bank.rd_bank = 1'b0;
  assign bank.rd_col = '0;
  assign bank.wr_en = 1'b0;
  assign bank.wr_bank = 1'b0;
  assign bank.wr_col = '0;
  assign bank.wr_data = '0;

  assign harq_rd.req_valid = 1'b0;
  assign harq_rd.req_addr = '0;
  assign harq_rd.req_len = '0;
  assign harq_rd.req_slot = '0;
  assign harq_rd.rsp_ready = 1'b1;
  assign harq_wr.req_valid = 1'b0;
  assign harq_wr.req_addr = '0;
  assign harq_wr.req_len = '0;
  assign harq_wr.req_slot = '0;
  assign harq_wr.dat_valid = 1'b0;
  assign harq_wr.dat_data = '0;
  assign harq_wr.dat_count = '0;
  assign harq_wr.dat_last = 1'b0;

endmodule
