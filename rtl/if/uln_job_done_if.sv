interface uln_job_done_if;
  import uln_pkg::*;

  logic valid;
  logic ready;
  logic [SLOT_W-1:0] slot;
  uln_job_result_t result;

  modport source(
      output valid,
      output slot,
      output result,
      input ready
  );

  modport sink(
      input valid,
      input slot,
      input result,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input slot,
      input result
  );
endinterface
