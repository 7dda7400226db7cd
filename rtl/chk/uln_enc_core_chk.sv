`default_nettype none

module uln_enc_core_chk
  import uln_pkg::*;
  import uln_enc_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic load_valid,
    input logic load_ready,
    input logic [LANES-1:0] load_data,
    input logic load_last,
    input uln_blk_params_t load_params,
    input logic [COL_W-1:0] load_col,
    input uln_blk_params_t fill_params,

    input logic cw_valid,
    input uln_blk_params_t cw_params,
    input logic [SLOT_W-1:0] cw_slot,
    input logic cw_rd_en,
    input logic cw_release,

    input enc_buf_state_e state0,
    input enc_buf_state_e state1,
    input logic wr_ptr,
    input logic enc_ptr,
    input logic rd_ptr,
    input logic enc_busy,
    input logic enc_bg2,

    input logic step_rd_en,
    input logic [COL_W-1:0] step_rd_col,
    input logic wr_en,
    input logic [COL_W-1:0] wr_col,
    input logic block_done
);

  enc_buf_state_e load_state;
  enc_buf_state_e enc_state;
  enc_buf_state_e rd_state;
  logic load_take;
  logic load_bg2;
  logic [ZC_W-1:0] load_zc;
  logic [COL_W-1:0] load_kb;
  logic [COL_W-1:0] enc_kb;
  logic [COL_W-1:0] enc_cols;
  logic [LANES-1:0] outside;
  logic [MAX_COLS-1:0] written;
  logic [MAX_COLS-1:0] parity_cols;

  assign load_state = wr_ptr ? state1 : state0;
  assign enc_state = enc_ptr ? state1 : state0;
  assign rd_state = rd_ptr ? state1 : state0;
  assign load_take = load_valid && load_ready;

  // the block being loaded takes its parameters from its first column
  assign load_bg2 = (load_state == BUF_EMPTY) ? load_params.bg2 : fill_params.bg2;
  assign load_zc = (load_state == BUF_EMPTY) ? load_params.zc : fill_params.zc;
  assign load_kb = load_bg2 ? COL_W'(BG2_INFO_COLS) : COL_W'(BG1_INFO_COLS);
  assign enc_kb = enc_bg2 ? COL_W'(BG2_INFO_COLS) : COL_W'(BG1_INFO_COLS);
  assign enc_cols = enc_bg2 ? COL_W'(BG2_COLS) : COL_W'(BG1_COLS);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      outside[lane] = ZC_W'(lane) >= load_zc;
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      parity_cols[col] = COL_W'(col) >= enc_kb && COL_W'(col) < enc_cols;
    end
  end

  // nothing is offered while in reset
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !load_ready && !cw_valid);

  // load protocol
  a_load_last_at_kb :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take |-> load_last == (load_col == load_kb - 1'b1));

  a_load_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) load_take |-> (load_data & outside) == '0);

  a_load_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take |-> load_state == BUF_EMPTY || load_state == BUF_FILL);

  // coded block protocol
  a_release_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cw_release |-> cw_valid);

  a_read_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cw_rd_en |-> cw_valid && rd_state == BUF_CODED);

  a_valid_until_release :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid && !cw_release |=> cw_valid);

  a_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cw_valid && !cw_release |=> $stable(
      cw_params
  ) && $stable(
      cw_slot
  ));

  // buffer ownership, no buffer read while another owner writes it
  a_encoder_owns_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_rd_en || wr_en |-> enc_busy && enc_state == BUF_ENCODE);

  a_busy_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) enc_busy == (enc_state == BUF_ENCODE));

  a_one_encoding :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state0 == BUF_ENCODE && state1 == BUF_ENCODE));

  a_load_apart_from_encoder :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take && (step_rd_en || wr_en) |-> wr_ptr != enc_ptr);

  a_load_apart_from_reader :
  assert property (@(posedge clk) disable iff (!rst_n) load_take && cw_rd_en |-> wr_ptr != rd_ptr);

  a_encoder_apart_from_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step_rd_en || wr_en) && cw_rd_en |-> enc_ptr != rd_ptr);

  // a parity column is read only after its write, and every parity column is written once per block
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_rd_en && step_rd_col >= enc_kb |-> written[step_rd_col]);

  a_write_parity_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> parity_cols[wr_col] && !written[wr_col]);

  a_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> (written | (MAX_COLS'(1) << wr_col)) == parity_cols);

  always_ff @(posedge clk) begin
    if (!rst_n || block_done) begin
      written <= '0;
    end else if (wr_en) begin
      written[wr_col] <= 1'b1;
    end
  end

  // both sides see traffic
  c_load_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) load_take && cw_valid);

  c_encode_while_read :
  cover property (@(posedge clk) disable iff (!rst_n) step_rd_en && cw_rd_en);

endmodule

`default_nettype wire
