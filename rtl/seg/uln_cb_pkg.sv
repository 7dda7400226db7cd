package uln_cb_pkg;
  import uln_pkg::*;

  localparam int unsigned GROUP_BEATS = 4;
  localparam int unsigned GROUP_BYTES = GROUP_BEATS * AXI_BYTES;
  localparam int unsigned GROUP_LEN_W = $clog2(GROUP_BYTES + 1);
  localparam int unsigned PAYLOAD_BYTES_W = TBS_W - 3;

  // ops of the read and pack pipeline
  typedef enum logic [1:0] {
    OP_SLICE,
    OP_BLOCK_END,
    OP_JOB_END
  } op_kind_e;

  // payload beats and job ends, in stream order
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic group_first;
    logic group_last;
    logic [PAYLOAD_BYTES_W-1:0] group_offset;
    logic [GROUP_LEN_W-1:0] group_len;
    logic [BEAT_COUNT_W-1:0] bytes;
    logic [AXI_DATA_W-1:0] data;
  } cb_beat_t;

  // per-job outcome gathered as blocks are taken, carried by the job end entry
  typedef struct packed {
    logic [7:0] end_status;
    logic [BLOCK_W-1:0] blocks;
    logic killed;
    logic single;
    logic single_crc_ok;
    logic crc24;
    logic crc_sent;
    logic [7:0] blocks_failed;
    logic [7:0] iter_max;
    logic [31:0] iter_total;
    logic retry_used;
  } cb_summary_t;

  // report words and job marks, in block order
  typedef struct packed {
    logic job_end;
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_W-1:0] block;
    uln_report_t word;
  } cb_report_t;

endpackage
