`default_nettype none

module uln_rr_chk
  import uln_pkg::*;
  import uln_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    // command and completion
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [SLOT_W-1:0] cmd_slot,
    input logic cmd_core,
    input logic cmd_bank,
    input uln_blk_params_t cmd_params,
    input logic [AXI_ADDR_W-1:0] cmd_llr_addr,
    input logic [AXI_ADDR_W-1:0] cmd_csi_addr,
    input logic cmd_csi_en,
    input logic [SCALE_W-1:0] cmd_scale,
    input logic done_valid,
    input logic [COL_W-1:0] done_top_col,
    input logic [MAX_COLS-1:0] done_written,

    // reads
    input logic llr_req_valid,
    input logic llr_req_ready,
    input logic [AXI_ADDR_W-1:0] llr_req_addr,
    input logic [DMA_LEN_W-1:0] llr_req_len,
    input logic [SLOT_W-1:0] llr_req_slot,
    input logic llr_rsp_valid,
    input logic llr_rsp_ready,
    input logic [AXI_DATA_W-1:0] llr_rsp_data,
    input logic [BEAT_COUNT_W-1:0] llr_rsp_count,
    input logic llr_rsp_last,
    input logic csi_req_valid,
    input logic csi_req_ready,
    input logic [AXI_ADDR_W-1:0] csi_req_addr,
    input logic [DMA_LEN_W-1:0] csi_req_len,
    input logic [SLOT_W-1:0] csi_req_slot,
    input logic csi_rsp_valid,
    input logic csi_rsp_ready,
    input logic [AXI_DATA_W-1:0] csi_rsp_data,
    input logic [BEAT_COUNT_W-1:0] csi_rsp_count,
    input logic csi_rsp_last,

    // bank port
    input logic bank_core,
    input logic bank_rd_en,
    input logic bank_rd_bank,
    input logic [COL_W-1:0] bank_rd_col,
    input logic bank_wr_en,
    input logic bank_wr_bank,
    input logic [COL_W-1:0] bank_wr_col,

    // stage handshakes
    input logic ctx_valid,
    input logic ctx_ready,
    input scale_ctx_t scale_ctx,
    input select_ctx_t select_ctx,
    input bank_ctx_t bank_ctx,
    input logic beat_valid,
    input logic beat_ready,
    input beat_t beat,
    input logic run_valid,
    input logic run_ready,
    input run_t run,
    input logic piece_valid,
    input logic piece_ready,
    input piece_t piece,

    // stage internals
    input logic scale_block_end,
    input logic window_emit_valid,
    input logic [STREAM_W-1:0] window_stream,
    input logic [QM_W-1:0] window_qm_last,
    input logic select_active,
    input logic [ZC_W-1:0] select_zc,
    input logic select_emit,
    input logic select_finish,
    input logic select_break,
    input logic [LANE_W-1:0] select_lane,
    input logic [LANE_W-1:0] select_room,
    input logic [RUN_COUNT_W-1:0] select_count,
    input logic accum_in_block,
    input logic accum_add_valid,
    input logic [COL_W-1:0] accum_add_col,
    input logic accum_from_zero,
    input logic accum_from_write,
    input logic accum_from_prior,
    input logic accum_write_valid,
    input logic [COL_W-1:0] accum_write_col
);

  int unsigned commands;
  int unsigned llr_requests;
  int unsigned dones;
  int unsigned pieces_in;
  int unsigned columns_out;

  // accepted commands, requests, pieces and writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commands <= 0;
      llr_requests <= 0;
      dones <= 0;
      pieces_in <= 0;
      columns_out <= 0;
    end else begin
      commands <= commands + 32'(cmd_valid && cmd_ready);
      llr_requests <= llr_requests + 32'(llr_req_valid && llr_req_ready);
      dones <= dones + 32'(done_valid);
      pieces_in <= pieces_in + 32'(piece_valid && piece_ready);
      columns_out <= columns_out + 32'(bank_wr_en);
    end
  end

  function automatic logic tail_zero(input logic [RUN_COUNT_W-1:0] count, input llr_vec_t llr);
    for (int i = 0; i < RUN_LLRS; i++) begin
      if (RUN_COUNT_W'(i) >= count && llr[i] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // nothing is accepted or issued in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !llr_req_valid && !csi_req_valid
      && !llr_rsp_ready && !csi_rsp_ready && !bank_rd_en && !bank_wr_en && !done_valid);

  // block parameters the path relies on
  a_cmd_params :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (cmd_params.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})
      && cmd_params.e != '0 && (32'(cmd_params.e) % 32'(cmd_params.qm)) == 0
      && cmd_params.zc >= ZC_W'(2) && cmd_params.zc <= ZC_W'(LANES)
      && 32'(cmd_params.k_prime) > 2 * 32'(cmd_params.zc)
      && 32'(cmd_params.k) == 32'(cmd_params.zc) * (cmd_params.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS)
      && cmd_params.ncb <= cmd_params.n && cmd_params.k0 < cmd_params.ncb);

  // handshakes hold until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid
      && $stable(
      {cmd_slot, cmd_core, cmd_bank, cmd_params, cmd_llr_addr, cmd_csi_addr, cmd_csi_en, cmd_scale}
  ));

  a_llr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) llr_req_valid && !llr_req_ready |=> llr_req_valid
      && $stable(
      {llr_req_addr, llr_req_len, llr_req_slot}
  ));

  a_csi_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) csi_req_valid && !csi_req_ready |=> csi_req_valid
      && $stable(
      {csi_req_addr, csi_req_len, csi_req_slot}
  ));

  a_llr_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rsp_valid && !llr_rsp_ready |=> llr_rsp_valid
      && $stable(
      {llr_rsp_data, llr_rsp_count, llr_rsp_last}
  ));

  a_csi_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) csi_rsp_valid && !csi_rsp_ready |=> csi_rsp_valid
      && $stable(
      {csi_rsp_data, csi_rsp_count, csi_rsp_last}
  ));

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid && !ctx_ready |=> ctx_valid
      && $stable(
      {scale_ctx, select_ctx, bank_ctx}
  ));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid
      && $stable(
      beat
  ));

  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid && !run_ready |=> run_valid
      && $stable(
      run
  ));

  a_piece_stable :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid && !piece_ready |=> piece_valid
      && $stable(
      piece
  ));

  // read data lines up with the beat count of each block
  a_llr_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rsp_valid && !llr_rsp_last |->
      llr_rsp_count == BEAT_COUNT_W'(AXI_BYTES));

  a_llr_last :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rsp_valid && llr_rsp_ready |->
      llr_rsp_last == scale_block_end);

  a_csi_last :
  assert property (@(posedge clk) disable iff (!rst_n) csi_rsp_valid && csi_rsp_ready |->
      csi_rsp_last == scale_block_end);

  a_csi_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) csi_rsp_ready |-> csi_rsp_valid);

  // one llr request per command, one completion per command
  a_request_count :
  assert property (@(posedge clk) disable iff (!rst_n) llr_requests <= commands
      && commands <= llr_requests + 1);

  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> dones < commands);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

  a_done_top :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |->
      done_written[done_top_col] && (done_written >> done_top_col) == MAX_COLS'(1)
      && done_written[1:0] == 2'b00);

  // bank port
  a_rd_col :
  assert property (@(posedge clk) disable iff (!rst_n) bank_rd_en |->
      bank_rd_col >= FIRST_COL && bank_rd_col < COL_W'(MAX_COLS));

  a_wr_col :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |->
      bank_wr_col >= FIRST_COL && bank_wr_col < COL_W'(MAX_COLS) && dones < commands);

  a_core_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank_rd_en |=> $stable(
      bank_core
  ) && $stable(
      bank_rd_bank
  ));

  a_block_target_held :
  assert property (@(posedge clk) disable iff (!rst_n) accum_in_block && $past(
      accum_in_block
  ) |-> $stable(
      {bank_core, bank_rd_bank, bank_wr_bank}
  ));

  // windows and cursors
  a_run_stream :
  assert property (@(posedge clk) disable iff (!rst_n) window_emit_valid |->
      {1'b0, window_stream} <= window_qm_last);

  a_run_count :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |->
      run.count != '0 && run.count <= RUN_COUNT_W'(RUN_LLRS));

  a_cursor_room :
  assert property (@(posedge clk) disable iff (!rst_n) select_active && run_valid |->
      select_room != '0 && 32'(select_lane) + 32'(select_room) <= 32'(select_zc));

  a_piece_fits :
  assert property (@(posedge clk) disable iff (!rst_n) select_emit |->
      select_count != '0 && select_count <= RUN_COUNT_W'(RUN_LLRS)
      && 32'(select_lane) + 32'(select_count) <= 32'(select_zc));

  a_piece_shape :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |->
      piece.count != '0 && 32'(piece.lane) + 32'(piece.count) <= LANES
      && piece.col >= FIRST_COL && piece.col < COL_W'(MAX_COLS) && tail_zero(
      piece.count, piece.llr
  ));

  // a column read from the bank has no newer value in flight
  a_rmw_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_add_valid && !accum_from_zero && !accum_from_write && !accum_from_prior |->
      !(accum_write_valid && accum_write_col == accum_add_col)
      && !($past(
      accum_write_valid
  ) && $past(
      accum_write_col
  ) == accum_add_col));

  a_rmw_forward :
  assert property (@(posedge clk) disable iff (!rst_n) accum_add_valid && accum_from_write
      && !accum_from_zero |-> accum_write_valid && accum_write_col == accum_add_col);

  a_pieces_kept :
  assert property (@(posedge clk) disable iff (!rst_n) columns_out <= pieces_in
      && pieces_in <= columns_out + 4);

  // events the tests must reach
  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n) accum_add_valid && accum_from_write);

  c_forward_prior :
  cover property (@(posedge clk) disable iff (!rst_n)
      accum_add_valid && accum_from_prior && !accum_from_write);

  c_run_split :
  cover property (@(posedge clk) disable iff (!rst_n) select_emit && !select_finish);

  c_run_break_exact :
  cover property (@(posedge clk) disable iff (!rst_n) select_emit && select_finish && select_break);

endmodule

`default_nettype wire
