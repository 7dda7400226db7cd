module uln_top
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned JOB_SLOTS = 8,
    parameter bit ENCODER_EN = 1'b1,
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    // data master
    output logic [AXI_ID_W-1:0] m_axi_data_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_data_awaddr,
    output logic [7:0] m_axi_data_awlen,
    output logic [2:0] m_axi_data_awsize,
    output logic [1:0] m_axi_data_awburst,
    output logic [3:0] m_axi_data_awcache,
    output logic [2:0] m_axi_data_awprot,
    output logic m_axi_data_awvalid,
    input logic m_axi_data_awready,
    output logic [AXI_DATA_W-1:0] m_axi_data_wdata,
    output logic [AXI_BYTES-1:0] m_axi_data_wstrb,
    output logic m_axi_data_wlast,
    output logic m_axi_data_wvalid,
    input logic m_axi_data_wready,
    input logic [AXI_ID_W-1:0] m_axi_data_bid,
    input logic [1:0] m_axi_data_bresp,
    input logic m_axi_data_bvalid,
    output logic m_axi_data_bready,
    output logic [AXI_ID_W-1:0] m_axi_data_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_data_araddr,
    output logic [7:0] m_axi_data_arlen,
    output logic [2:0] m_axi_data_arsize,
    output logic [1:0] m_axi_data_arburst,
    output logic [3:0] m_axi_data_arcache,
    output logic [2:0] m_axi_data_arprot,
    output logic m_axi_data_arvalid,
    input logic m_axi_data_arready,
    input logic [AXI_ID_W-1:0] m_axi_data_rid,
    input logic [AXI_DATA_W-1:0] m_axi_data_rdata,
    input logic [1:0] m_axi_data_rresp,
    input logic m_axi_data_rlast,
    input logic m_axi_data_rvalid,
    output logic m_axi_data_rready,

    // harq master
    output logic [AXI_ID_W-1:0] m_axi_harq_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_harq_awaddr,
    output logic [7:0] m_axi_harq_awlen,
    output logic [2:0] m_axi_harq_awsize,
    output logic [1:0] m_axi_harq_awburst,
    output logic [3:0] m_axi_harq_awcache,
    output logic [2:0] m_axi_harq_awprot,
    output logic m_axi_harq_awvalid,
    input logic m_axi_harq_awready,
    output logic [AXI_DATA_W-1:0] m_axi_harq_wdata,
    output logic [AXI_BYTES-1:0] m_axi_harq_wstrb,
    output logic m_axi_harq_wlast,
    output logic m_axi_harq_wvalid,
    input logic m_axi_harq_wready,
    input logic [AXI_ID_W-1:0] m_axi_harq_bid,
    input logic [1:0] m_axi_harq_bresp,
    input logic m_axi_harq_bvalid,
    output logic m_axi_harq_bready,
    output logic [AXI_ID_W-1:0] m_axi_harq_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_harq_araddr,
    output logic [7:0] m_axi_harq_arlen,
    output logic [2:0] m_axi_harq_arsize,
    output logic [1:0] m_axi_harq_arburst,
    output logic [3:0] m_axi_harq_arcache,
    output logic [2:0] m_axi_harq_arprot,
    output logic m_axi_harq_arvalid,
    input logic m_axi_harq_arready,
    input logic [AXI_ID_W-1:0] m_axi_harq_rid,
    input logic [AXI_DATA_W-1:0] m_axi_harq_rdata,
    input logic [1:0] m_axi_harq_rresp,
    input logic m_axi_harq_rlast,
    input logic m_axi_harq_rvalid,
    output logic m_axi_harq_rready,

    output logic irq
);

  localparam int unsigned NUM_CORES = DEC_CORES;
  localparam int unsigned LOAD_FILL = 0;
  localparam int unsigned LOAD_COMB = 1;
  localparam int unsigned LOADS = 2;
  localparam int unsigned DATA_RD_CLIENTS = 4;
  localparam int unsigned DATA_WR_CLIENTS = 4;

  // data master clients: reads fetch, llr, csi, transport block; writes payload, coded bits,
  // reports, completions
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_LLR = 1;
  localparam int unsigned RD_CSI = 2;
  localparam int unsigned RD_TB = 3;
  localparam int unsigned WR_PAYLOAD = 0;
  localparam int unsigned WR_CODED = 1;
  localparam int unsigned WR_REPORT = 2;
  localparam int unsigned WR_COMPLETION = 3;

  uln_dma_rd_if data_rd[DATA_RD_CLIENTS] ();
  uln_dma_wr_if data_wr[DATA_WR_CLIENTS] ();
  uln_dma_rd_if harq_rd[1] ();
  uln_dma_wr_if harq_wr[1] ();
  uln_job_if dispatch ();
  uln_job_done_if job_done ();
  uln_job_done_if dec_done ();
  uln_job_done_if enc_done ();
  uln_blk_if blk ();
  uln_blk_if dec_blk ();
  uln_blk_if enc_blk ();
  uln_fill_if fill ();
  uln_fill_if fill_rr ();
  uln_cb_if #(.LANES(LANES)) cb ();
  uln_chan_fill_if #(.LANES(LANES)) load[LOADS] ();
  uln_chan_fill_if #(.LANES(LANES)) core_load[LOADS*NUM_CORES] ();
  uln_core_if #(.LANES(LANES)) core[NUM_CORES] ();

  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;
  logic [MAX_JOB_SLOTS-1:0] data_slot_error;
  logic [MAX_JOB_SLOTS-1:0] data_slot_busy;
  logic data_idle;
  logic [MAX_JOB_SLOTS-1:0] harq_slot_error;
  logic [MAX_JOB_SLOTS-1:0] harq_slot_busy;
  logic harq_idle;
  logic [OFFSET_W-1:0] offset_bg1;
  logic [OFFSET_W-1:0] retry_offset_bg1;
  logic [OFFSET_W-1:0] offset_bg2;
  logic [OFFSET_W-1:0] retry_offset_bg2;
  logic [AXI_ADDR_W-1:0] harq_base;
  logic [31:0] harq_stride;
  logic [HARQ_FMT_W-1:0] harq_format;

  // job front end
  uln_job_fe #(
      .JOB_SLOTS(JOB_SLOTS),
      .LANES(LANES),
      .ENCODER_EN(ENCODER_EN),
      .HARQ_EN(HARQ_EN),
      .RETRY_EN(RETRY_EN),
      .NUM_CORES(NUM_CORES)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .fetch_rd(data_rd[RD_FETCH]),
      .cpl_wr(data_wr[WR_COMPLETION]),
      .dispatch(dispatch),
      .done(job_done),
      .slot_job(slot_job),
      .kill(kill),
      .slot_bus_error(data_slot_error | harq_slot_error),
      .slot_busy(data_slot_busy | harq_slot_busy),
      .axi_idle(data_idle && harq_idle),
      .offset_bg1(offset_bg1),
      .retry_offset_bg1(retry_offset_bg1),
      .offset_bg2(offset_bg2),
      .retry_offset_bg2(retry_offset_bg2),
      .harq_base(harq_base),
      .harq_stride(harq_stride),
      .harq_format(harq_format),
      .irq(irq)
  );

  // data master; descriptor fetches and completion records are neither counted nor killed per slot
  uln_dma_master #(
      .NUM_RD(DATA_RD_CLIENTS),
      .NUM_WR(DATA_WR_CLIENTS),
      .RD_ID_BASE(0),
      .WR_ID_BASE(4),
      .RD_BUSY_MASK(4'b1110),
      .WR_BUSY_MASK(4'b0111),
      .RD_BUF_BEATS({32'd64, 32'd192, 32'd320, 32'd64})
  ) u_dma_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd(data_rd),
      .wr(data_wr),
      .m_axi_awid(m_axi_data_awid),
      .m_axi_awaddr(m_axi_data_awaddr),
      .m_axi_awlen(m_axi_data_awlen),
      .m_axi_awsize(m_axi_data_awsize),
      .m_axi_awburst(m_axi_data_awburst),
      .m_axi_awcache(m_axi_data_awcache),
      .m_axi_awprot(m_axi_data_awprot),
      .m_axi_awvalid(m_axi_data_awvalid),
      .m_axi_awready(m_axi_data_awready),
      .m_axi_wdata(m_axi_data_wdata),
      .m_axi_wstrb(m_axi_data_wstrb),
      .m_axi_wlast(m_axi_data_wlast),
      .m_axi_wvalid(m_axi_data_wvalid),
      .m_axi_wready(m_axi_data_wready),
      .m_axi_bid(m_axi_data_bid),
      .m_axi_bresp(m_axi_data_bresp),
      .m_axi_bvalid(m_axi_data_bvalid),
      .m_axi_bready(m_axi_data_bready),
      .m_axi_arid(m_axi_data_arid),
      .m_axi_araddr(m_axi_data_araddr),
      .m_axi_arlen(m_axi_data_arlen),
      .m_axi_arsize(m_axi_data_arsize),
      .m_axi_arburst(m_axi_data_arburst),
      .m_axi_arcache(m_axi_data_arcache),
      .m_axi_arprot(m_axi_data_arprot),
      .m_axi_arvalid(m_axi_data_arvalid),
      .m_axi_arready(m_axi_data_arready),
      .m_axi_rid(m_axi_data_rid),
      .m_axi_rdata(m_axi_data_rdata),
      .m_axi_rresp(m_axi_data_rresp),
      .m_axi_rlast(m_axi_data_rlast),
      .m_axi_rvalid(m_axi_data_rvalid),
      .m_axi_rready(m_axi_data_rready),
      .kill(kill),
      .slot_error(data_slot_error),
      .slot_busy(data_slot_busy),
      .idle(data_idle)
  );

  // segmentation and parameters
  uln_seg_calc #(
      .LANES(LANES),
      .ENCODER_EN(ENCODER_EN),
      .HARQ_EN(HARQ_EN),
      .RETRY_EN(RETRY_EN)
  ) u_seg (
      .clk(clk),
      .rst_n(rst_n),
      .job(dispatch),
      .offset_bg1(offset_bg1),
      .retry_offset_bg1(retry_offset_bg1),
      .offset_bg2(offset_bg2),
      .retry_offset_bg2(retry_offset_bg2),
      .harq_stride(harq_stride),
      .harq_format(harq_format),
      .kill(kill),
      .blk(blk)
  );

  // encode path, or decode only
  if (ENCODER_EN) begin : g_encoder
    uln_blk_split u_split (
        .blk(blk),
        .slot_job(slot_job),
        .dec(dec_blk),
        .enc(enc_blk)
    );

    uln_enc_path #(
        .LANES(LANES)
    ) u_enc (
        .clk(clk),
        .rst_n(rst_n),
        .blk(enc_blk),
        .slot_job(slot_job),
        .kill(kill),
        .tb_rd(data_rd[RD_TB]),
        .coded_wr(data_wr[WR_CODED]),
        .done(enc_done)
    );

    uln_done_arb u_done_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .dec  (dec_done),
        .enc  (enc_done),
        .done (job_done)
    );
  end else begin : g_no_encoder
    assign dec_blk.valid = blk.valid;
    assign dec_blk.kind = blk.kind;
    assign dec_blk.slot = blk.slot;
    assign dec_blk.params = blk.params;
    assign dec_blk.llr_offset = blk.llr_offset;
    assign dec_blk.csi_offset = blk.csi_offset;
    assign dec_blk.end_status = blk.end_status;
    assign blk.ready = dec_blk.ready;

    assign job_done.valid = dec_done.valid;
    assign job_done.slot = dec_done.slot;
    assign job_done.result = dec_done.result;
    assign dec_done.ready = job_done.ready;

    assign data_rd[RD_TB].req_valid = 1'b0;
    assign data_rd[RD_TB].req_addr = '0;
    assign data_rd[RD_TB].req_len = '0;
    assign data_rd[RD_TB].req_slot = '0;
    assign data_rd[RD_TB].rsp_ready = 1'b1;
    assign data_wr[WR_CODED].req_valid = 1'b0;
    assign data_wr[WR_CODED].req_addr = '0;
    assign data_wr[WR_CODED].req_len = '0;
    assign data_wr[WR_CODED].req_slot = '0;
    assign data_wr[WR_CODED].dat_valid = 1'b0;
    assign data_wr[WR_CODED].dat_data = '0;
    assign data_wr[WR_CODED].dat_count = '0;
    assign data_wr[WR_CODED].dat_last = 1'b0;
  end

  // block sequencing over the cores
  uln_dec_seq #(
      .LANES(LANES),
      .NUM_CORES(NUM_CORES)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .blk(dec_blk),
      .slot_job(slot_job),
      .kill(kill),
      .fill(fill),
      .core(core),
      .cb(cb)
  );

  // harq combining between the sequencer and the input path, or a straight connection
  if (HARQ_EN) begin : g_harq
    uln_harq_combine #(
        .LANES(LANES)
    ) u_harq (
        .clk(clk),
        .rst_n(rst_n),
        .fill_in(fill),
        .fill_out(fill_rr),
        .bank(load[LOAD_COMB]),
        .harq_rd(harq_rd[0]),
        .harq_wr(harq_wr[0]),
        .slot_job(slot_job),
        .kill(kill),
        .harq_base(harq_base),
        .harq_stride(harq_stride)
    );

    uln_dma_master #(
        .NUM_RD(1),
        .NUM_WR(1),
        .RD_ID_BASE(0),
        .WR_ID_BASE(1),
        .RD_BUSY_MASK(1'b1),
        .WR_BUSY_MASK(1'b1),
        .RD_BUF_BEATS({32'd256})
    ) u_dma_harq (
        .clk(clk),
        .rst_n(rst_n),
        .rd(harq_rd),
        .wr(harq_wr),
        .m_axi_awid(m_axi_harq_awid),
        .m_axi_awaddr(m_axi_harq_awaddr),
        .m_axi_awlen(m_axi_harq_awlen),
        .m_axi_awsize(m_axi_harq_awsize),
        .m_axi_awburst(m_axi_harq_awburst),
        .m_axi_awcache(m_axi_harq_awcache),
        .m_axi_awprot(m_axi_harq_awprot),
        .m_axi_awvalid(m_axi_harq_awvalid),
        .m_axi_awready(m_axi_harq_awready),
        .m_axi_wdata(m_axi_harq_wdata),
        .m_axi_wstrb(m_axi_harq_wstrb),
        .m_axi_wlast(m_axi_harq_wlast),
        .m_axi_wvalid(m_axi_harq_wvalid),
        .m_axi_wready(m_axi_harq_wready),
        .m_axi_bid(m_axi_harq_bid),
        .m_axi_bresp(m_axi_harq_bresp),
        .m_axi_bvalid(m_axi_harq_bvalid),
        .m_axi_bready(m_axi_harq_bready),
        .m_axi_arid(m_axi_harq_arid),
        .m_axi_araddr(m_axi_harq_araddr),
        .m_axi_arlen(m_axi_harq_arlen),
        .m_axi_arsize(m_axi_harq_arsize),
        .m_axi_arburst(m_axi_harq_arburst),
        .m_axi_arcache(m_axi_harq_arcache),
        .m_axi_arprot(m_axi_harq_arprot),
        .m_axi_arvalid(m_axi_harq_arvalid),
        .m_axi_arready(m_axi_harq_arready),
        .m_axi_rid(m_axi_harq_rid),
        .m_axi_rdata(m_axi_harq_rdata),
        .m_axi_rresp(m_axi_harq_rresp),
        .m_axi_rlast(m_axi_harq_rlast),
        .m_axi_rvalid(m_axi_harq_rvalid),
        .m_axi_rready(m_axi_harq_rready),
        .kill(kill),
        .slot_error(harq_slot_error),
        .slot_busy(harq_slot_busy),
        .idle(harq_idle)
    );
  end else begin : g_no_harq
    assign fill_rr.cmd_valid = fill.cmd_valid;
    assign fill_rr.cmd_slot = fill.cmd_slot;
    assign fill_rr.cmd_core = fill.cmd_core;
    assign fill_rr.cmd_bank = fill.cmd_bank;
    assign fill_rr.cmd_params = fill.cmd_params;
    assign fill_rr.cmd_llr_addr = fill.cmd_llr_addr;
    assign fill_rr.cmd_csi_addr = fill.cmd_csi_addr;
    assign fill_rr.cmd_csi_en = fill.cmd_csi_en;
    assign fill_rr.cmd_scale = fill.cmd_scale;
    assign fill.cmd_ready = fill_rr.cmd_ready;
    assign fill.done_valid = fill_rr.done_valid;
    assign fill.done_core = fill_rr.done_core;
    assign fill.done_bank = fill_rr.done_bank;
    assign fill.done_top_col = fill_rr.done_top_col;
    assign fill.done_written = fill_rr.done_written;

    assign load[LOAD_COMB].core = 1'b0;
    assign load[LOAD_COMB].rd_en = 1'b0;
    assign load[LOAD_COMB].rd_bank = 1'b0;
    assign load[LOAD_COMB].rd_col = '0;
    assign load[LOAD_COMB].wr_en = 1'b0;
    assign load[LOAD_COMB].wr_bank = 1'b0;
    assign load[LOAD_COMB].wr_col = '0;
    assign load[LOAD_COMB].wr_data = '0;

    assign harq_slot_error = '0;
    assign harq_slot_busy = '0;
    assign harq_idle = 1'b1;

    // harq master held idle
    assign m_axi_harq_awid = '0;
    assign m_axi_harq_awaddr = '0;
    assign m_axi_harq_awlen = '0;
    assign m_axi_harq_awsize = '0;
    assign m_axi_harq_awburst = '0;
    assign m_axi_harq_awcache = '0;
    assign m_axi_harq_awprot = '0;
    assign m_axi_harq_awvalid = 1'b0;
    assign m_axi_harq_wdata = '0;
    assign m_axi_harq_wstrb = '0;
    assign m_axi_harq_wlast = 1'b0;
    assign m_axi_harq_wvalid = 1'b0;
    assign m_axi_harq_bready = 1'b0;
    assign m_axi_harq_arid = '0;
    assign m_axi_harq_araddr = '0;
    assign m_axi_harq_arlen = '0;
    assign m_axi_harq_arsize = '0;
    assign m_axi_harq_arburst = '0;
    assign m_axi_harq_arcache = '0;
    assign m_axi_harq_arprot = '0;
    assign m_axi_harq_arvalid = 1'b0;
    assign m_axi_harq_rready = 1'b0;
  end

  // llr scaling and rate recovery
  uln_input_path #(
      .LANES(LANES)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(fill_rr),
      .llr_rd(data_rd[RD_LLR]),
      .csi_rd(data_rd[RD_CSI]),
      .bank(load[LOAD_FILL])
  );

  // decoder cores
  // both load ports fan out to every core, and a core returns zero read data unless it was addressed
  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  column_t load_rd_part[LOADS][NUM_CORES];

  for (genvar port = 0; port < LOADS; port++) begin : g_load
    for (genvar index = 0; index < NUM_CORES; index++) begin : g_core
      localparam int unsigned TARGET = port * NUM_CORES + index;

      assign core_load[TARGET].core = load[port].core;
      assign core_load[TARGET].rd_en = load[port].rd_en;
      assign core_load[TARGET].rd_bank = load[port].rd_bank;
      assign core_load[TARGET].rd_col = load[port].rd_col;
      assign core_load[TARGET].wr_en = load[port].wr_en;
      assign core_load[TARGET].wr_bank = load[port].wr_bank;
      assign core_load[TARGET].wr_col = load[port].wr_col;
      assign core_load[TARGET].wr_data = load[port].wr_data;
      assign load_rd_part[port][index] = core_load[TARGET].rd_data;
    end

    always_comb begin
      load[port].rd_data = '0;
      for (int index = 0; index < NUM_CORES; index++) begin
        load[port].rd_data = load[port].rd_data | load_rd_part[port][index];
      end
    end
  end

  for (genvar index = 0; index < NUM_CORES; index++) begin : g_core
    uln_dec_core #(
        .LANES(LANES),
        .RETRY_EN(RETRY_EN)
    ) u_core (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(1'(index)),
        .fill(core_load[LOAD_FILL*NUM_CORES+index]),
        .comb(core_load[LOAD_COMB*NUM_CORES+index]),
        .ctl(core[index]),
        .kill(kill)
    );
  end

  // concatenation, payload and reports
  uln_cb_concat #(
      .LANES(LANES)
  ) u_concat (
      .clk(clk),
      .rst_n(rst_n),
      .cb(cb),
      .slot_job(slot_job),
      .kill(kill),
      .out_wr(data_wr[WR_PAYLOAD]),
      .report_wr(data_wr[WR_REPORT]),
      .done(dec_done)
  );

endmodule
