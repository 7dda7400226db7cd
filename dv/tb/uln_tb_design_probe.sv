`default_nettype none

// Design state that the ports do not show, read only to tell which of two internal events came
// first. Every hierarchical name of the top-level testbench is in this module, so a rename in the
// RTL is fixed here alone. The names sit in a class declared here and the tests call it through
// its base in uln_tb_pkg, because neither a package nor a virtual interface may hold them.
module uln_tb_design_probe;
  import uln_tb_pkg::*;

  class design_probe extends uln_tb_probe;
    // decoder core K and its banks in the sequencer
    `define ULN_TB_CORE_VIEW(K) \
      begin \
        view.start = uln_tb_top.u_dut.core[K].start_valid && uln_tb_top.u_dut.core[K].start_ready; \
        view.start_slot = int'(uln_tb_top.u_dut.core[K].start_slot); \
        view.start_block = int'(uln_tb_top.u_dut.core[K].start_params.block); \
        view.result = uln_tb_top.u_dut.core[K].res_valid; \
        view.result_slot = int'(uln_tb_top.u_dut.core[K].res_slot); \
        view.result_block = int'(uln_tb_top.u_dut.core[K].res_block); \
        view.dropped = uln_tb_top.u_dut.core[K].res_status.dropped; \
        view.idle = uln_tb_top.u_dut.core[K].start_ready; \
        view.decoding = int'(uln_tb_top.u_dut.g_core[K].u_core.state) == CORE_STATE_DECODE; \
        view.retry = uln_tb_top.u_dut.g_core[K].u_core.retry_attempt; \
        view.slot = int'(uln_tb_top.u_dut.g_core[K].u_core.slot); \
        view.bank_state[0] = int'(uln_tb_top.u_dut.u_seq.bank_state[K][0]); \
        view.bank_state[1] = int'(uln_tb_top.u_dut.u_seq.bank_state[K][1]); \
      end

    virtual function uln_tb_core_view_t core_view(int core);
      uln_tb_core_view_t view;
      if (core == 0) `ULN_TB_CORE_VIEW(0)
      else `ULN_TB_CORE_VIEW(1)
      return view;
    endfunction

    `undef ULN_TB_CORE_VIEW

    // fill commands to the input path and the two hand-overs that end a block's fill
    virtual function uln_tb_fill_view_t fill_view();
      uln_tb_fill_view_t view;
      view.command = uln_tb_top.u_dut.fill.cmd_valid && uln_tb_top.u_dut.fill.cmd_ready;
      view.llr_addr = longint'(uln_tb_top.u_dut.fill.cmd_llr_addr);
      view.core = int'(uln_tb_top.u_dut.fill.cmd_core);
      view.bank = int'(uln_tb_top.u_dut.fill.cmd_bank);
      view.slot = int'(uln_tb_top.u_dut.fill.cmd_slot);
      view.path_loaded = uln_tb_top.u_dut.fill_rr.done_valid;
      view.bank_handed = uln_tb_top.u_dut.fill.done_valid;
      return view;
    endfunction

    // kill causes as the job table takes them
    virtual function bit table_abort_kill(int slot);
      return uln_tb_top.u_dut.u_fe.u_job_table.kill_by_abort[slot];
    endfunction

    virtual function bit table_bus_error(int slot);
      return uln_tb_top.u_dut.u_fe.u_job_table.slot_bus_error[slot];
    endfunction

    // error captures of the data master, per slot and direction
    virtual function bit data_read_error(int slot);
      return uln_tb_top.u_dut.u_dma_data.rd_slot_error[slot];
    endfunction

    virtual function bit data_write_error(int slot);
      return uln_tb_top.u_dut.u_dma_data.wr_slot_error[slot];
    endfunction
  endclass

  design_probe probe = new();

endmodule

`default_nettype wire
