package encpath_tb_pkg;

  localparam int unsigned CW_LANES = 384;
  localparam int unsigned CW_MAX = 1 << 13;
  localparam int unsigned SLOTS = 8;

  // model codewords, one column per word, and where each job's blocks start
  logic [CW_LANES-1:0] cw_mem[CW_MAX];
  int cw_base[int][int];
  int job_of_slot[SLOTS];

  // systematic columns loaded into the encoder that differ from the model
  int load_errors = 0;
  int loaded_blocks = 0;

endpackage
