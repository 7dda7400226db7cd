package harq_unit_pkg;
  import uln_pkg::*;

  localparam int unsigned CHUNK_W = AXI_DATA_W;

  typedef logic [CHUNK_W-1:0] chunk_t;

  // verilator lint_off DECLFILENAME
  class harq_case #(
      parameter int unsigned LANES = 384
  );
    typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

    string name;
    int index;
    int slot;
    int core;
    int bank;
    int harq;
    int first;
    int pid;
    int block;
    int bg2;
    int zc;
    int ncb;
    int k_prime;
    int k;
    longint region;
    int in_top;
    logic [MAX_COLS-1:0] in_written;
    int exp_top;
    logic [MAX_COLS-1:0] exp_written;
    int kill_after;
    int reset_after;
    int error;
    int preload;
    int dep;
    int fill_delay;
    int cols;
    int fmt;
    int block_stride;
    int block_bytes;

    column_t in_col[int];
    column_t exp_col[int];
    column_t loaded_col[int];
    chunk_t old_chunk[int];
    chunk_t new_chunk[int];

    longint accept_cycle;
    longint loaded_cycle;
    longint done_cycle;
    bit done;
    bit bank_checked;

    // a kill, an error response or a reset leaves the pass partly done
    function automatic bit partial();
      return (kill_after >= 0) || (reset_after >= 0) || (error != 0);
    endfunction

    function automatic int last_col();
      return (2 * zc + ncb - 1) / zc;
    endfunction

    function automatic int code_bits();
      return (fmt == 1) ? 6 : (fmt == 2) ? 4 : SOFT_W;
    endfunction

    function automatic int column_count();
      return (ncb + zc - 1) / zc;
    endfunction

    function automatic int column_lanes(int col);
      return (col == column_count() - 1) ? ncb - col * zc : zc;
    endfunction

    // whole bytes of a column of the given lanes
    function automatic int column_bytes(int lanes);
      return (code_bits() * lanes + 7) / 8;
    endfunction

    function automatic int layout_bytes();
      return (column_count() - 1) * column_bytes(zc) +
          column_bytes(column_lanes(column_count() - 1));
    endfunction

    function automatic int layout_stride();
      return (layout_bytes() + AXI_BYTES - 1) / AXI_BYTES * AXI_BYTES;
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

endpackage
