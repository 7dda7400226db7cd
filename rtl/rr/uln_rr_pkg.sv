package uln_rr_pkg;
  import uln_pkg::*;

  // stream and geometry widths
  localparam int unsigned MAX_QM = 8;
  localparam int unsigned QM_W = 4;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned LANE_W = ZC_W;
  localparam int unsigned POS_W = N_W;
  localparam int unsigned BEATS_W = E_W - 5;
  localparam int unsigned WINDOW_BEAT_W = 3;

  typedef logic [CH_LLR_W-1:0] llr_t;
  typedef llr_t [RUN_LLRS-1:0] llr_vec_t;

  // scaled beat, 64 llrs of one window
  typedef struct packed {
    logic [QM_W-1:0] qm;
    logic [RUN_COUNT_W-1:0] last_symbols;
    logic window_last;
    logic block_last;
    llr_vec_t llr;
  } beat_t;

  // one stream's llrs of one window, e-sequence order
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [RUN_COUNT_W-1:0] count;
    logic block_last;
    llr_vec_t llr;
  } run_t;

  // part of a run that lands in one column, llr 0 at the first lane
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [LANE_W-1:0] lane;
    logic [RUN_COUNT_W-1:0] count;
    logic block_last;
    llr_vec_t llr;
  } piece_t;

  // circular-buffer cursor, room counts the lanes left before the next break
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [LANE_W-1:0] lane;
    logic [LANE_W-1:0] room;
  } cursor_t;

  // per-block settings of each stage
  typedef struct packed {
    logic [QM_W-1:0] qm;
    logic csi_en;
    logic [SCALE_W-1:0] scale;
    logic [BEATS_W-1:0] beats;
    logic [RUN_COUNT_W-1:0] last_symbols;
  } scale_ctx_t;

  typedef struct packed {
    logic [ZC_W-1:0] zc;
    logic filler;
    logic [COL_W-1:0] filler_col;
    logic [LANE_W-1:0] filler_lane;
    logic [COL_W-1:0] end_col;
    logic [LANE_W-1:0] end_lane;
    logic [COL_W-1:0] resume_col;
    logic [LANE_W-1:0] resume_room;
    logic [LANE_W-1:0] wrap_room;
    cursor_t [MAX_QM-1:0] start;
  } select_ctx_t;

  typedef struct packed {
    logic core;
    logic bank;
  } bank_ctx_t;

  // first codeword column after the punctured pair
  localparam logic [COL_W-1:0] FIRST_COL = COL_W'(2);

endpackage
