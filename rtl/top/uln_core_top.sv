module uln_core_top
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter bit RETRY_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // input path load port
    input logic fill_core,
    input logic fill_rd_en,
    input logic fill_rd_bank,
    input logic [COL_W-1:0] fill_rd_col,
    output logic [LANES-1:0][SOFT_W-1:0] fill_rd_data,
    input logic fill_wr_en,
    input logic fill_wr_bank,
    input logic [COL_W-1:0] fill_wr_col,
    input logic [LANES-1:0][SOFT_W-1:0] fill_wr_data,

    // harq combiner load port
    input logic comb_core,
    input logic comb_rd_en,
    input logic comb_rd_bank,
    input logic [COL_W-1:0] comb_rd_col,
    output logic [LANES-1:0][SOFT_W-1:0] comb_rd_data,
    input logic comb_wr_en,
    input logic comb_wr_bank,
    input logic [COL_W-1:0] comb_wr_col,
    input logic [LANES-1:0][SOFT_W-1:0] comb_wr_data,

    // block start
    input logic start_valid,
    output logic start_ready,
    input logic start_bank,
    input logic [SLOT_W-1:0] start_slot,
    input uln_blk_params_t start_params,
    input logic [COL_W-1:0] start_top_col,
    input logic [MAX_COLS-1:0] start_written,
    output logic bank_release,
    output logic bank_release_id,

    // result buffer
    output logic res_valid,
    output logic [SLOT_W-1:0] res_slot,
    output logic [BLOCK_W-1:0] res_block,
    output uln_blk_status_t res_status,
    input logic res_rd_en,
    input logic [4:0] res_rd_col,
    output logic [LANES-1:0] res_rd_data,
    input logic res_done,

    input logic [MAX_JOB_SLOTS-1:0] kill
);

  uln_chan_fill_if #(.LANES(LANES)) fill ();
  uln_chan_fill_if #(.LANES(LANES)) comb ();
  uln_core_if #(.LANES(LANES)) ctl ();

  assign fill.core = fill_core;
  assign fill.rd_en = fill_rd_en;
  assign fill.rd_bank = fill_rd_bank;
  assign fill.rd_col = fill_rd_col;
  assign fill_rd_data = fill.rd_data;
  assign fill.wr_en = fill_wr_en;
  assign fill.wr_bank = fill_wr_bank;
  assign fill.wr_col = fill_wr_col;
  assign fill.wr_data = fill_wr_data;

  assign comb.core = comb_core;
  assign comb.rd_en = comb_rd_en;
  assign comb.rd_bank = comb_rd_bank;
  assign comb.rd_col = comb_rd_col;
  assign comb_rd_data = comb.rd_data;
  assign comb.wr_en = comb_wr_en;
  assign comb.wr_bank = comb_wr_bank;
  assign comb.wr_col = comb_wr_col;
  assign comb.wr_data = comb_wr_data;

  assign ctl.start_valid = start_valid;
  assign start_ready = ctl.start_ready;
  assign ctl.start_bank = start_bank;
  assign ctl.start_slot = start_slot;
  assign ctl.start_params = start_params;
  assign ctl.start_top_col = start_top_col;
  assign ctl.start_written = start_written;
  assign bank_release = ctl.bank_release;
  assign bank_release_id = ctl.bank_release_id;

  assign res_valid = ctl.res_valid;
  assign res_slot = ctl.res_slot;
  assign res_block = ctl.res_block;
  assign res_status = ctl.res_status;
  assign ctl.res_rd_en = res_rd_en;
  assign ctl.res_rd_col = res_rd_col;
  assign res_rd_data = ctl.res_rd_data;
  assign ctl.res_done = res_done;

  uln_dec_core #(
      .LANES(LANES),
      .RETRY_EN(RETRY_EN)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .core_id(1'b0),
      .fill   (fill),
      .comb   (comb),
      .ctl    (ctl),
      .kill   (kill)
  );

endmodule
