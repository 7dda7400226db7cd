`default_nettype none

module uln_seg_chk_seq
  import uln_pkg::*;
#(
    localparam int unsigned CORE_ID_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1,
    localparam int unsigned START_W   = 1 + SLOT_W + $bits(uln_blk_params_t) + COL_W + MAX_COLS
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_JOB_SLOTS-1:0] kill,

    // token input
    input logic blk_valid,
    input logic blk_ready,
    input uln_tok_kind_e blk_kind,
    input logic [SLOT_W-1:0] blk_slot,
    input uln_blk_params_t blk_params,

    // fill command and completion
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [SLOT_W-1:0] cmd_slot,
    input logic cmd_core,
    input logic cmd_bank,
    input uln_blk_params_t cmd_params,
    input logic [AXI_ADDR_W-1:0] cmd_llr_addr,
    input logic [AXI_ADDR_W-1:0] cmd_csi_addr,
    input logic fill_done,
    input logic pending_valid,

    // bank states at each transition, 0 free, 1 filling, 2 full, 3 decoding
    input logic bank_load,
    input logic [1:0] bank_load_state,
    input logic [1:0] bank_fill_state,
    input logic [DEC_CORES-1:0] bank_drop,
    input logic [DEC_CORES-1:0][1:0] bank_drop_state,
    input logic [DEC_CORES-1:0][1:0] bank_start_state,
    input logic [DEC_CORES-1:0] bank_release,
    input logic [DEC_CORES-1:0][1:0] bank_release_state,

    // core starts
    input logic [DEC_CORES-1:0] start_valid,
    input logic [DEC_CORES-1:0] start_ready,
    input logic [DEC_CORES-1:0][START_W-1:0] start_entry,

    // queues
    input logic order_pop,
    input logic order_valid,
    input logic [DEC_CORES-1:0] decision_push,
    input logic [DEC_CORES-1:0] decision_room,
    input logic [DEC_CORES-1:0] claimed,

    // concatenator side
    input logic item_valid,
    input logic item_ready,
    input logic item_end,
    input logic [SLOT_W-1:0] item_slot,
    input logic [CORE_ID_W-1:0] item_core,
    input logic item_held,
    input uln_blk_status_t item_status,
    input uln_blk_params_t item_params,
    input logic [7:0] item_end_status,
    input logic rd_en,
    input logic [CORE_ID_W-1:0] rd_core,
    input logic res_done,
    input logic [CORE_ID_W-1:0] res_core
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam logic [1:0] DECODING = 2'd3;

  // handshakes
  a_blk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid && !blk_ready |=> blk_valid && $stable(
      blk_kind
  ) && $stable(
      blk_slot
  ) && $stable(
      blk_params
  ));

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_slot
  ) && $stable(
      cmd_core
  ) && $stable(
      cmd_bank
  ) && $stable(
      cmd_params
  ) && $stable(
      cmd_llr_addr
  ) && $stable(
      cmd_csi_addr
  ));

  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready |=> item_valid && $stable(
      item_end
  ) && $stable(
      item_slot
  ) && $stable(
      item_core
  ) && $stable(
      item_held
  ) && $stable(
      item_status
  ) && $stable(
      item_params
  ) && $stable(
      item_end_status
  ));

  for (genvar k = 0; k < DEC_CORES; k++) begin : g_core
    a_start_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[k] && !start_ready[k] |=> start_valid[k] && $stable(
        start_entry[k]
    ));

    // bank life cycle
    a_start_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[k] && start_ready[k] |-> bank_start_state[k] == FULL);

    a_drop_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_drop[k] |-> bank_drop_state[k] == FULL);

    a_release_decoding :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_release[k] |-> bank_release_state[k] == DECODING);

    a_decision_room :
    assert property (@(posedge clk) disable iff (!rst_n) decision_push[k] |-> decision_room[k]);
  end

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) bank_load |-> bank_load_state == FREE);

  a_fill_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done |-> pending_valid && bank_fill_state == FILLING);

  a_order_pop :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_valid);

  // result buffers are read and freed only while claimed
  a_read_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> claimed[rd_core]);

  a_done_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) res_done |-> claimed[res_core]);

  a_held_not_dropped_by_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_end && !item_held |-> item_status.dropped);

  // items per slot in block order, dropped ones included
  logic [BLOCK_W-1:0] next_block[MAX_JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
        next_block[s] <= '0;
      end
    end else if (item_valid && item_ready) begin
      next_block[item_slot] <= item_end ? '0 : item_params.block + 1'b1;
    end
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_end |-> item_params.block == next_block[item_slot]);

  a_item_end_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_end && item_end_status == ST_OK |->
      next_block[item_slot] == item_params.blocks);

  // a dropped block only ever belongs to a killed job
  a_drop_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_end && item_status.dropped |-> kill[item_slot]);

endmodule

`default_nettype wire
