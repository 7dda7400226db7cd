module uln_qc_shifter
  import uln_pkg::*;
#(
    parameter int unsigned LANES  = 384,
    parameter int unsigned WIDTH  = 9,
    parameter int unsigned TAG_W  = 1,
    parameter int unsigned STAGES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [LANES-1:0][WIDTH-1:0] in_data,
    input logic [ZC_W-1:0] in_shift,
    input logic [ZC_W-1:0] in_zc,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    output logic [LANES-1:0][WIDTH-1:0] out_data,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned SHIFT_STAGES = STAGES - 1;

  typedef logic [LANES-1:0][WIDTH-1:0] column_t;

  if (STAGES < 2) begin : g_bad_stages
    $error("uln_qc_shifter needs STAGES >= 2");
  end
  if (LANES < 2 || LANES > MAX_ZC) begin : g_bad_lanes
    $error("uln_qc_shifter needs 2 <= LANES <= MAX_ZC");
  end

  function automatic int unsigned first_level(int unsigned stage);
    return (stage * LEVELS) / SHIFT_STAGES;
  endfunction

  // prepare
  // the wrap distance zc - s gets a stage of its own so no barrel level sits behind the subtract
  logic prep_valid;
  logic [TAG_W-1:0] prep_tag;
  column_t prep_data;
  logic [ZC_W-1:0] prep_shift;
  logic [ZC_W-1:0] prep_wrap;
  logic [ZC_W-1:0] prep_zc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
    end else begin
      prep_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prep_tag <= in_tag;
      prep_data <= in_data;
      prep_shift <= in_shift;
      prep_wrap <= in_zc - in_shift;
      prep_zc <= in_zc;
    end
  end

  // barrel levels
  for (genvar stage = 0; stage < SHIFT_STAGES; stage++) begin : g_stage
    localparam int unsigned LO = first_level(stage);
    localparam int unsigned HI = first_level(stage + 1);

    logic valid_in;
    logic [TAG_W-1:0] tag_in;
    logic [ZC_W-1:0] shift_in;
    logic [ZC_W-1:0] wrap_in;
    logic [ZC_W-1:0] zc_in;
    column_t right_in;
    column_t left_in;
    column_t right_next;
    column_t left_next;

    if (stage == 0) begin : g_from_prep
      assign valid_in = prep_valid;
      assign tag_in = prep_tag;
      assign shift_in = prep_shift;
      assign wrap_in = prep_wrap;
      assign zc_in = prep_zc;
      assign right_in = prep_data;
      assign left_in = prep_data;
    end else begin : g_from_stage
      assign valid_in = g_stage[stage-1].g_middle.valid_q;
      assign tag_in = g_stage[stage-1].g_middle.tag_q;
      assign shift_in = g_stage[stage-1].g_middle.shift_q;
      assign wrap_in = g_stage[stage-1].g_middle.wrap_q;
      assign zc_in = g_stage[stage-1].g_middle.zc_q;
      assign right_in = g_stage[stage-1].g_middle.right_q;
      assign left_in = g_stage[stage-1].g_middle.left_q;
    end

    // lanes below zc - s come from z + s, the rest from z - (zc - s)
    always_comb begin
      right_next = right_in;
      left_next  = left_in;
      for (int level = LO; level < HI; level++) begin
        if (shift_in[level]) begin
          right_next = right_next >> (WIDTH << level);
        end
        if (wrap_in[level]) begin
          left_next = left_next << (WIDTH << level);
        end
      end
    end

    if (stage < SHIFT_STAGES - 1) begin : g_middle
      logic valid_q;
      logic [TAG_W-1:0] tag_q;
      logic [ZC_W-1:0] shift_q;
      logic [ZC_W-1:0] wrap_q;
      logic [ZC_W-1:0] zc_q;
      column_t right_q;
      column_t left_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_in;
        end
      end

      always_ff @(posedge clk) begin
        if (valid_in) begin
          tag_q <= tag_in;
          shift_q <= shift_in;
          wrap_q <= wrap_in;
          zc_q <= zc_in;
          right_q <= right_next;
          left_q <= left_next;
        end
      end
    end else begin : g_last
      logic [LANES-1:0] from_right;
      logic [LANES-1:0] in_block;

      // lane select
      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          from_right[lane] = ZC_W'(lane) < wrap_in;
          in_block[lane]   = ZC_W'(lane) < zc_in;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_valid <= 1'b0;
        end else begin
          out_valid <= valid_in;
        end
      end

      always_ff @(posedge clk) begin
        if (valid_in) begin
          out_tag <= tag_in;
          for (int lane = 0; lane < LANES; lane++) begin
            if (from_right[lane]) begin
              out_data[lane] <= right_next[lane];
            end else if (in_block[lane]) begin
              out_data[lane] <= left_next[lane];
            end else begin
              out_data[lane] <= '0;
            end
          end
        end
      end
    end
  end

endmodule
