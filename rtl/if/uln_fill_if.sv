interface uln_fill_if;
  import uln_pkg::*;

  // block to load into a channel bank
  logic cmd_valid;
  logic cmd_ready;
  logic [SLOT_W-1:0] cmd_slot;
  logic cmd_core;
  logic cmd_bank;
  uln_blk_params_t cmd_params;
  logic [AXI_ADDR_W-1:0] cmd_llr_addr;
  logic [AXI_ADDR_W-1:0] cmd_csi_addr;
  logic cmd_csi_en;
  logic [SCALE_W-1:0] cmd_scale;

  // bank loaded, one pulse per command in command order
  logic done_valid;
  logic done_core;
  logic done_bank;
  logic [COL_W-1:0] done_top_col;
  logic [MAX_COLS-1:0] done_written;

  modport seq(
      output cmd_valid,
      output cmd_slot,
      output cmd_core,
      output cmd_bank,
      output cmd_params,
      output cmd_llr_addr,
      output cmd_csi_addr,
      output cmd_csi_en,
      output cmd_scale,
      input cmd_ready,
      input done_valid,
      input done_core,
      input done_bank,
      input done_top_col,
      input done_written
  );

  modport path(
      input cmd_valid,
      input cmd_slot,
      input cmd_core,
      input cmd_bank,
      input cmd_params,
      input cmd_llr_addr,
      input cmd_csi_addr,
      input cmd_csi_en,
      input cmd_scale,
      output cmd_ready,
      output done_valid,
      output done_core,
      output done_bank,
      output done_top_col,
      output done_written
  );

  modport monitor(
      input cmd_valid,
      input cmd_ready,
      input cmd_slot,
      input cmd_core,
      input cmd_bank,
      input cmd_params,
      input cmd_llr_addr,
      input cmd_csi_addr,
      input cmd_csi_en,
      input cmd_scale,
      input done_valid,
      input done_core,
      input done_bank,
      input done_top_col,
      input done_written
  );
endinterface
