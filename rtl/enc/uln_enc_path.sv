module uln_enc_path
  import uln_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANES = 384
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // encode jobs' blocks and job ends, in order
    uln_blk_if.sink blk,
    input uln_job_t slot_job[MAX_JOB_SLOTS],
    input logic [MAX_JOB_SLOTS-1:0] kill,

    // transport block read and coded-bit write on the data master
    uln_dma_rd_if.client tb_rd,
    uln_dma_wr_if.client coded_wr,

    uln_job_done_if.source done
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk, rst_n, blk.valid, blk.kind, blk.slot, blk.params, blk.llr_offset,
                    blk.csi_offset, blk.end_status, kill, tb_rd.req_ready, tb_rd.rsp_valid,
                    tb_rd.rsp_data, tb_rd.rsp_count, tb_rd.rsp_last, tb_rd.rsp_error,
                    coded_wr.req_ready, coded_wr.dat_ready, coded_wr.done_valid,
                    coded_wr.done_error, done.ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // placeholder until the encode path is built: no encode job reaches it
  assign blk.ready = 1'b1;
  assign done.valid = 1'b0;
  assign done.slot = '0;
  assign done.result = '0;
  assign tb_rd.req_valid = 1'b0;
  assign tb_rd.req_addr = '0;
  assign tb_rd.req_len = '0;
  assign tb_rd.req_slot = '0;
  assign tb_rd.rsp_ready = 1'b1;
  assign coded_wr.req_valid = 1'b0;
  assign coded_wr.req_addr = '0;
  assign coded_wr.req_len = '0;
  assign coded_wr.req_slot = '0;
  assign coded_wr.dat_valid = 1'b0;
  assign coded_wr.dat_data = '0;
  assign coded_wr.dat_count = '0;
  assign coded_wr.dat_last = 1'b0;

  // slot_job is read only by the real path
  logic unused_jobs;
  assign unused_jobs = ^slot_job[0];

endmodule
