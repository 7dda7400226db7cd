package uln_rm_pkg;
  import uln_pkg::*;

  // segmentation chunks
  localparam int unsigned CHUNK_BITS = 64;
  localparam int unsigned CHUNK_LEN_W = $clog2(CHUNK_BITS + 1);

  // selection windows of 64 symbols, one run per stream
  localparam int unsigned RUN_BITS = 64;
  localparam int unsigned RUN_LEN_W = $clog2(RUN_BITS + 1);
  localparam int unsigned MAX_QM = 8;
  localparam int unsigned STREAM_W = $clog2(MAX_QM);
  localparam int unsigned OUT_BITS = RUN_BITS * MAX_QM;
  localparam int unsigned OUT_LEN_W = $clog2(OUT_BITS + 1);

  // coded-bit write groups
  localparam int unsigned GROUP_BEATS = 4;
  localparam int unsigned GROUP_LEN_W = $clog2(GROUP_BEATS * AXI_BYTES + 1);
  localparam int unsigned CODED_BYTES_W = 32;

  // token after the read issue
  typedef struct packed {
    logic job_end;
    logic read;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    uln_blk_params_t params;
  } enc_token_t;

  // block or job end in the order the selection sees them
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    uln_blk_params_t params;
  } rm_entry_t;

  // read position of one stream in the circular buffer
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [ZC_W-1:0] lane;
    logic [ZC_W-1:0] lane_room;
    logic [N_W-1:0] event_room;
    logic event_wrap;
  } rm_cursor_t;

  // block context prepared ahead of the selection
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] block;
    logic [BLOCK_W-1:0] blocks;
    logic [ZC_W-1:0] zc;
    logic [3:0] qm;
    logic [E_W-1:0] symbols;
    logic filler;
    logic [N_W-1:0] filler_start;
    logic [N_W-1:0] ring;
    logic [COL_W-1:0] resume_col;
    rm_cursor_t [MAX_QM-1:0] cursor;
  } rm_ctx_t;

  // one stream's run of a window, or a job end
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] blocks;
    logic [3:0] qm;
    logic [STREAM_W-1:0] stream;
    logic [RUN_LEN_W-1:0] len;
    logic [RUN_BITS-1:0] bits;
  } rm_run_t;

  // interleaved window, bit 0 first
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] blocks;
    logic [OUT_LEN_W-1:0] len;
    logic [OUT_BITS-1:0] bits;
  } rm_chunk_t;

  // coded-bit beat in byte lanes, or a job end
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] blocks;
    logic group_first;
    logic group_last;
    logic [BEAT_COUNT_W-1:0] bytes;
    logic [AXI_DATA_W-1:0] data;
  } enc_beat_t;

endpackage
