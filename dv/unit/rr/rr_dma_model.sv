module rr_dma_model
  import uln_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,
    uln_dma_rd_if.engine port
);

  typedef struct {
    longint addr;
    int unsigned len;
    longint due;
  } request_t;

  // buffers placed by the testbench, each read by exactly one request
  byte unsigned buffers[longint][$];

  // traffic shape, changed by the testbench between phases
  int unsigned ready_pct = 60;
  int unsigned valid_pct = 75;
  int unsigned latency_max = 40;
  int unsigned error_pct = 3;

  longint cycle = 0;
  request_t pending[$];
  request_t current;
  bit busy = 1'b0;
  int unsigned sent;

  initial begin
    void'($urandom(SEED));
    port.req_ready = 1'b0;
    port.rsp_valid = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      pending.delete();
      busy = 1'b0;
      port.req_ready <= 1'b0;
      port.rsp_valid <= 1'b0;
      port.rsp_last  <= 1'b0;
      port.rsp_error <= 1'b0;
    end else begin
      // requests
      if (port.req_valid && port.req_ready) begin
        longint addr;
        addr = longint'(port.req_addr);
        if (!buffers.exists(addr) || buffers[addr].size() != int'(port.req_len)) begin
          $display("FAIL: %m request of %0d bytes at %h matches no buffer", port.req_len,
                   port.req_addr);
          $fatal(1);
        end
        pending.push_back('{addr: addr, len: 32'(port.req_len),
                          due: cycle + longint'($urandom_range(latency_max))});
      end
      port.req_ready <= ($urandom_range(99) < ready_pct);

      // realigned beats, request byte 0 in lane 0
      if (port.rsp_valid && port.rsp_ready) begin
        sent += 32'(port.rsp_count);
        if (port.rsp_last) begin
          busy = 1'b0;
        end
      end
      if (!port.rsp_valid || port.rsp_ready) begin
        if (!busy && pending.size() != 0 && pending[0].due <= cycle) begin
          current = pending.pop_front();
          busy = 1'b1;
          sent = 0;
        end
        if (busy && $urandom_range(99) < valid_pct) begin
          int unsigned count;
          logic [AXI_DATA_W-1:0] data;
          count = (current.len - sent > AXI_BYTES) ? AXI_BYTES : current.len - sent;
          for (int i = 0; i < AXI_BYTES; i++) begin
            data[8*i+:8] = (i < count) ? buffers[current.addr][sent+i] : 8'($urandom);
          end
          port.rsp_valid <= 1'b1;
          port.rsp_data  <= data;
          port.rsp_count <= BEAT_COUNT_W'(count);
          port.rsp_last  <= (sent + count == current.len);
          port.rsp_error <= ($urandom_range(99) < error_pct);
        end else begin
          port.rsp_valid <= 1'b0;
        end
      end
    end
  end

endmodule
