`default_nettype none

package uln_tb_pkg;
  import uln_pkg::*;
  import uln_tb_code_pkg::*;

  localparam int AXI_IDS = 1 << AXI_ID_W;

  // register header, descriptor and vector access
  import "DPI-C" function int uln_tb_const(input string name);
  import "DPI-C" function int uln_tb_ring_reg(
    input int ring,
    input int field
  );
  import "DPI-C" function int uln_tb_harq_inv_entry_reg(input int index);
  import "DPI-C" function int uln_tb_pending_abort_reg(input int index);
  import "DPI-C" function void uln_tb_desc_clear();
  import "DPI-C" function int uln_tb_desc_set(
    input string  name,
    input longint value
  );
  import "DPI-C" function void uln_tb_desc_noise(
    input int seed,
    input int addr_bits
  );
  import "DPI-C" function void uln_tb_desc_bytes(output byte unsigned data[64]);
  import "DPI-C" function longint uln_tb_cpl_field(
    input byte unsigned record[32],
    input string name
  );
  import "DPI-C" function longint uln_tb_report_field(
    input int unsigned word,
    input string name
  );
  import "DPI-C" function int uln_tb_vec_load(input string path);
  import "DPI-C" function int uln_tb_vec_count();
  import "DPI-C" function string uln_tb_vec_source(input int job);
  import "DPI-C" function longint uln_tb_vec_field(
    input int job,
    input string name
  );
  import "DPI-C" function int uln_tb_vec_len(
    input int job,
    input int kind
  );
  import "DPI-C" function int uln_tb_vec_byte(
    input int job,
    input int kind,
    input int index
  );
  import "DPI-C" function void uln_tb_exit(input int code);

  int unsigned header_cache[string];

  function automatic bit [31:0] hdr(string name);
    int value;
    if (header_cache.exists(name)) return header_cache[name];
    value = uln_tb_const(name);
    if (value == -1) $fatal(1, "FAIL: %s is not in the register header", name);
    header_cache[name] = value;
    return value;
  endfunction

  string ring_fields[] = '{
      "ULN_RING_BASE_LO",
      "ULN_RING_BASE_HI",
      "ULN_RING_SIZE",
      "ULN_RING_PROD",
      "ULN_RING_CONS",
      "ULN_RING_CTRL",
      "ULN_RING_STATUS",
      "ULN_RING_SEQ"
  };

  // descriptor fields taken from a vector's job line as they are
  string desc_keys[] = '{
      "bg2",
      "rv",
      "qm",
      "layers",
      "early_term",
      "retry",
      "csi",
      "harq",
      "harq_first",
      "report",
      "offset_override",
      "offset",
      "retry_offset_override",
      "retry_offset",
      "lbrm",
      "tbs_lbrm",
      "max_iter",
      "scale",
      "harq_pid",
      "tag",
      "tbs",
      "g"
  };

  // encodings of uln_dec_core's state and uln_dec_seq's bank state
  localparam int CORE_STATE_DECODE = 3;
  localparam int BANK_STATE_FREE = 0;
  localparam int BANK_STATE_FILLING = 1;

  // design state as uln_tb_design_probe reports it
  typedef struct {
    bit start;
    int start_slot;
    int start_block;
    bit result;
    int result_slot;
    int result_block;
    bit dropped;
    bit idle;
    bit decoding;
    bit retry;
    int slot;
    int bank_state[2];
  } uln_tb_core_view_t;

  typedef struct {
    bit command;
    longint unsigned llr_addr;
    int core;
    int bank;
    int slot;
    bit path_loaded;
    bit bank_handed;
  } uln_tb_fill_view_t;

  // reads of design state, written out in uln_tb_design_probe
  virtual class uln_tb_probe;
    pure virtual function uln_tb_core_view_t core_view(int core);
    pure virtual function uln_tb_fill_view_t fill_view();
    pure virtual function bit table_abort_kill(int slot);
    pure virtual function bit table_bus_error(int slot);
    pure virtual function bit data_read_error(int slot);
    pure virtual function bit data_write_error(int slot);
  endclass

  `include "uln_tb_mem.svh"

  // one store per memory model, shared by the port model and the tests
  uln_tb_mem memories[string];

  function automatic uln_tb_mem memory(string name);
    if (!memories.exists(name)) memories[name] = new(name);
    return memories[name];
  endfunction

  `include "uln_tb_axil.svh"
  `include "uln_tb_job.svh"
  `include "uln_tb_env.svh"
  `include "uln_tb_random.svh"
  `include "uln_tb_tests.svh"
endpackage

`default_nettype wire
