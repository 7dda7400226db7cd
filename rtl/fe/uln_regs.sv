module uln_regs
  import uln_pkg::*;
#(
    parameter int unsigned JOB_SLOTS = 8,
    parameter int unsigned LANES = 384,
    parameter bit ENCODER_EN = 1'b1,
    parameter bit HARQ_EN = 1'b1,
    parameter bit RETRY_EN = 1'b1,
    parameter int unsigned NUM_CORES = 1
) (
    input logic clk,
    input logic rst_n,

    // register slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:2] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:2] s_axil_araddr,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    // global control
    output logic ctrl_enable,
    output logic ctrl_quiesce,
    output logic [NUM_QUEUES-1:0] arb_strict,
    output logic [7:0] arb_weight[NUM_QUEUES],
    output logic [OFFSET_W-1:0] offset_bg1,
    output logic [OFFSET_W-1:0] retry_offset_bg1,
    output logic [OFFSET_W-1:0] offset_bg2,
    output logic [OFFSET_W-1:0] retry_offset_bg2,
    output logic [AXI_ADDR_W-1:0] harq_base,
    output logic [31:0] harq_stride,
    output logic [HARQ_FMT_W-1:0] harq_format,

    // descriptor rings
    output logic [AXI_ADDR_W-1:0] ring_base[NUM_QUEUES],
    output logic [RING_IDX_W-1:0] ring_size[NUM_QUEUES],
    output logic [RING_IDX_W-1:0] ring_prod[NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] ring_enable,
    output logic [NUM_QUEUES-1:0] ring_enable_rise,
    output logic [NUM_QUEUES-1:0] fetch_error_clear,
    input logic [RING_IDX_W-1:0] ring_cons[NUM_QUEUES],
    input logic [SEQ_W-1:0] ring_seq[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] fetch_error,

    // completion ring
    output logic [AXI_ADDR_W-1:5] cpl_base,
    output logic [RING_IDX_W-1:0] cpl_size,
    output logic [RING_IDX_W-1:0] cpl_cons,
    output logic cpl_enable,
    output logic cpl_error_clear,
    input logic [RING_IDX_W-1:0] cpl_prod,
    input logic cpl_write_error,

    // interrupt
    output logic [2:0] irq_enable,
    output logic [15:0] coal_count,
    output logic [31:0] coal_timer,
    output logic irq_completion_clear,
    input logic [2:0] irq_status,
    input logic [15:0] irq_pending,

    // abort
    output logic abort_valid,
    output logic [QUEUE_W-1:0] abort_queue,
    output logic [SEQ_W-1:0] abort_seq,
    input logic abort_done,
    input logic [1:0] abort_status,
    input logic [PENDING_ABORTS-1:0] pending_valid,
    input logic [QUEUE_W-1:0] pending_queue[PENDING_ABORTS],
    input logic [SEQ_W-1:0] pending_seq[PENDING_ABORTS],

    // invalid-process table
    output logic harq_clear_valid,
    output logic [HARQ_PID_W-1:0] harq_clear_pid,
    output logic harq_full_error_clear,
    output logic irq_harq_full_clear,
    input logic [HARQ_INVALID_ENTRIES-1:0] harq_entry_valid,
    input logic [HARQ_PID_W-1:0] harq_entry_pid[HARQ_INVALID_ENTRIES],
    input logic [3:0] harq_entry_count,
    input logic harq_table_full,
    input logic harq_full_error,

    // block state
    input logic slots_empty,
    input logic axi_idle
);

  localparam int unsigned BASE_LSB = 6;
  localparam int unsigned CPL_BASE_LSB = 5;
  localparam int unsigned LOW_W = 32 - BASE_LSB;
  localparam int unsigned CPL_LOW_W = 32 - CPL_BASE_LSB;

  // global offsets
  localparam logic [7:0] REG_VERSION = 8'h00;
  localparam logic [7:0] REG_CAPABILITY = 8'h04;
  localparam logic [7:0] REG_CONTROL = 8'h08;
  localparam logic [7:0] REG_STATUS = 8'h0C;
  localparam logic [7:0] REG_GLOBAL_ERROR = 8'h10;
  localparam logic [7:0] REG_ARB_MODE = 8'h14;
  localparam logic [7:0] REG_ARB_WEIGHT_LO = 8'h18;
  localparam logic [7:0] REG_ARB_WEIGHT_HI = 8'h1C;
  localparam logic [7:0] REG_OFFSET_BG1 = 8'h20;
  localparam logic [7:0] REG_OFFSET_BG2 = 8'h24;
  localparam logic [7:0] REG_ABORT = 8'h30;
  localparam logic [7:0] REG_ABORT_STATUS = 8'h34;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h40;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h44;
  localparam logic [7:0] REG_COAL_COUNT = 8'h48;
  localparam logic [7:0] REG_COAL_TIMER = 8'h4C;
  localparam logic [7:0] REG_IRQ_PENDING = 8'h50;
  localparam logic [7:0] REG_HARQ_BASE_LO = 8'h60;
  localparam logic [7:0] REG_HARQ_BASE_HI = 8'h64;
  localparam logic [7:0] REG_HARQ_STRIDE = 8'h68;
  localparam logic [7:0] REG_HARQ_INV_STATUS = 8'h6C;
  localparam logic [7:0] REG_HARQ_INV_CLEAR = 8'h70;
  localparam logic [7:0] REG_HARQ_FORMAT = 8'h74;
  localparam logic [7:0] REG_HARQ_INV_ENTRY = 8'h80;
  localparam logic [7:0] REG_PENDING_ABORT = 8'hA0;

  // ring and completion offsets
  localparam logic [7:0] PAGE_GLOBAL = 8'h00;
  localparam logic [7:0] PAGE_RING = 8'h01;
  localparam logic [7:0] PAGE_CPL = 8'h02;
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_PROD = 3'd3;
  localparam logic [2:0] RING_CONS = 3'd4;
  localparam logic [2:0] RING_CTRL = 3'd5;
  localparam logic [2:0] RING_STATUS = 3'd6;
  localparam logic [2:0] RING_SEQ = 3'd7;
  localparam logic [7:0] REG_CPL_BASE_LO = 8'h00;
  localparam logic [7:0] REG_CPL_BASE_HI = 8'h04;
  localparam logic [7:0] REG_CPL_SIZE = 8'h08;
  localparam logic [7:0] REG_CPL_PROD = 8'h0C;
  localparam logic [7:0] REG_CPL_CONS = 8'h10;
  localparam logic [7:0] REG_CPL_CTRL = 8'h14;

  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] WEIGHT_RESET = 32'h0101_0101;
  localparam logic [31:0] OFFSET_BG1_RESET = 32'h0000_0302;
  localparam logic [31:0] OFFSET_BG2_RESET = 32'h0000_0203;

  localparam logic [31:0] CAPABILITY_VALUE = {
    8'h00, 4'(NUM_CORES), 4'(JOB_SLOTS), HARQ_EN, RETRY_EN, HARQ_EN, ENCODER_EN, 2'b00, 10'(LANES)
  };

  typedef enum logic [1:0] {
    WR_COLLECT,
    WR_ABORT,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ADDR,
    RD_DATA,
    RD_RESP
  } rd_state_e;

  wr_state_e wr_state;
  logic aw_held;
  logic w_held;
  logic [AXIL_ADDR_W-1:2] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic [AXIL_DATA_W/8-1:0] wr_strb;
  logic [AXIL_DATA_W-1:0] wr_mask;
  logic [AXIL_DATA_W-1:0] wr_bits;
  logic wr_exec;
  logic wr_global;
  logic wr_ring;
  logic wr_cpl;
  logic [7:0] wr_offset;
  logic [QUEUE_W-1:0] wr_queue;
  logic [2:0] wr_ring_reg;

  rd_state_e rd_state;
  logic [AXIL_ADDR_W-1:2] rd_addr;
  logic [QUEUE_W-1:0] rd_queue;
  logic [1:0] rd_page;
  logic [AXIL_DATA_W-1:0] global_word;
  logic [AXIL_DATA_W-1:0] ring_word;
  logic [AXIL_DATA_W-1:0] cpl_word;
  logic [AXIL_DATA_W-1:0] global_word_q;
  logic [AXIL_DATA_W-1:0] ring_word_q;
  logic [AXIL_DATA_W-1:0] cpl_word_q;
  logic read_blocked;

  // stored fields
  logic [31:0] weight_lo;
  logic [31:0] weight_hi;
  logic [63:0] weights;
  logic [31:0] offset_bg1_reg;
  logic [31:0] offset_bg2_reg;
  logic [AXI_ADDR_W-1:BASE_LSB] harq_base_reg;
  logic [31:BASE_LSB] harq_stride_reg;
  logic [HARQ_FMT_W-1:0] harq_format_next;
  logic [AXI_ADDR_W-1:BASE_LSB] ring_base_reg[NUM_QUEUES];
  logic [AXI_ADDR_W-1:CPL_BASE_LSB] cpl_base_reg;
  logic status_idle;
  logic status_quiesced;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // write channel
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign s_axil_bvalid = rst_n && (wr_state == WR_RESP);
  assign s_axil_bresp = 2'b00;

  assign wr_exec = (wr_state == WR_COLLECT) && aw_held && w_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_COLLECT;
      aw_held  <= 1'b0;
      w_held   <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end
      case (wr_state)
        WR_COLLECT: begin
          if (wr_exec) begin
            wr_state <= abort_valid ? WR_ABORT : WR_RESP;
          end
        end
        WR_ABORT: begin
          if (abort_done) begin
            wr_state <= WR_RESP;
          end
        end
        WR_RESP: begin
          if (s_axil_bready) begin
            wr_state <= WR_COLLECT;
            aw_held  <= 1'b0;
            w_held   <= 1'b0;
          end
        end
        default: wr_state <= WR_COLLECT;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      wr_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      wr_data <= s_axil_wdata;
      wr_strb <= s_axil_wstrb;
    end
  end

  // write decode
  always_comb begin
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      wr_mask[b*8+:8] = {8{wr_strb[b]}};
    end
  end

  assign wr_bits = wr_data & wr_mask;
  assign wr_offset = {wr_addr[7:2], 2'b00};
  assign wr_queue = wr_addr[7:5];
  assign wr_ring_reg = wr_addr[4:2];
  assign wr_global = wr_exec && (wr_addr[15:8] == PAGE_GLOBAL);
  assign wr_ring = wr_exec && (wr_addr[15:8] == PAGE_RING);
  assign wr_cpl = wr_exec && (wr_addr[15:8] == PAGE_CPL);

  // abort request
  assign abort_valid = wr_global && (wr_offset == REG_ABORT) && (wr_strb != '0);
  assign abort_queue = wr_bits[QUEUE_W-1:0];
  assign abort_seq = wr_bits[31:16];

  // write-one-to-clear pulses
  assign cpl_error_clear = wr_global && (wr_offset == REG_GLOBAL_ERROR) && wr_bits[0];
  assign irq_completion_clear = wr_global && (wr_offset == REG_IRQ_STATUS) && wr_bits[0];
  assign irq_harq_full_clear = wr_global && (wr_offset == REG_IRQ_STATUS) && wr_bits[2];
  assign harq_full_error_clear = wr_global && (wr_offset == REG_GLOBAL_ERROR) && wr_bits[1];

  // invalid-process table clear
  assign harq_clear_valid = wr_global && (wr_offset == REG_HARQ_INV_CLEAR) && (wr_strb != '0);
  assign harq_clear_pid = wr_bits[HARQ_PID_W-1:0];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      fetch_error_clear[q] = (wr_global && (wr_offset == REG_GLOBAL_ERROR) && wr_bits[8+q])
          || (wr_ring && (wr_queue == QUEUE_W'(q)) && (wr_ring_reg == RING_STATUS) && wr_bits[0]);
      ring_enable_rise[q] = wr_ring && (wr_queue == QUEUE_W'(q)) && (wr_ring_reg == RING_CTRL)
          && wr_bits[0] && !ring_enable[q];
    end
  end

  // format 3 is reserved, so a write that would store it leaves the register as it was
  assign harq_format_next = HARQ_FMT_W'(merge(32'(harq_format), wr_data, wr_mask));

  // global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_quiesce <= 1'b0;
      arb_strict <= '0;
      weight_lo <= WEIGHT_RESET;
      weight_hi <= WEIGHT_RESET;
      offset_bg1_reg <= OFFSET_BG1_RESET;
      offset_bg2_reg <= OFFSET_BG2_RESET;
      irq_enable <= '0;
      coal_count <= 16'd1;
      coal_timer <= '0;
      harq_base_reg <= '0;
      harq_stride_reg <= '0;
      harq_format <= HARQ_FMT_8BIT;
    end else if (wr_global) begin
      case (wr_offset)
        REG_CONTROL: begin
          if (wr_strb[0]) begin
            ctrl_enable  <= wr_data[0];
            ctrl_quiesce <= wr_data[1];
          end
        end
        REG_ARB_MODE: begin
          if (wr_strb[0]) begin
            arb_strict <= wr_data[7:0];
          end
        end
        REG_ARB_WEIGHT_LO: weight_lo <= merge(weight_lo, wr_data, wr_mask);
        REG_ARB_WEIGHT_HI: weight_hi <= merge(weight_hi, wr_data, wr_mask);
        REG_OFFSET_BG1: offset_bg1_reg <= merge(offset_bg1_reg, wr_data, wr_mask) & 32'h0000_1F1F;
        REG_OFFSET_BG2: offset_bg2_reg <= merge(offset_bg2_reg, wr_data, wr_mask) & 32'h0000_1F1F;
        REG_IRQ_ENABLE: begin
          if (wr_strb[0]) begin
            irq_enable <= wr_data[2:0];
          end
        end
        REG_COAL_COUNT: coal_count <= 16'(merge({16'h0, coal_count}, wr_data, wr_mask));
        REG_COAL_TIMER: coal_timer <= merge(coal_timer, wr_data, wr_mask);
        REG_HARQ_BASE_LO: begin
          harq_base_reg[31:BASE_LSB] <=
              LOW_W'(merge({harq_base_reg[31:BASE_LSB], 6'b0}, wr_data, wr_mask) >> BASE_LSB);
        end
        REG_HARQ_BASE_HI: begin
          harq_base_reg[AXI_ADDR_W-1:32] <=
              16'(merge({16'h0, harq_base_reg[AXI_ADDR_W-1:32]}, wr_data, wr_mask));
        end
        REG_HARQ_STRIDE: begin
          harq_stride_reg <= LOW_W'(merge({harq_stride_reg, 6'b0}, wr_data, wr_mask) >> BASE_LSB);
        end
        REG_HARQ_FORMAT: begin
          if (harq_format_next != HARQ_FMT_W'(3)) begin
            harq_format <= harq_format_next;
          end
        end
        default: ;
      endcase
    end
  end

  assign weights = {weight_hi, weight_lo};

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      arb_weight[q] = weights[q*8+:8];
    end
  end

  assign offset_bg1 = offset_bg1_reg[OFFSET_W-1:0];
  assign retry_offset_bg1 = offset_bg1_reg[8+:OFFSET_W];
  assign offset_bg2 = offset_bg2_reg[OFFSET_W-1:0];
  assign retry_offset_bg2 = offset_bg2_reg[8+:OFFSET_W];
  assign harq_base = {harq_base_reg, 6'b0};
  assign harq_stride = {harq_stride_reg, 6'b0};

  // ring registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ring_base_reg[q] <= '0;
        ring_size[q] <= '0;
        ring_prod[q] <= '0;
      end
      ring_enable <= '0;
    end else if (wr_ring) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (wr_queue == QUEUE_W'(q)) begin
          case (wr_ring_reg)
            RING_BASE_LO: begin
              ring_base_reg[q][31:BASE_LSB] <= LOW_W
                  '(merge({ring_base_reg[q][31:BASE_LSB], 6'b0}, wr_data, wr_mask) >> BASE_LSB);
            end
            RING_BASE_HI: begin
              ring_base_reg[q][AXI_ADDR_W-1:32] <=
                  16'(merge({16'h0, ring_base_reg[q][AXI_ADDR_W-1:32]}, wr_data, wr_mask));
            end
            RING_SIZE: ring_size[q] <= 16'(merge({16'h0, ring_size[q]}, wr_data, wr_mask));
            RING_PROD: ring_prod[q] <= 16'(merge({16'h0, ring_prod[q]}, wr_data, wr_mask));
            RING_CTRL: begin
              if (wr_strb[0]) begin
                ring_enable[q] <= wr_data[0];
              end
            end
            default:   ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ring_base[q] = {ring_base_reg[q], 6'b0};
    end
  end

  // completion ring registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_base_reg <= '0;
      cpl_size <= '0;
      cpl_cons <= '0;
      cpl_enable <= 1'b0;
    end else if (wr_cpl) begin
      case (wr_offset)
        REG_CPL_BASE_LO: begin
          cpl_base_reg[31:CPL_BASE_LSB] <= CPL_LOW_W
              '(merge({cpl_base_reg[31:CPL_BASE_LSB], 5'b0}, wr_data, wr_mask) >> CPL_BASE_LSB);
        end
        REG_CPL_BASE_HI: begin
          cpl_base_reg[AXI_ADDR_W-1:32] <=
              16'(merge({16'h0, cpl_base_reg[AXI_ADDR_W-1:32]}, wr_data, wr_mask));
        end
        REG_CPL_SIZE: cpl_size <= 16'(merge({16'h0, cpl_size}, wr_data, wr_mask));
        REG_CPL_CONS: cpl_cons <= 16'(merge({16'h0, cpl_cons}, wr_data, wr_mask));
        REG_CPL_CTRL: begin
          if (wr_strb[0]) begin
            cpl_enable <= wr_data[0];
          end
        end
        default: ;
      endcase
    end
  end

  assign cpl_base = cpl_base_reg;

  // status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_idle <= 1'b1;
      status_quiesced <= 1'b0;
    end else begin
      status_idle <= slots_empty && axi_idle;
      status_quiesced <= ctrl_quiesce && slots_empty;
    end
  end

  // read channel
  assign s_axil_arready = rst_n && (rd_state == RD_IDLE);
  assign s_axil_rvalid  = rst_n && (rd_state == RD_RESP);
  assign s_axil_rresp   = 2'b00;

  // a read waits for a write that is complete but not yet answered, so the
  // read returns the written value
  assign read_blocked   = aw_held && w_held && (wr_state != WR_RESP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state <= RD_IDLE;
    end else begin
      case (rd_state)
        RD_IDLE: begin
          if (s_axil_arvalid) begin
            rd_state <= RD_ADDR;
          end
        end
        RD_ADDR: begin
          if (!read_blocked) begin
            rd_state <= RD_DATA;
          end
        end
        RD_DATA: rd_state <= RD_RESP;
        RD_RESP: begin
          if (s_axil_rready) begin
            rd_state <= RD_IDLE;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  // global page
  always_comb begin
    global_word = '0;
    case ({
      rd_addr[7:2], 2'b00
    })
      REG_VERSION: global_word = VERSION_VALUE;
      REG_CAPABILITY: global_word = CAPABILITY_VALUE;
      REG_CONTROL: global_word = {30'h0, ctrl_quiesce, ctrl_enable};
      REG_STATUS: global_word = {30'h0, status_quiesced, status_idle};
      REG_GLOBAL_ERROR: global_word = {16'h0, fetch_error, 6'h0, harq_full_error, cpl_write_error};
      REG_ARB_MODE: global_word = {24'h0, arb_strict};
      REG_ARB_WEIGHT_LO: global_word = weight_lo;
      REG_ARB_WEIGHT_HI: global_word = weight_hi;
      REG_OFFSET_BG1: global_word = offset_bg1_reg;
      REG_OFFSET_BG2: global_word = offset_bg2_reg;
      REG_ABORT_STATUS: global_word = {30'h0, abort_status};
      REG_IRQ_STATUS: global_word = {29'h0, irq_status};
      REG_IRQ_ENABLE: global_word = {29'h0, irq_enable};
      REG_COAL_COUNT: global_word = {16'h0, coal_count};
      REG_COAL_TIMER: global_word = coal_timer;
      REG_IRQ_PENDING: global_word = {16'h0, irq_pending};
      REG_HARQ_BASE_LO: global_word = {harq_base_reg[31:BASE_LSB], 6'b0};
      REG_HARQ_BASE_HI: global_word = {16'h0, harq_base_reg[AXI_ADDR_W-1:32]};
      REG_HARQ_STRIDE: global_word = {harq_stride_reg, 6'b0};
      REG_HARQ_INV_STATUS: global_word = {23'h0, harq_table_full, 4'h0, harq_entry_count};
      REG_HARQ_FORMAT: global_word = 32'(harq_format);
      default: begin
        for (int i = 0; i < HARQ_INVALID_ENTRIES; i++) begin
          if ({rd_addr[7:2], 2'b00} == REG_HARQ_INV_ENTRY + 8'(4 * i)) begin
            global_word = {harq_entry_valid[i], 15'h0, harq_entry_pid[i]};
          end
        end
        for (int i = 0; i < PENDING_ABORTS; i++) begin
          if ({rd_addr[7:2], 2'b00} == REG_PENDING_ABORT + 8'(4 * i)) begin
            global_word = {pending_seq[i], pending_valid[i], 12'h0, pending_queue[i]};
          end
        end
      end
    endcase
  end

  // ring page
  assign rd_queue = rd_addr[7:5];

  always_comb begin
    ring_word = '0;
    case (rd_addr[4:2])
      RING_BASE_LO: ring_word = {ring_base_reg[rd_queue][31:BASE_LSB], 6'b0};
      RING_BASE_HI: ring_word = {16'h0, ring_base_reg[rd_queue][AXI_ADDR_W-1:32]};
      RING_SIZE: ring_word = {16'h0, ring_size[rd_queue]};
      RING_PROD: ring_word = {16'h0, ring_prod[rd_queue]};
      RING_CONS: ring_word = {16'h0, ring_cons[rd_queue]};
      RING_CTRL: ring_word = {31'h0, ring_enable[rd_queue]};
      RING_STATUS: ring_word = {31'h0, fetch_error[rd_queue]};
      RING_SEQ: ring_word = {16'h0, ring_seq[rd_queue]};
      default: ;
    endcase
  end

  // completion page
  always_comb begin
    cpl_word = '0;
    case ({
      rd_addr[7:2], 2'b00
    })
      REG_CPL_BASE_LO: cpl_word = {cpl_base_reg[31:CPL_BASE_LSB], 5'b0};
      REG_CPL_BASE_HI: cpl_word = {16'h0, cpl_base_reg[AXI_ADDR_W-1:32]};
      REG_CPL_SIZE: cpl_word = {16'h0, cpl_size};
      REG_CPL_PROD: cpl_word = {16'h0, cpl_prod};
      REG_CPL_CONS: cpl_word = {16'h0, cpl_cons};
      REG_CPL_CTRL: cpl_word = {31'h0, cpl_enable};
      default: ;
    endcase
  end

  // two-stage read mux
  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      rd_addr <= s_axil_araddr;
    end
    if (rd_state == RD_ADDR) begin
      global_word_q <= global_word;
      ring_word_q <= ring_word;
      cpl_word_q <= cpl_word;
      case (rd_addr[15:8])
        PAGE_GLOBAL: rd_page <= 2'd0;
        PAGE_RING: rd_page <= 2'd1;
        PAGE_CPL: rd_page <= 2'd2;
        default: rd_page <= 2'd3;
      endcase
    end
    if (rd_state == RD_DATA) begin
      case (rd_page)
        2'd0: s_axil_rdata <= global_word_q;
        2'd1: s_axil_rdata <= ring_word_q;
        2'd2: s_axil_rdata <= cpl_word_q;
        default: s_axil_rdata <= '0;
      endcase
    end
  end

endmodule
