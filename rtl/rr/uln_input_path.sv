module uln_input_path
  import uln_pkg::*;
  import uln_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    uln_fill_if.path cmd,
    uln_dma_rd_if.client llr_rd,
    uln_dma_rd_if.client csi_rd,
    uln_chan_fill_if.path bank
);

  localparam int unsigned CTX_DEPTH = 2;

  logic cmd_ready;
  logic llr_req_valid;
  logic csi_req_valid;
  logic llr_rsp_ready;
  logic csi_rsp_ready;

  logic ctx_valid;
  logic ctx_ready;
  scale_ctx_t scale_ctx;
  select_ctx_t select_ctx;
  bank_ctx_t bank_ctx;

  logic scale_push_ready;
  logic select_push_ready;
  logic bank_push_ready;
  logic scale_ctx_valid;
  logic scale_ctx_ready;
  scale_ctx_t scale_ctx_head;
  logic select_ctx_valid;
  logic select_ctx_ready;
  select_ctx_t select_ctx_head;
  logic bank_ctx_valid;
  logic bank_ctx_ready;
  bank_ctx_t bank_ctx_head;

  logic beat_valid;
  logic beat_ready;
  beat_t beat;
  logic run_valid;
  logic run_ready;
  run_t run;
  logic piece_valid;
  logic piece_ready;
  piece_t piece;

  // Handshake outputs are forced low in reset, because the state behind them
  // is only cleared at the first clock edge of the reset.
  assign cmd.cmd_ready = rst_n && cmd_ready;
  assign llr_rd.req_valid = rst_n && llr_req_valid;
  assign csi_rd.req_valid = rst_n && csi_req_valid;
  assign llr_rd.rsp_ready = rst_n && llr_rsp_ready;
  assign csi_rd.rsp_ready = rst_n && csi_rsp_ready;

  // commands, setup and reads
  uln_rr_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd.cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_slot(cmd.cmd_slot),
      .cmd_core(cmd.cmd_core),
      .cmd_bank(cmd.cmd_bank),
      .cmd_params(cmd.cmd_params),
      .cmd_llr_addr(cmd.cmd_llr_addr),
      .cmd_csi_addr(cmd.cmd_csi_addr),
      .cmd_csi_en(cmd.cmd_csi_en),
      .cmd_scale(cmd.cmd_scale),
      .llr_req_valid(llr_req_valid),
      .llr_req_ready(llr_rd.req_ready),
      .llr_req_addr(llr_rd.req_addr),
      .llr_req_len(llr_rd.req_len),
      .llr_req_slot(llr_rd.req_slot),
      .csi_req_valid(csi_req_valid),
      .csi_req_ready(csi_rd.req_ready),
      .csi_req_addr(csi_rd.req_addr),
      .csi_req_len(csi_rd.req_len),
      .csi_req_slot(csi_rd.req_slot),
      .ctx_valid(ctx_valid),
      .ctx_ready(ctx_ready),
      .scale_ctx(scale_ctx),
      .select_ctx(select_ctx),
      .bank_ctx(bank_ctx)
  );

  // per-block settings, one queue per stage
  assign ctx_ready = scale_push_ready && select_push_ready && bank_push_ready;

  uln_fifo #(
      .WIDTH($bits(scale_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_scale_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ctx_valid && ctx_ready),
      .push_ready(scale_push_ready),
      .push_data(scale_ctx),
      .pop_valid(scale_ctx_valid),
      .pop_ready(scale_ctx_ready),
      .pop_data(scale_ctx_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level of a settings queue is not needed
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  uln_fifo #(
      .WIDTH($bits(select_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_select_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ctx_valid && ctx_ready),
      .push_ready(select_push_ready),
      .push_data(select_ctx),
      .pop_valid(select_ctx_valid),
      .pop_ready(select_ctx_ready),
      .pop_data(select_ctx_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  uln_fifo #(
      .WIDTH($bits(bank_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_bank_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ctx_valid && ctx_ready),
      .push_ready(bank_push_ready),
      .push_data(bank_ctx),
      .pop_valid(bank_ctx_valid),
      .pop_ready(bank_ctx_ready),
      .pop_data(bank_ctx_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // scale and clip
  uln_llr_scale u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(scale_ctx_valid),
      .ctx_ready(scale_ctx_ready),
      .ctx(scale_ctx_head),
      .llr_valid(llr_rd.rsp_valid),
      .llr_ready(llr_rsp_ready),
      .llr_data(llr_rd.rsp_data),
      .csi_valid(csi_rd.rsp_valid),
      .csi_ready(csi_rsp_ready),
      .csi_data(csi_rd.rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_beat(beat)
  );

  // windows into runs
  uln_rr_deinterleave u_deinterleave (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_ready(beat_ready),
      .in_beat(beat),
      .out_valid(run_valid),
      .out_ready(run_ready),
      .out_run(run)
  );

  // runs into column pieces
  uln_rr_deselect u_deselect (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(select_ctx_valid),
      .ctx_ready(select_ctx_ready),
      .ctx(select_ctx_head),
      .in_valid(run_valid),
      .in_ready(run_ready),
      .in_run(run),
      .out_valid(piece_valid),
      .out_ready(piece_ready),
      .out_piece(piece)
  );

  // column read-modify-write
  uln_rr_accum #(
      .LANES(LANES)
  ) u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(bank_ctx_valid),
      .ctx_ready(bank_ctx_ready),
      .ctx(bank_ctx_head),
      .in_valid(piece_valid),
      .in_ready(piece_ready),
      .in_piece(piece),
      .bank(bank),
      .done_valid(cmd.done_valid),
      .done_core(cmd.done_core),
      .done_bank(cmd.done_bank),
      .done_top_col(cmd.done_top_col),
      .done_written(cmd.done_written)
  );

endmodule
