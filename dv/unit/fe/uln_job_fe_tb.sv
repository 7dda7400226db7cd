// the memory, write and pipeline models update their queues in place
/* verilator lint_off BLKSEQ */
module uln_job_fe_tb;
  import uln_pkg::*;

  parameter int unsigned JOB_SLOTS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // register offsets
  localparam logic [15:0] VERSION = 16'h0000;
  localparam logic [15:0] CAPABILITY = 16'h0004;
  localparam logic [15:0] CONTROL = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] GLOBAL_ERROR = 16'h0010;
  localparam logic [15:0] ARB_MODE = 16'h0014;
  localparam logic [15:0] ARB_WEIGHT_LO = 16'h0018;
  localparam logic [15:0] ARB_WEIGHT_HI = 16'h001C;
  localparam logic [15:0] OFFSET_BG1 = 16'h0020;
  localparam logic [15:0] OFFSET_BG2 = 16'h0024;
  localparam logic [15:0] ABORT = 16'h0030;
  localparam logic [15:0] ABORT_STATUS = 16'h0034;
  localparam logic [15:0] IRQ_STATUS = 16'h0040;
  localparam logic [15:0] IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] COAL_COUNT = 16'h0048;
  localparam logic [15:0] COAL_TIMER = 16'h004C;
  localparam logic [15:0] IRQ_PENDING = 16'h0050;
  localparam logic [15:0] HARQ_BASE_LO = 16'h0060;
  localparam logic [15:0] HARQ_BASE_HI = 16'h0064;
  localparam logic [15:0] HARQ_STRIDE = 16'h0068;
  localparam logic [15:0] HARQ_INV_STATUS = 16'h006C;
  localparam logic [15:0] HARQ_INV_CLEAR = 16'h0070;
  localparam logic [15:0] HARQ_INV_ENTRY = 16'h0080;
  localparam logic [15:0] PENDING_ABORT = 16'h00A0;
  localparam logic [15:0] RING = 16'h0100;
  localparam logic [15:0] R_BASE_LO = 16'h00;
  localparam logic [15:0] R_BASE_HI = 16'h04;
  localparam logic [15:0] R_SIZE = 16'h08;
  localparam logic [15:0] R_PROD = 16'h0C;
  localparam logic [15:0] R_CONS = 16'h10;
  localparam logic [15:0] R_CTRL = 16'h14;
  localparam logic [15:0] R_STATUS = 16'h18;
  localparam logic [15:0] R_SEQ = 16'h1C;
  localparam logic [15:0] CPL_BASE_LO = 16'h0200;
  localparam logic [15:0] CPL_BASE_HI = 16'h0204;
  localparam logic [15:0] CPL_SIZE = 16'h0208;
  localparam logic [15:0] CPL_PROD = 16'h020C;
  localparam logic [15:0] CPL_CONS = 16'h0210;
  localparam logic [15:0] CPL_CTRL = 16'h0214;

  // tag flags chosen by the testbench
  localparam int unsigned F_CRC_FAIL = 0;
  localparam int unsigned F_RETRY = 1;
  localparam int unsigned F_HOLD = 2;
  localparam int unsigned F_DESC_ERROR = 3;

  // descriptor word 0 of a decode job, and its HARQ bits
  localparam logic [31:0] DESC_DECODE = 32'h0000_0101;
  localparam logic [31:0] DESC_HARQ = 32'h0008_0000;
  localparam logic [31:0] DESC_HARQ_FIRST = 32'h0010_0000;
  localparam int unsigned HARQ_ENTRIES = 8;

  typedef enum int {
    K_NORMAL,
    K_ABORT_UNFETCHED,
    K_KILL_ABORT,
    K_KILL_BUS,
    K_HARQ_INVALID
  } kind_e;

  typedef struct {
    int queue_id;
    int index;
    int seq;
    logic [31:0] tag;
    kind_e kind;
    bit harq;
    bit seen;
  } expect_t;

  logic clk;
  logic rst_n = 1'b0;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // register slave
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  uln_dma_rd_if fetch_rd ();
  uln_dma_wr_if cpl_wr ();
  uln_job_if dispatch ();
  uln_job_done_if done ();

  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;
  logic [MAX_JOB_SLOTS-1:0] slot_bus_error = '0;
  logic [MAX_JOB_SLOTS-1:0] slot_busy;
  logic axi_idle;
  logic [OFFSET_W-1:0] offset_bg1;
  logic [OFFSET_W-1:0] retry_offset_bg1;
  logic [OFFSET_W-1:0] offset_bg2;
  logic [OFFSET_W-1:0] retry_offset_bg2;
  logic [AXI_ADDR_W-1:0] harq_base;
  logic [31:0] harq_stride;
  logic [HARQ_FMT_W-1:0] harq_format;
  logic irq;

  uln_job_fe #(
      .JOB_SLOTS(JOB_SLOTS),
      .LANES(384),
      .ENCODER_EN(1'b1),
      .HARQ_EN(1'b1),
      .RETRY_EN(1'b1),
      .NUM_CORES(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .fetch_rd(fetch_rd),
      .cpl_wr(cpl_wr),
      .dispatch(dispatch),
      .done(done),
      .slot_job(slot_job),
      .kill(kill),
      .slot_bus_error(slot_bus_error),
      .slot_busy(slot_busy),
      .axi_idle(axi_idle),
      .offset_bg1(offset_bg1),
      .retry_offset_bg1(retry_offset_bg1),
      .offset_bg2(offset_bg2),
      .retry_offset_bg2(retry_offset_bg2),
      .harq_base(harq_base),
      .harq_stride(harq_stride),
      .harq_format(harq_format),
      .irq(irq)
  );

  int errors = 0;

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // memory
  logic [7:0] mem[logic [47:0]];
  bit fetch_fail[logic [47:0]];

  function automatic logic [7:0] mem_byte(input logic [47:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] mem_word(input logic [47:0] addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  task automatic put_word(input logic [47:0] addr, input logic [31:0] value);
    for (int b = 0; b < 4; b++) begin
      mem[addr+48'(b)] = value[b*8+:8];
    end
  endtask

  // descriptor read engine
  typedef struct {
    logic [47:0] addr;
    int due;
  } fetch_t;

  fetch_t fetch_queue[$];
  int fetch_requests;
  bit fetch_stall = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_queue.delete();
      fetch_rd.req_ready <= 1'b0;
      fetch_rd.rsp_valid <= 1'b0;
      fetch_rd.rsp_count <= '0;
      fetch_rd.rsp_last  <= 1'b0;
      fetch_rd.rsp_error <= 1'b0;
    end else begin
      bit showing;
      if (fetch_rd.req_valid && fetch_rd.req_ready) begin
        fetch_queue.push_back('{addr: fetch_rd.req_addr, due: cycle + 4 + $urandom_range(0, 24)});
        fetch_requests++;
      end
      fetch_rd.req_ready <= ($urandom_range(0, 3) != 0);
      showing = fetch_rd.rsp_valid;
      if (fetch_rd.rsp_valid && fetch_rd.rsp_ready) begin
        void'(fetch_queue.pop_front());
        showing = 1'b0;
      end
      if (!showing) begin
        if (fetch_queue.size() != 0 && fetch_queue[0].due <= cycle && !fetch_stall) begin
          logic [AXI_DATA_W-1:0] data;
          for (int b = 0; b < AXI_BYTES; b++) begin
            data[b*8+:8] = mem_byte(fetch_queue[0].addr + 48'(b));
          end
          fetch_rd.rsp_valid <= 1'b1;
          fetch_rd.rsp_data  <= data;
          fetch_rd.rsp_count <= BEAT_COUNT_W'(AXI_BYTES);
          fetch_rd.rsp_last  <= 1'b1;
          fetch_rd.rsp_error <= fetch_fail.exists(fetch_queue[0].addr);
        end else begin
          fetch_rd.rsp_valid <= 1'b0;
        end
      end
    end
  end

  // completion write engine
  typedef struct {
    logic [47:0] addr;
    logic [255:0] data;
    int due;
    bit error;
  } write_t;

  logic [47:0] write_addr_queue[$];
  logic [255:0] write_data_queue[$];
  write_t write_queue[$];
  bit cpl_fail_next;
  bit cpl_stall = 1'b0;
  bit cpl_req_open = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_addr_queue.delete();
      write_data_queue.delete();
      write_queue.delete();
      cpl_wr.req_ready  <= 1'b0;
      cpl_wr.dat_ready  <= 1'b0;
      cpl_wr.done_valid <= 1'b0;
      cpl_wr.done_error <= 1'b0;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        write_addr_queue.push_back(cpl_wr.req_addr);
      end
      if (cpl_wr.dat_valid && cpl_wr.dat_ready) begin
        write_data_queue.push_back(cpl_wr.dat_data[255:0]);
        if (!cpl_wr.dat_last || cpl_wr.dat_count != BEAT_COUNT_W'(CPL_BYTES)) begin
          fail("completion beat is not one 32-byte last beat");
        end
      end
      cpl_wr.req_ready <= ($urandom_range(0, 2) != 0) || cpl_req_open;
      cpl_wr.dat_ready <= ($urandom_range(0, 2) != 0);
      while (write_addr_queue.size() != 0 && write_data_queue.size() != 0) begin
        write_queue.push_back('{addr: write_addr_queue.pop_front(),
                              data: write_data_queue.pop_front(),
                              due: cycle + 6 + $urandom_range(0, 30), error: cpl_fail_next});
        cpl_fail_next = 1'b0;
      end
      cpl_wr.done_valid <= 1'b0;
      cpl_wr.done_error <= 1'b0;
      if (write_queue.size() != 0 && write_queue[0].due <= cycle && !cpl_stall) begin
        write_t w;
        w = write_queue.pop_front();
        if (!w.error) begin
          for (int b = 0; b < CPL_BYTES; b++) begin
            mem[w.addr+48'(b)] = w.data[b*8+:8];
          end
        end
        cpl_wr.done_valid <= 1'b1;
        cpl_wr.done_error <= w.error;
      end
    end
  end

  // pipeline: each dispatched job finishes after a delay taken from its tag,
  // or soon after its kill, and keeps its slot busy for a few cycles more
  function automatic uln_job_result_t result_of(input logic [31:0] tag);
    uln_job_result_t r;
    if (tag[F_DESC_ERROR]) begin
      r = '0;
      r.status = ST_DESC_ERROR;
      return r;
    end
    r.status = tag[F_CRC_FAIL] ? ST_TB_CRC_FAIL : ST_OK;
    r.tb_crc_ok = !tag[F_CRC_FAIL];
    r.retry_used = tag[F_RETRY];
    r.blocks = tag[15:8] + 8'd1;
    r.blocks_failed = tag[F_CRC_FAIL] ? 8'd1 : 8'd0;
    r.iter_max = {2'b00, tag[13:8]};
    r.iter_total = 32'(tag[23:8]) * 3 + 1;
    return r;
  endfunction

  bit pipe_active[MAX_JOB_SLOTS];
  int pipe_left[MAX_JOB_SLOTS];
  int busy_left[MAX_JOB_SLOTS];
  logic [31:0] pipe_tag[MAX_JOB_SLOTS];
  int dispatch_log[$];
  bit pipe_stall = 1'b0;
  bit done_hold = 1'b0;
  bit busy_off = 1'b0;
  int max_slots_used;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.ready <= 1'b0;
      done.valid <= 1'b0;
      slot_busy <= '0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        pipe_active[s] = 1'b0;
        busy_left[s]   = 0;
      end
      dispatch_log.delete();
    end else begin
      int chosen;
      logic [MAX_JOB_SLOTS-1:0] busy;
      chosen = -1;
      if (dispatch.valid && dispatch.ready) begin
        pipe_active[dispatch.slot] = 1'b1;
        pipe_tag[dispatch.slot] = dispatch.job.desc.tag;
        pipe_left[dispatch.slot] = dispatch.job.desc.tag[F_HOLD] ? 1000000
            : 6 + int'(dispatch.job.desc.tag[11:8]) * 5;
        dispatch_log.push_back(int'(dispatch.job.queue_id) * 65536 + int'(dispatch.job.seq));
        if (slot_job[dispatch.slot] != dispatch.job)
          fail("slot_job differs from the dispatched job");
        if (dispatch.job.desc.tag[26:24] != dispatch.job.queue_id
            || dispatch.job.desc.tag[23:8] != dispatch.job.seq) begin
          fail($sformatf(
               "dispatched job queue %0d seq %0d carries tag %h",
               dispatch.job.queue_id,
               dispatch.job.seq,
               dispatch.job.desc.tag
               ));
        end
      end
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (pipe_active[s]) begin
          if (kill[s] && pipe_left[s] > 20) begin
            pipe_left[s] = 20;
          end
          if (pipe_left[s] > 0) begin
            pipe_left[s]--;
          end else if (chosen < 0 && !done_hold) begin
            chosen = s;
          end
        end
      end
      done.valid <= 1'b0;
      if (chosen >= 0) begin
        done.valid  <= 1'b1;
        done.slot   <= SLOT_W'(chosen);
        done.result <= result_of(pipe_tag[chosen]);
        pipe_active[chosen] = 1'b0;
        busy_left[chosen]   = busy_off ? 0 : int'(pipe_tag[chosen][10:8]);
      end
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (!pipe_active[s] && busy_left[s] > 0 && s != chosen) begin
          busy_left[s]--;
        end
        busy[s] = pipe_active[s] || busy_left[s] > 0;
      end
      slot_busy <= busy;
      dispatch.ready <= !pipe_stall && ($urandom_range(0, 3) != 0);
    end
  end

  assign axi_idle = (fetch_queue.size() == 0) && !fetch_rd.rsp_valid && (write_queue.size() == 0)
      && (write_addr_queue.size() == 0) && (write_data_queue.size() == 0) && (slot_busy == '0);

  // slots in use never exceed JOB_SLOTS
  always @(posedge clk) begin
    if (rst_n) begin
      int used;
      used = 0;
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        if (dut.u_job_table.state[s] != 0) begin
          used++;
          if (s >= JOB_SLOTS) begin
            fail($sformatf("slot %0d used in a build with %0d slots", s, JOB_SLOTS));
          end
        end
      end
      if (used > max_slots_used) begin
        max_slots_used = used;
      end
    end
  end

  // dispatch and commit cycles of each job, by queue and sequence number
  int dispatch_at[int];
  int commit_at[int];
  bit cpl_req_waiting;

  function automatic int job_key(input int q, input int seq);
    return q * 65536 + seq;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_waiting <= 1'b0;
    end else begin
      if (dispatch.valid && dispatch.ready) begin
        dispatch_at[job_key(int'(dispatch.job.queue_id), int'(dispatch.job.seq))] = cycle;
      end
      if (cpl_wr.req_valid && !cpl_req_waiting) begin
        commit_at[job_key(int'(slot_job[cpl_wr.req_slot].queue_id),
                          int'(slot_job[cpl_wr.req_slot].seq))] = cycle;
      end
      cpl_req_waiting <= cpl_wr.req_valid && !cpl_wr.req_ready;
    end
  end

  // register access drives inputs just after the rising edge and samples
  // outputs at the falling edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int order = 0);
    bit aw_done;
    bit w_done;
    bit got;
    step();
    s_axil_awaddr = addr;
    s_axil_wdata = data;
    s_axil_wstrb = strb;
    s_axil_awvalid = (order != 2);
    s_axil_wvalid = (order != 1);
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      step();
      s_axil_awvalid = !aw_done && (order != 2 || w_done);
      s_axil_wvalid  = !w_done && (order != 1 || aw_done);
    end
    s_axil_bready = 1'b1;
    do begin
      @(negedge clk);
      got = s_axil_bvalid;
      if (got && s_axil_bresp != 2'b00) fail("write response not OKAY");
      step();
    end while (!got);
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit got;
    step();
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do begin
      @(negedge clk);
      got = s_axil_arready;
      step();
    end while (!got);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      @(negedge clk);
      got  = s_axil_rvalid;
      data = s_axil_rdata;
      if (got && s_axil_rresp != 2'b00) fail("read response not OKAY");
      step();
    end while (!got);
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value) begin
      fail($sformatf("%s (0x%04h) reads %h, expected %h", name, addr, data, value));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // rings
  logic [47:0] ring_base[NUM_QUEUES];
  int ring_size[NUM_QUEUES];
  int ring_prod[NUM_QUEUES];
  int ring_seq[NUM_QUEUES];
  logic [47:0] cpl_base;
  int cpl_size;
  int cpl_seen;
  expect_t expected[$];
  int records = 0;

  task automatic ring_setup(input int q, input logic [47:0] base, input int size);
    ring_base[q] = base;
    ring_size[q] = size;
    ring_prod[q] = 0;
    ring_seq[q]  = 0;
    reg_write(RING + 16'(q * 32) + R_CTRL, 0);
    reg_write(RING + 16'(q * 32) + R_BASE_LO, base[31:0]);
    reg_write(RING + 16'(q * 32) + R_BASE_HI, {16'h0, base[47:32]});
    reg_write(RING + 16'(q * 32) + R_SIZE, size);
    reg_write(RING + 16'(q * 32) + R_CTRL, 1);
  endtask

  function automatic logic [31:0] make_tag(input int q, input int seq, input logic [7:0] flags);
    return 32'hA000_0000 + 32'(q) * 32'h0100_0000 + 32'(seq) * 32'h100 + 32'(flags);
  endfunction

  // write descriptors and advance PROD once. HARQ jobs pass their word 0 and process number, and
  // the other words are filler that the front end does not read.
  task automatic post(input int q, input int count, input logic [7:0] flags = 8'h00,
                      input kind_e kind = K_NORMAL, input logic [31:0] word0 = DESC_DECODE,
                      input int pid = -1);
    for (int i = 0; i < count; i++) begin
      logic [47:0] addr;
      logic [31:0] tag;
      addr = ring_base[q] + 48'(ring_prod[q] * 64);
      tag  = make_tag(q, ring_seq[q], flags);
      put_word(addr, word0);
      put_word(addr + 4, tag);
      for (int w = 2; w < 16; w++) begin
        put_word(addr + 48'(w * 4), 32'(q * 1000 + i * 16 + w));
      end
      if (pid >= 0) put_word(addr + 20, 32'(pid) << 16);
      expected.push_back('{queue_id: q, index: ring_prod[q], seq: ring_seq[q], tag: tag,
                         kind: kind, harq: (word0 & DESC_HARQ) != 0, seen: 1'b0});
      ring_prod[q] = (ring_prod[q] + 1) % ring_size[q];
      ring_seq[q]  = (ring_seq[q] + 1) % 65536;
    end
    reg_write(RING + 16'(q * 32) + R_PROD, ring_prod[q]);
  endtask

  function automatic int find_expected(input int q, input int seq);
    foreach (expected[i]) begin
      if (expected[i].queue_id == q && expected[i].seq == seq && !expected[i].seen) return i;
    end
    return -1;
  endfunction

  function automatic void set_kind(input int q, input int seq, input kind_e kind);
    int i;
    i = find_expected(q, seq);
    if (i >= 0) expected[i].kind = kind;
  endfunction

  // check one record against what was posted
  task automatic check_record(input int position);
    logic [47:0] addr;
    logic [31:0] w[8];
    int q;
    int seq;
    int i;
    uln_job_result_t r;
    addr = cpl_base + 48'(position * 32);
    for (int k = 0; k < 8; k++) begin
      w[k] = mem_word(addr + 48'(k * 4));
    end
    q   = int'(w[1][2:0]);
    seq = int'(w[2][15:0]);
    i   = find_expected(q, seq);
    records++;
    if (i < 0) begin
      fail($sformatf("record at %0d for queue %0d seq %0d was not expected", position, q, seq));
      return;
    end
    expected[i].seen = 1'b1;
    r = result_of(expected[i].tag);
    if (w[0] != expected[i].tag)
      fail($sformatf("record tag %h, expected %h", w[0], expected[i].tag));
    if (int'(w[1][31:16]) != expected[i].index) begin
      fail($sformatf("record ring index %0d, expected %0d", w[1][31:16], expected[i].index));
    end
    if (w[5] == 0 || w[5] > 100000) fail($sformatf("record cycles %0d out of range", w[5]));
    if (w[6] != 0 || w[7] != 0 || w[1][7:3] != 0) fail("record reserved bits set");
    case (expected[i].kind)
      K_HARQ_INVALID: begin
        if (w[1][15:8] != ST_HARQ_INVALID || w[2][31:16] != 0 || w[3] != 32'h2 || w[4] != 0) begin
          fail($sformatf(
               "HARQ invalid record of queue %0d seq %0d: %h %h %h %h",
               q,
               seq,
               w[1],
               w[2],
               w[3],
               w[4]
               ));
        end
      end
      K_NORMAL: begin
        if (w[1][15:8] != r.status || w[2][23:16] != r.blocks || w[2][31:24] != r.blocks_failed
            || w[3] != {16'h0, r.iter_max, 5'h0, r.retry_used, 1'b0, r.tb_crc_ok}
            || w[4] != r.iter_total) begin
          fail($sformatf("record of queue %0d seq %0d: %h %h %h %h", q, seq, w[1], w[2], w[3], w[4]
               ));
        end
      end
      K_ABORT_UNFETCHED: begin
        if (w[1][15:8] != ST_ABORTED || w[2][31:16] != 0 || w[3] != {30'h0, expected[i].harq, 1'b0}
            || w[4] != 0) begin
          fail($sformatf("unfetched abort of queue %0d seq %0d: %h %h %h", q, seq, w[1], w[2], w[3]
               ));
        end
      end
      default: begin
        if (w[1][15:8] != (expected[i].kind == K_KILL_BUS ? ST_BUS_ERROR : ST_ABORTED)
            || w[2][23:16] != r.blocks || w[2][31:24] != 0
            || w[3] != {30'h0, expected[i].harq, 1'b0}
            || w[4] != 0) begin
          fail($sformatf(
               "killed job of queue %0d seq %0d: %h %h %h %h", q, seq, w[1], w[2], w[3], w[4]));
        end
      end
    endcase
  endtask

  // read new records, consume them, and stop once every posted job has one
  task automatic drain(input int limit = 20000);
    int start;
    logic [31:0] prod;
    bit outstanding;
    start = cycle;
    do begin
      reg_read(CPL_PROD, prod);
      while (cpl_seen != int'(prod)) begin
        check_record(cpl_seen);
        cpl_seen = (cpl_seen + 1) % cpl_size;
      end
      reg_write(CPL_CONS, cpl_seen);
      outstanding = 1'b0;
      foreach (expected[i]) begin
        if (!expected[i].seen) outstanding = 1'b1;
      end
      if (cycle - start > limit) begin
        fail("records missing after the drain limit");
        foreach (expected[i]) begin
          if (!expected[i].seen)
            $display("  missing queue %0d seq %0d", expected[i].queue_id, expected[i].seq);
        end
        outstanding = 1'b0;
      end
    end while (outstanding);
    expected.delete();
  endtask

  task automatic cpl_setup(input logic [47:0] base, input int size);
    cpl_base = base;
    cpl_size = size;
    reg_write(CPL_BASE_LO, base[31:0]);
    reg_write(CPL_BASE_HI, {16'h0, base[47:32]});
    reg_write(CPL_SIZE, size);
    reg_write(CPL_CTRL, 1);
  endtask

  // expected fetch order by the arbitration rule, with pointer and used
  // carried over from one call to the next
  function automatic void arbitration_order(input logic [7:0] strict, input logic [7:0] weight[8],
                                            input int count[8], ref int order[$], ref int pointer,
                                            ref int used);
    int left  [8];
    int total;
    total = 0;
    for (int q = 0; q < 8; q++) begin
      left[q] = count[q];
      total += count[q];
    end
    order.delete();
    for (int n = 0; n < total; n++) begin
      int pick;
      pick = -1;
      for (int q = 0; q < 8 && pick < 0; q++) begin
        if (strict[q] && left[q] > 0) pick = q;
      end
      if (pick < 0) begin
        int limit;
        limit = (weight[pointer] == 0) ? 1 : int'(weight[pointer]);
        if (left[pointer] > 0 && !strict[pointer] && used < limit) begin
          pick = pointer;
          used++;
        end else begin
          for (int k = 1; k <= 8 && pick < 0; k++) begin
            int q;
            q = (pointer + k) % 8;
            if (left[q] > 0 && !strict[q]) pick = q;
          end
          pointer = pick;
          used = 1;
        end
      end
      left[pick]--;
      order.push_back(pick);
    end
  endfunction

  task automatic check_order(input int order[$], input string name);
    if (dispatch_log.size() != order.size()) begin
      fail($sformatf("%s: %0d dispatched, %0d posted", name, dispatch_log.size(), order.size()));
    end
    foreach (order[i]) begin
      if (i < dispatch_log.size() && dispatch_log[i] / 65536 != order[i]) begin
        fail($sformatf(
             "%s: dispatch %0d from queue %0d, expected queue %0d",
             name,
             i,
             dispatch_log[i] / 65536,
             order[i]
             ));
      end
    end
  endtask

  function automatic int slot_of(input int q, input int seq);
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      if (pipe_active[s] && int'(pipe_tag[s][26:24]) == q && int'(pipe_tag[s][23:8]) == seq)
        return s;
    end
    return -1;
  endfunction

  task automatic post_harq(input int q, input int pid, input bit first,
                           input logic [7:0] flags = 8'h00, input kind_e kind = K_NORMAL);
    post(q, 1, flags, kind, DESC_DECODE | DESC_HARQ | (first ? DESC_HARQ_FIRST : 32'h0), pid);
  endtask

  // a job posted with F_HOLD runs until it is killed or finished here
  task automatic finish_job(input int q, input int seq);
    int s;
    s = slot_of(q, seq);
    if (s < 0) fail($sformatf("job of queue %0d seq %0d not in the pipeline", q, seq));
    else pipe_left[s] = 0;
  endtask

  function automatic bit was_dispatched(input int q, input int seq);
    return dispatch_at.exists(job_key(q, seq));
  endfunction

  task automatic expect_dispatched_after(input int q_first, input int seq_first, input int q_second,
                                         input int seq_second, input string name);
    int first_key;
    int second_key;
    first_key  = job_key(q_first, seq_first);
    second_key = job_key(q_second, seq_second);
    if (!commit_at.exists(first_key) || !dispatch_at.exists(second_key)) begin
      fail($sformatf("%s: commit or dispatch missing", name));
    end else if (dispatch_at[second_key] <= commit_at[first_key]) begin
      fail($sformatf(
           "%s: dispatched at %0d, the holder committed at %0d",
           name,
           dispatch_at[second_key],
           commit_at[first_key]
           ));
    end
  endtask

  // HARQ_INV_STATUS and the set of valid HARQ_INV_ENTRY registers
  task automatic expect_table(input int pids[$], input string name);
    logic [31:0] data;
    int found[$];
    reg_read(HARQ_INV_STATUS, data);
    if (data != {23'h0, pids.size() == HARQ_ENTRIES, 4'h0, 4'(pids.size())}) begin
      fail($sformatf("%s: HARQ_INV_STATUS %h with %0d entries expected", name, data, pids.size()));
    end
    for (int i = 0; i < HARQ_ENTRIES; i++) begin
      reg_read(HARQ_INV_ENTRY + 16'(4 * i), data);
      if (data[31] && data[30:16] == 0) found.push_back(int'(data[15:0]));
      else if (data != 0) fail($sformatf("%s: HARQ_INV_ENTRY %0d reads %h", name, i, data));
    end
    found.sort();
    pids.sort();
    if (found.size() != pids.size()) begin
      fail($sformatf("%s: %0d valid entries, expected %0d", name, found.size(), pids.size()));
    end else begin
      foreach (pids[i]) begin
        if (found[i] != pids[i])
          fail($sformatf("%s: entry %0d, expected %0d", name, found[i], pids[i]));
      end
    end
  endtask

  task automatic abort(input int q, input int seq, input logic [1:0] outcome, input string name);
    logic [31:0] data;
    reg_write(ABORT, 32'(seq) * 32'h1_0000 + 32'(q));
    reg_read(ABORT_STATUS, data);
    if (data !== {30'h0, outcome}) begin
      fail($sformatf("%s: ABORT_STATUS %0d, expected %0d", name, data, outcome));
    end
  endtask

  task automatic reset_block(input int cycles);
    step();
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || irq) begin
        fail("register slave active during reset");
      end
      step();
    end
  endtask

  // AR is offered in the first cycle with rst_n high
  task automatic first_read_after_reset();
    bit got;
    logic [31:0] data;
    rst_n = 1'b1;
    s_axil_araddr = VERSION;
    s_axil_arvalid = 1'b1;
    @(negedge clk);
    if (!s_axil_arready) fail("AR not ready in the first cycle after reset");
    step();
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      @(negedge clk);
      got  = s_axil_rvalid;
      data = s_axil_rdata;
      step();
    end while (!got);
    s_axil_rready = 1'b0;
    if (data != 32'h0001_0000) fail($sformatf("VERSION after reset reads %h", data));
  endtask

  task automatic check_reset_values();
    expect_reg(VERSION, 32'h0001_0000, "VERSION");
    expect_reg(CAPABILITY, 32'(384) | (32'(15) << 12) | (32'(JOB_SLOTS) << 16) | (32'(1) << 20),
               "CAPABILITY");
    expect_reg(CONTROL, 0, "CONTROL");
    expect_reg(STATUS, 1, "STATUS");
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR");
    expect_reg(ARB_MODE, 0, "ARB_MODE");
    expect_reg(ARB_WEIGHT_LO, 32'h0101_0101, "ARB_WEIGHT_LO");
    expect_reg(ARB_WEIGHT_HI, 32'h0101_0101, "ARB_WEIGHT_HI");
    expect_reg(OFFSET_BG1, 32'h0000_0302, "OFFSET_BG1");
    expect_reg(OFFSET_BG2, 32'h0000_0203, "OFFSET_BG2");
    expect_reg(ABORT, 0, "ABORT");
    expect_reg(ABORT_STATUS, 0, "ABORT_STATUS");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(COAL_COUNT, 1, "COAL_COUNT");
    expect_reg(COAL_TIMER, 0, "COAL_TIMER");
    expect_reg(IRQ_PENDING, 0, "IRQ_PENDING");
    expect_reg(HARQ_BASE_LO, 0, "HARQ_BASE_LO");
    expect_reg(HARQ_BASE_HI, 0, "HARQ_BASE_HI");
    expect_reg(HARQ_STRIDE, 0, "HARQ_STRIDE");
    expect_reg(HARQ_INV_STATUS, 0, "HARQ_INV_STATUS");
    expect_reg(HARQ_INV_CLEAR, 0, "HARQ_INV_CLEAR");
    for (int i = 0; i < 8; i++) expect_reg(HARQ_INV_ENTRY + 16'(4 * i), 0, "HARQ_INV_ENTRY");
    for (int i = 0; i < 4; i++) expect_reg(PENDING_ABORT + 16'(4 * i), 0, "PENDING_ABORT");
    for (int q = 0; q < 8; q++) begin
      for (int r = 0; r < 8; r++) begin
        expect_reg(RING + 16'(q * 32 + r * 4), 0, $sformatf("RING %0d register %0d", q, r));
      end
    end
    for (int r = 0; r < 6; r++) expect_reg(CPL_BASE_LO + 16'(r * 4), 0, "CPL register");
    expect_reg(16'h0300, 0, "undefined offset");
    if (offset_bg1 != 2 || retry_offset_bg1 != 3 || offset_bg2 != 3 || retry_offset_bg2 != 2) begin
      fail("offset outputs differ from reset values");
    end
  endtask

  // a read that arrives with a write must return the written value
  task automatic write_and_read(input logic [15:0] addr, input logic [31:0] value);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    logic [31:0] data;
    step();
    s_axil_awaddr = addr;
    s_axil_wdata = value;
    s_axil_wstrb = 4'hF;
    s_axil_araddr = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    {aw_done, w_done, ar_done, b_done, r_done} = '0;
    while (!(b_done && r_done)) begin
      @(negedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (s_axil_arvalid && s_axil_arready) ar_done = 1'b1;
      if (s_axil_bvalid) b_done = 1'b1;
      if (s_axil_rvalid) begin
        r_done = 1'b1;
        data   = s_axil_rdata;
      end
      step();
      s_axil_awvalid = !aw_done;
      s_axil_wvalid  = !w_done;
      s_axil_arvalid = !ar_done;
      s_axil_bready  = !b_done;
      s_axil_rready  = !r_done;
    end
    if (data != value)
      fail($sformatf("read in the write's cycle returns %h, expected %h", data, value));
  endtask

  // cycles at which both sides of a meeting reach the HARQ lock and the interrupt unit
  int meet_pid = -1;
  int meet_slot = -1;
  int clear_at;
  int lock_commit_at;
  int appear_at;
  int vanish_at;
  bit pid_present;
  int ack_at;
  int record_at;
  int completion_at;
  bit completion_seen;
  int release_at;
  int release_delay;
  int entry_delay;
  int clear_delay;
  int coal_count_value;
  int coal_timer_value;
  int timer_delay;

  always @(posedge clk) begin
    if (rst_n) begin
      bit present;
      present = 1'b0;
      for (int i = 0; i < HARQ_ENTRIES; i++) begin
        if (dut.u_harq_lock.entry_valid[i] && int'(dut.u_harq_lock.entry_pid[i]) == meet_pid)
          present = 1'b1;
      end
      if (dut.u_harq_lock.clear_valid && int'(dut.u_harq_lock.clear_pid) == meet_pid)
        clear_at = cycle;
      if (dut.u_harq_lock.commit_valid && int'(dut.u_harq_lock.commit_slot) == meet_slot)
        lock_commit_at = cycle;
      if (present && !pid_present) appear_at = cycle;
      if (!present && pid_present) vanish_at = cycle;
      pid_present = present;
      if (dut.u_irq_coalesce.completion_clear) ack_at = cycle;
      if (dut.u_irq_coalesce.record_written) record_at = cycle;
      if (dut.u_irq_coalesce.irq_status[0] && !completion_seen) completion_at = cycle;
      completion_seen = dut.u_irq_coalesce.irq_status[0];
    end
  end

  // start a register write after clear_wait steps and let held job ends, record responses and
  // descriptor responses go after release_wait steps, from one common cycle
  task automatic place_write_and_release(input int clear_wait, input int release_wait,
                                         input logic [15:0] addr, input logic [31:0] value);
    clear_at = -1;
    lock_commit_at = -1;
    ack_at = -1;
    record_at = -1;
    step();
    fork
      if (clear_wait >= 0) begin
        repeat (clear_wait) step();
        reg_write(addr, value);
      end
      begin
        repeat (release_wait) step();
        release_at  = cycle;
        done_hold   = 1'b0;
        cpl_stall   = 1'b0;
        fetch_stall = 1'b0;
      end
    join
  endtask

  // a first transmission on pid, dispatched and running until killed
  task automatic harq_kill_held(input int pid, output int seq);
    seq = ring_seq[0];
    post_harq(0, pid, 1'b1, 8'h04, K_KILL_ABORT);
    wait_cycles(150);
    meet_slot = slot_of(0, seq);
    if (meet_slot < 0) fail($sformatf("HARQ job on process %0d not dispatched", pid));
  endtask

  task automatic harq_abort_held(input int seq);
    done_hold = 1'b1;
    cpl_req_open = 1'b1;
    lock_commit_at = -1;
    abort(0, seq, ABORT_KILLED, "abort of the HARQ holder");
    wait_cycles(100);
    if (lock_commit_at >= 0) fail("killed holder committed while its end was held back");
  endtask

  // the delays from the lock's inputs to the table, taken from a kill and a clear that meet nothing
  task automatic calibrate_harq_lock(input int pid);
    int seq;
    meet_pid = pid;
    harq_kill_held(pid, seq);
    post_harq(1, pid, 1'b0, 8'h00, K_HARQ_INVALID);
    wait_cycles(100);
    harq_abort_held(seq);
    appear_at = -1;
    place_write_and_release(-1, 20, HARQ_INV_CLEAR, 0);
    wait_cycles(150);
    drain();
    cpl_req_open = 1'b0;
    expect_table('{pid}, "after a kill that meets no clear");
    entry_delay = appear_at - lock_commit_at;
    release_delay = lock_commit_at - release_at;
    vanish_at = -1;
    reg_write(HARQ_INV_CLEAR, pid);
    expect_table('{}, "after a clear that meets no kill");
    clear_delay = vanish_at - clear_at;
    if (lock_commit_at < 0 || appear_at < 0 || clear_at < 0 || vanish_at < 0) begin
      fail("kill or clear of the calibration not seen at the HARQ lock");
    end
    $display(
        "commit %0d cycles after the release, table update %0d after the commit and %0d after the clear",
        release_delay, entry_delay, clear_delay);
  endtask

  // A combining job waits on the killed holder's process while the clear and the kill's table
  // update are placed placed cycles apart (clear minus entry, as they would land without
  // arbitration). The front end may move the commit, so the outcome follows the order in which
  // they land: the process stays unless the clear lands after the entry, and then the waiting job
  // may go either way.
  task automatic harq_meet_trial(input bit entered, input int pid, input int clear_wait,
                                 output int placed);
    int holder;
    int waiter;
    int landed;
    if (entered) begin
      harq_kill_held(pid, holder);
      abort(0, holder, ABORT_KILLED, "abort entering the process");
      drain();
      expect_table('{pid}, "process entered before the meeting");
    end
    harq_kill_held(pid, holder);
    waiter = ring_seq[1];
    post_harq(1, pid, 1'b0, 8'h00, K_HARQ_INVALID);
    wait_cycles(100);
    if (was_dispatched(1, waiter)) fail("combining job dispatched while its process is held");
    harq_abort_held(holder);
    place_write_and_release(clear_wait, 20, HARQ_INV_CLEAR, pid);
    wait_cycles(150);
    cpl_req_open = 1'b0;
    if (clear_at < 0 || lock_commit_at < 0) begin
      fail("clear or commit not seen at the HARQ lock");
      placed = 1000;
      landed = 1000;
    end else begin
      placed = (clear_at + clear_delay) - (release_at + release_delay + entry_delay);
      landed = (clear_at + clear_delay) - (lock_commit_at + entry_delay);
    end
    $display("process %0d %s: clear placed %0d and landed %0d cycles after the entry", pid,
             entered ? "in the table" : "not in the table", placed, landed);
    if (landed <= 0) begin
      if (was_dispatched(1, waiter)) fail("combining job dispatched after the meeting");
    end else if (was_dispatched(1, waiter)) begin
      set_kind(1, waiter, K_NORMAL);
    end
    drain();
    if (landed <= 0) expect_table('{pid}, $sformatf("clear placed %0d cycles after", placed));
    else expect_table('{}, $sformatf("clear placed %0d cycles after", placed));
    if (landed <= 0) reg_write(HARQ_INV_CLEAR, pid);
  endtask

  task automatic test_harq_clear_meet();
    int meeting;
    int wait_for[int];
    int pid;
    cpl_setup(48'h00AB_0000_1000, 16);
    cpl_seen = 0;
    for (int q = 0; q < 3; q++) ring_setup(q, 48'h0012_0000_0000 + 48'(q) * 48'h1_0000, 8);
    reg_write(CONTROL, 1);
    calibrate_harq_lock(40);
    pid = 40;
    for (int entered = 0; entered < 2; entered++) begin
      harq_meet_trial(entered[0], pid, 20, meeting);
      if (meeting == 1000) return;
      for (int target = -3; target <= 4; target++) begin
        harq_meet_trial(entered[0], pid, 20 + target - meeting, wait_for[target]);
        if (wait_for[target] != target) begin
          fail($sformatf(
               "clear placed %0d cycles from the entry, %0d intended", wait_for[target], target));
        end
      end
    end
  endtask

  // an acknowledgement of IRQ_STATUS.COMPLETION meets the write response of a record; meeting is
  // the acknowledgement's cycle minus the record's at the interrupt unit
  task automatic irq_meet_trial(input int clear_wait, output int meeting);
    reg_write(IRQ_STATUS, 1);
    completion_at = -1;
    post(2, 1, 8'h00);
    drain();
    if (coal_timer_value != 0) wait_cycles(coal_timer_value + 20);
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS before the meeting");
    expect_reg(IRQ_PENDING, 1, "IRQ_PENDING before the meeting");
    timer_delay = completion_at - record_at;
    cpl_stall   = 1'b1;
    post(2, 1, 8'h00);
    wait_cycles(200);
    expect_reg(CPL_PROD, cpl_seen, "CPL_PROD while the record's response is held");
    place_write_and_release(clear_wait, 20, IRQ_STATUS, 1);
    wait_cycles(10);
    if (ack_at < 0 || record_at < 0) begin
      fail("acknowledgement or record not seen at the interrupt unit");
      meeting = 1000;
      return;
    end
    meeting = ack_at - record_at;
    $display("COAL_COUNT %0d COAL_TIMER %0d: acknowledgement %0d cycles after the record",
             coal_count_value, coal_timer_value, meeting);
    if (coal_timer_value != 0) begin
      completion_at = -1;
      wait_cycles(coal_timer_value * 3);
      if (meeting <= 0 && completion_at - record_at != timer_delay) begin
        fail($sformatf(
             "COMPLETION set %0d cycles after the record counted after the acknowledgement, %0d expected",
             completion_at < 0 ? -1 : completion_at - record_at,
             timer_delay
             ));
      end
      if (meeting > 0 && completion_at >= 0) fail("COMPLETION set with nothing pending");
    end else begin
      wait_cycles(20);
    end
    expect_reg(IRQ_PENDING, meeting <= 0 ? 1 : 0, $sformatf(
               "IRQ_PENDING, acknowledgement %0d cycles after", meeting));
    expect_reg(IRQ_STATUS, meeting <= 0 ? 1 : 0, $sformatf(
               "IRQ_STATUS, acknowledgement %0d cycles after", meeting));
    if (irq !== (meeting <= 0))
      fail($sformatf("irq %b, acknowledgement %0d cycles after", irq, meeting));
    drain();
  endtask

  task automatic test_irq_ack_meet();
    int meeting;
    int placed;
    cpl_setup(48'h00AB_0000_1000, 16);
    cpl_seen = 0;
    ring_setup(2, 48'h0013_0000_0000, 8);
    reg_write(CONTROL, 1);
    reg_write(IRQ_ENABLE, 1);
    for (int variant = 0; variant < 2; variant++) begin
      coal_count_value = variant == 0 ? 1 : 0;
      coal_timer_value = variant == 0 ? 0 : 60;
      reg_write(COAL_COUNT, coal_count_value);
      reg_write(COAL_TIMER, coal_timer_value);
      irq_meet_trial(20, meeting);
      if (meeting == 1000) return;
      for (int target = -2; target <= 2; target++) begin
        irq_meet_trial(20 + target - meeting, placed);
        if (placed != target) begin
          fail($sformatf(
               "acknowledgement placed %0d cycles from the record, %0d intended", placed, target));
        end
      end
    end
  endtask

  task automatic restart_front_end();
    reset_block(3);
    expected.delete();
    dispatch_at.delete();
    commit_at.delete();
    fetch_fail.delete();
    first_read_after_reset();
    cpl_setup(48'h00AB_0000_1000, 16);
    cpl_seen = 0;
    for (int q = 0; q < 2; q++) ring_setup(q, 48'h0014_0000_0000 + 48'(q) * 48'h1_0000, 8);
    reg_write(IRQ_ENABLE, 2);
    reg_write(CONTROL, 1);
  endtask

  // the bit a sweep clears, with its event and the landing of the write, all taken at the ports
  // of the unit that holds the bit
  typedef enum int {
    W_NONE,
    W_CPL_ERROR,
    W_FETCH_ERROR,
    W_HARQ_FULL_ERROR,
    W_HARQ_FULL_IRQ
  } watch_e;

  watch_e watch = W_NONE;
  bit watch_last;
  int watch_event_at;
  int watch_clear_at;
  int watch_rise_at;
  int watch_fall_at;

  function automatic bit watch_value(input watch_e kind);
    case (kind)
      W_CPL_ERROR: return dut.u_completion.cpl_write_error;
      W_FETCH_ERROR: return dut.u_ring_fetch.fetch_error[1];
      W_HARQ_FULL_ERROR: return dut.u_harq_lock.full_error;
      W_HARQ_FULL_IRQ: return dut.u_irq_coalesce.irq_status[2];
      default: return 1'b0;
    endcase
  endfunction

  task automatic arm_watch(input watch_e kind);
    watch = kind;
    watch_last = watch_value(kind);
    watch_event_at = -1;
    watch_clear_at = -1;
    watch_rise_at = -1;
    watch_fall_at = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n && watch != W_NONE) begin
      bit value;
      bit event_now;
      bit clear_now;
      value = watch_value(watch);
      case (watch)
        W_CPL_ERROR: begin
          event_now = cpl_wr.done_valid && cpl_wr.done_error;
          clear_now = dut.u_completion.cpl_error_clear;
        end
        W_FETCH_ERROR: begin
          event_now = fetch_rd.rsp_valid && fetch_rd.rsp_ready && fetch_rd.rsp_error;
          clear_now = dut.u_ring_fetch.fetch_error_clear[1];
        end
        W_HARQ_FULL_ERROR: begin
          event_now = 1'b0;
          clear_now = dut.u_harq_lock.full_error_clear;
        end
        default: begin
          event_now = 1'b0;
          clear_now = dut.u_irq_coalesce.harq_full_clear;
        end
      endcase
      if (event_now && watch_event_at < 0) watch_event_at = cycle;
      if (clear_now && watch_clear_at < 0) watch_clear_at = cycle;
      if (value && !watch_last && watch_rise_at < 0) watch_rise_at = cycle;
      if (!value && watch_last && watch_fall_at < 0) watch_fall_at = cycle;
      watch_last = value;
    end
  end

  // A write of 1 to an error bit is swept in single steps over the response that sets it. The
  // first step puts the write far after the response and measures how long the event and the
  // write take to show at the bit. A write that lands in or before the cycle in which the bit is
  // set must leave it set to the end of the step. A later one must find the bit set from the
  // event on and clear it exactly as it lands, and nothing else may clear it.
  task automatic error_clear_trial(input string name, input watch_e kind,
                                   input logic [15:0] status_addr, input logic [31:0] status_bit,
                                   input logic [15:0] clear_addr, input logic [31:0] clear_value,
                                   input int clear_wait, input int set_delay,
                                   input int fall_delay, output int meeting);
    bit fetch_error;
    bit expect_set;
    int set_at;
    int landed;
    logic [31:0] value;
    fetch_error = kind == W_FETCH_ERROR;
    restart_front_end();
    if (fetch_error) begin
      fetch_stall = 1'b1;
      fetch_fail[ring_base[1]] = 1'b1;
    end else begin
      cpl_stall = 1'b1;
      cpl_fail_next = 1'b1;
    end
    post(1, 1, 8'h00);
    wait_cycles(150);
    if (irq) fail($sformatf("%s: irq high before the error response", name));
    arm_watch(kind);

    // the ring fetches the descriptor again once the bit is cleared, and must then succeed
    fork
      begin
        wait (watch_event_at >= 0);
        fetch_fail.delete();
      end
    join_none
    place_write_and_release(clear_wait, 20, clear_addr, clear_value);
    wait_cycles(20);
    reg_read(status_addr, value);
    watch = W_NONE;
    meeting = 1000;
    if (watch_event_at < 0 || watch_clear_at < 0 || watch_rise_at < 0) begin
      fail($sformatf("%s: event %0d, clear %0d or rise %0d not seen", name, watch_event_at,
                     watch_clear_at, watch_rise_at));
      return;
    end
    if (set_delay < 0) return;
    set_at = watch_event_at + set_delay - 1;
    landed = watch_clear_at + fall_delay - 1;
    meeting = landed - set_at;
    expect_set = meeting <= 0;
    if (watch_rise_at != set_at + 1) begin
      fail($sformatf("%s: bit rose %0d cycles after its event, %0d expected", name,
                     watch_rise_at - watch_event_at, set_delay));
    end
    if (expect_set && watch_fall_at >= 0) begin
      fail($sformatf("%s: write landing %0d cycles after the set, bit dropped %0d cycles after it",
                     name, meeting, watch_fall_at - set_at));
    end
    if (!expect_set && watch_fall_at != landed + 1) begin
      fail($sformatf("%s: write landing %0d cycles after the set, bit dropped at %0d, %0d expected",
                     name, meeting, watch_fall_at - set_at, meeting + 1));
    end
    if (((value & status_bit) != 0) != expect_set) begin
      fail($sformatf("%s: register reads %h with the write landing %0d cycles after the set",
                     name, value, meeting));
    end
    if (irq !== expect_set)
      fail($sformatf("%s: irq %b with the write landing %0d cycles after the set", name, irq,
                     meeting));
  endtask

  task automatic error_clear_sweep(input string name, input watch_e kind,
                                   input logic [15:0] status_addr, input logic [31:0] status_bit,
                                   input logic [15:0] clear_addr, input logic [31:0] clear_value);
    int set_delay;
    int fall_delay;
    int meeting;
    int kept = 0;
    int cleared = 0;
    bit placed[int];
    error_clear_trial(name, kind, status_addr, status_bit, clear_addr, clear_value, 60, -1, -1,
                      meeting);
    if (watch_fall_at < 0) begin
      fail($sformatf("%s: a write long after the event did not clear the bit", name));
      return;
    end
    set_delay = watch_rise_at - watch_event_at;
    fall_delay = watch_fall_at - watch_clear_at;
    $display("%s: bit set %0d cycles after its event and cleared %0d after the write", name,
             set_delay, fall_delay);
    for (int clear_wait = 10; clear_wait <= 32; clear_wait++) begin
      error_clear_trial(name, kind, status_addr, status_bit, clear_addr, clear_value, clear_wait,
                        set_delay, fall_delay, meeting);
      if (meeting == 1000) break;
      placed[meeting] = 1'b1;
      if (meeting <= 0) kept++;
      else cleared++;
    end
    $display("%s: bit kept in %0d steps, cleared after the event in %0d", name, kept, cleared);
    for (int target = -2; target <= 2; target++) begin
      if (!placed.exists(target))
        fail($sformatf("%s: no write landed %0d cycles after the set", name, target));
    end
    fetch_stall = 1'b0;
    cpl_stall   = 1'b0;
    expected.delete();
  endtask

  task automatic test_error_clear_meet();
    error_clear_sweep("GLOBAL_ERROR completion write error", W_CPL_ERROR, GLOBAL_ERROR, 1,
                      GLOBAL_ERROR, 1);
    error_clear_sweep("ring STATUS FETCH_ERROR", W_FETCH_ERROR, RING + 16'h20 + R_STATUS, 1,
                      RING + 16'h20 + R_STATUS, 1);
    error_clear_sweep("GLOBAL_ERROR queue fetch error", W_FETCH_ERROR, GLOBAL_ERROR, 32'h200,
                      GLOBAL_ERROR, 32'h200);
  endtask

  // An abort is swept in single steps over the end and the commit of its job. Killed must give a
  // record with status aborted, refused the job's own result, and never two records.
  task automatic test_abort_commit_meet();
    int seq;
    int outcome_count[4];
    logic [31:0] value;
    restart_front_end();
    reg_write(IRQ_ENABLE, 0);
    for (int abort_wait = 0; abort_wait <= 40; abort_wait++) begin
      seq = ring_seq[0];
      post(0, 1, 8'h04);
      wait_cycles(100);
      if (!was_dispatched(0, seq)) fail("job for the abort not dispatched");
      done_hold = 1'b1;
      cpl_req_open = 1'b1;
      finish_job(0, seq);
      wait_cycles(10);
      place_write_and_release(abort_wait, 20, ABORT, 32'(seq) * 32'h1_0000);
      reg_read(ABORT_STATUS, value);
      if (value[31:2] != 0) fail($sformatf("ABORT_STATUS reads %h", value));
      outcome_count[value[1:0]]++;
      if (value[1:0] == ABORT_KILLED) set_kind(0, seq, K_KILL_ABORT);
      else if (value[1:0] != ABORT_REFUSED)
        fail($sformatf("abort at step %0d answered %0d", abort_wait, value[1:0]));
      drain();
      cpl_req_open = 1'b0;
    end
    $display("abort over the commit: %0d killed, %0d refused", outcome_count[ABORT_KILLED],
             outcome_count[ABORT_REFUSED]);
    if (outcome_count[ABORT_KILLED] == 0 || outcome_count[ABORT_REFUSED] == 0)
      fail("the aborts did not straddle the commit");
  endtask

  // an abort and the copy of its job's descriptor into a slot, at the job table
  int meet_seq = -1;
  int abort_table_at;
  int copy_at;

  always @(posedge clk) begin
    if (rst_n && meet_seq >= 0) begin
      if (dut.u_job_table.abort_valid && dut.u_job_table.abort_queue == 0
          && int'(dut.u_job_table.abort_seq) == meet_seq && abort_table_at < 0)
        abort_table_at = cycle;
      if (dut.u_job_table.copy_valid && dut.u_job_table.copy_job.queue_id == 0
          && int'(dut.u_job_table.copy_job.seq) == meet_seq && copy_at < 0)
        copy_at = cycle;
    end
  end

  // The descriptor read of a held job is released at a fixed step and the abort is placed
  // around the cycle in which the copy lands when nothing meets it. The front end may move the
  // copy, so the outcome follows the order in which the two land at the table. An abort landing
  // three or more cycles before the copy is decided before it and must be pending, one landing
  // after the copy's cycle must kill the slot, and the others may give either. None may be
  // refused, and the job must complete once as aborted, without dispatch when pending, leaving
  // no pending-abort entry behind.
  task automatic abort_copy_trial(input int abort_wait, input int copy_delay, output int placed,
                                  output int landed, output logic [1:0] outcome);
    int seq;
    logic [31:0] value;
    seq = ring_seq[0];
    meet_seq = seq;
    abort_table_at = -1;
    copy_at = -1;
    fetch_stall = 1'b1;
    post(0, 1, 8'h04);
    wait_cycles(100);
    if (copy_at >= 0) fail("descriptor copied while its read was held");
    place_write_and_release(abort_wait, 20, ABORT, 32'(seq) * 32'h1_0000);
    reg_read(ABORT_STATUS, value);
    outcome = value[1:0];
    wait_cycles(60);
    placed = 1000;
    landed = 1000;
    if (abort_table_at < 0 || copy_at < 0) begin
      fail($sformatf("abort %0d or copy %0d not seen at the job table", abort_table_at, copy_at));
    end else begin
      placed = abort_table_at - (release_at + copy_delay);
      landed = abort_table_at - copy_at;
    end
    $display("abort placed %0d and landed %0d cycles after the copy: outcome %0d", placed, landed,
             outcome);
    if (value[31:2] != 0) fail($sformatf("ABORT_STATUS reads %h", value));
    if (outcome == ABORT_PENDING) begin
      if (landed >= 1 && landed != 1000)
        fail($sformatf("abort landing %0d cycles after the copy answered pending", landed));
      if (was_dispatched(0, seq)) fail("job dispatched after its abort answered pending");
      set_kind(0, seq, K_ABORT_UNFETCHED);
    end else if (outcome == ABORT_KILLED) begin
      if (landed <= -3)
        fail($sformatf("abort landing %0d cycles before the copy answered killed", -landed));
      set_kind(0, seq, was_dispatched(0, seq) ? K_KILL_ABORT : K_ABORT_UNFETCHED);
    end else begin
      fail($sformatf("abort landing %0d cycles after the copy answered %0d", landed, outcome));
    end
    drain();
    for (int i = 0; i < 4; i++)
      expect_reg(PENDING_ABORT + 16'(4 * i), 0, "PENDING_ABORT after the job completed");
    meet_seq = -1;
    post(0, 1, 8'h00);
    drain();
  endtask

  task automatic test_abort_copy_meet();
    int copy_delay;
    int base;
    int placed;
    int landed;
    int last_pending = -1000;
    int first_killed = 1000;
    logic [1:0] outcome;
    restart_front_end();
    reg_write(IRQ_ENABLE, 0);
    abort_copy_trial(60, 0, placed, landed, outcome);
    if (placed == 1000) return;
    copy_delay = copy_at - release_at;
    base = 60 - landed;
    $display("copy %0d cycles after the release", copy_delay);
    for (int target = -6; target <= 3; target++) begin
      abort_copy_trial(base + target, copy_delay, placed, landed, outcome);
      if (placed != target)
        fail($sformatf("abort placed %0d cycles from the copy, %0d intended", placed, target));
      if (outcome == ABORT_PENDING && placed > last_pending) last_pending = placed;
      if (outcome == ABORT_KILLED && placed < first_killed) first_killed = placed;
    end
    $display("abort over the copy: pending up to %0d cycles, killed from %0d", last_pending,
             first_killed);
    if (last_pending >= first_killed) fail("pending and killed answers interleave over the copy");
    if (last_pending == -1000 || first_killed == 1000)
      fail("the aborts did not straddle the copy");
  endtask

  // an ABORT write and a bus error of its job, at the front end's ports. The data mover raises
  // slot_bus_error two cycles after the error response's R or B handshake, so the handshake is
  // taken to lie that far before the pulse.
  localparam int BUS_ERROR_DELAY = 2;

  int error_slot = -1;
  int abort_aw_at;
  int abort_w_at;
  int error_pulse_at;

  always @(posedge clk) begin
    if (rst_n && error_slot >= 0) begin
      if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == ABORT && abort_aw_at < 0)
        abort_aw_at = cycle;
      if (s_axil_wvalid && s_axil_wready && abort_w_at < 0) abort_w_at = cycle;
      if (slot_bus_error[error_slot] && error_pulse_at < 0) error_pulse_at = cycle;
    end
  end

  // The abort of a running job is written after abort_wait steps and its bus error raised after
  // error_wait steps, from one common cycle. Placed counts the cycles from the error's handshake
  // to the write's arrival. The abort must answer killed, and the job must complete aborted when
  // the write arrives in or before the handshake's cycle and with bus error when it arrives later.
  task automatic abort_error_trial(input int abort_wait, input int error_wait, output int placed,
                                   output int lead);
    int seq;
    int start;
    int arrival;
    logic [31:0] value;
    seq = ring_seq[0];
    post(0, 1, 8'h04);
    wait_cycles(100);
    placed = 1000;
    lead = 1000;
    error_slot = slot_of(0, seq);
    if (error_slot < 0) begin
      fail("job for the abort and the bus error not dispatched");
      return;
    end
    abort_aw_at = -1;
    abort_w_at = -1;
    error_pulse_at = -1;
    step();
    start = cycle;
    fork
      begin
        repeat (abort_wait) step();
        reg_write(ABORT, 32'(seq) * 32'h1_0000);
      end
      begin
        repeat (error_wait) step();
        slot_bus_error[error_slot] = 1'b1;
        step();
        slot_bus_error = '0;
      end
    join
    reg_read(ABORT_STATUS, value);
    if (abort_aw_at < 0 || abort_w_at < 0 || error_pulse_at < 0) begin
      fail("ABORT write or bus error not seen at the ports");
    end else begin
      arrival = (abort_aw_at > abort_w_at) ? abort_aw_at : abort_w_at;
      placed = arrival - (error_pulse_at - BUS_ERROR_DELAY);
      lead = arrival - start;
    end
    $display("abort arrived %0d cycles after the error's handshake: ABORT_STATUS %0d", placed,
             value);
    if (value !== {30'h0, ABORT_KILLED})
      fail($sformatf("abort %0d cycles after the error answered %h, killed expected", placed,
                     value));
    set_kind(0, seq, (placed <= 0) ? K_KILL_ABORT : K_KILL_BUS);
    error_slot = -1;
    drain();
  endtask

  task automatic test_abort_error_meet();
    int placed;
    int lead;
    int aborted = 0;
    int bus = 0;
    restart_front_end();
    reg_write(IRQ_ENABLE, 0);
    abort_error_trial(10, 40, placed, lead);
    if (placed == 1000) return;
    for (int target = -7; target <= 6; target++) begin
      abort_error_trial(10, lead + BUS_ERROR_DELAY - target, placed, lead);
      if (placed != target)
        fail($sformatf("abort placed %0d cycles after the error, %0d intended", placed, target));
      if (placed <= 0) aborted++;
      else bus++;
    end
    $display("abort against a bus error: %0d steps aborted, %0d bus error", aborted, bus);
    if (aborted == 0 || bus == 0) fail("the aborts did not straddle the error");
  endtask

  // A killed HARQ job waits for an entry in the full table, and a first transmission on a
  // process in the table is held and then released at a fixed step, so its completion frees the
  // entry and the waiting record is issued. A write of 1 to GLOBAL_ERROR bit 1 or to
  // IRQ_STATUS.HARQ_INV_FULL is placed around the cycle in which the record is issued when
  // nothing meets it. The front end may move the issue, so the outcome follows the order in
  // which they land. Landing before the issue, while the record still waits, the write must
  // leave the bit set to the end of the step, and landing in the issue's cycle or later it must
  // clear the bit exactly as it lands.
  int table_pids[$];
  int next_pid;
  int last_issue_delay;

  task automatic harq_full_trial(input watch_e kind, input int clear_wait, input int fall_delay,
                                 input int issue_delay, output int placed, output int landed);
    int freed;
    int holder;
    int waiter;
    int issued;
    int clear_cycle;
    bit expect_set;
    logic [31:0] value;
    logic [31:0] error_value;
    freed = table_pids.pop_front();
    holder = ring_seq[0];
    post_harq(0, freed, 1'b1, 8'h04);
    waiter = ring_seq[1];
    post_harq(1, next_pid, 1'b1, 8'h04, K_KILL_ABORT);
    wait_cycles(150);
    if (!was_dispatched(0, holder) || !was_dispatched(1, waiter))
      fail("first transmissions of the full-table step not dispatched");
    meet_slot = slot_of(1, waiter);
    abort(1, waiter, ABORT_KILLED, "abort needing an entry");
    wait_cycles(100);
    if (commit_at.exists(job_key(1, waiter))) fail("record issued with the table full");
    expect_reg(GLOBAL_ERROR, 2, "GLOBAL_ERROR with a record waiting for an entry");
    reg_read(IRQ_STATUS, value);
    if (value[2] !== 1'b1) fail($sformatf("IRQ_STATUS %h with a record waiting", value));
    done_hold = 1'b1;
    cpl_req_open = 1'b1;
    finish_job(0, holder);
    lock_commit_at = -1;
    arm_watch(kind);
    if (!watch_last) fail("bit clear while the record waits");
    place_write_and_release(clear_wait, 20, kind == W_HARQ_FULL_ERROR ? GLOBAL_ERROR : IRQ_STATUS,
                            kind == W_HARQ_FULL_ERROR ? 2 : 4);
    wait_cycles(40);
    reg_read(kind == W_HARQ_FULL_ERROR ? GLOBAL_ERROR : IRQ_STATUS, value);
    reg_read(GLOBAL_ERROR, error_value);
    watch = W_NONE;
    cpl_req_open = 1'b0;
    placed = 1000;
    landed = 1000;
    if (!commit_at.exists(job_key(1, waiter)) || watch_clear_at < 0) begin
      fail("waiting record or write of 1 not seen");
    end else begin
      issued = commit_at[job_key(1, waiter)];
      last_issue_delay = issued - release_at;
      if (fall_delay >= 0) begin
        clear_cycle = watch_clear_at + fall_delay - 1;
        placed = clear_cycle - (release_at + issue_delay);
        landed = clear_cycle - issued;
        expect_set = landed < 0;
        $display("%s placed %0d and landed %0d cycles after the issue: fall %0d, commit at the lock %0d",
                 kind.name(), placed, landed, watch_fall_at < 0 ? -1 : watch_fall_at - issued,
                 lock_commit_at - issued);
        if (expect_set && watch_fall_at >= 0) begin
          fail($sformatf("%s: write landing %0d cycles after the issue, bit dropped %0d after it",
                         kind.name(), landed, watch_fall_at - issued));
        end
        if (!expect_set && watch_fall_at != clear_cycle + 1) begin
          fail($sformatf("%s: write landing %0d cycles after the issue, bit dropped at %0d",
                         kind.name(), landed, watch_fall_at < 0 ? -1 : watch_fall_at - issued));
        end
        if ((kind == W_HARQ_FULL_ERROR ? value[1] : value[2]) !== expect_set) begin
          fail($sformatf("%s: register reads %h with the write landing %0d cycles after the issue",
                         kind.name(), value, landed));
        end
        if (irq !== (kind == W_HARQ_FULL_ERROR ? error_value != 0 : expect_set))
          fail($sformatf("%s: irq %b after the step", kind.name(), irq));
      end
    end
    drain();
    table_pids.push_back(next_pid);
    next_pid++;
    expect_table(table_pids, "after the waiting record");
    reg_write(GLOBAL_ERROR, 2);
    reg_write(IRQ_STATUS, 4);
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR after the step");
    reg_read(IRQ_STATUS, value);
    if (value[2] !== 1'b0) fail($sformatf("IRQ_STATUS %h after the step", value));
  endtask

  task automatic test_harq_full_clear_meet();
    int seq;
    int base;
    int fall_delay;
    int issue_delay;
    int placed;
    int landed;
    restart_front_end();
    table_pids.delete();
    for (int n = 0; n < HARQ_ENTRIES; n++) begin
      seq = ring_seq[0];
      post_harq(0, 100 + n, n[0], 8'h04, K_KILL_ABORT);
      wait_cycles(150);
      abort(0, seq, ABORT_KILLED, "abort filling the table");
      drain();
      table_pids.push_back(100 + n);
    end
    next_pid = 200;
    expect_table(table_pids, "table filled");

    // slots go idle as they end, so the issue lands at the same cycle in every step
    busy_off = 1'b1;
    for (int variant = 0; variant < 2; variant++) begin
      watch_e kind;
      int kept = 0;
      int cleared = 0;
      kind = variant == 0 ? W_HARQ_FULL_ERROR : W_HARQ_FULL_IRQ;
      reg_write(IRQ_ENABLE, variant == 0 ? 2 : 4);
      harq_full_trial(kind, 80, -1, 0, placed, landed);
      if (watch_fall_at < 0 || watch_clear_at < 0) begin
        fail($sformatf("%s: a write long after the issue did not clear the bit", kind.name()));
        return;
      end
      fall_delay = watch_fall_at - watch_clear_at;
      issue_delay = last_issue_delay;
      harq_full_trial(kind, 80, fall_delay, issue_delay, placed, landed);
      if (placed == 1000) return;
      $display("%s: issue %0d cycles after the release, bit cleared %0d after the write",
               kind.name(), issue_delay, fall_delay);
      base = 80 - placed;
      for (int target = -3; target <= 6; target++) begin
        harq_full_trial(kind, base + target, fall_delay, issue_delay, placed, landed);
        if (placed != target) begin
          fail($sformatf("%s: write placed %0d cycles from the issue, %0d intended", kind.name(),
                         placed, target));
        end
        if (landed < 0) kept++;
        else if (landed != 1000) cleared++;
      end
      $display("%s: bit kept in %0d steps, cleared in %0d", kind.name(), kept, cleared);
      if (kept == 0 || cleared == 0) fail($sformatf("%s: the writes did not straddle the issue",
                                                    kind.name()));
    end
    busy_off = 1'b0;
  endtask

  // completion ring positions as software sees them: a position holds a record from its issue
  // until a CPL_CONS write accepted at the register slave passes it
  bit cpl_watch = 1'b0;
  bit cpl_unread[int];
  int cpl_next_position;
  int cpl_software_cons;
  bit axil_aw_taken;
  bit axil_w_taken;
  logic [15:0] axil_aw_addr;
  logic [15:0] axil_w_data;
  int cons_slots[$];
  int last_check_delay;
  int candidate_at;
  int cons_change_at;
  logic [RING_IDX_W-1:0] cons_seen;

  function automatic int cpl_unconsumed();
    int count = 0;
    foreach (cpl_unread[position]) count += int'(cpl_unread[position]);
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cpl_watch) begin
      if (s_axil_awvalid && s_axil_awready) begin
        axil_aw_taken = 1'b1;
        axil_aw_addr  = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        axil_w_taken = 1'b1;
        axil_w_data  = s_axil_wdata[15:0];
      end
      if (axil_aw_taken && axil_w_taken) begin
        if (axil_aw_addr == CPL_CONS) begin
          for (int n = 0; n < cpl_size && cpl_software_cons != int'(axil_w_data); n++) begin
            cpl_unread[cpl_software_cons] = 1'b0;
            cpl_software_cons = (cpl_software_cons + 1) % cpl_size;
          end
        end
        axil_aw_taken = 1'b0;
        axil_w_taken  = 1'b0;
      end

      if (cpl_wr.req_valid && !cpl_req_waiting) begin
        int position;
        position = int'((cpl_wr.req_addr - cpl_base) >> 5);
        if (position != cpl_next_position)
          fail($sformatf("record issued at position %0d, %0d expected", position,
                         cpl_next_position));
        if (cpl_unread.exists(position) && cpl_unread[position])
          fail($sformatf("record issued over the unconsumed record at position %0d", position));
        if (cpl_unconsumed() >= cpl_size - 1)
          fail($sformatf("record issued at position %0d into a full ring", position));
        cpl_unread[position] = 1'b1;
        cpl_next_position = (position + 1) % cpl_size;
      end

      if (cons_slots.size() != 0) begin
        foreach (cons_slots[k]) begin
          if (dut.u_completion.cpl_candidate[cons_slots[k]]
              && !dut.u_completion.slot_busy[cons_slots[k]] && candidate_at < 0)
            candidate_at = cycle;
        end
        if (dut.u_completion.cpl_cons != cons_seen && cons_change_at < 0) cons_change_at = cycle;
      end
    end
  end

  task automatic wait_prod(input int count, input string name);
    logic [31:0] prod;
    int start;
    start = cycle;
    do begin
      reg_read(CPL_PROD, prod);
    end while (int'(prod) != (cpl_seen + count) % cpl_size && cycle - start < 3000);
    if (int'(prod) != (cpl_seen + count) % cpl_size)
      fail($sformatf("%s: CPL_PROD %0d, %0d expected", name, prod, (cpl_seen + count) % cpl_size));
  endtask

  // The completion ring of four is full with three unconsumed records, the last of them still in
  // flight in the second variant, and two more jobs have ended and are held. Software reads the
  // oldest record and its CPL_CONS write is placed around the first full check of a held record,
  // the cycle in which one of them would first be a candidate at the completion unit with its
  // slot idle if nothing met it. Either order is allowed, so the step checks that exactly one of
  // the two records is issued soon after both, that the other waits for the next write, that no
  // record is issued over an unconsumed one, and that every record arrives once.
  task automatic cpl_cons_trial(input int variant, input int cons_wait, input int check_delay,
                                output int placed, output int landed);
    int first;
    int second;
    int issued;
    first = ring_seq[0];
    post(0, 2, 8'h00);
    wait_prod(2, "two records published");
    if (variant == 1) cpl_stall = 1'b1;
    post(0, 1, 8'h00);
    if (variant == 1) begin
      wait_cycles(200);
      if (!commit_at.exists(job_key(0, first + 2))) fail("third record not issued");
      wait_prod(2, "third record in flight");
    end else begin
      wait_prod(3, "three records published");
    end
    first = ring_seq[0];
    second = first + 1;
    post(0, 2, 8'h04);
    wait_cycles(150);
    if (!was_dispatched(0, first) || !was_dispatched(0, second))
      fail("held jobs of the full ring not dispatched");
    cons_slots = '{slot_of(0, first), slot_of(0, second)};
    done_hold = 1'b1;
    finish_job(0, first);
    finish_job(0, second);
    check_record(cpl_seen);
    cpl_seen = (cpl_seen + 1) % cpl_size;
    wait_cycles(10);
    candidate_at = -1;
    cons_change_at = -1;
    cons_seen = dut.u_completion.cpl_cons;
    fork
      begin
        repeat (cons_wait) step();
        reg_write(CPL_CONS, cpl_seen);
      end
      begin
        repeat (20) step();
        release_at = cycle;
        done_hold  = 1'b0;
      end
    join
    wait_cycles(60);
    placed = 1000;
    landed = 1000;
    if (candidate_at < 0 || cons_change_at < 0 || candidate_at <= release_at) begin
      fail($sformatf("check %0d or CONS change %0d not seen after the release at %0d",
                     candidate_at, cons_change_at, release_at));
    end else begin
      placed = cons_change_at - (release_at + check_delay);
      landed = cons_change_at - candidate_at;
      last_check_delay = candidate_at - release_at;
    end
    if (commit_at.exists(job_key(0, first)) == commit_at.exists(job_key(0, second))) begin
      fail($sformatf("%0d records issued after a CPL_CONS write landing %0d cycles after the check",
                     int'(commit_at.exists(job_key(0, first)))
                     + int'(commit_at.exists(job_key(0, second))), landed));
    end else begin
      issued = commit_at.exists(job_key(0, first)) ? commit_at[job_key(0, first)]
          : commit_at[job_key(0, second)];
      $display(
          "variant %0d: CPL_CONS placed %0d and landed %0d cycles after the check, record issued %0d after the CONS change",
          variant, placed, landed, issued - cons_change_at);
      if (issued < cons_change_at)
        fail($sformatf("record issued %0d cycles before the CONS change", cons_change_at - issued));
      if (issued - (candidate_at > cons_change_at ? candidate_at : cons_change_at) > 20)
        fail($sformatf("record issued %0d cycles after the check and the CONS change",
                       issued - cons_change_at));
    end
    cpl_stall = 1'b0;
    cons_slots.delete();
    drain();
    expect_reg(CPL_PROD, cpl_seen, "CPL_PROD after the step");
  endtask

  task automatic test_cpl_cons_meet();
    int early;
    int late;
    int check_delay;
    int base;
    int placed;
    int landed;
    restart_front_end();
    cpl_setup(48'h00AB_0000_1000, 4);
    cpl_seen = 0;
    cpl_unread.delete();
    cpl_next_position = 0;
    cpl_software_cons = 0;
    axil_aw_taken = 1'b0;
    axil_w_taken = 1'b0;
    cpl_watch = 1'b1;
    busy_off = 1'b1;
    for (int variant = 0; variant < 2; variant++) begin
      cpl_cons_trial(variant, 60, 0, placed, landed);
      if (placed == 1000) return;
      check_delay = last_check_delay;
      cpl_cons_trial(variant, 60, check_delay, placed, landed);
      if (placed == 1000) return;
      base = 60 - placed;
      early = 0;
      late = 0;
      for (int target = -4; target <= 4; target++) begin
        cpl_cons_trial(variant, base + target, check_delay, placed, landed);
        if (placed != target) begin
          fail($sformatf("CPL_CONS write placed %0d cycles from the check, %0d intended", placed,
                         target));
        end
        if (landed <= 0) early++;
        else if (landed != 1000) late++;
      end
      $display("variant %0d: CPL_CONS landed in or before the check in %0d steps, after it in %0d",
               variant, early, late);
      if (early == 0 || late == 0) fail("the CPL_CONS writes did not straddle the check");
    end
    cpl_watch = 1'b0;
    busy_off = 1'b0;
  endtask

  // IRQ_PENDING stops at 0xFFFF. The front end reaches that count only after 65,535 jobs, so a
  // second interrupt unit with COAL_COUNT 0xFFFF takes one record per cycle beside the bench, from
  // its own reset so that the block resets of the main sequence leave it alone.
  logic alone_rst_n = 1'b0;
  logic alone_record = 1'b0;
  logic alone_clear = 1'b0;
  logic [2:0] alone_status;
  logic [15:0] alone_pending;
  logic alone_irq;
  bit alone_done = 1'b0;

  uln_irq_coalesce u_irq_alone (
      .clk(clk),
      .rst_n(alone_rst_n),
      .record_written(alone_record),
      .error_level(1'b0),
      .completion_clear(alone_clear),
      .harq_full_event(1'b0),
      .harq_full_clear(1'b0),
      .coal_count(16'hFFFF),
      .coal_timer(32'd0),
      .irq_enable(3'b001),
      .irq_status(alone_status),
      .irq_pending(alone_pending),
      .irq(alone_irq)
  );

  initial begin : irq_pending_saturation
    repeat (3) @(negedge clk);
    alone_rst_n = 1'b1;
    @(negedge clk);
    for (int n = 1; n <= 65605; n++) begin
      alone_record = 1'b1;
      @(negedge clk);
      if (alone_pending != ((n < 65535) ? 16'(n) : 16'hFFFF)) begin
        fail($sformatf("IRQ_PENDING %0d after %0d records, expected %0d", alone_pending, n,
                       (n < 65535) ? n : 65535));
      end
      if (n < 65535 && (alone_status != 3'b000 || alone_irq)) begin
        fail($sformatf("IRQ_STATUS %b or irq after %0d records with COAL_COUNT 0xFFFF", alone_status, n));
      end
    end
    alone_record = 1'b0;
    repeat (3) @(negedge clk);
    if (alone_pending != 16'hFFFF || alone_status != 3'b001 || !alone_irq) begin
      fail($sformatf("after 65,605 records: IRQ_PENDING %h, IRQ_STATUS %b, irq %b", alone_pending,
                     alone_status, alone_irq));
    end

    // the acknowledgement clears the count, which then counts again from zero
    alone_clear = 1'b1;
    @(negedge clk);
    alone_clear = 1'b0;
    if (alone_pending != 0) fail($sformatf("IRQ_PENDING %0d after the acknowledgement", alone_pending));
    alone_record = 1'b1;
    repeat (3) @(negedge clk);
    alone_record = 1'b0;
    repeat (2) @(negedge clk);
    if (alone_pending != 3 || alone_status != 3'b000 || alone_irq) begin
      fail($sformatf("after the acknowledgement and 3 records: IRQ_PENDING %0d, IRQ_STATUS %b, irq %b",
                     alone_pending, alone_status, alone_irq));
    end
    $display("IRQ_PENDING held at 0xFFFF over 65,605 records");
    alone_done = 1'b1;
  end

  string test_name;
  int order[$];
  logic [7:0] weights[8];
  int counts[8];
  logic [31:0] data;
  int slot;
  int other_slot;
  int start;
  int first;
  int second;
  int third;
  int cons;
  int pointer;
  int used;

  initial begin
    // reset and reset values
    reset_block(4);
    first_read_after_reset();
    check_reset_values();

    // a named test runs alone from reset
    if ($value$plusargs("test=%s", test_name)) begin
      case (test_name)
        "fe_harq_clear_meet": test_harq_clear_meet();
        "fe_irq_ack_meet": test_irq_ack_meet();
        "fe_error_clear_meet": test_error_clear_meet();
        "fe_abort_commit_meet": test_abort_commit_meet();
        "fe_abort_copy_meet": test_abort_copy_meet();
        "fe_abort_error_meet": test_abort_error_meet();
        "fe_harq_full_clear_meet": test_harq_full_clear_meet();
        "fe_cpl_cons_meet": test_cpl_cons_meet();
        default: fail($sformatf("no test named %s", test_name));
      endcase
      if (errors != 0) begin
        $display("FAIL: %0d errors", errors);
        $fatal(1);
      end
      $display("PASS");
      $finish;
    end

    // access rules
    reg_write(ARB_WEIGHT_LO, 32'hAABB_CCDD, 4'b0101);
    expect_reg(ARB_WEIGHT_LO, 32'h01BB_01DD, "ARB_WEIGHT_LO after strobed write");
    reg_write(ARB_WEIGHT_LO, 32'h0101_0101);
    reg_write(ARB_WEIGHT_HI, 32'h0403_0201, 4'hF, 2);
    expect_reg(ARB_WEIGHT_HI, 32'h0403_0201, "ARB_WEIGHT_HI after W before AW");
    reg_write(ARB_WEIGHT_HI, 32'h0101_0101, 4'hF, 1);
    write_and_read(COAL_TIMER, 32'h1234_5678);
    reg_write(COAL_TIMER, 0);
    reg_write(HARQ_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(HARQ_BASE_LO, 32'hFFFF_FFC0, "HARQ_BASE_LO low bits");
    reg_write(HARQ_STRIDE, 32'h0001_2345);
    expect_reg(HARQ_STRIDE, 32'h0001_2340, "HARQ_STRIDE low bits");
    reg_write(HARQ_BASE_HI, 32'hFFFF_ABCD);
    expect_reg(HARQ_BASE_HI, 32'h0000_ABCD, "HARQ_BASE_HI");
    if (harq_base != 48'hABCD_FFFF_FFC0 || harq_stride != 32'h0001_2340) fail("HARQ outputs");
    reg_write(OFFSET_BG2, 32'hFFFF_FFFF);
    expect_reg(OFFSET_BG2, 32'h0000_1F1F, "OFFSET_BG2 fields");
    if (offset_bg2 != 5'h1F || retry_offset_bg2 != 5'h1F) fail("OFFSET_BG2 outputs");
    reg_write(OFFSET_BG2, 32'h0000_0102);
    reg_write(VERSION, 32'hFFFF_FFFF);
    expect_reg(VERSION, 32'h0001_0000, "VERSION after write");
    reg_write(CPL_PROD, 32'h0000_0005);
    expect_reg(CPL_PROD, 0, "CPL_PROD after write");
    reg_write(CPL_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(CPL_BASE_LO, 32'hFFFF_FFE0, "CPL_BASE_LO low bits");
    reg_write(HARQ_INV_CLEAR, 32'h0000_0003);
    expect_reg(HARQ_INV_STATUS, 0, "HARQ_INV_STATUS");

    // one job end to end
    cpl_setup(48'h00AB_0000_1000, 16);
    cpl_seen = 0;
    ring_setup(0, 48'h0012_3456_0000, 8);
    reg_write(IRQ_ENABLE, 1);
    reg_write(CONTROL, 1);
    post(0, 1, 8'h00);
    drain();
    expect_reg(CPL_PROD, 1, "CPL_PROD after one job");
    expect_reg(RING + R_CONS, 1, "CONS after one job");
    expect_reg(RING + R_SEQ, 1, "SEQ after one job");
    expect_reg(IRQ_PENDING, 1, "IRQ_PENDING after one job");
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS after one job");
    if (!irq) fail("irq low after a completion with COAL_COUNT 1");

    // other global writes and a zero written to COMPLETION leave it set
    reg_write(IRQ_ENABLE, 1);
    reg_write(COAL_COUNT, 1);
    reg_write(IRQ_STATUS, 0);
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS after writes that do not acknowledge");
    expect_reg(IRQ_PENDING, 1, "IRQ_PENDING after writes that do not acknowledge");
    if (!irq) fail("irq low after writes that do not acknowledge");
    reg_write(IRQ_STATUS, 1);
    expect_reg(IRQ_PENDING, 0, "IRQ_PENDING after acknowledge");
    wait_cycles(3);
    if (irq) fail("irq high after acknowledge");
    expect_reg(STATUS, 1, "STATUS idle after one job");

    // a ring of eight entries wraps
    post(0, 7, 8'h01);
    drain();
    post(0, 3, 8'h02);
    drain();
    expect_reg(RING + R_CONS, 3, "CONS after wrap");
    expect_reg(RING + R_SEQ, 11, "SEQ after wrap");

    // strict and weighted arbitration; every fetch so far came from queue 0
    // with weight 1, so the pointer is on queue 0 with one fetch counted
    pointer = 0;
    used = 1;
    reg_write(CONTROL, 0);
    for (int q = 1; q < 8; q++) ring_setup(q, 48'h0000_0100_0000 + 48'(q) * 48'h1_0000, 64);
    weights = '{8'd3, 8'd1, 8'd1, 8'd0, 8'd2, 8'd1, 8'd1, 8'd1};
    counts  = '{5, 3, 3, 2, 4, 0, 0, 3};
    reg_write(ARB_MODE, 32'h0000_0004);
    reg_write(ARB_WEIGHT_LO, {weights[3], weights[2], weights[1], weights[0]});
    reg_write(ARB_WEIGHT_HI, {weights[7], weights[6], weights[5], weights[4]});
    for (int q = 0; q < 8; q++) begin
      if (counts[q] != 0) post(q, counts[q], 8'h00);
    end
    dispatch_log.delete();
    arbitration_order(8'h04, weights, counts, order, pointer, used);
    reg_write(CONTROL, 1);
    drain();
    check_order(order, "strict and weighted");

    // all weighted
    reg_write(ARB_MODE, 0);
    reg_write(CONTROL, 0);
    weights = '{8'd2, 8'd1, 8'd1, 8'd1, 8'd1, 8'd3, 8'd1, 8'd1};
    counts  = '{6, 0, 2, 0, 0, 7, 0, 1};
    reg_write(ARB_WEIGHT_LO, {weights[3], weights[2], weights[1], weights[0]});
    reg_write(ARB_WEIGHT_HI, {weights[7], weights[6], weights[5], weights[4]});
    for (int q = 0; q < 8; q++) begin
      if (counts[q] != 0) post(q, counts[q], 8'h00);
    end
    dispatch_log.delete();
    arbitration_order(8'h00, weights, counts, order, pointer, used);
    reg_write(CONTROL, 1);
    drain();
    check_order(order, "weighted");
    $display("weighted pointer left on queue %0d after %0d fetches", pointer, used);
    $display("arbitration checked, at most %0d slots in use", max_slots_used);

    // completion ring full and disabled
    reg_read(CPL_PROD, data);
    reg_write(CPL_CONS, data);
    post(1, 17, 8'h00);
    wait_cycles(3000);
    expect_reg(CPL_PROD, (data + 15) % 16, "CPL_PROD with the ring full");
    drain();
    reg_write(CPL_CTRL, 0);
    post(2, 1, 8'h00);
    wait_cycles(500);
    expect_reg(CPL_PROD, cpl_seen, "CPL_PROD with the ring disabled");
    reg_write(CPL_CTRL, 1);
    drain();

    // interrupt count and timer triggers
    reg_write(IRQ_STATUS, 1);
    reg_write(COAL_COUNT, 3);
    post(3, 2, 8'h00);
    drain();
    expect_reg(IRQ_PENDING, 2, "IRQ_PENDING below the count");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS below the count");
    if (irq) fail("irq below the count");
    post(3, 1, 8'h00);
    drain();
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS at the count");
    if (!irq) fail("irq low at the count");
    reg_write(IRQ_STATUS, 1);
    reg_write(COAL_COUNT, 0);
    reg_write(COAL_TIMER, 200);
    post(3, 1, 8'h00);
    do reg_read(IRQ_PENDING, data); while (data == 0);
    start = cycle;
    wait_cycles(140);
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS before the timer");
    while (cycle < start + 215) @(posedge clk);
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS after the timer");
    drain();
    reg_write(IRQ_STATUS, 1);
    reg_write(COAL_TIMER, 0);
    reg_write(COAL_COUNT, 1);

    // quiesce
    reg_write(CONTROL, 3);
    post(4, 2, 8'h00);
    wait_cycles(300);
    expect_reg(RING + 16'(4 * 32) + R_CONS, 4, "CONS while quiesced");
    expect_reg(STATUS, 3, "STATUS quiesced and idle");
    reg_write(CONTROL, 1);
    drain();
    post(4, 1, 8'h04);
    wait_cycles(200);
    reg_write(CONTROL, 3);
    expect_reg(STATUS, 0, "STATUS quiesce with a job in a slot");
    slot = slot_of(4, 6);
    if (slot < 0) fail("held job not found");
    else begin
      set_kind(4, 6, K_KILL_ABORT);
      abort(4, 6, ABORT_KILLED, "abort of a held job");
      if (!kill[slot]) fail("kill not raised by abort");
      slot_bus_error[slot] = 1'b1;
      step();
      slot_bus_error = '0;
    end
    drain();
    expect_reg(STATUS, 3, "STATUS quiesced after the job");
    reg_write(CONTROL, 1);

    // bus error kill
    post(4, 1, 8'h04);
    wait_cycles(200);
    slot = slot_of(4, 7);
    if (slot < 0) fail("held job not found");
    else begin
      set_kind(4, 7, K_KILL_BUS);
      slot_bus_error[slot] = 1'b1;
      step();
      slot_bus_error = '0;
      wait_cycles(2);
      if (!kill[slot]) fail("kill not raised by a bus error");
      abort(4, 7, ABORT_KILLED, "abort after a bus error");
    end
    drain();
    abort(4, 7, ABORT_REFUSED, "abort after the completion");

    // an abort kills only the held job it names
    if (JOB_SLOTS > 1) begin
      first  = ring_seq[4];
      second = ring_seq[3];
      post(4, 1, 8'h04);
      post(3, 1, 8'h04);
      wait_cycles(200);
      slot = slot_of(4, first);
      other_slot = slot_of(3, second);
      if (slot < 0 || other_slot < 0) fail("two held jobs not found");
      else begin
        set_kind(4, first, K_KILL_ABORT);
        abort(4, first, ABORT_KILLED, "abort of one of two held jobs");
        if (!kill[slot]) fail("kill not raised for the aborted job");
        if (kill[other_slot]) fail("abort killed a held job it did not name");
        wait_cycles(100);
        if (kill[other_slot]) fail("held job killed after an abort of another job");
        set_kind(3, second, K_KILL_ABORT);
        abort(3, second, ABORT_KILLED, "abort of the remaining held job");
      end
      drain();
    end

    // pending aborts
    reg_write(CONTROL, 0);
    first = ring_seq[5];
    post(5, 6, 8'h00);
    abort(5, first + 1, ABORT_PENDING, "abort of an unfetched job");
    abort(5, first + 1, ABORT_PENDING, "second abort of the same job");
    expect_reg(PENDING_ABORT, {16'(first + 1), 1'b1, 12'h0, 3'd5}, "PENDING_ABORT 0");
    expect_reg(PENDING_ABORT + 4, 0, "PENDING_ABORT 1 after a repeated abort");
    abort(5, first + 6, ABORT_REFUSED, "abort of a job not posted");
    abort(5, first + 3, ABORT_PENDING, "abort 3");
    abort(5, first + 4, ABORT_PENDING, "abort 4");
    abort(5, first + 5, ABORT_PENDING, "abort 5");
    abort(5, first + 2, ABORT_REFUSED, "abort with the table full");
    abort(6, 0, ABORT_REFUSED, "abort on an empty ring");
    set_kind(5, first + 1, K_ABORT_UNFETCHED);
    set_kind(5, first + 3, K_ABORT_UNFETCHED);
    set_kind(5, first + 4, K_ABORT_UNFETCHED);
    set_kind(5, first + 5, K_ABORT_UNFETCHED);
    dispatch_log.delete();
    reg_write(CONTROL, 1);
    drain();
    if (dispatch_log.size() != 2)
      fail($sformatf("%0d jobs dispatched, expected 2", dispatch_log.size()));
    for (int i = 0; i < 4; i++) expect_reg(PENDING_ABORT + 16'(4 * i), 0, "PENDING_ABORT consumed");
    abort(5, first, ABORT_REFUSED, "abort of a consumed job");

    // fetch error stops only its ring
    fetch_fail[ring_base[6]+48'(64)] = 1'b1;
    reg_write(IRQ_ENABLE, 2);
    post(6, 3, 8'h00);
    post(7, 2, 8'h00);
    wait_cycles(600);
    expect_reg(RING + 16'(6 * 32) + R_STATUS, 1, "FETCH_ERROR");
    expect_reg(GLOBAL_ERROR, 32'h0000_4000, "GLOBAL_ERROR queue bit");
    reg_write(IRQ_STATUS, 1);
    expect_reg(IRQ_STATUS, 2, "IRQ_STATUS error");
    if (!irq) fail("irq low with a fetch error enabled");
    expect_reg(RING + 16'(6 * 32) + R_CONS, 1, "CONS stops at the failed descriptor");
    expect_reg(RING + 16'(6 * 32) + R_SEQ, 1, "SEQ stops at the failed descriptor");
    fetch_fail.delete();
    reg_write(RING + 16'(6 * 32) + R_STATUS, 1);
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR after the ring clear");
    drain();
    expect_reg(RING + 16'(6 * 32) + R_CONS, 3, "CONS after the fetch error");
    reg_write(IRQ_ENABLE, 1);

    // ring enable restarts CONS and SEQ but leaves PROD alone, so software
    // zeroes PROD while the ring is off
    reg_write(RING + 16'(6 * 32) + R_CTRL, 0);
    reg_write(RING + 16'(6 * 32) + R_PROD, 0);
    reg_write(RING + 16'(6 * 32) + R_CTRL, 1);
    expect_reg(RING + 16'(6 * 32) + R_CONS, 0, "CONS after enable");
    expect_reg(RING + 16'(6 * 32) + R_SEQ, 0, "SEQ after enable");
    ring_prod[6] = 0;
    ring_seq[6]  = 0;
    post(6, 2, 8'h00);
    drain();

    // random traffic on every ring with backpressure
    reg_write(ARB_MODE, 32'h0000_0081);
    for (int round = 0; round < 6; round++) begin
      for (int q = 0; q < 8; q++) begin
        post(q, $urandom_range(0, 5), 8'($urandom_range(0, 3)));
      end
      pipe_stall = (round % 2) == 1;
      wait_cycles(100);
      pipe_stall = 1'b0;
      drain();
    end

    // two jobs on one HARQ process, in one queue and across queues
    dispatch_at.delete();
    commit_at.delete();
    reg_write(ARB_MODE, 0);
    if (JOB_SLOTS > 1) begin
      first  = ring_seq[0];
      second = ring_seq[1];
      third  = ring_seq[2];
      post_harq(0, 5, 1'b1, 8'h04);
      wait_cycles(150);
      post_harq(0, 5, 1'b0);
      wait_cycles(200);
      cons = ring_prod[0];
      post(0, 1, 8'h00);
      post_harq(1, 6, 1'b0);
      post_harq(2, 5, 1'b0);
      wait_cycles(500);
      expect_reg(RING + R_CONS, cons, "CONS of a ring whose job waits for its process");
      if (!was_dispatched(0, first)) fail("holder on process 5 not dispatched");
      if (was_dispatched(0, first + 1)) fail("job on held process 5 dispatched in the same queue");
      if (was_dispatched(0, first + 2)) fail("job passed the waiting job of its own queue");
      if (was_dispatched(2, third)) fail("job on held process 5 dispatched from another queue");
      if (!commit_at.exists(job_key(1, second))) fail("job on another process did not pass");
      finish_job(0, first);
      drain();
      expect_dispatched_after(0, first, 0, first + 1, "same queue");
      expect_dispatched_after(0, first, 2, third, "other queue");
      if (dispatch_at[job_key(0, first+1)] < dispatch_at[job_key(2, third)]) begin
        expect_dispatched_after(0, first + 1, 2, third, "two waiting jobs");
      end else begin
        expect_dispatched_after(2, third, 0, first + 1, "two waiting jobs");
      end
      if (!was_dispatched(
              0, first + 2
          ) || dispatch_at[job_key(
              0, first+2
          )] <= dispatch_at[job_key(
              0, first+1
          )]) begin
        fail("queue order lost behind a waiting HARQ job");
      end
      expect_table('{}, "after jobs that completed");
    end

    // an aborted holder enters its process, and the combining job queued behind it completes as
    // HARQ invalid without being dispatched
    first = ring_seq[0];
    post_harq(0, 5, 1'b1, 8'h04, K_KILL_ABORT);
    wait_cycles(200);
    second = ring_seq[1];
    if (JOB_SLOTS > 1) begin
      post_harq(1, 5, 1'b0, 8'h00, K_HARQ_INVALID);
      wait_cycles(200);
    end
    abort(0, first, ABORT_KILLED, "abort of a HARQ holder");
    if (JOB_SLOTS == 1) post_harq(1, 5, 1'b0, 8'h00, K_HARQ_INVALID);
    drain();
    if (was_dispatched(1, second)) fail("combining job on an invalid process was dispatched");
    expect_table('{5}, "after the aborted holder");

    // a first transmission is dispatched, and clears the entry only when it completes
    first = ring_seq[2];
    post_harq(2, 5, 1'b1, 8'h04);
    wait_cycles(200);
    if (!was_dispatched(2, first)) fail("first transmission on an invalid process not dispatched");
    expect_table('{5}, "first transmission in flight");
    finish_job(2, first);
    drain();
    expect_table('{}, "after the first transmission");
    second = ring_seq[3];
    post_harq(3, 5, 1'b0);
    drain();
    if (!was_dispatched(3, second)) fail("combining job after the clearing transmission");

    // bus error before any HARQ write, then a descriptor error and a TB CRC failure
    first = ring_seq[4];
    post_harq(4, 7, 1'b1, 8'h04, K_KILL_BUS);
    wait_cycles(200);
    slot = slot_of(4, first);
    if (slot < 0) fail("HARQ job for the bus error not found");
    else begin
      slot_bus_error[slot] = 1'b1;
      step();
      slot_bus_error = '0;
    end
    drain();
    expect_table('{7}, "after the bus error");
    post_harq(4, 7, 1'b1, 8'h08);
    drain();
    expect_table('{7}, "after a descriptor error");
    post_harq(4, 7, 1'b1, 8'h01);
    drain();
    expect_table('{}, "after a first transmission failing its TB CRC");

    // an aborted unfetched combining job enters its process, and HARQ_INV_CLEAR removes it
    reg_write(CONTROL, 0);
    first = ring_seq[5];
    post_harq(5, 8, 1'b0, 8'h00, K_ABORT_UNFETCHED);
    abort(5, first, ABORT_PENDING, "abort of an unfetched HARQ job");
    reg_write(CONTROL, 1);
    drain();
    expect_table('{8}, "after the unfetched abort");
    reg_write(HARQ_INV_CLEAR, 32'h0000_0009);
    expect_table('{8}, "after a clear of another process");
    reg_write(HARQ_INV_CLEAR, 32'h0000_0008);
    expect_table('{}, "after HARQ_INV_CLEAR");
    second = ring_seq[5];
    post_harq(5, 8, 1'b0);
    drain();
    if (!was_dispatched(5, second)) fail("combining job after HARQ_INV_CLEAR");

    // a job killed while it waits for its process enters it too
    if (JOB_SLOTS > 1) begin
      first  = ring_seq[6];
      second = ring_seq[7];
      post_harq(6, 20, 1'b0, 8'h04);
      wait_cycles(200);
      post_harq(7, 20, 1'b1, 8'h00, K_ABORT_UNFETCHED);
      wait_cycles(200);
      if (was_dispatched(7, second)) fail("job on held process 20 dispatched");
      abort(7, second, ABORT_KILLED, "abort of a waiting HARQ job");
      wait_cycles(100);
      finish_job(6, first);
      drain();
      if (was_dispatched(7, second)) fail("killed waiting job dispatched");
      expect_table('{20}, "after the waiting job's abort");
      reg_write(HARQ_INV_CLEAR, 32'd20);
    end

    // a full table holds back the completion that needs an entry until software clears one
    reg_write(IRQ_STATUS, 7);
    reg_write(IRQ_ENABLE, 4);
    for (int n = 0; n < HARQ_ENTRIES; n++) begin
      first = ring_seq[0];
      post_harq(0, 100 + n, n[0], 8'h04, K_KILL_ABORT);
      wait_cycles(150);
      abort(0, first, ABORT_KILLED, "abort filling the table");
      drain();
    end
    expect_table('{100, 101, 102, 103, 104, 105, 106, 107}, "table filled");
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR with the table full and nothing waiting");
    expect_reg(IRQ_STATUS, 1, "IRQ_STATUS with the table full and nothing waiting");
    reg_write(IRQ_STATUS, 1);
    first = ring_seq[0];
    post_harq(0, 108, 1'b1, 8'h04, K_KILL_ABORT);
    wait_cycles(150);
    abort(0, first, ABORT_KILLED, "abort needing an entry");
    if (JOB_SLOTS > 1) begin
      second = ring_seq[1];
      third  = ring_seq[2];
      post_harq(1, 104, 1'b1, 8'h04, K_KILL_ABORT);
      wait_cycles(150);
      abort(1, second, ABORT_KILLED, "abort on a process already in the table");
      post(2, 1, 8'h00);
    end
    wait_cycles(400);
    if (commit_at.exists(job_key(0, first))) fail("completion written with the table full");
    expect_reg(GLOBAL_ERROR, 2, "GLOBAL_ERROR with a completion waiting for an entry");
    reg_read(IRQ_STATUS, data);
    if (data[31:1] != 31'h3)
      fail($sformatf("IRQ_STATUS %h with a completion waiting for an entry", data));
    if (!irq) fail("irq low with a completion waiting for an entry");
    if (JOB_SLOTS > 1) begin
      if (!commit_at.exists(job_key(1, second))) fail("kill on an entered process waited");
      if (!commit_at.exists(job_key(2, third))) fail("other job waited behind the full table");
    end
    reg_write(HARQ_INV_CLEAR, 32'd103);
    drain();
    expect_table('{100, 101, 102, 104, 105, 106, 107, 108}, "after the clear");
    expect_reg(GLOBAL_ERROR, 2, "GLOBAL_ERROR bit 1 stays until written");
    reg_write(GLOBAL_ERROR, 2);
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR bit 1 cleared");
    reg_write(IRQ_STATUS, 7);
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS.HARQ_INV_FULL cleared");
    for (int n = 100; n < 109; n++) reg_write(HARQ_INV_CLEAR, n);
    expect_table('{}, "after clearing every entry");
    reg_write(IRQ_ENABLE, 1);

    // a process entered before the completion error below, to be emptied by the reset
    first = ring_seq[3];
    post_harq(3, 30, 1'b1, 8'h04, K_KILL_ABORT);
    wait_cycles(150);
    abort(3, first, ABORT_KILLED, "abort before the reset");
    drain();
    expect_table('{30}, "before the reset");

    // completion write error halts the ring
    cpl_fail_next = 1'b1;
    post(0, 2, 8'h00);
    wait_cycles(800);
    expect_reg(GLOBAL_ERROR, 1, "GLOBAL_ERROR after a completion write error");
    expect_reg(CPL_PROD, cpl_seen, "CPL_PROD after a completion write error");
    reg_write(GLOBAL_ERROR, 1);
    expect_reg(GLOBAL_ERROR, 0, "GLOBAL_ERROR cleared");
    wait_cycles(300);
    expect_reg(CPL_PROD, cpl_seen, "CPL_PROD stays after the error");
    expected.delete();

    // reset in mid-traffic, then everything again from reset values
    post(1, 4, 8'h00);
    post_harq(3, 31, 1'b1, 8'h04);
    post_harq(4, 31, 1'b0);
    wait_cycles(40);
    reset_block(3);
    expected.delete();
    dispatch_at.delete();
    commit_at.delete();
    first_read_after_reset();
    check_reset_values();
    cpl_setup(48'h00AB_0000_1000, 16);
    cpl_seen = 0;
    ring_setup(2, 48'h0000_0200_0000, 16);
    reg_write(CONTROL, 1);
    post(2, 3, 8'h00);
    post_harq(2, 30, 1'b0);
    drain();
    if (!was_dispatched(2, 3)) fail("combining job after reset not dispatched");
    wait (alone_done);

    $display("%0d records checked, %0d descriptor fetches", records, fetch_requests);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
