interface uln_dma_rd_if;
  import uln_pkg::*;

  // request
  logic req_valid;
  logic req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [DMA_LEN_W-1:0] req_len;
  logic [SLOT_W-1:0] req_slot;

  // realigned data, byte 0 of the request in byte lane 0
  logic rsp_valid;
  logic rsp_ready;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic [BEAT_COUNT_W-1:0] rsp_count;
  logic rsp_last;
  logic rsp_error;

  modport client(
      output req_valid,
      output req_addr,
      output req_len,
      output req_slot,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_count,
      input rsp_last,
      input rsp_error,
      output rsp_ready
  );

  modport engine(
      input req_valid,
      input req_addr,
      input req_len,
      input req_slot,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_count,
      output rsp_last,
      output rsp_error,
      input rsp_ready
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_len,
      input req_slot,
      input rsp_valid,
      input rsp_ready,
      input rsp_data,
      input rsp_count,
      input rsp_last,
      input rsp_error
  );
endinterface
