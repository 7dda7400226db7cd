interface uln_cb_if #(
    parameter int unsigned LANES = 384
);
  import uln_pkg::*;

  localparam int unsigned CORE_ID_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;

  // blocks and job ends in code-block order
  // held is set when a result buffer holds the block, which must then be freed with res_done
  logic item_valid;
  logic item_ready;
  logic item_end;
  logic [SLOT_W-1:0] item_slot;
  logic [CORE_ID_W-1:0] item_core;
  logic item_held;
  uln_blk_status_t item_status;
  // the concatenator needs only the sizes out of the block parameters
  /* verilator lint_off UNUSEDSIGNAL */
  uln_blk_params_t item_params;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] item_end_status;

  // result buffer read, data one cycle after rd_en
  logic rd_en;
  logic [CORE_ID_W-1:0] rd_core;
  logic [4:0] rd_col;
  logic [LANES-1:0] rd_data;

  // result buffer free
  logic res_done;
  logic [CORE_ID_W-1:0] res_core;

  modport seq(
      output item_valid,
      output item_end,
      output item_slot,
      output item_core,
      output item_held,
      output item_status,
      output item_params,
      output item_end_status,
      input item_ready,
      input rd_en,
      input rd_core,
      input rd_col,
      output rd_data,
      input res_done,
      input res_core
  );

  modport concat(
      input item_valid,
      input item_end,
      input item_slot,
      input item_core,
      input item_held,
      input item_status,
      input item_params,
      input item_end_status,
      output item_ready,
      output rd_en,
      output rd_core,
      output rd_col,
      input rd_data,
      output res_done,
      output res_core
  );

  modport monitor(
      input item_valid,
      input item_ready,
      input item_end,
      input item_slot,
      input item_core,
      input item_held,
      input item_status,
      input item_params,
      input item_end_status,
      input rd_en,
      input rd_core,
      input rd_col,
      input rd_data,
      input res_done,
      input res_core
  );
endinterface
