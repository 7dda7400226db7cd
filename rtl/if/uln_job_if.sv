interface uln_job_if;
  import uln_pkg::*;

  logic valid;
  logic ready;
  logic [SLOT_W-1:0] slot;
  uln_job_t job;

  modport source(
      output valid,
      output slot,
      output job,
      input ready
  );

  modport sink(
      input valid,
      input slot,
      input job,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input slot,
      input job
  );
endinterface
