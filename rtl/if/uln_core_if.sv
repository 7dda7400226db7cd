interface uln_core_if #(
    parameter int unsigned LANES = 384
);
  import uln_pkg::*;

  // decode a loaded bank
  logic start_valid;
  logic start_ready;
  logic start_bank;
  logic [SLOT_W-1:0] start_slot;
  uln_blk_params_t start_params;
  logic [COL_W-1:0] start_top_col;
  logic [MAX_COLS-1:0] start_written;

  // the bank may be loaded again
  logic bank_release;
  logic bank_release_id;

  // decoded block held in the result buffer until res_done
  logic res_valid;
  logic [SLOT_W-1:0] res_slot;
  logic [BLOCK_W-1:0] res_block;
  uln_blk_status_t res_status;
  logic res_rd_en;
  logic [4:0] res_rd_col;
  logic [LANES-1:0] res_rd_data;
  logic res_done;

  modport seq(
      output start_valid,
      output start_bank,
      output start_slot,
      output start_params,
      output start_top_col,
      output start_written,
      input start_ready,
      input bank_release,
      input bank_release_id,
      input res_valid,
      input res_slot,
      input res_block,
      input res_status,
      output res_rd_en,
      output res_rd_col,
      input res_rd_data,
      output res_done
  );

  modport core(
      input start_valid,
      input start_bank,
      input start_slot,
      input start_params,
      input start_top_col,
      input start_written,
      output start_ready,
      output bank_release,
      output bank_release_id,
      output res_valid,
      output res_slot,
      output res_block,
      output res_status,
      input res_rd_en,
      input res_rd_col,
      output res_rd_data,
      input res_done
  );

  modport monitor(
      input start_valid,
      input start_ready,
      input start_bank,
      input start_slot,
      input start_params,
      input start_top_col,
      input start_written,
      input bank_release,
      input bank_release_id,
      input res_valid,
      input res_slot,
      input res_block,
      input res_status,
      input res_rd_en,
      input res_rd_col,
      input res_rd_data,
      input res_done
  );
endinterface
