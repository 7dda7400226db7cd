interface uln_blk_if;
  import uln_pkg::*;

  logic valid;
  logic ready;
  uln_tok_kind_e kind;
  logic [SLOT_W-1:0] slot;
  uln_blk_params_t params;
  logic [31:0] llr_offset;
  logic [31:0] csi_offset;
  logic [7:0] end_status;

  modport source(
      output valid,
      output kind,
      output slot,
      output params,
      output llr_offset,
      output csi_offset,
      output end_status,
      input ready
  );

  modport sink(
      input valid,
      input kind,
      input slot,
      input params,
      input llr_offset,
      input csi_offset,
      input end_status,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input kind,
      input slot,
      input params,
      input llr_offset,
      input csi_offset,
      input end_status
  );
endinterface
