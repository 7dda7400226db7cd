module uln_llr_scale
  import uln_pkg::*;
  import uln_rr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    output logic ctx_ready,
    input scale_ctx_t ctx,

    input logic llr_valid,
    output logic llr_ready,
    input logic [AXI_DATA_W-1:0] llr_data,

    input logic csi_valid,
    output logic csi_ready,
    input logic [AXI_DATA_W-1:0] csi_data,

    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_beat
);

  localparam int unsigned MAG_W = IN_LLR_W - 1;
  localparam int unsigned FULL1_W = MAG_W + SCALE_W;
  localparam int unsigned ROUND_SHIFT = 14;
  // Every gain is at least one, so a first product of 8,064 or more always clips to the largest
  // magnitude. It is held at that value to keep the second multiplier 13 bits wide. The second
  // product keeps its full width, and its top bits are constant zero.
  localparam int unsigned PROD1_CLIP = ((2 * CH_LLR_MAX + 1) << (ROUND_SHIFT - 1)) >> CSI_FRAC_W;
  localparam int unsigned PROD1_W = $clog2(PROD1_CLIP + 1);
  localparam int unsigned PROD2_W = FULL1_W + CSI_W;
  localparam int unsigned STAGES = 5;
  localparam int unsigned SHIFT_W = $clog2(RUN_LLRS);
  localparam int unsigned PHASE_W = 3;
  localparam logic [CSI_W-1:0] UNIT_GAIN = CSI_W'(1 << CSI_FRAC_W);

  typedef struct packed {
    logic [QM_W-1:0] qm;
    logic [RUN_COUNT_W-1:0] last_symbols;
    logic window_last;
    logic block_last;
  } tag_t;

  // block state
  logic active;
  logic [QM_W-1:0] qm;
  logic [QM_W-1:0] qm_last;
  logic csi_en;
  logic [SCALE_W-1:0] scale;
  logic [RUN_COUNT_W-1:0] last_symbols;
  logic [WINDOW_BEAT_W-1:0] window_beat;
  logic [BEATS_W-1:0] beats_left;
  logic window_end;
  logic block_end;
  logic csi_ok;
  logic take;
  logic advance;

  // pipeline registers
  logic [STAGES-1:0] stage_valid;
  tag_t [STAGES-1:0] stage_tag;
  logic s0_csi_en;
  logic [SCALE_W-1:0] s0_scale;
  logic [RUN_LLRS-1:0] s0_sign;
  logic [RUN_LLRS-1:0][MAG_W-1:0] s0_mag;
  logic [RUN_LLRS-1:0][CSI_W-1:0] s0_csi;
  logic [RUN_LLRS-1:0] s1_sign;
  logic [RUN_LLRS-1:0][PROD1_W-1:0] s1_prod;
  logic [RUN_LLRS-1:0][CSI_W-1:0] s1_gain;
  logic [RUN_LLRS-1:0] s2_sign;
  logic [RUN_LLRS-1:0][PROD2_W-1:0] s2_prod;
  logic [RUN_LLRS-1:0] s3_sign;
  logic [RUN_LLRS-1:0][CH_LLR_W-2:0] s3_mag;
  llr_vec_t s4_llr;

  logic [SHIFT_W-1:0] csi_shift;
  logic [PHASE_W-1:0] csi_phase;
  logic [RUN_LLRS-1:0][CSI_W-1:0] csi_window;
  logic [RUN_LLRS-1:0][CSI_W-1:0] csi_pick;

  assign advance = !stage_valid[STAGES-1] || out_ready;
  assign window_end = ({1'b0, window_beat} == qm_last) || block_end;
  assign block_end = (beats_left == BEATS_W'(1));
  assign csi_ok = !csi_en || csi_valid;
  assign llr_ready = active && csi_ok && advance;
  assign take = llr_ready && llr_valid;
  assign csi_ready = take && csi_en && window_end;
  assign ctx_ready = !active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      window_beat <= '0;
      beats_left <= '0;
    end else begin
      if (!active && ctx_valid) begin
        active <= 1'b1;
        window_beat <= '0;
        beats_left <= ctx.beats;
      end else if (take) begin
        window_beat <= window_end ? '0 : window_beat + 1'b1;
        beats_left  <= beats_left - 1'b1;
        if (block_end) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active && ctx_valid) begin
      qm <= ctx.qm;
      qm_last <= ctx.qm - 1'b1;
      csi_en <= ctx.csi_en;
      scale <= ctx.scale;
      last_symbols <= ctx.last_symbols;
    end
  end

  // gain byte per lane
  // Beat b of a window starts at llr 64 b, which is symbol 64 b / qm plus a
  // phase of 64 b mod qm llrs. The phase is nonzero only for qm 6, where it
  // is 0, 4 or 2.
  always_comb begin
    csi_shift = '0;
    csi_phase = '0;
    unique case (qm)
      4'd2: csi_shift = {window_beat[0], 5'd0};
      4'd4: csi_shift = {window_beat[1:0], 4'd0};
      4'd8: csi_shift = {window_beat, 3'd0};
      4'd6: begin
        unique case (window_beat)
          WINDOW_BEAT_W'(1): begin
            csi_shift = SHIFT_W'(10);
            csi_phase = PHASE_W'(4);
          end
          WINDOW_BEAT_W'(2): begin
            csi_shift = SHIFT_W'(21);
            csi_phase = PHASE_W'(2);
          end
          WINDOW_BEAT_W'(3): csi_shift = SHIFT_W'(32);
          WINDOW_BEAT_W'(4): begin
            csi_shift = SHIFT_W'(42);
            csi_phase = PHASE_W'(4);
          end
          WINDOW_BEAT_W'(5): begin
            csi_shift = SHIFT_W'(53);
            csi_phase = PHASE_W'(2);
          end
          default: ;
        endcase
      end
      default: ;
    endcase
  end

  assign csi_window = csi_data >> (CSI_W * csi_shift);

  always_comb begin
    for (int lane = 0; lane < RUN_LLRS; lane++) begin
      unique case (qm)
        4'd2: csi_pick[lane] = csi_window[lane/2];
        4'd4: csi_pick[lane] = csi_window[lane/4];
        4'd8: csi_pick[lane] = csi_window[lane/8];
        4'd6: begin
          unique case (csi_phase)
            PHASE_W'(2): csi_pick[lane] = csi_window[(lane+2)/6];
            PHASE_W'(4): csi_pick[lane] = csi_window[(lane+4)/6];
            default: csi_pick[lane] = csi_window[lane/6];
          endcase
        end
        default: csi_pick[lane] = csi_window[lane];
      endcase
    end
  end

  // valid and tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_tag[0] <= '{
          qm: qm,
          last_symbols: last_symbols,
          window_last: window_end,
          block_last: block_end
      };
      stage_tag[STAGES-1:1] <= stage_tag[STAGES-2:0];
    end
  end

  // magnitude and gain byte
  always_ff @(posedge clk) begin
    if (advance) begin
      s0_csi_en <= csi_en;
      s0_scale <= scale;
      s0_csi <= csi_pick;
      for (int i = 0; i < RUN_LLRS; i++) begin
        logic signed [IN_LLR_W-1:0] x;
        x = $signed(llr_data[IN_LLR_W*i+:IN_LLR_W]);
        s0_sign[i] <= x[IN_LLR_W-1];
        // -128 is read as -127
        s0_mag[i]  <= (x == -8'sd128) ? MAG_W'(127) : MAG_W'(x[IN_LLR_W-1] ? -x : x);
      end
    end
  end

  // times scale
  always_ff @(posedge clk) begin
    if (advance) begin
      s1_sign <= s0_sign;
      for (int i = 0; i < RUN_LLRS; i++) begin
        logic [FULL1_W-1:0] full;
        full = FULL1_W'(s0_mag[i]) * FULL1_W'(s0_scale);
        s1_prod[i] <= (full >= FULL1_W'(PROD1_CLIP)) ? PROD1_W'(PROD1_CLIP) : PROD1_W'(full);
        s1_gain[i] <= (s0_csi_en && s0_csi[i] > UNIT_GAIN) ? s0_csi[i] : UNIT_GAIN;
      end
    end
  end

  // times gain
  always_ff @(posedge clk) begin
    if (advance) begin
      s2_sign <= s1_sign;
      for (int i = 0; i < RUN_LLRS; i++) begin
        s2_prod[i] <= PROD2_W'(s1_prod[i]) * PROD2_W'(s1_gain[i]);
      end
    end
  end

  // round half away from zero and clip
  always_ff @(posedge clk) begin
    if (advance) begin
      s3_sign <= s2_sign;
      for (int i = 0; i < RUN_LLRS; i++) begin
        logic [PROD2_W-ROUND_SHIFT:0] rounded;
        // adding 2^13 before the shift is a carry in from bit 13
        rounded = {1'b0, s2_prod[i][PROD2_W-1:ROUND_SHIFT]} + s2_prod[i][ROUND_SHIFT-1];
        s3_mag[i] <= (rounded > (PROD2_W - ROUND_SHIFT + 1)'(CH_LLR_MAX)) ? (CH_LLR_W - 1)'(CH_LLR_MAX)
            : rounded[CH_LLR_W-2:0];
      end
    end
  end

  // sign
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < RUN_LLRS; i++) begin
        s4_llr[i] <= s3_sign[i] ? -{1'b0, s3_mag[i]} : {1'b0, s3_mag[i]};
      end
    end
  end

  assign out_valid = stage_valid[STAGES-1];
  assign out_beat = '{
          qm: stage_tag[STAGES-1].qm,
          last_symbols: stage_tag[STAGES-1].last_symbols,
          window_last: stage_tag[STAGES-1].window_last,
          block_last: stage_tag[STAGES-1].block_last,
          llr: s4_llr
      };

endmodule
