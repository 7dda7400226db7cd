package uln_pkg;

  // bus and job sizes
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned NUM_QUEUES = 8;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned MAX_JOB_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned DMA_LEN_W = 24;
  localparam int unsigned BEAT_COUNT_W = 7;
  localparam int unsigned HARQ_PID_W = 16;
  localparam int unsigned PENDING_ABORTS = 4;
  localparam int unsigned HARQ_INVALID_ENTRIES = 8;

  // fixed-point formats
  localparam int unsigned IN_LLR_W = 8;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned CSI_FRAC_W = 6;
  localparam int unsigned SCALE_W = 12;
  localparam int unsigned SCALE_FRAC_W = 8;
  localparam int unsigned CH_LLR_W = 6;
  localparam int unsigned SOFT_W = 8;
  localparam int unsigned APP_W = 9;
  localparam int unsigned Q_W = 9;
  localparam int unsigned CM_MAG_W = 5;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned CH_LLR_MAX = (1 << (CH_LLR_W - 1)) - 1;
  localparam int unsigned SOFT_MAX = (1 << (SOFT_W - 1)) - 1;
  localparam int unsigned APP_MAX = (1 << (APP_W - 1)) - 1;
  localparam int unsigned CM_MAG_MAX = (1 << CM_MAG_W) - 1;

  // stored soft-buffer formats, selected by HARQ_FORMAT
  typedef enum logic [1:0] {
    HARQ_FMT_8BIT = 2'd0,
    HARQ_FMT_6BIT = 2'd1,
    HARQ_FMT_4BIT = 2'd2
  } uln_harq_format_e;

  localparam int unsigned HARQ_FMT_W = 2;

  // code dimensions
  localparam int unsigned MAX_ZC = 384;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned SET_W = 3;
  localparam int unsigned NUM_SETS = 8;
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG1_COLS = 68;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned BG2_COLS = 52;
  localparam int unsigned BG1_INFO_COLS = 22;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned MAX_ROWS = BG1_ROWS;
  localparam int unsigned MAX_COLS = BG1_COLS;
  localparam int unsigned COL_W = 7;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned CORE_LAYERS = 4;
  localparam int unsigned BG1_EDGES = 316;
  localparam int unsigned BG2_EDGES = 197;
  localparam int unsigned MAX_EDGES = BG1_EDGES;
  localparam int unsigned EDGE_W = 9;
  localparam int unsigned MAX_ROW_DEGREE = 19;
  localparam int unsigned KCB_BG1 = 8448;
  localparam int unsigned KCB_BG2 = 3840;
  localparam int unsigned K_W = 14;
  localparam int unsigned N_W = 15;
  localparam int unsigned E_W = 20;
  localparam int unsigned TBS_W = 21;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned MAX_BLOCKS = 152;
  localparam int unsigned DEC_CORES = 2;
  localparam int unsigned ENC_RD_LATENCY = 2;

  // llr stream between input-path stages
  localparam int unsigned RUN_LLRS = 64;
  localparam int unsigned RUN_COUNT_W = 7;

  // descriptor opcodes
  typedef enum logic [3:0] {
    OP_DECODE = 4'd1,
    OP_ENCODE = 4'd2
  } uln_opcode_e;

  // completion status codes
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_TB_CRC_FAIL = 8'h01,
    ST_DESC_ERROR = 8'h10,
    ST_UNSUPPORTED = 8'h11,
    ST_BUS_ERROR = 8'h20,
    ST_ABORTED = 8'h21,
    ST_HARQ_INVALID = 8'h30
  } uln_status_e;

  // abort outcome in ABORT_STATUS
  typedef enum logic [1:0] {
    ABORT_NONE = 2'd0,
    ABORT_KILLED = 2'd1,
    ABORT_PENDING = 2'd2,
    ABORT_REFUSED = 2'd3
  } uln_abort_e;

  // descriptor as laid out in memory, 64 bytes, word 0 in the low bits
  typedef struct packed {
    logic [63:0] report_addr;
    logic [63:0] csi_addr;
    logic [63:0] out_addr;
    logic [63:0] in_addr;
    logic [31:0] reserved7;
    logic [31:0] tbs_lbrm;
    logic [15:0] harq_pid;
    logic [3:0] reserved5;
    logic [11:0] scale;
    logic [10:0] reserved4b;
    logic [4:0] retry_offset;
    logic [2:0] reserved4a;
    logic [4:0] offset;
    logic [1:0] reserved4;
    logic [5:0] max_iter;
    logic [31:0] g;
    logic [31:0] tbs;
    logic [31:0] tag;
    logic [6:0] reserved0;
    logic lbrm_en;
    logic retry_offset_override;
    logic offset_override;
    logic report_en;
    logic harq_first;
    logic harq_en;
    logic csi_en;
    logic retry_en;
    logic early_term_en;
    logic [1:0] reserved0b;
    logic [1:0] layers_minus1;
    logic [3:0] qm;
    logic [1:0] rv;
    logic reserved0a;
    logic bg2;
    logic [3:0] opcode;
  } uln_desc_t;

  localparam int unsigned DESC_BYTES = 64;

  // completion record, 32 bytes, word 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved7;
    logic [31:0] reserved6;
    logic [31:0] cycles;
    logic [31:0] iter_total;
    logic [15:0] reserved3b;
    logic [7:0] iter_max;
    logic [4:0] reserved3a;
    logic retry_used;
    logic harq_invalid;
    logic tb_crc_ok;
    logic [7:0] blocks_failed;
    logic [7:0] blocks;
    logic [15:0] seq;
    logic [15:0] ring_index;
    logic [7:0] status;
    logic [4:0] reserved1;
    logic [2:0] queue_id;
    logic [31:0] tag;
  } uln_cpl_t;

  localparam int unsigned CPL_BYTES = 32;

  // per-block report word
  typedef struct packed {
    logic [20:0] reserved_hi;
    logic retried;
    logic crc_ok;
    logic syndrome_ok;
    logic [1:0] reserved_lo;
    logic [5:0] iterations;
  } uln_report_t;

  localparam int unsigned REPORT_BYTES = 4;

  // job as held in a slot after fetch
  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [RING_IDX_W-1:0] ring_index;
    logic [SEQ_W-1:0] seq;
    uln_desc_t desc;
  } uln_job_t;

  // per-block decode parameters derived by the segmentation unit
  typedef struct packed {
    logic bg2;
    logic [ZC_W-1:0] zc;
    logic [SET_W-1:0] set_idx;
    logic [3:0] zc_a;
    logic [2:0] zc_j;
    logic [K_W-1:0] k_prime;
    logic [K_W-1:0] k;
    logic [N_W-1:0] n;
    logic [N_W-1:0] ncb;
    logic [N_W-1:0] k0;
    logic [E_W-1:0] e;
    logic [3:0] qm;
    logic tb_crc_in_block;
    logic tb_crc24;
    logic [ITER_W-1:0] max_iter;
    logic [OFFSET_W-1:0] offset;
    logic [OFFSET_W-1:0] retry_offset;
    logic early_term_en;
    logic retry_en;
    logic [BLOCK_W-1:0] block;
    logic [BLOCK_W-1:0] blocks;
    logic [HARQ_FMT_W-1:0] harq_format;
    logic [N_W-1:0] harq_block_bytes;
  } uln_blk_params_t;

  // per-block decode outcome
  typedef struct packed {
    logic dropped;
    logic retried;
    logic crc_ok;
    logic syndrome_ok;
    logic [ITER_W-1:0] iterations;
  } uln_blk_status_t;

  // token on the in-order block stream
  typedef enum logic [1:0] {
    TOK_BLOCK = 2'd0,
    TOK_JOB_END = 2'd1
  } uln_tok_kind_e;

  // summary the concatenator hands to the completion writer
  typedef struct packed {
    logic [7:0] status;
    logic tb_crc_ok;
    logic retry_used;
    logic [7:0] blocks;
    logic [7:0] blocks_failed;
    logic [7:0] iter_max;
    logic [31:0] iter_total;
  } uln_job_result_t;

  // saturating helpers
  function automatic logic signed [SOFT_W-1:0] sat_add_soft(
      input logic signed [SOFT_W-1:0] a, input logic signed [SOFT_W-1:0] b);
    logic signed [SOFT_W:0] sum;
    sum = a + b;
    if (sum > $signed((SOFT_W + 1)'(SOFT_MAX))) return SOFT_W'(SOFT_MAX);
    if (sum < -$signed((SOFT_W + 1)'(SOFT_MAX))) return -SOFT_W'(SOFT_MAX);
    return sum[SOFT_W-1:0];
  endfunction

  function automatic logic signed [APP_W-1:0] sat_add_app(
      input logic signed [APP_W-1:0] a, input logic signed [APP_W-1:0] b);
    logic signed [APP_W:0] sum;
    sum = a + b;
    if (sum > $signed((APP_W + 1)'(APP_MAX))) return APP_W'(APP_MAX);
    if (sum < -$signed((APP_W + 1)'(APP_MAX))) return -APP_W'(APP_MAX);
    return sum[APP_W-1:0];
  endfunction

endpackage
