`default_nettype none

module uln_llr_scale_chk
  import uln_pkg::*;
  import uln_rr_pkg::*;
#(
    localparam int unsigned MAG_W   = IN_LLR_W - 1,
    localparam int unsigned PROD2_W = MAG_W + SCALE_W + CSI_W
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic [AXI_DATA_W-1:0] llr_data,
    input logic s0_valid,
    input logic [RUN_LLRS-1:0][MAG_W-1:0] s0_mag,
    input logic [RUN_LLRS-1:0][PROD2_W-1:0] s2_prod,
    input logic s3_valid,
    input logic [RUN_LLRS-1:0] s3_sign,
    input logic [RUN_LLRS-1:0][CH_LLR_W-2:0] s3_mag,
    input logic out_valid,
    input llr_vec_t out_llr
);

  localparam int unsigned ROUND_SHIFT = 14;
  localparam logic [CH_LLR_W-1:0] LLR_WRAP = {1'b1, {(CH_LLR_W - 1) {1'b0}}};

  // magnitude of each input byte, -128 read as -127
  logic [RUN_LLRS-1:0][MAG_W-1:0] mag_expected;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < RUN_LLRS; i++) begin
        int x;
        x = int'($signed(llr_data[IN_LLR_W*i+:IN_LLR_W]));
        mag_expected[i] <= MAG_W'((x < -127) ? 127 : (x < 0) ? -x : x);
      end
    end
  end

  // rounding half away from zero and clip of the stage-two product, then the sign
  logic [RUN_LLRS-1:0][CH_LLR_W-2:0] clip_expected;
  llr_vec_t llr_expected;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < RUN_LLRS; i++) begin
        longint rounded;
        rounded = (longint'(s2_prod[i]) + (longint'(1) << (ROUND_SHIFT - 1))) >> ROUND_SHIFT;
        clip_expected[i] <= (CH_LLR_W - 1)'((rounded > longint'(CH_LLR_MAX)) ? longint'(CH_LLR_MAX)
            : rounded);
        llr_expected[i] <= s3_sign[i] ? CH_LLR_W'(-int'(clip_expected[i]))
            : CH_LLR_W'(clip_expected[i]);
      end
    end
  end

  logic llr_wrap;

  always_comb begin
    llr_wrap = 1'b0;
    for (int i = 0; i < RUN_LLRS; i++) begin
      llr_wrap = llr_wrap || (out_llr[i] == LLR_WRAP);
    end
  end

  a_scale_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid |-> s0_mag == mag_expected);

  a_scale_clip :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_mag == clip_expected);

  a_scale_sign :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_llr == llr_expected);

  a_scale_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !llr_wrap);

endmodule

`default_nettype wire
