module uln_harq_compress
  import uln_pkg::*;
  import uln_harq_pkg::*;
(
    input logic [HARQ_FMT_W-1:0] format,
    input logic signed [SOFT_W-1:0] value,
    output logic [SOFT_W-1:0] code
);

  // a value of up to 128 plus a rounding constant of up to 392
  localparam int unsigned WIDE_W = SOFT_W + 4;

  // Segment constants. A positive value x gives (x + k) >> s with k = h - a + (b << s), and a
  // negative one gives (x + 2^s - 1 - k) >>> s, which is -((|x| + k) >> s) without a negation.
  logic signed [SOFT_W-1:0] first_pos[HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [SOFT_W-1:0] first_neg[HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [WIDE_W-1:0] round_pos[HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [WIDE_W-1:0] round_neg[HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [WIDE_W-1:0] saturate_pos[HARQ_CURVES];
  logic signed [WIDE_W-1:0] saturate_neg[HARQ_CURVES];
  logic signed [CODE_MAX_W-1:0] top_pos[HARQ_CURVES];
  logic signed [CODE_MAX_W-1:0] top_neg[HARQ_CURVES];

  for (genvar c = 0; c < HARQ_CURVES; c++) begin : g_curve
    for (genvar i = 0; i < HARQ_SEGMENTS; i++) begin : g_segment
      localparam int SHIFT = int'(HARQ_CURVE[c][i].shift);
      localparam int HALF = (SHIFT == 0) ? 0 : (1 << (SHIFT - 1));
      localparam int ROUND = HALF - int'(HARQ_CURVE[c][i].value) +
          (int'(HARQ_CURVE[c][i].code) << SHIFT);

      assign first_pos[c][i] = SOFT_W'(HARQ_CURVE[c][i].value);
      assign first_neg[c][i] = SOFT_W'(-int'(HARQ_CURVE[c][i].value));
      assign round_pos[c][i] = WIDE_W'(ROUND);
      assign round_neg[c][i] = WIDE_W'((1 << SHIFT) - 1 - ROUND);
    end

    // magnitudes from here on round past T in the top segment
    localparam int TOP = harq_top_code(c);
    localparam int TOP_SHIFT = int'(HARQ_CURVE[c][HARQ_SEGMENTS-1].shift);
    localparam int TOP_ROUND = ((TOP_SHIFT == 0) ? 0 : (1 << (TOP_SHIFT - 1))) -
        int'(HARQ_CURVE[c][HARQ_SEGMENTS-1].value) +
        (int'(HARQ_CURVE[c][HARQ_SEGMENTS-1].code) << TOP_SHIFT);

    localparam int SATURATE = ((TOP + 1) << TOP_SHIFT) - TOP_ROUND;

    assign saturate_pos[c] = WIDE_W'(SATURATE);
    assign saturate_neg[c] = WIDE_W'(-SATURATE);
    assign top_pos[c] = CODE_MAX_W'(TOP);
    assign top_neg[c] = CODE_MAX_W'(-TOP);
  end

  logic curve;
  logic negative;
  logic signed [WIDE_W-1:0] wide_value;
  logic saturate;
  logic [1:0] segment;
  logic [SHIFT_W-1:0] shift;
  logic signed [WIDE_W-1:0] rounded;
  logic signed [CODE_MAX_W-1:0] shifted;
  logic signed [CODE_MAX_W-1:0] signed_code;

  // compares on the value against +a or -a, and against the saturation bound
  always_comb begin
    curve = (format == HARQ_FMT_4BIT);
    negative = value[SOFT_W-1];
    wide_value = WIDE_W'(value);
    saturate = negative ? (wide_value <= saturate_neg[curve]) : (wide_value >= saturate_pos[curve]);
    segment = '0;
    for (int i = 1; i < HARQ_SEGMENTS; i++) begin
      if (negative ? (value <= first_neg[curve][i]) : (value >= first_pos[curve][i])) begin
        segment = 2'(i);
      end
    end
  end

  // one rounding add and a shift, then the saturation to T
  always_comb begin
    shift   = HARQ_CURVE[curve][segment].shift;
    rounded = wide_value + (negative ? round_neg[curve][segment] : round_pos[curve][segment]);
    shifted = CODE_MAX_W'(rounded >>> shift);
    if (saturate) begin
      signed_code = negative ? top_neg[curve] : top_pos[curve];
    end else begin
      signed_code = shifted;
    end
    case (format)
      HARQ_FMT_6BIT: code = {{(SOFT_W - 6) {1'b0}}, signed_code[5:0]};
      HARQ_FMT_4BIT: code = {{(SOFT_W - 4) {1'b0}}, signed_code[3:0]};
      default: code = value;
    endcase
  end

endmodule
