module tb_harq_unit;
  import uln_pkg::*;
  import harq_unit_pkg::*;

  parameter int unsigned LANES = 384;
  parameter int unsigned RD_BUF_BEATS = 256;
  parameter int unsigned SEED = 5;

  localparam int unsigned WINDOW_W = 22;
  localparam int unsigned WORDS = 1 << (WINDOW_W - 6);
  localparam logic [AXI_ADDR_W-1:0] MEM_BASE = 48'h5A5_0000_0000;
  localparam longint STALL_LIMIT = 100_000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned IDLE_CYCLES = 20;
  localparam int unsigned KILL_DELAY = 3;
  localparam int unsigned PAGE_BYTES = 4096;

  typedef harq_case#(LANES) case_t;
  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned blocks_checked = 0;

  always #2 clk = ~clk;

  // design and its surroundings
  uln_fill_if fill_in ();
  uln_fill_if fill_out ();
  uln_chan_fill_if #(.LANES(LANES)) comb ();
  uln_chan_fill_if #(.LANES(LANES)) fill_port ();
  uln_chan_fill_if #(.LANES(LANES)) core_fill[2] ();
  uln_chan_fill_if #(.LANES(LANES)) core_comb[2] ();
  uln_dma_rd_if harq_rd[1] ();
  uln_dma_wr_if harq_wr[1] ();

  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill = '0;
  logic [MAX_JOB_SLOTS-1:0] slot_error;
  logic [MAX_JOB_SLOTS-1:0] slot_busy;
  logic master_idle;
  logic [AXI_ADDR_W-1:0] harq_base = '0;
  logic [31:0] harq_stride = '0;

  uln_harq_combine #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fill_in(fill_in),
      .fill_out(fill_out),
      .bank(comb),
      .harq_rd(harq_rd[0]),
      .harq_wr(harq_wr[0]),
      .slot_job(slot_job),
      .kill(kill),
      .harq_base(harq_base),
      .harq_stride(harq_stride)
  );

  `include "uln_dma_tb_axi.svh"

  uln_dma_master #(
      .NUM_RD(1),
      .NUM_WR(1),
      .RD_ID_BASE(0),
      .WR_ID_BASE(1),
      .RD_BUSY_MASK(1'b1),
      .WR_BUSY_MASK(1'b1),
      .RD_BUF_BEATS({RD_BUF_BEATS})
  ) u_master (
      .clk(clk),
      .rst_n(rst_n),
      .rd(harq_rd),
      .wr(harq_wr),
      `ULN_DMA_TB_M_AXI,
      .kill(kill),
      .slot_error(slot_error),
      .slot_busy(slot_busy),
      .idle(master_idle)
  );

  // two cores' channel memories, as the top fans them out
  column_t fill_rd_part[2];
  column_t comb_rd_part[2];

  for (genvar index = 0; index < 2; index++) begin : g_core
    assign core_fill[index].core = fill_port.core;
    assign core_fill[index].rd_en = fill_port.rd_en;
    assign core_fill[index].rd_bank = fill_port.rd_bank;
    assign core_fill[index].rd_col = fill_port.rd_col;
    assign core_fill[index].wr_en = fill_port.wr_en;
    assign core_fill[index].wr_bank = fill_port.wr_bank;
    assign core_fill[index].wr_col = fill_port.wr_col;
    assign core_fill[index].wr_data = fill_port.wr_data;
    assign fill_rd_part[index] = core_fill[index].rd_data;

    assign core_comb[index].core = comb.core;
    assign core_comb[index].rd_en = comb.rd_en;
    assign core_comb[index].rd_bank = comb.rd_bank;
    assign core_comb[index].rd_col = comb.rd_col;
    assign core_comb[index].wr_en = comb.wr_en;
    assign core_comb[index].wr_bank = comb.wr_bank;
    assign core_comb[index].wr_col = comb.wr_col;
    assign core_comb[index].wr_data = comb.wr_data;
    assign comb_rd_part[index] = core_comb[index].rd_data;

    uln_chan_mem #(
        .LANES(LANES)
    ) u_chan (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(1'(index)),
        .fill(core_fill[index]),
        .comb(core_comb[index]),
        .rd_en(1'b0),
        .rd_take(1'b0),
        .rd_bank(1'b0),
        .rd_col('0),
        .rd_written(1'b0),
        .rd_lo('0),
        .rd_hi('0),
        // verilator lint_off PINCONNECTEMPTY
        // the decoder side of the memory is idle here
        .rd_data()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign fill_port.rd_data = fill_rd_part[0] | fill_rd_part[1];
  assign comb.rd_data = comb_rd_part[0] | comb_rd_part[1];

  // scenario state
  string scenario_name;
  int scenario_perf;
  case_t cases[$];
  case_t awaiting_done[$];
  case_t loader_queue[$];
  case_t check_queue[$];
  int next_command;
  int next_forward;
  bit command_active;
  int command_gap;
  bit bank_busy[2][2];
  bit first_cycle;
  bit reset_request;
  bit scenario_over;
  int pass_writes;
  int kill_countdown[MAX_JOB_SLOTS];
  longint last_progress;
  longint last_done_cycle;

  // stand-in for the input path
  typedef enum int {
    LOAD_IDLE,
    LOAD_WRITE,
    LOAD_WAIT
  } load_state_e;

  load_state_e load_state;
  case_t load_case;
  int load_col;
  longint load_start;

  // bank read-back after each completion
  typedef enum int {
    CHECK_IDLE,
    CHECK_READ
  } check_state_e;

  check_state_e check_state;
  case_t check_case;
  int check_col;
  bit check_pending;
  int check_pending_col;
  bit fill_port_owner_check;

  // soft-buffer requests still due, one per column in circular-buffer order
  case_t read_expect[$];
  case_t write_expect[$];
  int read_col;
  int write_col;

  chunk_t shadow[WORDS];
  chunk_t expect_mem[WORDS];
  chunk_t other_mem[WORDS];
  logic [AXI_BYTES-1:0] other_mask[WORDS];

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("cycle %0d [%s]: %s", cycle, scenario_name, what);
    end
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  // stale bank contents, never the wrap code the fill port refuses
  function automatic column_t random_column();
    column_t value;
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane] = 8'($urandom_range(254)) - 8'd127;
    end
    return value;
  endfunction

  function automatic chunk_t random_chunk();
    chunk_t value;
    for (int word = 0; word < CHUNK_W / 32; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int region_word(case_t c);
    return int'(c.region / AXI_BYTES);
  endfunction

  function automatic int chunk_bytes(case_t c, int chunk);
    int rest;
    rest = c.block_bytes - chunk * AXI_BYTES;
    return (rest < AXI_BYTES) ? rest : AXI_BYTES;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] column_address(case_t c, int col);
    longint offset;
    offset = longint'(c.pid) * longint'(harq_stride) + longint'(c.block) * c.layout_stride() +
        longint'(col) * c.column_bytes(c.zc);
    return harq_base + AXI_ADDR_W'(offset);
  endfunction

  // the case file and the bench each work out the layout
  function automatic void check_layout(case_t c, longint base_offset);
    longint region;
    region = base_offset + longint'(c.pid) * longint'(harq_stride) +
        longint'(c.block) * c.layout_stride();
    if (c.block_bytes != c.layout_bytes() || c.block_stride != c.layout_stride() ||
        c.region != region) begin
      report($sformatf(
             "%s: case file gives D %0d, S %0d, offset %0h, bench %0d, %0d, %0h",
             c.name,
             c.block_bytes,
             c.block_stride,
             c.region,
             c.layout_bytes(),
             c.layout_stride(),
             region
             ));
    end
  endfunction

  // a partly done block may stop short, and its remaining requests are then skipped
  function automatic void check_request(string kind, ref case_t pending[$], ref int col,
                                        input logic [AXI_ADDR_W-1:0] addr, input int len,
                                        input int slot);
    forever begin
      case_t c;
      logic [AXI_ADDR_W-1:0] want_addr;
      int want_len;
      if (pending.size() == 0) begin
        report($sformatf(
               "%s request at %0h of %0d bytes with no block expecting one", kind, addr, len));
        return;
      end
      c = pending[0];
      want_addr = column_address(c, col);
      want_len = c.column_bytes(c.column_lanes(col));
      if (addr != want_addr || len != want_len || slot != c.slot) begin
        if (c.partial()) begin
          void'(pending.pop_front());
          col = 0;
          continue;
        end
        report($sformatf(
               "%s: %s request at %0h of %0d bytes, slot %0d, expected column %0d at %0h of %0d",
               c.name,
               kind,
               addr,
               len,
               slot,
               col,
               want_addr,
               want_len
               ));
      end
      col++;
      if (col == c.column_count()) begin
        void'(pending.pop_front());
        col = 0;
      end
      return;
    end
  endfunction

  function automatic void check_requests_done(string kind, case_t pending[$], int col);
    foreach (pending[i]) begin
      if (!pending[i].partial()) begin
        report($sformatf(
               "%s: %0d of %0d %s requests seen",
               pending[i].name,
               (i == 0) ? col : 0,
               pending[i].column_count(),
               kind
               ));
      end
    end
  endfunction

  // case file
  function automatic bit read_block(int fd, int index, output case_t c);
    string name;
    string tag;
    int values[24];
    logic [MAX_COLS-1:0] in_written;
    logic [MAX_COLS-1:0] exp_written;
    longint region;
    int got;
    c = new();
    got = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %h %d %d %d %d %d %d %d %d %d %d",
        name,
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7],
        values[8],
        values[9],
        values[10],
        values[11],
        region,
        values[12],
        in_written,
        values[13],
        exp_written,
        values[14],
        values[15],
        values[16],
        values[17],
        values[18],
        values[19],
        values[20],
        values[21],
        values[22],
        values[23]
    );
    if (got != 28) begin
      return 1'b0;
    end
    c.name = name;
    c.index = index;
    c.slot = values[0];
    c.core = values[1];
    c.bank = values[2];
    c.harq = values[3];
    c.first = values[4];
    c.pid = values[5];
    c.block = values[6];
    c.bg2 = values[7];
    c.zc = values[8];
    c.ncb = values[9];
    c.k_prime = values[10];
    c.k = values[11];
    c.region = region;
    c.in_top = values[12];
    c.in_written = in_written;
    c.exp_top = values[13];
    c.exp_written = exp_written;
    c.kill_after = values[14];
    c.reset_after = values[15];
    c.error = values[16];
    c.preload = values[17];
    c.dep = values[18];
    c.fill_delay = values[19];
    c.cols = values[20];
    c.fmt = values[21];
    c.block_stride = values[22];
    c.block_bytes = values[23];
    forever begin
      int position;
      column_t column;
      chunk_t chunk;
      if ($fscanf(fd, "%s", tag) != 1) begin
        return 1'b0;
      end
      if (tag == "end") begin
        return 1'b1;
      end
      if (tag == "col" || tag == "exp") begin
        if ($fscanf(fd, "%d %h", position, column) != 2) begin
          return 1'b0;
        end
        if (tag == "col") begin
          c.in_col[position] = column;
        end else begin
          c.exp_col[position] = column;
        end
      end else if (tag == "old" || tag == "new") begin
        if ($fscanf(fd, "%d %h", position, chunk) != 2) begin
          return 1'b0;
        end
        if (tag == "old") begin
          c.old_chunk[position] = chunk;
        end else begin
          c.new_chunk[position] = chunk;
        end
      end else begin
        return 1'b0;
      end
    end
  endfunction

  // memory contents before a scenario: random bytes, stored soft values, error pages
  task automatic prepare_memory();
    u_mem.error_page.delete();
    u_mem.r_error_beats = 0;
    u_mem.b_errors = 0;
    for (int word = 0; word < WORDS; word++) begin
      u_mem.mem[word] = random_chunk();
    end
    foreach (cases[i]) begin
      case_t c = cases[i];
      if (c.preload != 0) begin
        foreach (c.old_chunk[chunk]) begin
          for (int b = 0; b < chunk_bytes(c, chunk); b++) begin
            u_mem.mem[region_word(c)+chunk][8*b+:8] = c.old_chunk[chunk][8*b+:8];
          end
        end
      end
      if (c.error != 0) begin
        for (
            longint page = c.region / PAGE_BYTES;
            page <= (c.region + c.block_bytes - 1) / PAGE_BYTES;
            page++
        ) begin
          u_mem.error_page[page] = 1'b1;
        end
      end
    end
    for (int word = 0; word < WORDS; word++) begin
      shadow[word] = u_mem.mem[word];
      expect_mem[word] = u_mem.mem[word];
      other_mask[word] = '0;
    end
  endtask

  // drive side, at the falling edge
  function automatic void drive_command();
    case_t c;
    uln_blk_params_t params;
    if (command_active) begin
      return;
    end
    fill_in.cmd_valid = 1'b0;
    if (next_command >= cases.size()) begin
      return;
    end
    if (command_gap > 0) begin
      command_gap--;
      return;
    end
    c = cases[next_command];
    if (bank_busy[c.core][c.bank]) begin
      return;
    end
    if (c.dep >= 0) begin
      if (!cases[c.dep].done || slot_busy[cases[c.dep].slot]) begin
        return;
      end
    end
    slot_job[c.slot] = '0;
    slot_job[c.slot].desc.opcode = 4'(OP_DECODE);
    slot_job[c.slot].desc.bg2 = c.bg2[0];
    slot_job[c.slot].desc.harq_en = c.harq[0];
    slot_job[c.slot].desc.harq_first = c.first[0];
    slot_job[c.slot].desc.harq_pid = HARQ_PID_W'(c.pid);
    params = '0;
    params.bg2 = c.bg2[0];
    params.zc = ZC_W'(c.zc);
    params.k_prime = K_W'(c.k_prime);
    params.k = K_W'(c.k);
    params.n = N_W'((c.bg2 != 0 ? 50 : 66) * c.zc);
    params.ncb = N_W'(c.ncb);
    params.block = BLOCK_W'(c.block);
    params.blocks = BLOCK_W'(c.block + 1);
    params.harq_format = HARQ_FMT_W'(c.fmt);
    params.harq_block_bytes = N_W'(c.block_stride);
    fill_in.cmd_valid = 1'b1;
    fill_in.cmd_slot = SLOT_W'(c.slot);
    fill_in.cmd_core = c.core[0];
    fill_in.cmd_bank = c.bank[0];
    fill_in.cmd_params = params;
    fill_in.cmd_llr_addr = AXI_ADDR_W'($urandom);
    fill_in.cmd_csi_addr = '0;
    fill_in.cmd_csi_en = 1'b0;
    fill_in.cmd_scale = '0;
    bank_busy[c.core][c.bank] = 1'b1;
    command_active = 1'b1;
  endfunction

  function automatic void drive_loader();
    fill_out.done_valid = 1'b0;
    fill_port.wr_en = 1'b0;
    fill_out.cmd_ready = first_cycle || ($urandom_range(99) < 70);
    case (load_state)
      LOAD_IDLE: begin
        if (loader_queue.size() != 0 && check_state == CHECK_IDLE) begin
          load_case  = loader_queue.pop_front();
          load_col   = 0;
          load_start = cycle;
          load_state = LOAD_WRITE;
        end
      end
      default: begin
      end
    endcase
    if (load_state == LOAD_WRITE) begin
      column_t value;
      if (load_case.in_col.exists(load_col)) begin
        value = load_case.in_col[load_col];
      end else begin
        value = random_column();
      end
      load_case.loaded_col[load_col] = value;
      fill_port.core = load_case.core[0];
      fill_port.wr_en = 1'b1;
      fill_port.wr_bank = load_case.bank[0];
      fill_port.wr_col = COL_W'(load_col);
      fill_port.wr_data = value;
      load_col++;
      if (load_col == load_case.cols) begin
        load_state = LOAD_WAIT;
      end
    end else if (load_state == LOAD_WAIT) begin
      if (cycle >= load_start + longint'(load_case.fill_delay)) begin
        fill_out.done_valid = 1'b1;
        fill_out.done_core = load_case.core[0];
        fill_out.done_bank = load_case.bank[0];
        fill_out.done_top_col = COL_W'(load_case.in_top);
        fill_out.done_written = load_case.in_written;
        load_case.loaded_cycle = cycle;
        load_state = LOAD_IDLE;
      end
    end
  endfunction

  function automatic void drive_check();
    fill_port.rd_en = 1'b0;
    // the two share the core select of the fill port
    if (check_state == CHECK_IDLE && !fill_port.wr_en && load_state != LOAD_WRITE &&
        check_queue.size() != 0) begin
      check_case  = check_queue.pop_front();
      check_col   = 0;
      check_state = CHECK_READ;
    end
    if (check_state == CHECK_READ && check_col < check_case.cols) begin
      fill_port.core = check_case.core[0];
      fill_port.rd_en = 1'b1;
      fill_port.rd_bank = check_case.bank[0];
      fill_port.rd_col = COL_W'(check_col);
      check_col++;
    end
  endfunction

  function automatic void drive_kills();
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      if (kill_countdown[slot] > 0) begin
        kill_countdown[slot]--;
        if (kill_countdown[slot] == 0) begin
          kill[slot] = 1'b1;
        end
      end
    end
  endfunction

  // sample side, before the rising edge
  function automatic void check_column(case_t c, int col, column_t got);
    column_t loaded;
    column_t want;
    bit in_pass;
    loaded  = c.loaded_col[col];
    in_pass = (c.harq != 0) && (col >= 2) && (col <= c.last_col());
    if (!in_pass) begin
      if (got != loaded) begin
        report($sformatf("%s: column %0d outside the pass changed", c.name, col));
      end
      return;
    end
    want = c.exp_col.exists(col) ? c.exp_col[col] : '0;
    if (got == want) begin
      return;
    end
    if (c.partial() && got == loaded) begin
      return;
    end
    // lanes are copied into 8-bit variables before they are compared and printed, because the
    // simulator (Verilator 5.052) passes a lane of a wide column to a signed %d unmasked, with the
    // next lanes as its upper bits
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SOFT_W-1:0] got_lane;
      logic signed [SOFT_W-1:0] want_lane;
      got_lane  = got[lane];
      want_lane = want[lane];
      if (got_lane != want_lane) begin
        report($sformatf(
               "%s: bank column %0d lane %0d is %0d, expected %0d",
               c.name,
               col,
               lane,
               got_lane,
               want_lane
               ));
        break;
      end
    end
  endfunction

  function automatic void sample ();
    // sequencer command taken
    if (fill_in.cmd_valid && fill_in.cmd_ready) begin
      case_t c = cases[next_command];
      c.accept_cycle = cycle;
      awaiting_done.push_back(c);
      if (c.kill_after == 0) begin
        kill[c.slot] = 1'b1;
      end
      next_command++;
      command_active = 1'b0;
      command_gap = $urandom_range(3);
      if (c.harq != 0) begin
        if (c.first == 0) begin
          read_expect.push_back(c);
        end
        write_expect.push_back(c);
      end
    end

    // soft-buffer requests
    if (harq_rd[0].req_valid && harq_rd[0].req_ready) begin
      check_request("read", read_expect, read_col, harq_rd[0].req_addr, int'(harq_rd[0].req_len),
                    int'(harq_rd[0].req_slot));
    end
    if (harq_wr[0].req_valid && harq_wr[0].req_ready) begin
      check_request("write", write_expect, write_col, harq_wr[0].req_addr, int'(harq_wr[0].req_len),
                    int'(harq_wr[0].req_slot));
    end

    // command forwarded to the input path
    if (fill_out.cmd_valid && fill_out.cmd_ready) begin
      case_t c = cases[next_forward];
      if (fill_out.cmd_slot != SLOT_W'(c.slot) || fill_out.cmd_core != c.core[0] ||
          fill_out.cmd_bank != c.bank[0] || fill_out.cmd_params.zc != ZC_W'(c.zc)) begin
        report($sformatf("%s: forwarded command does not match", c.name));
      end
      loader_queue.push_back(c);
      next_forward++;
    end

    // pass progress, kills and resets at a chosen column
    if (comb.wr_en && awaiting_done.size() != 0) begin
      case_t c = awaiting_done[0];
      pass_writes++;
      if (c.kill_after > 0 && pass_writes == c.kill_after) begin
        kill[c.slot] = 1'b1;
      end
      if (c.reset_after > 0 && pass_writes == c.reset_after) begin
        reset_request = 1'b1;
      end
    end
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      if (slot_error[slot] && !kill[slot] && kill_countdown[slot] == 0) begin
        kill_countdown[slot] = KILL_DELAY;
      end
    end

    // completion to the sequencer
    if (fill_in.done_valid) begin
      last_progress = cycle;
      if (awaiting_done.size() == 0) begin
        report("done with no block outstanding");
      end else begin
        case_t c = awaiting_done.pop_front();
        c.done = 1'b1;
        c.done_cycle = cycle;
        pass_writes = 0;
        if (fill_in.done_core != c.core[0] || fill_in.done_bank != c.bank[0]) begin
          report($sformatf(
                 "%s: done for core %0d bank %0d", c.name, fill_in.done_core, fill_in.done_bank));
        end
        if (!c.partial()) begin
          if (int'(fill_in.done_top_col) != c.exp_top) begin
            report($sformatf(
                   "%s: top column %0d, expected %0d", c.name, fill_in.done_top_col, c.exp_top));
          end
          if (fill_in.done_written != c.exp_written) begin
            report($sformatf(
                   "%s: written %h, expected %h", c.name, fill_in.done_written, c.exp_written));
          end
        end
        if (scenario_perf != 0) begin
          $display("perf %s %s: pass %0d cycles, %0d cycles since the previous completion",
                   scenario_name, c.name, c.done_cycle - c.loaded_cycle,
                   c.done_cycle - last_done_cycle);
        end
        last_done_cycle = cycle;
        check_queue.push_back(c);
      end
    end

    // bank read-back
    if (check_pending) begin
      check_column(check_case, check_pending_col, fill_port.rd_data);
    end
    check_pending = fill_port.rd_en;
    check_pending_col = int'(fill_port.rd_col);
    if (check_state == CHECK_READ && !fill_port.rd_en && !check_pending) begin
      check_case.bank_checked = 1'b1;
      bank_busy[check_case.core][check_case.bank] = 1'b0;
      blocks_checked++;
      check_state = CHECK_IDLE;
    end
  endfunction

  // soft buffer after the scenario, every word of the window
  function automatic void check_memory();
    int mismatches;
    foreach (cases[i]) begin
      case_t c = cases[i];
      if (c.harq == 0 || !c.done && c.reset_after < 0) begin
        continue;
      end
      foreach (c.new_chunk[chunk]) begin
        int word = region_word(c) + chunk;
        for (int b = 0; b < chunk_bytes(c, chunk); b++) begin
          if (c.partial()) begin
            other_mem[word][8*b+:8] = c.new_chunk[chunk][8*b+:8];
            other_mask[word][b] = 1'b1;
          end else begin
            expect_mem[word][8*b+:8] = c.new_chunk[chunk][8*b+:8];
            other_mask[word][b] = 1'b0;
          end
        end
      end
    end
    mismatches = 0;
    for (int word = 0; word < WORDS; word++) begin
      chunk_t got;
      got = u_mem.mem[word];
      if (got == expect_mem[word]) begin
        continue;
      end
      for (int b = 0; b < AXI_BYTES; b++) begin
        if (got[8*b+:8] != expect_mem[word][8*b+:8] &&
            !(other_mask[word][b] && got[8*b+:8] == other_mem[word][8*b+:8])) begin
          mismatches++;
          if (mismatches <= 4) begin
            report($sformatf(
                   "soft buffer byte at offset %0h is %h, expected %h",
                   word * 64 + b,
                   got[8*b+:8],
                   expect_mem[word][8*b+:8]
                   ));
          end
        end
      end
    end
    if (mismatches != 0) begin
      report($sformatf("%0d soft buffer bytes differ", mismatches));
    end
  endfunction

  // a case that asks for a kill, an error response or a reset must have had it
  function automatic void check_events();
    foreach (cases[i]) begin
      case_t c = cases[i];
      if ((c.kill_after >= 0 || c.error != 0) && !kill[c.slot]) begin
        report($sformatf("%s: the slot was never killed", c.name));
      end
      if (c.reset_after >= 0) begin
        report($sformatf("%s: the pass ended before the reset", c.name));
      end
      if (c.error != 0 && c.first != 0 && u_mem.b_errors == 0) begin
        report($sformatf("%s: no write error response was given", c.name));
      end
      if (c.error != 0 && c.first == 0 && u_mem.r_error_beats == 0) begin
        report($sformatf("%s: no read error response was given", c.name));
      end
    end
  endfunction

  function automatic bit scenario_finished();
    if (next_command < cases.size() || awaiting_done.size() != 0 || check_queue.size() != 0) begin
      return 1'b0;
    end
    return check_state == CHECK_IDLE;
  endfunction

  // one scenario, reset at the start and a command in the first cycle after it
  task automatic run_scenario();
    int idle_run;
    awaiting_done.delete();
    loader_queue.delete();
    check_queue.delete();
    read_expect.delete();
    write_expect.delete();
    read_col = 0;
    write_col = 0;
    next_command = 0;
    next_forward = 0;
    command_active = 1'b0;
    command_gap = 0;
    pass_writes = 0;
    reset_request = 1'b0;
    scenario_over = 1'b0;
    load_state = LOAD_IDLE;
    check_state = CHECK_IDLE;
    check_pending = 1'b0;
    last_done_cycle = cycle;
    for (int core = 0; core < 2; core++) begin
      for (int bank = 0; bank < 2; bank++) begin
        bank_busy[core][bank] = 1'b0;
      end
    end
    for (int slot = 0; slot < MAX_JOB_SLOTS; slot++) begin
      kill_countdown[slot] = 0;
    end

    @(negedge clk);
    rst_n = 1'b0;
    kill = '0;
    fill_in.cmd_valid = 1'b0;
    fill_out.done_valid = 1'b0;
    fill_port.rd_en = 1'b0;
    fill_port.wr_en = 1'b0;
    prepare_memory();
    repeat (RESET_CYCLES) @(negedge clk);

    rst_n = 1'b1;
    first_cycle = 1'b1;
    last_progress = cycle;
    idle_run = 0;
    while (!scenario_over) begin
      drive_kills();
      drive_command();
      drive_loader();
      drive_check();
      first_cycle = 1'b0;
      #1;
      sample ();
      @(negedge clk);

      if (reset_request) begin
        $display("%s: reset in mid-pass at cycle %0d", scenario_name, cycle);
        rst_n = 1'b0;
        scenario_over = 1'b1;
      end else if (scenario_finished()) begin
        idle_run = (master_idle && dut.u_pass.entry_count == '0 && !harq_wr[0].req_valid)
            ? idle_run + 1 : 0;
        if (idle_run >= IDLE_CYCLES) begin
          check_memory();
          check_events();
          check_requests_done("read", read_expect, read_col);
          check_requests_done("write", write_expect, write_col);
          scenario_over = 1'b1;
        end
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        // the verdict goes out before the state dump so that a fault in the dump cannot hide it
        $display("FAIL: watchdog, no progress for %0d cycles in %s, %0d blocks outstanding",
                 STALL_LIMIT, scenario_name, awaiting_done.size());
        $display("pass state %s, reader active %0d, entries %0d, master idle %0d, kill %b",
                 dut.u_pass.state.name(), dut.u_reader.active, dut.u_pass.entry_count, master_idle,
                 kill);
        $display("head %s, columns read %0d, issued valid %0d count %0d, rsp valid %0d",
                 awaiting_done.size() != 0 ? awaiting_done[0].name : "none",
                 dut.u_pass.columns_read, dut.u_pass.count_valid, dut.u_pass.count,
                 harq_rd[0].rsp_valid);
        $finish;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    string path;
    string tag;
    int fd;
    longint base_offset;
    longint stride;
    void'($urandom(SEED));
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    if ($fscanf(fd, "%s %d %d", tag, base_offset, stride) != 3 || tag != "registers") begin
      $display("FAIL: bad case file header");
      $finish;
    end
    harq_base   = MEM_BASE + AXI_ADDR_W'(base_offset);
    harq_stride = 32'(stride);

    forever begin
      int lat_min;
      int lat_max;
      int ready_pct;
      int busy_pct;
      if ($fscanf(fd, "%s", tag) != 1) begin
        report("case file ends without finish");
        break;
      end
      if (tag == "finish") begin
        break;
      end
      if (tag != "scenario" || $fscanf(
              fd,
              "%s %d %d %d %d %d",
              scenario_name,
              lat_min,
              lat_max,
              ready_pct,
              busy_pct,
              scenario_perf
          ) != 6) begin
        report("bad scenario line");
        break;
      end
      cases.delete();
      forever begin
        case_t c;
        if ($fscanf(fd, "%s", tag) != 1) begin
          break;
        end
        if (tag == "end_scenario") begin
          break;
        end
        if (tag != "block" || !read_block(fd, cases.size(), c)) begin
          report("bad block in case file");
          break;
        end
        check_layout(c, base_offset);
        cases.push_back(c);
      end
      u_mem.latency_min  = lat_min;
      u_mem.latency_max  = lat_max;
      u_mem.ar_ready_pct = ready_pct;
      u_mem.aw_ready_pct = ready_pct;
      u_mem.w_ready_pct  = ready_pct;
      u_mem.r_busy_pct   = busy_pct;
      u_mem.b_busy_pct   = busy_pct;
      run_scenario();
      $display("%s: %0d blocks, %0d errors so far", scenario_name, cases.size(), errors);
    end
    $fclose(fd);

    if (u_mem.address_faults != 0) begin
      report("memory model saw addresses outside its window");
    end
    if (blocks_checked == 0) begin
      report("no block was checked");
    end
    $display("%0d blocks checked, %0d errors", blocks_checked, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
