module uln_enc_steps
  import uln_pkg::*;
  import uln_code_rom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic bg2,
    input logic [SET_W-1:0] set_idx,
    input logic [ZC_W-1:0] zc,
    input logic [3:0] zc_a,
    input logic [2:0] zc_j,

    output logic rd_en,
    output logic [COL_W-1:0] rd_col,

    output logic out_valid,
    output logic [ZC_W-1:0] out_shift,
    output logic out_last,
    output logic out_final,
    output logic [COL_W-1:0] out_dest
);

  localparam int unsigned MOD_STEPS = 8;
  localparam int unsigned STAGES = MOD_STEPS + 3;
  localparam int unsigned RAW_W = 9;
  localparam int unsigned DIV_W = RAW_W;
  localparam int unsigned LOW_W = 7;
  localparam int unsigned STEP_W = $clog2(BG1_ENC_STEPS);
  localparam int unsigned BG2_STEP_W = $clog2(BG2_ENC_STEPS);
  localparam int unsigned BG2_EDGE_INDEX_W = $clog2(uln_code_rom_pkg::BG2_EDGES);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_RUN
  } walk_state_e;

  typedef struct packed {
    logic setup;
    logic align;
    logic last;
    logic final_step;
    logic [COL_W-1:0] dest;
    logic [EDGE_W-1:0] edge_id;
    logic [COL_W-1:0] col;
    logic [RAW_W-1:0] raw;
    logic [DIV_W-1:0] rest;
    logic [LOW_W-1:0] low;
  } token_t;

  function automatic logic [EDGE_W-1:0] step_edge(input logic bg2_in,
                                                  input logic [STEP_W-1:0] step_in);
    return bg2_in ? BG2_ENC_EDGE[BG2_STEP_W'(step_in)] : BG1_ENC_EDGE[step_in];
  endfunction

  function automatic logic step_align(input logic bg2_in, input logic [STEP_W-1:0] step_in);
    return bg2_in ? BG2_ENC_ALIGN[BG2_STEP_W'(step_in)] : BG1_ENC_ALIGN[step_in];
  endfunction

  function automatic logic step_last(input logic bg2_in, input logic [STEP_W-1:0] step_in);
    return bg2_in ? BG2_ENC_LAST[BG2_STEP_W'(step_in)] : BG1_ENC_LAST[step_in];
  endfunction

  function automatic logic [COL_W-1:0] step_dest(input logic bg2_in,
                                                 input logic [STEP_W-1:0] step_in);
    return bg2_in ? BG2_ENC_DEST[BG2_STEP_W'(step_in)] : BG1_ENC_DEST[step_in];
  endfunction

  function automatic logic [COL_W-1:0] edge_col(input logic bg2_in,
                                                input logic [EDGE_W-1:0] edge_in);
    return bg2_in ? BG2_EDGE_COL[BG2_EDGE_INDEX_W'(edge_in)] : BG1_EDGE_COL[edge_in];
  endfunction

  function automatic logic [RAW_W-1:0] edge_shift(
      input logic bg2_in, input logic [EDGE_W-1:0] edge_in, input logic [SET_W-1:0] set_in);
    return bg2_in ? BG2_EDGE_SHIFT[BG2_EDGE_INDEX_W'(edge_in)][set_in] :
        BG1_EDGE_SHIFT[edge_in][set_in];
  endfunction

  walk_state_e state;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] last_step;
  logic issue;
  logic [STAGES-1:0] stage_valid;
  token_t stage[STAGES];
  logic [ZC_W-1:0] odd_shift;
  logic [ZC_W-1:0] odd_wrap;
  logic [ZC_W-1:0] reduced;

  // no hazard check: the generator keeps every read of a parity column at least
  // ENC_PARITY_READ_GAP steps behind the last step of the job that writes it
  assign issue = state != WALK_IDLE;

  // step walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      step  <= '0;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (start) begin
            state <= WALK_SETUP;
          end
        end
        WALK_SETUP: begin
          state <= WALK_RUN;
          step  <= '0;
        end
        default: begin
          if (step == last_step) begin
            state <= WALK_IDLE;
          end
          step <= step + 1'b1;
        end
      endcase
    end
  end

  assign last_step = bg2 ? STEP_W'(BG2_ENC_STEPS - 1) : STEP_W'(BG1_ENC_STEPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], issue};
    end
  end

  // program entry
  always_ff @(posedge clk) begin
    stage[0] <= '0;
    stage[0].setup <= state == WALK_SETUP;
    if (state == WALK_SETUP) begin
      stage[0].edge_id <= bg2 ? BG2_ENC_ODD_EDGE : BG1_ENC_ODD_EDGE;
    end else begin
      stage[0].edge_id <= step_edge(bg2, step);
      stage[0].align <= step_align(bg2, step);
      stage[0].last <= step_last(bg2, step);
      stage[0].dest <= step_dest(bg2, step);
      stage[0].final_step <= step == last_step;
    end
  end

  // column and raw shift of the edge
  always_ff @(posedge clk) begin
    stage[1] <= stage[0];
    stage[1].col <= edge_col(bg2, stage[0].edge_id);
    stage[1].raw <= edge_shift(bg2, stage[0].edge_id, set_idx);
  end

  // split the raw shift at bit j
  always_ff @(posedge clk) begin
    stage[2] <= stage[1];
    stage[2].rest <= DIV_W'(stage[1].raw >> zc_j);
    stage[2].low <= LOW_W'(stage[1].raw & ((RAW_W'(1) << zc_j) - 1'b1));
  end

  // modulo a by restoring subtraction, one multiple of a per stage
  for (genvar level = 0; level < MOD_STEPS; level++) begin : g_mod
    localparam int unsigned SHIFT_AMOUNT = MOD_STEPS - 1 - level;
    always_ff @(posedge clk) begin
      logic [DIV_W+MOD_STEPS-1:0] multiple;
      multiple = (DIV_W + MOD_STEPS)'(zc_a) << SHIFT_AMOUNT;
      stage[3+level] <= stage[2+level];
      if ((DIV_W + MOD_STEPS)'(stage[2+level].rest) >= multiple) begin
        stage[3+level].rest <= stage[2+level].rest - DIV_W'(multiple);
      end
    end
  end

  // read the column as the reduced shift is formed
  assign reduced = ZC_W'((stage[STAGES-1].rest << zc_j) | DIV_W'(stage[STAGES-1].low));
  assign rd_en   = stage_valid[STAGES-1] && !stage[STAGES-1].setup;
  assign rd_col  = stage[STAGES-1].col;

  // the first parity column is formed rotated back by the odd shift of its own circulants
  always_ff @(posedge clk) begin
    if (stage_valid[STAGES-1] && stage[STAGES-1].setup) begin
      odd_shift <= reduced;
      odd_wrap  <= zc - reduced;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      out_last  <= stage[STAGES-1].last;
      out_final <= stage[STAGES-1].final_step;
      out_dest  <= stage[STAGES-1].dest;
      if (!stage[STAGES-1].align) begin
        out_shift <= reduced;
      end else if (reduced >= odd_shift) begin
        out_shift <= reduced - odd_shift;
      end else begin
        out_shift <= reduced + odd_wrap;
      end
    end
  end

endmodule
