package uln_enc_pkg;
  import uln_pkg::*;

  localparam int unsigned ENC_BUFFERS = 2;
  localparam int unsigned ENC_SHIFTER_STAGES = 2;

  // ownership of one column buffer
  typedef enum logic [2:0] {
    BUF_EMPTY,
    BUF_FILL,
    BUF_FULL,
    BUF_ENCODE,
    BUF_CODED
  } enc_buf_state_e;

  // tag through the shifter
  typedef struct packed {
    logic last;
    logic final_step;
    logic [COL_W-1:0] dest;
  } enc_tag_t;

endpackage
