interface uln_dma_wr_if;
  import uln_pkg::*;

  // request
  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [DMA_LEN_W-1:0] req_len;
  logic [SLOT_W-1:0] req_slot;

  // data, byte 0 of the request in byte lane 0
  logic dat_valid;
  logic dat_ready;
  logic [AXI_DATA_W-1:0] dat_data;
  logic [BEAT_COUNT_W-1:0] dat_count;
  logic dat_last;

  // one pulse per request, in request order, once every response is in
  logic done_valid;
  logic done_error;

  modport client(
      output req_valid,
      output req_addr,
      output req_len,
      output req_slot,
      input req_ready,
      output dat_valid,
      output dat_data,
      output dat_count,
      output dat_last,
      input dat_ready,
      input done_valid,
      input done_error
  );

  modport engine(
      input req_valid,
      input req_addr,
      input req_len,
      input req_slot,
      output req_ready,
      input dat_valid,
      input dat_data,
      input dat_count,
      input dat_last,
      output dat_ready,
      output done_valid,
      output done_error
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_len,
      input req_slot,
      input dat_valid,
      input dat_ready,
      input dat_data,
      input dat_count,
      input dat_last,
      input done_valid,
      input done_error
  );
endinterface
