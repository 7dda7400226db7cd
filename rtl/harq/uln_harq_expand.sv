module uln_harq_expand
  import uln_pkg::*;
  import uln_harq_pkg::*;
(
    input logic [HARQ_FMT_W-1:0] format,
    input logic [SOFT_W-1:0] code,
    output logic signed [SOFT_W-1:0] value
);

  // Segment constants, with V(m) = (m << s) + offset and offset = a - (b << s). The result lies
  // within -112 to 112, so the shift and the add are done modulo 2^8.
  logic signed [SOFT_W-1:0] first_pos [HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [SOFT_W-1:0] first_neg [HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [SOFT_W-1:0] offset_pos[HARQ_CURVES][HARQ_SEGMENTS];
  logic signed [SOFT_W-1:0] offset_neg[HARQ_CURVES][HARQ_SEGMENTS];

  for (genvar c = 0; c < HARQ_CURVES; c++) begin : g_curve
    for (genvar i = 0; i < HARQ_SEGMENTS; i++) begin : g_segment
      localparam int FIRST = int'(HARQ_CURVE[c][i].code);
      localparam int OFFSET = int'(HARQ_CURVE[c][i].value) - (FIRST << HARQ_CURVE[c][i].shift);

      assign first_pos[c][i]  = SOFT_W'(FIRST);
      assign first_neg[c][i]  = SOFT_W'(-FIRST);
      assign offset_pos[c][i] = SOFT_W'(OFFSET);
      assign offset_neg[c][i] = SOFT_W'(-OFFSET);
    end
  end

  logic curve;
  logic signed [SOFT_W-1:0] signed_code;
  logic negative;
  logic [1:0] segment;
  logic [SHIFT_W-1:0] shift;
  logic signed [SOFT_W-1:0] offset;
  logic signed [SOFT_W-1:0] scaled;
  logic signed [SOFT_W-1:0] sum;

  // sign extension, with the unused pattern -2^(W-1) read as -T by setting its bit 0
  always_comb begin
    curve = (format == HARQ_FMT_4BIT);
    case (format)
      HARQ_FMT_6BIT: begin
        signed_code = {
          {(SOFT_W - 6) {code[5]}}, code[5:1], code[0] | (code[5] && (code[4:1] == '0))
        };
      end
      HARQ_FMT_4BIT: begin
        signed_code = {
          {(SOFT_W - 4) {code[3]}}, code[3:1], code[0] | (code[3] && (code[2:1] == '0))
        };
      end
      default: signed_code = code;
    endcase
    negative = signed_code[SOFT_W-1];
  end

  // segment by compares of the code against +b or -b, so no magnitude is formed
  always_comb begin
    segment = '0;
    for (int i = 1; i < HARQ_SEGMENTS; i++) begin
      if (negative ? (signed_code <= first_neg[curve][i]) : (signed_code >= first_pos[curve][i])) begin
        segment = 2'(i);
      end
    end
  end

  // the sign goes into the offset, so the one add gives the signed value
  always_comb begin
    shift  = HARQ_CURVE[curve][segment].shift;
    offset = negative ? offset_neg[curve][segment] : offset_pos[curve][segment];
    scaled = signed_code <<< shift;
    sum    = scaled + offset;
    value  = (format == HARQ_FMT_8BIT) ? code : sum;
  end

endmodule
